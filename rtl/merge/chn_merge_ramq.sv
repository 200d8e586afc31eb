// =============================================================================
// chn_merge_ramq.sv : per-RAM request queues of a merge engine
// =============================================================================

module chn_merge_ramq
  import chn_pkg::*;
  import chn_merge_pkg::*;
#(
    parameter  type         REQ_T   = ram_req_t,
    parameter  int unsigned RAMS    = NUM_RAMS,
    parameter  int unsigned DEPTH   = QUEUE_DEPTH,
    // Request without its valid bit, and the queue fill
    localparam int unsigned REQ_W   = $bits(REQ_T) - 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pushes, one queue a RAM
    input  logic [RAMS-1:0]            ramq_push_valid,
    output logic [RAMS-1:0]            ramq_push_ready,
    input  logic [RAMS-1:0][REQ_W-1:0] ramq_push_data,

    // Queue heads, popped by the lookup pipeline on a merge token
    output REQ_T [RAMS-1:0]              merge_ram_req,
    input  logic [RAMS-1:0]              ram_merge_pop,
    output logic [RAMS-1:0][COUNT_W-1:0] ramq_count,
    output logic [RAMS-1:0]              ramq_empty
);

  for (genvar r = 0; r < RAMS; r++) begin : g_ramq
    logic             head_valid;
    logic [REQ_W-1:0] head_data;

    chn_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(ramq_push_valid[r]),
        .push_ready(ramq_push_ready[r]),
        .push_data (ramq_push_data[r]),
        .pop_valid (head_valid),
        .pop_ready (ram_merge_pop[r]),
        .pop_data  (head_data),
        .count     (ramq_count[r])
    );

    assign ramq_empty[r]    = !head_valid;
    assign merge_ram_req[r] = {head_valid, head_data};
  end

endmodule
