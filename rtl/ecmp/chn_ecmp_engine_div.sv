// =============================================================================
// chn_ecmp_engine_div.sv : sequential divider for bucket shares
// =============================================================================

module chn_ecmp_engine_div
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                       div_start,
    input  logic [GROUP_BUCKETS_W-1:0] div_dividend,
    input  logic [ MEMBER_COUNT_W-1:0] div_divisor,
    output logic                       div_done,
    output logic [GROUP_BUCKETS_W-1:0] div_quotient,
    output logic [ MEMBER_COUNT_W-1:0] div_remainder
);

  localparam int unsigned STEP_W = $clog2(GROUP_BUCKETS_W);

  // Restoring division, one quotient bit a cycle from the top
  logic                       busy_q;
  logic [         STEP_W-1:0] step_q;
  logic [GROUP_BUCKETS_W-1:0] dividend_q;
  logic [ MEMBER_COUNT_W-1:0] divisor_q;
  logic [ MEMBER_COUNT_W-1:0] remainder_q;
  logic [GROUP_BUCKETS_W-1:0] quotient_q;
  logic                       done_q;

  logic [   MEMBER_COUNT_W:0] trial;
  logic [ MEMBER_COUNT_W-1:0] difference;
  logic                       fits;

  assign trial      = {remainder_q, dividend_q[GROUP_BUCKETS_W-1]};
  assign difference = trial[MEMBER_COUNT_W-1:0] - divisor_q;
  assign fits       = trial >= {1'b0, divisor_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= 1'b0;
      done_q      <= 1'b0;
      step_q      <= '0;
      dividend_q  <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
    end else begin
      done_q <= 1'b0;
      if (div_start) begin
        busy_q      <= 1'b1;
        step_q      <= '0;
        dividend_q  <= div_dividend;
        divisor_q   <= div_divisor;
        remainder_q <= '0;
        quotient_q  <= '0;
      end else if (busy_q) begin
        dividend_q  <= dividend_q << 1;
        remainder_q <= fits ? difference : trial[MEMBER_COUNT_W-1:0];
        quotient_q  <= {quotient_q[GROUP_BUCKETS_W-2:0], fits};
        step_q      <= step_q + 1'b1;
        if (step_q == STEP_W'(GROUP_BUCKETS_W - 1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign div_done      = done_q;
  assign div_quotient  = quotient_q;
  assign div_remainder = remainder_q;

endmodule
