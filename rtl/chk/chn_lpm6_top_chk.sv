// =============================================================================
// chn_lpm6_top_chk.sv : IPv6 end-to-end latency, order and credit checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_lpm6_top_chk
  import chn_pkg::TAG_W;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned CREDITS = 32
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               init_done,
    input logic     [L6_PORTS-1:0]            lookup_req_ready,
    input logic     [L6_PORTS-1:0]            lookup_rsp_valid,
    input logic     [L6_PORTS-1:0][TAG_W-1:0] lookup_rsp_tag,
    input logic     [L6_PORTS-1:0]            lookup_credit_return,
    input logic     [L6_PORTS-1:0]            fe_regs_accept,
    input l6_slot_t                           fe_slot_s1
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  // The whole result latency is what these checks look back over
  /* verilator lint_off TICKCOUNT */

  // The accept event is registered, one cycle after the accept cycle
  localparam int unsigned EVENT_TO_RESULT = L6_LATENCY - L6_CYC_ISSUE;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The latency checks start once a whole latency has passed since reset
  int unsigned settle_count;
  logic        settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= 0;
    end else if (!settled) begin
      settle_count <= settle_count + 1;
    end
  end

  assign settled = settle_count >= EVENT_TO_RESULT;

  a_ready_after_init :
  assert property (!init_done |-> lookup_req_ready == '0)
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("lookup ready before initialization finished");
  end

  for (genvar p = 0; p < L6_PORTS; p++) begin : g_port
    int unsigned in_flight;

    a_fixed_latency :
    assert property (settled |-> lookup_rsp_valid[p] == $past(fe_regs_accept[p], EVENT_TO_RESULT))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d result not exactly %0d cycles after acceptance", p, L6_LATENCY);
    end

    // A result carries the tag of the slot accepted L cycles before, so
    // results on a port leave in acceptance order
    a_in_order :
    assert property (lookup_rsp_valid[p] |-> lookup_rsp_tag[p] == $past(fe_slot_s1.tag, EVENT_TO_RESULT))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d result out of order", p);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_flight <= 0;
      end else begin
        in_flight <= in_flight + int'(fe_regs_accept[p]) - int'(lookup_rsp_valid[p]);
      end
    end

    a_credit_limit :
    assert property (in_flight <= CREDITS)
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("port %0d has %0d lookups in flight, over its %0d credits", p, in_flight, CREDITS);
    end

    // No disable condition, because the cover watches the reset itself
    c_reset_in_flight :
    cover property (disable iff (1'b0) !rst_n && $past(rst_n) && $past(in_flight != 0));
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
