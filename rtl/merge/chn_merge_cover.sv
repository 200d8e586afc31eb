// =============================================================================
// chn_merge_cover.sv : read-modify-write of chunk covers in range
// =============================================================================

module chn_merge_cover
  import chn_pkg::*;
  import chn_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rule of the running entry
    input logic               seq_cover_delete,
    input logic   [LEN_W-1:0] seq_cover_len,
    input logic   [ NH_W-1:0] seq_cover_nh,
    input route_t             seq_cover_fallback,

    // Pointers from the builder
    input logic                   build_cover_push_valid,
    input logic [POOL_ADDR_W-1:0] build_cover_push_ptr,

    // Cover RAM queue
    output logic                         cover_ramq_push_valid,
    output ram_req_t                     cover_ramq_push_req,
    input  logic     [QUEUE_COUNT_W-1:0] ramq_cover_count,
    input  ram_rsp_t                     ram_cover_rsp,

    output logic cover_seq_busy,
    output logic cover_seq_room,
    output logic cover_step_issued
);

  localparam int unsigned READS_MAX = 4;
  localparam int unsigned READS_W = $clog2(READS_MAX + 1);
  localparam int unsigned PENDING_W = $clog2(COVER_FIFO_DEPTH + 1);

  // ===========================================================================
  // Pointer and outstanding read FIFOs
  // ===========================================================================

  logic                   pending_valid;
  logic [POOL_ADDR_W-1:0] pending_ptr;
  logic                   pending_pop;
  // Watched by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                   pending_push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                   reads_valid;
  logic [POOL_ADDR_W-1:0] reads_ptr;
  logic                   reads_push_ready;
  logic [    READS_W-1:0] reads_count;
  logic [  PENDING_W-1:0] pending_count;
  logic                   response;
  logic                   issue;

  chn_fifo #(
      .WIDTH(POOL_ADDR_W),
      .DEPTH(COVER_FIFO_DEPTH)
  ) u_pending_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(build_cover_push_valid),
      .push_ready(pending_push_ready),
      .push_data (build_cover_push_ptr),
      .pop_valid (pending_valid),
      .pop_ready (pending_pop),
      .pop_data  (pending_ptr),
      .count     (pending_count)
  );

  chn_fifo #(
      .WIDTH(POOL_ADDR_W),
      .DEPTH(READS_MAX)
  ) u_reads_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(issue),
      .push_ready(reads_push_ready),
      .push_data (pending_ptr),
      .pop_valid (reads_valid),
      .pop_ready (response),
      .pop_data  (reads_ptr),
      .count     (reads_count)
  );

  // ===========================================================================
  // Issue and update
  // ===========================================================================

  route_t old_cover;
  route_t new_cover;
  logic   cover_change;

  assign response = ram_cover_rsp.valid && reads_valid;

  // Every outstanding read keeps one queue slot free for its write
  assign issue = pending_valid && !response && reads_push_ready &&
                 ((QUEUE_COUNT_W + 1)'(ramq_cover_count) + (QUEUE_COUNT_W + 1)'(reads_count) + 2 <=
                  (QUEUE_COUNT_W + 1)'(QUEUE_DEPTH));
  assign pending_pop = issue;

  assign old_cover = route_t'(ram_cover_rsp.rdata[ROUTE_W-1:0]);

  always_comb begin
    new_cover = old_cover;
    if (!seq_cover_delete) begin
      if (!old_cover.valid || (old_cover.len <= seq_cover_len)) begin
        new_cover = '{valid: 1'b1, len: seq_cover_len, nh: seq_cover_nh};
      end
    end else if (old_cover.valid && (old_cover.len == seq_cover_len)) begin
      new_cover = seq_cover_fallback;
    end
  end

  assign cover_change = new_cover != old_cover;

  always_comb begin
    cover_ramq_push_valid = 1'b0;
    cover_ramq_push_req   = '0;
    if (response) begin
      cover_ramq_push_valid     = cover_change;
      cover_ramq_push_req.write = 1'b1;
      cover_ramq_push_req.addr  = reads_ptr;
      cover_ramq_push_req.wdata = RAM_DATA_W'(new_cover);
    end else if (issue) begin
      cover_ramq_push_valid    = 1'b1;
      cover_ramq_push_req.addr = pending_ptr;
    end
  end

  assign cover_seq_busy = pending_valid || reads_valid || build_cover_push_valid;
  assign cover_step_issued = !pending_valid && !build_cover_push_valid;

  // Room for every pointer of one more group, counting the push still in flight
  assign cover_seq_room = (PENDING_W'(pending_count) + PENDING_W'(build_cover_push_valid)) <=
                          PENDING_W'(COVER_FIFO_DEPTH - GROUP_POSITIONS);

endmodule
