// =============================================================================
// chn_ecmp_fe.sv : resolver port queues, credits and slot arbitration
// =============================================================================

module chn_ecmp_fe
  import chn_ecmp_pkg::*;
#(
    parameter int unsigned CREDITS = ECMP_CREDITS
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Configuration
    input logic [  ECMP_PORTS-1:0][ECMP_WEIGHT_W-1:0] cfg_port_weight,
    input logic [ECMP_SHARE_W-1:0]                    cfg_maint_share,

    // Lookup requests
    input  logic [ECMP_PORTS-1:0]                 lookup_req_valid,
    output logic [ECMP_PORTS-1:0]                 lookup_req_ready,
    input  logic [ECMP_PORTS-1:0][  MEMBER_W-1:0] lookup_req_nh,
    input  logic [ECMP_PORTS-1:0][    HASH_W-1:0] lookup_req_hash,
    input  logic [ECMP_PORTS-1:0][ECMP_TAG_W-1:0] lookup_req_tag,
    input  logic [ECMP_PORTS-1:0]                 lookup_credit_return,

    // Maintenance slots
    input  logic maint_fe_want,
    output logic fe_maint_grant,

    // Pipeline and counters
    output ecmp_slot_t                  fe_pipe_slot_s1,
    output logic       [ECMP_PORTS-1:0] fe_regs_accept
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned QUEUE_CNT_W = $clog2(ECMP_QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_CNT_W = $clog2(CREDITS + 1);

  typedef struct packed {
    logic [MEMBER_W-1:0]   nh;
    logic [HASH_W-1:0]     hash;
    logic [ECMP_TAG_W-1:0] tag;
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

  // Queue fill and the input register are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [ECMP_PORTS-1:0]                   port_in_valid;
  logic    [ECMP_PORTS-1:0][ QUEUE_CNT_W-1:0] port_held_count;
  logic    [ECMP_PORTS-1:0]                   queue_push_ready;
  logic    [ECMP_PORTS-1:0][ QUEUE_CNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [ECMP_PORTS-1:0]                   queue_head_valid;
  fe_req_t [ECMP_PORTS-1:0]                   queue_head;
  logic    [ECMP_PORTS-1:0][CREDIT_CNT_W-1:0] credit_count;
  logic    [ECMP_PORTS-1:0]                   port_eligible;
  logic    [ECMP_PORTS-1:0]                   arb_grant_onehot;

  for (genvar p = 0; p < ECMP_PORTS; p++) begin : g_port
    fe_req_t port_req;

    assign port_req.nh   = lookup_req_nh[p];
    assign port_req.hash = lookup_req_hash[p];
    assign port_req.tag  = lookup_req_tag[p];

    chn_fe_port #(
        .WIDTH  (REQ_W),
        .DEPTH  (ECMP_QUEUE_DEPTH),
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
  // Maintenance slot share
  // ===========================================================================

  // Every cycle is a slot boundary, and before initialization has finished no
  // port is eligible, so the engine gets every slot it wants for its writes.
  logic lookup_any;
  logic maint_grant;

  assign lookup_any = port_eligible != '0;

  chn_fe_share #(
      .SHARE_W(ECMP_SHARE_W)
  ) u_share (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_share    (cfg_maint_share),
      .count_en     (run_q),
      .slot_boundary(1'b1),
      .lookup_any   (lookup_any),
      .engine_want  (maint_fe_want),
      .engine_grant (maint_grant)
  );

  assign fe_maint_grant = maint_grant;

  // ===========================================================================
  // Lookup arbitration
  // ===========================================================================

  logic                   arb_grant_valid;
  logic [ECMP_PORT_W-1:0] arb_grant_port;

  chn_fe_arb #(
      .NUM_PORTS(ECMP_PORTS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_eligible(port_eligible),
      .port_weight  (cfg_port_weight),
      .decide_en    (!maint_grant),
      .grant_valid  (arb_grant_valid),
      .grant_onehot (arb_grant_onehot),
      .grant_port   (arb_grant_port)
  );

  assign fe_regs_accept = arb_grant_onehot;

  // ===========================================================================
  // Slot register
  // ===========================================================================

  fe_req_t                   grant_req;
  logic                      slot_valid_q;
  logic    [ECMP_PORT_W-1:0] slot_port_q;
  fe_req_t                   slot_req_q;

  always_comb begin
    grant_req = queue_head[0];
    for (int p = 1; p < ECMP_PORTS; p++) begin
      if (arb_grant_port == ECMP_PORT_W'(p)) begin
        grant_req = queue_head[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
    end else begin
      slot_valid_q <= arb_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_grant_valid) begin
      slot_port_q <= arb_grant_port;
      slot_req_q  <= grant_req;
    end
  end

  always_comb begin
    fe_pipe_slot_s1.valid = slot_valid_q;
    fe_pipe_slot_s1.port  = slot_port_q;
    fe_pipe_slot_s1.nh    = slot_req_q.nh;
    fe_pipe_slot_s1.hash  = slot_req_q.hash;
    fe_pipe_slot_s1.tag   = slot_req_q.tag;
  end

endmodule
