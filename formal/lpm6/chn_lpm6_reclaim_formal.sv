// =============================================================================
// chn_lpm6_reclaim_formal.sv : reclaim queue proof at the IPv6 delay
// =============================================================================

module chn_lpm6_reclaim_formal
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
(
    input logic       clk,
    input logic       push_valid,
    input logic [2:0] push_tag,
    input logic       pop_ready
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned AGE_W = $clog2(L6_RECLAIM_DELAY + 1);
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Queue with IPv6 frees, told apart by a few address bits
  // ===========================================================================

  logic         push_ready;
  logic         pop_valid;
  logic         empty;
  l6_free_req_t push_data;
  l6_free_req_t pop_data;

  always_comb begin
    push_data      = '0;
    push_data.addr = POOL_ADDR_W'(push_tag);
  end

  chn_alloc_reclaim #(
      .DEPTH  (DEPTH),
      .DELAY  (L6_RECLAIM_DELAY),
      .entry_t(l6_free_req_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .empty     (empty)
  );

  // ===========================================================================
  // Reference queue of tags and their ages
  // ===========================================================================

  logic [  DEPTH-1:0][      2:0] model_tag;
  logic [  DEPTH-1:0][AGE_W-1:0] model_age;
  logic [ SLOT_W-1:0]            model_head;
  logic [ SLOT_W-1:0]            model_tail;
  logic [COUNT_W-1:0]            model_count;
  logic                          push_fire;
  logic                          pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_tag   <= '0;
      model_age   <= '0;
      model_head  <= '0;
      model_tail  <= '0;
      model_count <= '0;
    end else begin
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (model_age[slot] != AGE_W'(L6_RECLAIM_DELAY)) begin
          model_age[slot] <= model_age[slot] + 1'b1;
        end
      end
      if (push_fire) begin
        model_tag[model_tail] <= push_tag;
        model_age[model_tail] <= AGE_W'(1);
        model_tail            <= model_tail + 1'b1;
      end
      if (pop_fire) begin
        model_head <= model_head + 1'b1;
      end
      model_count <= model_count + COUNT_W'(push_fire) - COUNT_W'(pop_fire);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Frees leave in order, unchanged, and not before the reclaim delay
      if (pop_valid) begin
        assert (model_count != '0);
        assert (pop_data.addr == POOL_ADDR_W'(model_tag[model_head]));
        assert (model_age[model_head] >= AGE_W'(L6_RECLAIM_DELAY));
      end

      // and the head leaves once its delay has passed
      if (model_count != '0 && model_age[model_head] == AGE_W'(L6_RECLAIM_DELAY)) begin
        assert (pop_valid);
      end

      // The queue's own pointers and ages follow the reference, which makes
      // the properties above inductive
      assert (model_count <= COUNT_W'(DEPTH));
      assert (model_tail == model_head + SLOT_W'(model_count));
      assert (dut.rd_ptr_q == model_head && dut.wr_ptr_q == model_tail && dut.count_q == model_count);
      for (int slot = 0; slot < DEPTH; slot++) begin
        if (SLOT_W'(slot - int'(model_head)) < SLOT_W'(model_count) || model_count == COUNT_W'(DEPTH)) begin
          assert (dut.age_q[slot] == model_age[slot]);
          assert (dut.entry_q[slot].addr == POOL_ADDR_W'(model_tag[slot]));
        end
      end

      // Nothing is lost or refused while there is room
      assert (push_ready == (model_count != COUNT_W'(DEPTH)));
      assert (empty == (model_count == '0));
    end
  end

endmodule
