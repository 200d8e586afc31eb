// =============================================================================
// chn_l1_chk.sv : level-1 stage token, response and timing checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_l1_chk
  import chn_pkg::CYC_ISSUE;
  import chn_pkg::CYC_G1_ADDR;
  import chn_pkg::CYC_LF1_ADDR;
  import chn_pkg::CYC_L1_OUT;
  import chn_pkg::RAM_LATENCY;
  import chn_pkg::LEAF_EMPTY;
  import chn_pkg::LEAF_SPARSE_PTR;
  import chn_pkg::LEAF_DENSE_PTR;
#(
    parameter int unsigned STAGE_W   = 0,
    parameter type         slot_t    = chn_pkg::slot_t,
    parameter type         level_t   = chn_pkg::level_t,
    parameter type         ram_req_t = chn_pkg::ram_req_t,
    parameter type         ram_rsp_t = chn_pkg::ram_rsp_t
) (
    input logic     clk,
    input logic     rst_n,
    input logic     init_done,
    input slot_t    slot_s1,
    input level_t   level_out,
    input ram_req_t merge_g1_req,
    input logic     g1_merge_pop,
    input ram_rsp_t g1_merge_rsp,
    input ram_req_t merge_lf1_req,
    input logic     lf1_merge_pop,
    input ram_rsp_t lf1_merge_rsp
);

  localparam int unsigned STAGE_CYCLES = CYC_L1_OUT - CYC_ISSUE;
  localparam int unsigned LF1_DELAY = CYC_LF1_ADDR - CYC_G1_ADDR;

  // Checks that look back over several cycles wait as many cycles after
  // reset, because a short reset leaves older samples in $past
  localparam int unsigned SETTLE_CYCLES = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Initialization
  // ===========================================================================

  a_no_slot_before_init :
  assert property (!init_done |-> !slot_s1.valid && !slot_s1.token)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("slot issued before level-1 initialization finished");
  end

  a_init_done_held :
  assert property (init_done |=> init_done)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level-1 init_done fell without a reset");
  end

  // ===========================================================================
  // Merge tokens
  // ===========================================================================

  a_g1_pop_on_token :
  assert property (g1_merge_pop == (slot_s1.token && merge_g1_req.valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("G1 pop without a token and a request, or a request skipped");
  end

  a_lf1_pop_on_token :
  assert property (rst_n [* SETTLE_CYCLES] |-> lf1_merge_pop == ($past(
      slot_s1.token, LF1_DELAY
  ) && merge_lf1_req.valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("LF1 pop without a token and a request, or a request skipped");
  end

  // No read can answer before one was popped after reset
  a_no_early_response :
  assert property (!$past(rst_n) || !$past(rst_n, 2) |-> !g1_merge_rsp.valid && !lf1_merge_rsp.valid)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level-1 read response within two cycles of reset");
  end

  a_g1_read_response :
  assert property (rst_n [* SETTLE_CYCLES] |-> g1_merge_rsp.valid == $past(
      g1_merge_pop && !merge_g1_req.write, RAM_LATENCY
  ))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("G1 read response missing or without a read");
  end

  a_lf1_read_response :
  assert property (rst_n [* SETTLE_CYCLES] |-> lf1_merge_rsp.valid == $past(
      lf1_merge_pop && !merge_lf1_req.write, RAM_LATENCY
  ))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("LF1 read response missing or without a read");
  end

  // ===========================================================================
  // Slot timing
  // ===========================================================================

  a_slot_latency :
  assert property (slot_s1.valid || slot_s1.token |-> ##STAGE_CYCLES chn_lookup_chk_pkg::slot_compare#(slot_t)::same(
      level_out.slot, $past(slot_s1, STAGE_CYCLES)
  ))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level-1 output slot is not the input slot of %0d cycles before", STAGE_CYCLES);
  end

  a_no_extra_slot :
  assert property (level_out.slot.valid |-> $past(slot_s1.valid, STAGE_CYCLES))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level-1 output without an input slot");
  end

  a_token_carries_nothing :
  assert property (level_out.slot.token |-> !level_out.best.valid && level_out.next.kind == LEAF_EMPTY)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("token slot left level 1 with a route or pointer");
  end

  // ===========================================================================
  // Pointer targets
  // ===========================================================================

  // Pointers that name their stage lead from level 1 to stage 2 or deeper
  if (STAGE_W != 0) begin : g_stage_target
    localparam int unsigned LEAF_DATA_W = $bits(level_out.next.data);

    logic [STAGE_W-1:0] target_out;

    assign target_out = level_out.next.data[LEAF_DATA_W-1-:STAGE_W];

    a_pointer_below :
    assert property (level_out.slot.valid && level_out.next.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR} |->
                     target_out >= STAGE_W'(2))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("level-1 pointer to stage %0d", target_out);
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
