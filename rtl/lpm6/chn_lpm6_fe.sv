// =============================================================================
// chn_lpm6_fe.sv : IPv6 port queues, credits and slot arbitration
// =============================================================================

module chn_lpm6_fe
  import chn_pkg::VRF_W;
  import chn_pkg::MAX_VRF;
  import chn_pkg::TAG_W;
  import chn_pkg::PORT_W;
  import chn_pkg::DEFAULT_CREDITS;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF = 16,
    parameter int unsigned CREDITS = DEFAULT_CREDITS
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Configuration
    input logic [   MAX_VRF-1:0]                  cfg_vrf_enable,
    input logic [  L6_PORTS-1:0][L6_WEIGHT_W-1:0] cfg_port_weight,
    input logic [L6_SHARE_W-1:0]                  cfg_merge_share,

    // Lookup requests
    input  logic [L6_PORTS-1:0]                lookup_req_valid,
    output logic [L6_PORTS-1:0]                lookup_req_ready,
    input  logic [L6_PORTS-1:0][    VRF_W-1:0] lookup_req_vrf,
    input  logic [L6_PORTS-1:0][L6_ADDR_W-1:0] lookup_req_addr,
    input  logic [L6_PORTS-1:0][    TAG_W-1:0] lookup_req_tag,
    input  logic [L6_PORTS-1:0]                lookup_credit_return,

    // Merge tokens
    input  logic merge_fe_want,
    output logic fe_merge_grant,

    // Pipeline and counters
    output l6_slot_t                fe_slot_s1,
    output logic     [L6_PORTS-1:0] fe_regs_accept
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_CNT_W = $clog2(CREDITS + 1);
  localparam logic [MAX_VRF-1:0] VRF_PRESENT = MAX_VRF'((64'd1 << NUM_VRF) - 64'd1);

  typedef struct packed {
    logic [VRF_W-1:0]     vrf;
    logic [L6_ADDR_W-1:0] addr;
    logic [TAG_W-1:0]     tag;
  } fe_req_t;

  localparam int unsigned REQ_W = $bits(fe_req_t);

  // ===========================================================================
  // Start after initialization
  // ===========================================================================

  logic run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= init_done;
    end
  end

  // ===========================================================================
  // Port queues and credits
  // ===========================================================================

  // Input register and queue fill are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [L6_PORTS-1:0]                   port_in_valid;
  logic    [L6_PORTS-1:0][ QUEUE_CNT_W-1:0] port_held_count;
  logic    [L6_PORTS-1:0]                   queue_push_ready;
  logic    [L6_PORTS-1:0][ QUEUE_CNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [L6_PORTS-1:0]                   queue_head_valid;
  fe_req_t [L6_PORTS-1:0]                   queue_head;
  logic    [L6_PORTS-1:0][CREDIT_CNT_W-1:0] credit_count;
  logic    [L6_PORTS-1:0]                   port_eligible;
  logic    [L6_PORTS-1:0]                   arb_grant_onehot;

  for (genvar p = 0; p < L6_PORTS; p++) begin : g_port
    fe_req_t port_req;

    assign port_req.vrf  = lookup_req_vrf[p];
    assign port_req.addr = lookup_req_addr[p];
    assign port_req.tag  = lookup_req_tag[p];

    chn_fe_port #(
        .WIDTH  (REQ_W),
        .DEPTH  (QUEUE_DEPTH),
        .CREDITS(CREDITS)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .init_done       (init_done),
        .req_valid       (lookup_req_valid[p]),
        .req_ready       (lookup_req_ready[p]),
        .req_data        (port_req),
        .credit_return   (lookup_credit_return[p]),
        .head_valid      (queue_head_valid[p]),
        .head_data       (queue_head[p]),
        .head_grant      (arb_grant_onehot[p]),
        .credit_count    (credit_count[p]),
        .in_valid        (port_in_valid[p]),
        .held_count      (port_held_count[p]),
        .queue_push_ready(queue_push_ready[p]),
        .queue_count     (queue_count[p])
    );

    assign port_eligible[p] = run_q && queue_head_valid[p] && credit_count[p] != '0;
  end

  // ===========================================================================
  // Merge slot share
  // ===========================================================================

  logic lookup_any;
  logic merge_grant;

  assign lookup_any = port_eligible != '0;

  chn_fe_share #(
      .SHARE_W(L6_SHARE_W)
  ) u_share (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_share    (cfg_merge_share),
      .count_en     (run_q),
      .slot_boundary(run_q),
      .lookup_any   (lookup_any),
      .engine_want  (merge_fe_want),
      .engine_grant (merge_grant)
  );

  assign fe_merge_grant = merge_grant;

  // ===========================================================================
  // Lookup arbitration
  // ===========================================================================

  logic              arb_grant_valid;
  logic [PORT_W-1:0] arb_grant_port;

  chn_fe_arb #(
      .NUM_PORTS(L6_PORTS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_eligible(port_eligible),
      .port_weight  (cfg_port_weight),
      .decide_en    (run_q && !merge_grant),
      .grant_valid  (arb_grant_valid),
      .grant_onehot (arb_grant_onehot),
      .grant_port   (arb_grant_port)
  );

  // ===========================================================================
  // Slot register
  // ===========================================================================

  fe_req_t              grant_req;
  logic                 grant_vrf_en;
  logic                 slot_valid_q;
  logic                 slot_token_q;
  logic    [PORT_W-1:0] slot_port_q;
  logic                 slot_vrf_en_q;
  fe_req_t              slot_req_q;

  always_comb begin
    grant_req = queue_head[0];
    for (int p = 1; p < L6_PORTS; p++) begin
      if (arb_grant_port == PORT_W'(p)) begin
        grant_req = queue_head[p];
      end
    end
  end

  // VRF enable is sampled here, in the accept cycle
  assign grant_vrf_en = cfg_vrf_enable[grant_req.vrf] && VRF_PRESENT[grant_req.vrf];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_token_q <= 1'b0;
    end else begin
      slot_valid_q <= arb_grant_valid;
      slot_token_q <= merge_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_grant_valid) begin
      slot_port_q   <= arb_grant_port;
      slot_vrf_en_q <= grant_vrf_en;
      slot_req_q    <= grant_req;
    end
  end

  always_comb begin
    fe_slot_s1.valid  = slot_valid_q;
    fe_slot_s1.token  = slot_token_q;
    fe_slot_s1.port   = slot_port_q;
    fe_slot_s1.vrf    = slot_req_q.vrf;
    fe_slot_s1.vrf_en = slot_vrf_en_q;
    fe_slot_s1.addr   = slot_req_q.addr;
    fe_slot_s1.tag    = slot_req_q.tag;
  end

  // ===========================================================================
  // Accept events
  // ===========================================================================

  logic [L6_PORTS-1:0] accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= '0;
    end else begin
      accept_q <= arb_grant_onehot;
    end
  end

  assign fe_regs_accept = accept_q;

endmodule
