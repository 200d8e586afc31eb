// =============================================================================
// chn_lpm6_resolve.sv : IPv6 result rule, default routes and ports
// =============================================================================

module chn_lpm6_resolve
  import chn_pkg::VRF_W;
  import chn_pkg::NH_W;
  import chn_pkg::TAG_W;
  import chn_pkg::PORT_W;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF = 16
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Pipeline
    input l6_level_t     level_in,
    input l6_delta_hit_t delta_hit,

    // Default route access
    input  l6_ram_req_t merge_def_req,
    output logic        def_merge_pop,
    output l6_ram_rsp_t def_merge_rsp,

    // Results
    output logic [L6_PORTS-1:0]               lookup_rsp_valid,
    output logic [L6_PORTS-1:0]               lookup_rsp_hit,
    output logic [L6_PORTS-1:0][    NH_W-1:0] lookup_rsp_nh,
    output logic [L6_PORTS-1:0][L6_LEN_W-1:0] lookup_rsp_len,
    output logic [L6_PORTS-1:0][   TAG_W-1:0] lookup_rsp_tag,
    output logic [L6_PORTS-1:0]               resolve_regs_hit
);

  localparam int unsigned DEF_INDEX_W = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1;

  // Registers between the resolve cycle and the output register
  localparam int unsigned HOLD_CYCLES = L6_LATENCY - L6_CYC_RESOLVE - 1;

  // ===========================================================================
  // Default routes
  // ===========================================================================

  // RAM_DEF is NUM_VRF routes of 23 bits, so it is a flop array
  l6_route_t [NUM_VRF-1:0] def_route;
  l6_slot_t                slot_r0;
  logic                    def_present_r0;
  l6_route_t               def_r0;
  logic                    def_req_present;
  logic      [  VRF_W-1:0] def_req_vrf;

  assign slot_r0         = level_in.slot;
  assign def_present_r0  = (32'(slot_r0.vrf) < NUM_VRF);
  assign def_r0          = def_present_r0 ? def_route[DEF_INDEX_W'(slot_r0.vrf)] : '0;
  assign def_req_vrf     = merge_def_req.addr[VRF_W-1:0];
  assign def_req_present = (32'(def_req_vrf) < NUM_VRF);
  assign def_merge_pop   = slot_r0.token && merge_def_req.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      def_route <= '0;
    end else if (def_merge_pop && merge_def_req.write && def_req_present) begin
      def_route[DEF_INDEX_W'(def_req_vrf)] <= l6_route_t'(merge_def_req.wdata[L6_ROUTE_W-1:0]);
    end
  end

  // Reads answer two cycles after the pop, as the trie RAMs do
  logic      def_read_r1;
  logic      def_read_r2;
  l6_route_t def_rdata_r1;
  l6_route_t def_rdata_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      def_read_r1 <= 1'b0;
      def_read_r2 <= 1'b0;
    end else begin
      def_read_r1 <= def_merge_pop && !merge_def_req.write;
      def_read_r2 <= def_read_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (def_merge_pop) begin
      def_rdata_r1 <= def_req_present ? def_route[DEF_INDEX_W'(def_req_vrf)] : '0;
    end
    if (def_read_r1) begin
      def_rdata_r2 <= def_rdata_r1;
    end
  end

  assign def_merge_rsp.valid = def_read_r2;
  assign def_merge_rsp.rdata = L6_RAM_DATA_W'(def_rdata_r2);

  // ===========================================================================
  // Resolve cycle: result rule
  // ===========================================================================

  l6_route_t best_r0;
  l6_route_t result_r0;
  logic      delta_wins_r0;

  assign best_r0       = level_in.best;
  assign delta_wins_r0 = delta_hit.match && (!best_r0.valid || (best_r0.len <= delta_hit.len));

  always_comb begin
    result_r0 = '0;
    if (slot_r0.vrf_en) begin
      if (delta_wins_r0) begin
        result_r0 = delta_hit.result;
      end else if (best_r0.valid) begin
        result_r0 = best_r0;
      end else if (def_r0.valid) begin
        result_r0 = '{valid: 1'b1, len: '0, nh: def_r0.nh};
      end
    end
    if (!result_r0.valid) begin
      result_r0 = '0;
    end
  end

  // ===========================================================================
  // Result pipeline
  // ===========================================================================

  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    l6_route_t         result;
  } stage_t;

  stage_t stage_r0;
  stage_t stage_emit;

  assign stage_r0 = '{valid: slot_r0.valid, port: slot_r0.port, tag: slot_r0.tag, result: result_r0};

  chn_delay #(
      .WIDTH   ($bits(stage_t)),
      .CYCLES  (HOLD_CYCLES),
      .RESET_EN(1'b1)
  ) u_result_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (stage_r0),
      .out_data(stage_emit)
  );

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic [L6_PORTS-1:0] rsp_valid_q;
  logic                rsp_hit_q;
  logic [    NH_W-1:0] rsp_nh_q;
  logic [L6_LEN_W-1:0] rsp_len_q;
  logic [   TAG_W-1:0] rsp_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < L6_PORTS; port++) begin
        rsp_valid_q[port] <= stage_emit.valid && (stage_emit.port == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_emit.valid) begin
      rsp_hit_q <= stage_emit.result.valid;
      rsp_nh_q  <= stage_emit.result.nh;
      rsp_len_q <= stage_emit.result.len;
      rsp_tag_q <= stage_emit.tag;
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < L6_PORTS; port++) begin
      lookup_rsp_valid[port] = rsp_valid_q[port];
      lookup_rsp_hit[port]   = rsp_hit_q;
      lookup_rsp_nh[port]    = rsp_nh_q;
      lookup_rsp_len[port]   = rsp_len_q;
      lookup_rsp_tag[port]   = rsp_tag_q;
      resolve_regs_hit[port] = rsp_valid_q[port] && rsp_hit_q;
    end
  end

  // ===========================================================================
  // Initialization
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= 1'b1;
    end
  end

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  logic unused_fields;

  assign unused_fields = ^{level_in.next, merge_def_req.addr, merge_def_req.wdata, def_r0.len, slot_r0.addr};

endmodule
