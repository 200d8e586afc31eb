// =============================================================================
// chn_regs_chk.sv : APB4 protocol and table access checks
// =============================================================================

module chn_regs_chk
  import chn_pkg::*;
#(
    parameter bit RPF  = 1'b0,
    parameter bit IPV6 = 1'b0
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

    input logic                 regs_nhport_req_valid,
    // A build without the table only checks that no request is raised
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                 regs_nhport_req_write,
    input logic [         13:0] regs_nhport_req_addr,
    input logic [NH_PORT_W-1:0] regs_nhport_req_wdata,
    input logic                 nhport_regs_rsp_valid
    /* verilator lint_on UNUSEDSIGNAL */
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // APB4 sequencing, as required of the master
  // ===========================================================================

  a_enable_select :
  assert property (@(posedge clk) disable iff (!rst_n) apb_penable |-> apb_psel)
  else $error("penable without psel");

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_penable |=> apb_psel && apb_penable)
  else $error("setup phase not followed by an access phase");

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !(apb_penable && apb_pready) |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ))
  else $error("address or data changed during a transfer");

  a_wait_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=> apb_psel && apb_penable)
  else $error("transfer abandoned during wait states");

  a_access_end :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pready |=> !apb_penable)
  else $error("penable held after the transfer completed");

  // ===========================================================================
  // Slave responses
  // ===========================================================================

  a_error_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable && apb_pready)
  else $error("pslverr outside a completing access phase");

  // ===========================================================================
  // Next-hop-to-port table requests
  // ===========================================================================

  if (RPF) begin : g_nhport
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_nhport_req_valid && !nhport_regs_rsp_valid |=>
        regs_nhport_req_valid && $stable(
        regs_nhport_req_write
    ) && $stable(
        regs_nhport_req_addr
    ) && $stable(
        regs_nhport_req_wdata
    ))
    else $error("table request dropped or changed before its response");

    a_req_gap :
    assert property (@(posedge clk) disable iff (!rst_n) nhport_regs_rsp_valid |=> !regs_nhport_req_valid)
    else $error("table request raised in the cycle after a response");

    a_req_in_access :
    assert property (@(posedge clk) disable iff (!rst_n)
      regs_nhport_req_valid |-> apb_psel && apb_penable && !apb_pready)
    else $error("table request outside a waiting access phase");

    a_rsp_requested :
    assert property (@(posedge clk) disable iff (!rst_n) nhport_regs_rsp_valid |-> regs_nhport_req_valid)
    else $error("table response without a request");
  end else begin : g_no_nhport
    a_no_req :
    assert property (@(posedge clk) disable iff (!rst_n) !regs_nhport_req_valid)
    else $error("table request in a build without the table");
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  logic apb_access;

  assign apb_access = apb_psel && apb_penable;

  c_apb_wait :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && !apb_pready);

  c_apb_error :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pready && apb_pslverr);

  c_apb_first_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pready && !$past(rst_n));

  // No disable condition, because the cover watches the reset itself
  c_apb_held_in_reset :
  cover property (@(posedge clk) !rst_n && apb_access);

  c_nh_port_write :
  cover property (@(posedge clk) disable iff (!rst_n) regs_nhport_req_valid && regs_nhport_req_write);

  // ===========================================================================
  // IPv6 engine cover points
  // ===========================================================================

  // Set only by the IPv6 engine's bind, so the IPv4 runs carry none of these
  // points. An IPv6 access waits only on a pool query whose selection settles.
  if (IPV6) begin : g_lpm6
    c6_apb_wait :
    cover property (@(posedge clk) disable iff (!rst_n) apb_access && !apb_pready);

    c6_apb_error :
    cover property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pready && apb_pslverr);

    c6_apb_first_cycle :
    cover property (@(posedge clk) disable iff (!rst_n) apb_access && apb_pready && !$past(rst_n));

    c6_apb_held_in_reset :
    cover property (@(posedge clk) !rst_n && apb_access);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
