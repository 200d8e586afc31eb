// =============================================================================
// chn_lpm6_l1_chk.sv : IPv6 level-1 token, response and timing checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_lpm6_l1_chk
  import chn_pkg::RAM_LATENCY;
  import chn_lpm6_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input l6_slot_t    slot_s1,
    input l6_level_t   level_out,
    input l6_ram_req_t merge_g1_req,
    input logic        g1_merge_pop,
    input l6_ram_rsp_t g1_merge_rsp,
    input l6_ram_req_t merge_lf1_req,
    input logic        lf1_merge_pop,
    input l6_ram_rsp_t lf1_merge_rsp
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned L1_CYCLES = L6_CYC_L1_OUT - L6_CYC_ISSUE;
  localparam int unsigned LF1_OFFSET = 4;

  default clocking cb @(posedge clk);
  endclocking

  l6_pointer_t target_out;

  assign target_out = l6_pointer_t'(level_out.next.data);

  default disable iff (!rst_n);

  // Checks that look back over several cycles start once as many cycles have
  // passed since reset, because a short reset leaves older samples in $past
  localparam int unsigned SETTLE_CYCLES = 8;

  int unsigned settle_count;
  logic        settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= 0;
    end else if (!settled) begin
      settle_count <= settle_count + 1;
    end
  end

  assign settled = settle_count >= SETTLE_CYCLES;

  // ===========================================================================
  // Merge tokens
  // ===========================================================================

  a_g1_pop_on_token :
  assert property (g1_merge_pop == (slot_s1.token && merge_g1_req.valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("G1 pop without a token and a request, or a request skipped");
  end

  a_lf1_pop_on_token :
  assert property (settled |-> lf1_merge_pop == ($past(slot_s1.token, LF1_OFFSET) && merge_lf1_req.valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("LF1 pop without a token and a request, or a request skipped");
  end

  // No read can answer before one was popped after reset
  a_l1_no_early_response :
  assert property (settle_count < RAM_LATENCY |-> !(g1_merge_rsp.valid || lf1_merge_rsp.valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("read response within two cycles of reset");
  end

  a_g1_read_response :
  assert property (settled |-> g1_merge_rsp.valid == $past(g1_merge_pop && !merge_g1_req.write, RAM_LATENCY))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("G1 read response missing or without a read");
  end

  a_lf1_read_response :
  assert property (settled |-> lf1_merge_rsp.valid == $past(lf1_merge_pop && !merge_lf1_req.write, RAM_LATENCY))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("LF1 read response missing or without a read");
  end

  // ===========================================================================
  // Slot timing
  // ===========================================================================

  a_no_slot_before_init :
  assert property (!init_done |-> !slot_s1.valid && !slot_s1.token)
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("slot issued before level-1 initialization finished");
  end

  a_slot_latency :
  assert property (slot_s1.valid || slot_s1.token |-> ##L1_CYCLES chn_lpm6_lookup_chk_pkg::slot_same(
      level_out.slot, $past(slot_s1, L1_CYCLES)
  ))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("level-1 output slot is not the input slot of %0d cycles before", L1_CYCLES);
  end

  a_no_extra_slot :
  assert property (level_out.slot.valid |-> $past(slot_s1.valid, L1_CYCLES))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("level-1 output without an input slot");
  end

  a_pointer_below :
  assert property (level_out.slot.valid && level_out.next.kind inside {chn_pkg::LEAF_SPARSE_PTR,
                   chn_pkg::LEAF_DENSE_PTR} |-> target_out.stage >= L6_STAGE_W'(L6_FIRST_CHUNK))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("level-1 pointer to stage %0d", target_out.stage);
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
