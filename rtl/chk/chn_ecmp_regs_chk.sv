// =============================================================================
// chn_ecmp_regs_chk.sv : resolver APB4, configuration and counter checks
// =============================================================================

module chn_ecmp_regs_chk
  import chn_ecmp_pkg::*;
#(
    parameter int unsigned COUNTERS = 13
) (
    input logic clk,
    input logic rst_n,

    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic        apb_pready,
    input logic        apb_pslverr,

    input logic [    MEMBER_W-1:0]                    cfg_group_base,
    input logic [ECMP_SHARE_W-1:0]                    cfg_maint_share,
    input logic [  ECMP_PORTS-1:0][ECMP_WEIGHT_W-1:0] cfg_port_weight,

    input logic [COUNTERS-1:0]       counter_event,
    input logic [COUNTERS-1:0]       counter_clear,
    input logic [COUNTERS-1:0][31:0] counter_value
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // APB4 sequencing, as required of the requester
  // ===========================================================================

  a_enable_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("penable without psel");

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("setup phase not followed by an access phase");

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ))
  else $error("address or data changed during a transfer");

  // ===========================================================================
  // Completer
  // ===========================================================================

  a_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable |-> apb_pready)
  else $error("access phase not completed in one cycle");

  a_error_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable)
  else $error("pslverr outside an access phase");

  a_error_no_effect :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |=> $stable(
      cfg_group_base
  ) && $stable(
      cfg_maint_share
  ) && $stable(
      cfg_port_weight
  ))
  else $error("refused access changed the configuration");

  a_config_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(apb_psel && apb_penable && apb_pwrite) |=> $stable(
      cfg_group_base
  ) && $stable(
      cfg_maint_share
  ) && $stable(
      cfg_port_weight
  ))
  else $error("configuration changed without a write");

  // ===========================================================================
  // Configuration stays legal
  // ===========================================================================

  a_base_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_group_base[GROUP_W-1:0] == '0)
  else $error("GROUP_BASE not a multiple of the group count");

  a_share_legal :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_maint_share >= ECMP_SHARE_W'(2))
  else $error("MAINT_SHARE below 2");

  for (genvar p = 0; p < ECMP_PORTS; p++) begin : g_weight
    a_weight_legal :
    assert property (@(posedge clk) disable iff (!rst_n) cfg_port_weight[p] != '0)
    else $error("PORT_WEIGHT[%0d] is 0", p);
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    a_clear :
    assert property (@(posedge clk) disable iff (!rst_n) counter_clear[k] |=> counter_value[k] == '0)
    else $error("counter %0d not cleared", k);

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n) !counter_clear[k] |=> counter_value[k] == $past(
        counter_value[k]
    ) + 32'($past(
        counter_event[k]
    )))
    else $error("counter %0d did not follow its events", k);

    a_clear_by_write :
    assert property (@(posedge clk) disable iff (!rst_n) counter_clear[k] |-> apb_psel && apb_penable && apb_pwrite)
    else $error("counter %0d cleared without a write", k);
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic apb_access;

  assign apb_access = apb_psel && apb_penable;

  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pready && apb_pslverr);

  c_apb_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pready && !$past(rst_n));

  // No disable condition, because the cover watches the reset itself
  c_apb_held_in_reset :
  cover property (@(posedge clk) !rst_n && apb_access);

  /* verilator lint_on SYNCASYNCNET */

endmodule
