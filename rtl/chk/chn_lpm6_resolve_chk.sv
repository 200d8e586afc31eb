// =============================================================================
// chn_lpm6_resolve_chk.sv : IPv6 resolve latency, port and token checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_lpm6_resolve_chk
  import chn_pkg::RAM_LATENCY;
  import chn_pkg::PORT_W;
  import chn_lpm6_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input l6_level_t                       level_in,
    input l6_ram_req_t                     merge_def_req,
    input logic                            def_merge_pop,
    input l6_ram_rsp_t                     def_merge_rsp,
    input logic        [L6_PORTS-1:0]      lookup_rsp_valid,
    input logic        [L6_PORTS-1:0]      lookup_rsp_hit,
    input logic        [L6_PORTS-1:0][7:0] lookup_rsp_tag,
    input logic        [L6_PORTS-1:0]      resolve_regs_hit
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned OUT_CYCLES = L6_LATENCY - L6_CYC_RESOLVE;

  default clocking cb @(posedge clk);
  endclocking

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
  // Default route access
  // ===========================================================================

  a_def_pop_on_token :
  assert property (def_merge_pop == (level_in.slot.token && merge_def_req.valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("default route pop without a token and a request, or a request skipped");
  end

  // No read can answer before one was popped after reset
  a_def_no_early_response :
  assert property (settle_count < RAM_LATENCY |-> !def_merge_rsp.valid)
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("read response within two cycles of reset");
  end

  a_def_read_response :
  assert property (settled |-> def_merge_rsp.valid == $past(def_merge_pop && !merge_def_req.write, RAM_LATENCY))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("default route read response missing or without a read");
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  a_one_port :
  assert property ($onehot0(lookup_rsp_valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("results on more than one port at once: %b", lookup_rsp_valid);
  end

  for (genvar p = 0; p < L6_PORTS; p++) begin : g_port
    a_result_latency :
    assert property (settled |-> lookup_rsp_valid[p] == $past(
        level_in.slot.valid && level_in.slot.port == PORT_W'(p), OUT_CYCLES
    ))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d result not exactly %0d cycles after its resolve cycle", p, OUT_CYCLES);
    end

    a_result_tag :
    assert property (lookup_rsp_valid[p] |-> lookup_rsp_tag[p] == $past(level_in.slot.tag, OUT_CYCLES))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d result carries another lookup's tag", p);
    end

    a_hit_event :
    assert property (resolve_regs_hit[p] == (lookup_rsp_valid[p] && lookup_rsp_hit[p]))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d hit counter event does not match its result", p);
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
