// =============================================================================
// chn_fe.sv : lookup port queues, credits and slot arbitration
// =============================================================================

module chn_fe
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = 4,
    parameter bit          RPF           = 1'b0,
    parameter int unsigned NUM_VRF       = 16,
    parameter int unsigned CREDITS       = DEFAULT_CREDITS,
    parameter int unsigned LOOKUP_ADDR_W = ADDR_W,
    parameter int unsigned MERGE_SHARE_W = SHARE_W,
    parameter type         fe_slot_t     = slot_t,
    // The slot type has the source-lookup fields (src, rpf_strict, in_port)
    parameter bit          SOURCE_FIELDS = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Configuration
    input logic [MAX_VRF-1:0] cfg_vrf_enable,

    // Strict mode is read only where the slot has the source fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [      MAX_VRF-1:0]               cfg_rpf_strict,
    /* verilator lint_on UNUSEDSIGNAL */
    // Weights of ports above NUM_PORTS are not used in the rpf2 build
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [    MAX_PORTS-1:0][WEIGHT_W-1:0] cfg_port_weight,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MERGE_SHARE_W-1:0]               cfg_merge_share,

    // Lookup requests
    input  logic [NUM_PORTS-1:0]                    lookup_req_valid,
    output logic [NUM_PORTS-1:0]                    lookup_req_ready,
    input  logic [NUM_PORTS-1:0][        VRF_W-1:0] lookup_req_vrf,
    input  logic [NUM_PORTS-1:0][LOOKUP_ADDR_W-1:0] lookup_req_addr,
    // Source and ingress port are carried by the rpf2 build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0][LOOKUP_ADDR_W-1:0] lookup_req_src,
    input  logic [NUM_PORTS-1:0][    IN_PORT_W-1:0] lookup_req_in_port,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [NUM_PORTS-1:0][        TAG_W-1:0] lookup_req_tag,
    input  logic [NUM_PORTS-1:0]                    lookup_credit_return,

    // Merge tokens
    input  logic merge_fe_want,
    output logic fe_merge_grant,

    // Pipeline and counters
    output fe_slot_t                 fe_slot_s1,
    output logic     [MAX_PORTS-1:0] fe_regs_accept
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned CREDIT_CNT_W = $clog2(CREDITS + 1);
  localparam logic [MAX_VRF-1:0] VRF_PRESENT = MAX_VRF'((64'd1 << NUM_VRF) - 64'd1);

  typedef struct packed {
    logic [LOOKUP_ADDR_W-1:0] src;
    logic [IN_PORT_W-1:0]     in_port;
    logic [VRF_W-1:0]         vrf;
    logic [LOOKUP_ADDR_W-1:0] addr;
    logic [TAG_W-1:0]         tag;
  } fe_req_t;

  // Without rpf2 pairing the queues hold only the lower fields, so the source
  // address and ingress port of their heads read as zero.
  localparam int unsigned ENTRY_W = $bits(fe_req_t);
  localparam int unsigned DST_ENTRY_W = VRF_W + LOOKUP_ADDR_W + TAG_W;
  localparam int unsigned QUEUE_W = RPF ? ENTRY_W : DST_ENTRY_W;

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
  // Input registers, port queues and credits
  // ===========================================================================

  logic    [NUM_PORTS-1:0]                   req_ready_q;
  // Input register, queue room and fill are watched by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NUM_PORTS-1:0]                   req_in_valid_q;
  logic    [NUM_PORTS-1:0][ QUEUE_CNT_W-1:0] port_count_q;
  logic    [NUM_PORTS-1:0]                   queue_push_ready;
  logic    [NUM_PORTS-1:0][ QUEUE_CNT_W-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [NUM_PORTS-1:0]                   queue_pop_valid;
  logic    [NUM_PORTS-1:0][     QUEUE_W-1:0] queue_pop_data;
  fe_req_t [NUM_PORTS-1:0]                   queue_head;
  logic    [NUM_PORTS-1:0][CREDIT_CNT_W-1:0] credit_q;
  logic    [NUM_PORTS-1:0]                   port_eligible;
  logic    [NUM_PORTS-1:0]                   arb_grant_onehot;

  assign lookup_req_ready = req_ready_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [QUEUE_W-1:0] queue_in;

    if (RPF) begin : g_rpf
      assign queue_in = {
        lookup_req_src[p], lookup_req_in_port[p], lookup_req_vrf[p], lookup_req_addr[p], lookup_req_tag[p]
      };
    end else begin : g_dst
      assign queue_in = {lookup_req_vrf[p], lookup_req_addr[p], lookup_req_tag[p]};
    end

    chn_fe_port #(
        .WIDTH  (QUEUE_W),
        .DEPTH  (QUEUE_DEPTH),
        .CREDITS(CREDITS)
    ) u_port (
        .clk             (clk),
        .rst_n           (rst_n),
        .init_done       (init_done),
        .req_valid       (lookup_req_valid[p]),
        .req_ready       (req_ready_q[p]),
        .req_data        (queue_in),
        .credit_return   (lookup_credit_return[p]),
        .head_valid      (queue_pop_valid[p]),
        .head_data       (queue_pop_data[p]),
        .head_grant      (arb_grant_onehot[p]),
        .credit_count    (credit_q[p]),
        .in_valid        (req_in_valid_q[p]),
        .held_count      (port_count_q[p]),
        .queue_push_ready(queue_push_ready[p]),
        .queue_count     (queue_count[p])
    );

    assign queue_head[p]    = fe_req_t'(queue_pop_data[p]);
    assign port_eligible[p] = run_q && queue_pop_valid[p] && credit_q[p] != '0;
  end

  // ===========================================================================
  // Merge slot reservation
  // ===========================================================================

  logic pair_second_q;
  logic lookup_any;
  logic slot_boundary;
  logic merge_grant;

  assign lookup_any    = port_eligible != '0;
  assign slot_boundary = run_q && !pair_second_q;

  chn_fe_share #(
      .SHARE_W(MERGE_SHARE_W)
  ) u_share (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_share    (cfg_merge_share),
      .count_en     (run_q),
      .slot_boundary(slot_boundary),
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
      .NUM_PORTS(NUM_PORTS)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_eligible(port_eligible),
      .port_weight  (cfg_port_weight[NUM_PORTS-1:0]),
      .decide_en    (slot_boundary && !merge_grant),
      .grant_valid  (arb_grant_valid),
      .grant_onehot (arb_grant_onehot),
      .grant_port   (arb_grant_port)
  );

  // ===========================================================================
  // Slot register
  // ===========================================================================

  // Source address and ingress port are read only where the slot has them
  /* verilator lint_off UNUSEDSIGNAL */
  fe_req_t                      grant_req;
  logic     [LOOKUP_ADDR_W-1:0] pair_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         grant_vrf_en;
  logic                         slot_load;
  fe_slot_t                     slot_grant;
  fe_slot_t                     slot_d;
  fe_slot_t                     slot_data_q;
  logic                         slot_valid_q;
  logic                         slot_token_q;

  always_comb begin
    grant_req = queue_head[0];
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (arb_grant_port == PORT_W'(p)) begin
        grant_req = queue_head[p];
      end
    end
  end

  // VRF enable is sampled here, in the accept cycle
  assign grant_vrf_en = cfg_vrf_enable[grant_req.vrf] && VRF_PRESENT[grant_req.vrf];

  // Fields of every slot type
  always_comb begin
    slot_grant        = slot_data_q;
    slot_grant.port   = arb_grant_port;
    slot_grant.vrf    = grant_req.vrf;
    slot_grant.vrf_en = grant_vrf_en;
    slot_grant.addr   = grant_req.addr;
    slot_grant.tag    = grant_req.tag;
  end

  // Next slot: second half of a pair or granted lookup
  if (SOURCE_FIELDS) begin : g_source_slot
    always_comb begin
      slot_d = slot_data_q;
      if (pair_second_q) begin
        slot_d.src  = 1'b0;
        slot_d.addr = pair_addr_q;
      end else begin
        slot_d            = slot_grant;
        slot_d.src        = RPF;
        slot_d.rpf_strict = cfg_rpf_strict[grant_req.vrf];
        slot_d.addr       = RPF ? grant_req.src : grant_req.addr;
        slot_d.in_port    = grant_req.in_port;
      end
    end
  end else begin : g_slot
    assign slot_d = slot_grant;
  end

  // A merge token takes only a slot that holds no lookup
  assign slot_load = pair_second_q || arb_grant_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_token_q <= 1'b0;
    end else begin
      slot_valid_q <= slot_load;
      slot_token_q <= !slot_load && merge_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_load) begin
      slot_data_q <= slot_d;
    end
  end

  always_comb begin
    fe_slot_s1       = slot_data_q;
    fe_slot_s1.valid = slot_valid_q;
    fe_slot_s1.token = slot_token_q;
  end

  // ===========================================================================
  // rpf2 pairing
  // ===========================================================================

  if (RPF) begin : g_pair
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pair_second_q <= 1'b0;
      end else begin
        pair_second_q <= arb_grant_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (arb_grant_valid) begin
        pair_addr_q <= grant_req.addr;
      end
    end
  end else begin : g_no_pair
    assign pair_second_q = 1'b0;
    assign pair_addr_q   = '0;
  end

  // ===========================================================================
  // Accept events
  // ===========================================================================

  logic [NUM_PORTS-1:0] accept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= '0;
    end else begin
      accept_q <= arb_grant_onehot;
    end
  end

  assign fe_regs_accept = MAX_PORTS'(accept_q);

endmodule
