// =============================================================================
// chn_alloc_reclaim.sv : queue holding frees for the reclaim delay
// =============================================================================

module chn_alloc_reclaim
  import chn_pkg::*;
#(
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned DELAY   = RECLAIM_DELAY,
    parameter int unsigned AGE_W   = $clog2(DELAY + 1),
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1),
    parameter type         entry_t = free_req_t
) (
    input logic clk,
    input logic rst_n,

    input  logic   push_valid,
    output logic   push_ready,
    input  entry_t push_data,

    output logic   pop_valid,
    input  logic   pop_ready,
    output entry_t pop_data,

    output logic empty
);

  localparam int unsigned SLOT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  entry_t                          entry_q   [DEPTH];
  logic   [  DEPTH-1:0][AGE_W-1:0] age_q;
  logic   [ SLOT_W-1:0]            wr_ptr_q;
  logic   [ SLOT_W-1:0]            rd_ptr_q;
  logic   [COUNT_W-1:0]            count_q;
  logic                            push_fire;
  logic                            pop_fire;
  logic   [  AGE_W-1:0]            pop_age;

  assign push_ready = (count_q != COUNT_W'(DEPTH));
  assign push_fire  = push_valid && push_ready;
  assign pop_data   = entry_q[rd_ptr_q];
  assign pop_age    = age_q[rd_ptr_q];
  assign pop_valid  = (count_q != '0) && (pop_age >= AGE_W'(DELAY));
  assign pop_fire   = pop_valid && pop_ready;
  assign empty      = (count_q == '0);

  // Pointers, count and ages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
      age_q    <= '0;
    end else begin
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        if (age_q[slot] != AGE_W'(DELAY)) begin
          age_q[slot] <= age_q[slot] + 1'b1;
        end
      end
      if (push_fire) begin
        // The request cycle counts as the first cycle of the delay
        age_q[wr_ptr_q] <= AGE_W'(1);
        wr_ptr_q        <= (wr_ptr_q == SLOT_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop_fire) begin
        rd_ptr_q <= (rd_ptr_q == SLOT_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_fire != pop_fire) begin
        count_q <= push_fire ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Entries
  always_ff @(posedge clk) begin
    if (push_fire) begin
      entry_q[wr_ptr_q] <= push_data;
    end
  end

endmodule
