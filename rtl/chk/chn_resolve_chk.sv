// =============================================================================
// chn_resolve_chk.sv : resolve stage result, table and token checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_resolve_chk
  import chn_pkg::TAG_W;
  import chn_pkg::MAX_PORTS;
  import chn_pkg::PORT_W;
  import chn_pkg::NH_PORT_W;
  import chn_pkg::LATENCY;
  import chn_pkg::CYC_RESOLVE;
  import chn_pkg::RAM_LATENCY;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter bit          RPF       = 1'b0,
    parameter type         slot_t    = chn_pkg::slot_t,
    parameter type         level_t   = chn_pkg::level_t,
    parameter type         ram_req_t = chn_pkg::ram_req_t,
    parameter type         ram_rsp_t = chn_pkg::ram_rsp_t
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                init_done,
    input level_t                              level_in,
    input ram_req_t                            merge_def_req,
    input logic                                def_merge_pop,
    input ram_rsp_t                            def_merge_rsp,
    input logic                                regs_nhport_req_valid,
    input logic                                regs_nhport_req_write,
    input logic     [         13:0]            regs_nhport_req_addr,
    input logic     [NH_PORT_W-1:0]            regs_nhport_req_wdata,
    input logic                                nhport_regs_rsp_valid,
    input logic     [NUM_PORTS-1:0]            lookup_rsp_valid,
    input logic     [NUM_PORTS-1:0]            lookup_rsp_hit,
    input logic     [NUM_PORTS-1:0][TAG_W-1:0] lookup_rsp_tag,
    input logic     [NUM_PORTS-1:0]            lookup_rsp_rpf_pass,
    input logic     [MAX_PORTS-1:0]            resolve_regs_hit,
    input logic                                resolve_regs_rpf_fail
);

  // An rpf2 destination slot trails its request by one cycle
  localparam int unsigned RESULT_DELAY = LATENCY - CYC_RESOLVE - (RPF ? 1 : 0);

  // Checks that look back over several cycles wait as many cycles after
  // reset, because a short reset leaves older samples in $past
  localparam int unsigned SETTLE_CYCLES = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  slot_t slot;
  logic  emitted;

  assign slot = level_in.slot;

  // ===========================================================================
  // Initialization
  // ===========================================================================

  a_no_slot_before_init :
  assert property (!init_done |-> !slot.valid && !slot.token)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("slot reached resolve before its initialization finished");
  end

  a_init_done_held :
  assert property (init_done |=> init_done)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("resolve init_done fell without a reset");
  end

  // ===========================================================================
  // Default route tokens
  // ===========================================================================

  a_def_pop_on_token :
  assert property (def_merge_pop == (slot.token && merge_def_req.valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("default route pop without a token and a request, or a request skipped");
  end

  // No read can answer before one was popped after reset
  a_def_no_early_response :
  assert property (!$past(rst_n) || !$past(rst_n, 2) |-> !def_merge_rsp.valid)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("default route read response within two cycles of reset");
  end

  a_def_read_response :
  assert property (rst_n [* SETTLE_CYCLES] |-> def_merge_rsp.valid == $past(
      def_merge_pop && !merge_def_req.write, RAM_LATENCY
  ))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("default route read response missing or without a read");
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_result_latency :
    assert property (emitted && slot.port == PORT_W'(port) |->
                     ##RESULT_DELAY lookup_rsp_valid[port] && lookup_rsp_tag[port] == $past(
        slot.tag, RESULT_DELAY
    ))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("port %0d result missing %0d cycles after resolve", port, RESULT_DELAY);
    end

    a_result_has_lookup :
    assert property (lookup_rsp_valid[port] |-> $past(emitted && slot.port == PORT_W'(port), RESULT_DELAY))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("port %0d result without a lookup", port);
    end

    a_hit_event :
    assert property (resolve_regs_hit[port] == (lookup_rsp_valid[port] && lookup_rsp_hit[port]))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("port %0d hit event differs from the result", port);
    end
  end

  for (genvar port = NUM_PORTS; port < MAX_PORTS; port++) begin : g_absent_port
    a_no_hit_event :
    assert property (!resolve_regs_hit[port])
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("hit event on absent port %0d", port);
    end
  end

  a_one_result_per_cycle :
  assert property ($onehot0(lookup_rsp_valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("more than one result in a cycle");
  end

  // ===========================================================================
  // RPF pairing and table access
  // ===========================================================================

  // An rpf2 source slot leaves no result of its own
  if (RPF) begin : g_rpf
    assign emitted = slot.valid && !slot.src;

    a_destination_follows_source :
    assert property (slot.valid && !slot.src |-> $past(
        slot.valid && slot.src
    ) && $past(
        slot.port
    ) == slot.port && $past(
        slot.tag
    ) == slot.tag)
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("destination lookup without its source in the cycle before");
    end

    a_rpf_fail_event :
    assert property (resolve_regs_rpf_fail == (|(lookup_rsp_valid & ~lookup_rsp_rpf_pass)))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("rpf failure event differs from the result");
    end

    a_table_response_on_request :
    assert property (nhport_regs_rsp_valid |-> regs_nhport_req_valid && init_done)
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("table response without a request");
    end

    a_table_request_held :
    assert property (regs_nhport_req_valid && !nhport_regs_rsp_valid |=> regs_nhport_req_valid && $stable(
        regs_nhport_req_write
    ) && $stable(
        regs_nhport_req_addr
    ) && $stable(
        regs_nhport_req_wdata
    ))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("table request changed before its response");
    end
  end else begin : g_no_rpf
    assign emitted = slot.valid;

    a_no_table_response :
    assert property (!nhport_regs_rsp_valid)
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("table response in a build without the table");
    end

    a_no_rpf_pass :
    assert property (!(|(lookup_rsp_valid & lookup_rsp_rpf_pass)) && !resolve_regs_rpf_fail)
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("rpf verdict in a build without RPF");
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_rpf_pass :
  cover property ((lookup_rsp_valid & lookup_rsp_rpf_pass) != '0);

  c_rpf_fail :
  cover property (resolve_regs_rpf_fail);

endmodule
// verilator lint_on UNUSEDSIGNAL
