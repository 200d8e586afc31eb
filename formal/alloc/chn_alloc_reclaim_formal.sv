// =============================================================================
// chn_alloc_reclaim_formal.sv : reclaim queue proof harness
// =============================================================================

module chn_alloc_reclaim_formal
  import chn_pkg::*;
(
    input logic            clk,
    input logic            push_valid,
    input free_req_t       push_data,
    input logic            pop_ready,
    input logic      [3:0] watch
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned AGE_W = $clog2(RECLAIM_DELAY + 1);

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic      push_ready;
  logic      pop_valid;
  free_req_t pop_data;

  chn_alloc_reclaim #(
      .DEPTH(DEPTH),
      .DELAY(RECLAIM_DELAY)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data)
  );

  // ===========================================================================
  // One watched entry, chosen by the solver
  // ===========================================================================

  // Counters wrap at 16, twice the depth, so a watched number is unique in
  // the queue.
  logic      [      3:0] push_count;
  logic      [      3:0] pop_count;
  logic                  armed;
  logic      [AGE_W-1:0] watch_age;
  free_req_t             watch_data;
  logic      [      3:0] past_watch;
  logic                  past_valid = 1'b0;
  logic                  push_fire;
  logic                  pop_fire;

  assign push_fire = push_valid && push_ready;
  assign pop_fire  = pop_valid && pop_ready;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_watch <= watch;
    if (!rst_n) begin
      push_count <= '0;
      pop_count  <= '0;
      armed      <= 1'b0;
      watch_age  <= '0;
      watch_data <= '0;
    end else begin
      if (watch_age != AGE_W'(RECLAIM_DELAY)) begin
        watch_age <= watch_age + 1'b1;
      end
      if (push_fire) begin
        push_count <= push_count + 1'b1;
        if (push_count == watch) begin
          armed      <= 1'b1;
          watch_age  <= AGE_W'(1);
          watch_data <= push_data;
        end
      end
      if (pop_fire) begin
        pop_count <= pop_count + 1'b1;
        if (pop_count == watch) begin
          armed <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (past_valid) begin
      assume (watch == past_watch);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Nothing leaves before the reclaim delay, and it leaves unchanged
      if (pop_fire && pop_count == watch) begin
        assert (armed);
        assert (watch_age >= AGE_W'(RECLAIM_DELAY));
        assert (pop_data == watch_data);
      end

      // Ready falls only when full
      assert (push_ready == ((push_count - pop_count) != 4'(DEPTH)));
    end
  end

endmodule
