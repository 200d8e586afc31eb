// =============================================================================
// chn_fe_formal.sv : arbiter progress wrapper for the front end proof
// =============================================================================

module chn_fe_formal
  import chn_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter bit          RPF        = 1'b0,
  parameter int unsigned CREDITS    = 2,
  parameter int unsigned WAIT_BOUND = 8
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic                                init_done,
  input logic [MAX_VRF-1:0]                  cfg_vrf_enable,
  input logic [NUM_PORTS-1:0]                lookup_req_valid,
  input logic [NUM_PORTS-1:0][VRF_W-1:0]     lookup_req_vrf,
  input logic [NUM_PORTS-1:0][ADDR_W-1:0]    lookup_req_addr,
  input logic [NUM_PORTS-1:0][ADDR_W-1:0]    lookup_req_src,
  input logic [NUM_PORTS-1:0][IN_PORT_W-1:0] lookup_req_in_port,
  input logic [NUM_PORTS-1:0][TAG_W-1:0]     lookup_req_tag,
  input logic [NUM_PORTS-1:0]                lookup_credit_return,
  input logic                                merge_fe_want
);

  // ===========================================================================
  // Configuration held constant from an arbitrary start value
  // ===========================================================================

  logic [WEIGHT_W-1:0] weight_q;
  logic [SHARE_W-1:0]  share_q;

  always_ff @(posedge clk) begin
    weight_q <= weight_q;
    share_q  <= share_q;
  end

  logic [MAX_PORTS-1:0][WEIGHT_W-1:0] cfg_port_weight;
  assign cfg_port_weight = {MAX_PORTS{weight_q}};

  // ===========================================================================
  // Design
  // ===========================================================================

  logic [NUM_PORTS-1:0] lookup_req_ready;
  logic                 fe_merge_grant;
  slot_t                fe_slot_s1;
  logic [MAX_PORTS-1:0] fe_regs_accept;

  chn_fe #(
    .NUM_PORTS (NUM_PORTS),
    .RPF       (RPF),
    .NUM_VRF   (2),
    .CREDITS   (CREDITS)
  ) u_fe (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_done            (init_done),
    .cfg_vrf_enable       (cfg_vrf_enable),
    .cfg_port_weight      (cfg_port_weight),
    .cfg_merge_share      (share_q),
    .lookup_req_valid     (lookup_req_valid),
    .lookup_req_ready     (lookup_req_ready),
    .lookup_req_vrf       (lookup_req_vrf),
    .lookup_req_addr      (lookup_req_addr),
    .lookup_req_src       (lookup_req_src),
    .lookup_req_in_port   (lookup_req_in_port),
    .lookup_req_tag       (lookup_req_tag),
    .lookup_credit_return (lookup_credit_return),
    .merge_fe_want        (merge_fe_want),
    .fe_merge_grant       (fe_merge_grant),
    .fe_slot_s1           (fe_slot_s1),
    .fe_regs_accept       (fe_regs_accept)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    assume (weight_q != '0);
    assume (share_q >= SHARE_W'(DEFAULT_MERGE_SHARE));
  end

  // ===========================================================================
  // Progress: cycles a port has been eligible without a grant
  // ===========================================================================

  logic [NUM_PORTS-1:0][4:0] wait_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[p] <= '0;
      end else if (u_fe.port_eligible[p] && !u_fe.arb_grant_onehot[p]) begin
        wait_q[p] <= wait_q[p] + 1'b1;
      end else begin
        wait_q[p] <= '0;
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (wait_q[p] <= 5'(WAIT_BOUND));
      end
    end
  end

  // ===========================================================================
  // Input register and ready
  // ===========================================================================

  localparam logic [3:0] PORT_FULL = 4'(8);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_input
    always_comb begin
      if (rst_n) begin
        assert (u_fe.port_count_q[p] <= PORT_FULL);
        assert (u_fe.port_count_q[p] == u_fe.queue_count[p] + 4'(u_fe.req_in_valid_q[p]));
        assert (!u_fe.req_in_valid_q[p] || u_fe.queue_push_ready[p]);
        assert (lookup_req_ready[p] == (u_fe.run_q && u_fe.port_count_q[p] != PORT_FULL));
      end
    end
  end

  // ===========================================================================
  // Slot invariants
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      assert (!(fe_slot_s1.valid && fe_slot_s1.token));
      assert (!(fe_merge_grant && u_fe.arb_grant_onehot != '0));
      assert (!fe_merge_grant || merge_fe_want);
    end
  end

endmodule
