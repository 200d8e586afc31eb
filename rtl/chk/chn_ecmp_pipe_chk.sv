// =============================================================================
// chn_ecmp_pipe_chk.sv : resolve pipeline latency, result and access checks
// =============================================================================

module chn_ecmp_pipe_chk
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [MEMBER_W-1:0] cfg_group_base,
    // The hash and the write data are not checked here
    /* verilator lint_off UNUSEDSIGNAL */
    input ecmp_slot_t                fe_pipe_slot_s1,
    input logic                      fe_maint_grant,
    input maint_req_t                maint_fe_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      access_valid_s1,
    input logic                      group_en_s2,
    input logic                      bucket_en_s5,
    input logic                      pipe_maint_rsp_valid,

    input logic [ECMP_PORTS-1:0]                 lookup_rsp_valid,
    input logic [ECMP_PORTS-1:0]                 lookup_rsp_resolved,
    input logic [ECMP_PORTS-1:0]                 lookup_rsp_group,
    input logic [ECMP_PORTS-1:0][  MEMBER_W-1:0] lookup_rsp_nh,
    input logic [ECMP_PORTS-1:0][ECMP_TAG_W-1:0] lookup_rsp_tag,
    input logic                                  pipe_regs_resolved,
    input logic                                  pipe_regs_unresolved
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  // Cycles from the slot register (cycle 1) to the port (cycle ECMP_LATENCY)
  localparam int unsigned SLOT_TO_PORT = ECMP_LATENCY - 1;

  logic maint_read;
  logic slot_group;

  assign maint_read = fe_maint_grant && (maint_fe_req.op == MAINT_GROUP_READ || maint_fe_req.op == MAINT_BUCKET_READ);
  assign slot_group = names_group(fe_pipe_slot_s1.nh, cfg_group_base);

  // Lookups as they entered the pipeline, in the cycle their results are due
  typedef struct packed {
    logic                   valid;
    logic [ECMP_PORT_W-1:0] port;
    logic                   group;
    logic [MEMBER_W-1:0]    nh;
    logic [ECMP_TAG_W-1:0]  tag;
  } sent_t;

  sent_t [SLOT_TO_PORT-1:0] sent_q;
  sent_t                    sent_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      sent_q[0].valid <= fe_pipe_slot_s1.valid;
      sent_q[0].port  <= fe_pipe_slot_s1.port;
      sent_q[0].group <= slot_group;
      sent_q[0].nh    <= fe_pipe_slot_s1.nh;
      sent_q[0].tag   <= fe_pipe_slot_s1.tag;
      for (int stage = 1; stage < SLOT_TO_PORT; stage++) begin
        sent_q[stage] <= sent_q[stage-1];
      end
    end
  end

  assign sent_due = sent_q[SLOT_TO_PORT-1];

  // ===========================================================================
  // Slots and RAM accesses
  // ===========================================================================

  a_slot_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_pipe_slot_s1.valid && access_valid_s1))
  else $error("slot holds a lookup and an engine access");

  a_group_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_maint_grant && (maint_fe_req.op == MAINT_GROUP_READ || maint_fe_req.op == MAINT_GROUP_WRITE) |->
      maint_fe_req.addr < BUCKET_W'(GROUPS))
  else $error("group access beyond the group table");

  a_group_read_needed :
  assert property (@(posedge clk) disable iff (!rst_n) fe_pipe_slot_s1.valid && !slot_group |=> !group_en_s2)
  else $error("group table read for a next hop outside the group range");

  a_bucket_idle :
  assert property (@(posedge clk) disable iff (!rst_n) bucket_en_s5 |-> $past(
      group_en_s2, 3
  ) || $past(
      access_valid_s1, 4
  ))
  else $error("bucket table access without a group read or engine access");

  // ===========================================================================
  // Engine read data
  // ===========================================================================

  a_maint_rsp_delay :
  assert property (@(posedge clk) disable iff (!rst_n) maint_read |-> ##MAINT_RSP_DELAY pipe_maint_rsp_valid)
  else $error("engine read data not returned after %0d cycles", MAINT_RSP_DELAY);

  a_maint_rsp_asked :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_maint_rsp_valid |-> $past(maint_read, MAINT_RSP_DELAY))
  else $error("engine read data without a read");

  // ===========================================================================
  // Results
  // ===========================================================================

  for (genvar p = 0; p < ECMP_PORTS; p++) begin : g_port
    logic due;

    assign due = sent_due.valid && sent_due.port == ECMP_PORT_W'(p);

    a_latency :
    assert property (@(posedge clk) disable iff (!rst_n) lookup_rsp_valid[p] == due)
    else $error("port %0d: result not returned exactly at the latency", p);

    a_result_tag :
    assert property (@(posedge clk) disable iff (!rst_n) due |-> lookup_rsp_tag[p] == sent_due.tag)
    else $error("port %0d: tag changed on the way", p);

    a_result_group :
    assert property (@(posedge clk) disable iff (!rst_n) due |-> lookup_rsp_group[p] == sent_due.group)
    else $error("port %0d: group flag differs from the range check", p);

    a_pass_through :
    assert property (@(posedge clk) disable iff (!rst_n)
      due && !sent_due.group |-> lookup_rsp_resolved[p] && lookup_rsp_nh[p] == sent_due.nh)
    else $error("port %0d: next hop outside the group range not passed through", p);

    a_unresolved_zero :
    assert property (@(posedge clk) disable iff (!rst_n)
      lookup_rsp_valid[p] && !lookup_rsp_resolved[p] |-> lookup_rsp_group[p] && lookup_rsp_nh[p] == '0)
    else $error("port %0d: unresolved result with a next hop", p);
  end

  a_resolved_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_regs_resolved == ((lookup_rsp_valid & lookup_rsp_group & lookup_rsp_resolved) != '0))
  else $error("resolved event differs from the results");

  a_unresolved_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    pipe_regs_unresolved == ((lookup_rsp_valid & lookup_rsp_group & ~lookup_rsp_resolved) != '0))
  else $error("unresolved event differs from the results");

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_resolved :
  cover property (@(posedge clk) disable iff (!rst_n) (lookup_rsp_valid & lookup_rsp_group & lookup_rsp_resolved) != '0);

  c_unresolved :
  cover property (@(posedge clk) disable iff (!rst_n) (lookup_rsp_valid & lookup_rsp_group & ~lookup_rsp_resolved) != '0);

  c_not_group :
  cover property (@(posedge clk) disable iff (!rst_n) (lookup_rsp_valid & ~lookup_rsp_group) != '0);

  /* verilator lint_on SYNCASYNCNET */

endmodule
