// =============================================================================
// chn_fe_share.sv : engine slot share counter and grant
// =============================================================================

module chn_fe_share #(
    parameter int unsigned SHARE_W = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [SHARE_W-1:0] cfg_share,
    input logic               count_en,
    input logic               slot_boundary,
    input logic               lookup_any,

    input  logic engine_want,
    output logic engine_grant
);

  logic               share_wrap;
  logic [SHARE_W-1:0] share_count_q;
  logic               engine_earned_q;

  assign share_wrap   = share_count_q >= cfg_share - 1'b1;

  // An earned slot takes the next boundary, an idle boundary goes to the engine
  // without one.
  assign engine_grant = slot_boundary && engine_want && (engine_earned_q || !lookup_any);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_count_q   <= '0;
      engine_earned_q <= 1'b0;
    end else begin
      if (engine_want && count_en) begin
        share_count_q <= share_wrap ? '0 : share_count_q + 1'b1;
      end
      if (engine_want && count_en && share_wrap) begin
        engine_earned_q <= 1'b1;
      end else if (engine_grant) begin
        engine_earned_q <= 1'b0;
      end
    end
  end

endmodule
