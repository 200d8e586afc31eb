// =============================================================================
// chn_resolve.sv : result resolution, default routes and RPF verdict
// =============================================================================

module chn_resolve
  import chn_pkg::VRF_W;
  import chn_pkg::NH_W;
  import chn_pkg::TAG_W;
  import chn_pkg::IN_PORT_W;
  import chn_pkg::MAX_PORTS;
  import chn_pkg::PORT_W;
  import chn_pkg::NH_PORT_ENTRIES;
  import chn_pkg::NH_PORT_W;
#(
    parameter int unsigned NUM_PORTS   = 4,
    parameter bit          RPF         = 1'b0,
    parameter int unsigned NUM_VRF     = 16,
    parameter int unsigned LEN_W       = chn_pkg::LEN_W,
    parameter int unsigned RAM_DATA_W  = chn_pkg::RAM_DATA_W,
    parameter type         slot_t      = chn_pkg::slot_t,
    parameter type         level_t     = chn_pkg::level_t,
    parameter type         route_t     = chn_pkg::route_t,
    parameter type         delta_hit_t = chn_pkg::delta_hit_t,
    parameter type         ram_req_t   = chn_pkg::ram_req_t,
    parameter type         ram_rsp_t   = chn_pkg::ram_rsp_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Pipeline
    input level_t     level_in,
    input delta_hit_t delta_hit,

    // Default route access
    input  ram_req_t merge_def_req,
    output logic     def_merge_pop,
    output ram_rsp_t def_merge_rsp,

    // Next-hop-to-port table access
    input  logic                 regs_nhport_req_valid,
    input  logic                 regs_nhport_req_write,
    input  logic [         13:0] regs_nhport_req_addr,
    input  logic [NH_PORT_W-1:0] regs_nhport_req_wdata,
    output logic                 nhport_regs_rsp_valid,
    output logic [NH_PORT_W-1:0] nhport_regs_rsp_rdata,

    // Results
    output logic [NUM_PORTS-1:0]            lookup_rsp_valid,
    output logic [NUM_PORTS-1:0]            lookup_rsp_hit,
    output logic [NUM_PORTS-1:0][ NH_W-1:0] lookup_rsp_nh,
    output logic [NUM_PORTS-1:0][LEN_W-1:0] lookup_rsp_len,
    output logic [NUM_PORTS-1:0][TAG_W-1:0] lookup_rsp_tag,
    output logic [NUM_PORTS-1:0]            lookup_rsp_rpf_pass,
    output logic [MAX_PORTS-1:0]            resolve_regs_hit,
    output logic                            resolve_regs_rpf_fail
);

  localparam int unsigned NHPORT_ADDR_W = $clog2(NH_PORT_ENTRIES);
  localparam int unsigned DEF_INDEX_W = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1;
  localparam int unsigned ROUTE_W = $bits(route_t);

  // Suffixes count the IPv4 engine's cycles. The IPv6 engine runs the same
  // four cycles from its own resolve cycle on.

  // ===========================================================================
  // Default routes
  // ===========================================================================

  route_t [NUM_VRF-1:0] def_route;
  slot_t                slot_s22;
  logic                 def_present_s22;
  route_t               def_s22;
  logic                 def_req_present;
  logic   [  VRF_W-1:0] def_req_vrf;

  assign slot_s22        = level_in.slot;
  assign def_present_s22 = (32'(slot_s22.vrf) < NUM_VRF);
  assign def_s22         = def_present_s22 ? def_route[DEF_INDEX_W'(slot_s22.vrf)] : '0;
  assign def_req_vrf     = merge_def_req.addr[VRF_W-1:0];
  assign def_req_present = (32'(def_req_vrf) < NUM_VRF);
  assign def_merge_pop   = slot_s22.token && merge_def_req.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      def_route <= '0;
    end else if (def_merge_pop && merge_def_req.write && def_req_present) begin
      def_route[DEF_INDEX_W'(def_req_vrf)] <= route_t'(merge_def_req.wdata[ROUTE_W-1:0]);
    end
  end

  // Default route reads answer two cycles after the pop
  logic   def_read_s23;
  logic   def_read_s24;
  route_t def_rdata_s23;
  route_t def_rdata_s24;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      def_read_s23 <= 1'b0;
      def_read_s24 <= 1'b0;
    end else begin
      def_read_s23 <= def_merge_pop && !merge_def_req.write;
      def_read_s24 <= def_read_s23;
    end
  end

  always_ff @(posedge clk) begin
    if (def_merge_pop) begin
      def_rdata_s23 <= def_req_present ? def_route[DEF_INDEX_W'(def_req_vrf)] : '0;
    end
    if (def_read_s23) begin
      def_rdata_s24 <= def_rdata_s23;
    end
  end

  assign def_merge_rsp.valid = def_read_s24;
  assign def_merge_rsp.rdata = RAM_DATA_W'(def_rdata_s24);

  // ===========================================================================
  // Cycle 22: resolution rule
  // ===========================================================================

  route_t best_s22;
  route_t result_s22;
  logic   delta_wins_s22;

  assign best_s22       = level_in.best;
  assign delta_wins_s22 = delta_hit.match && (!best_s22.valid || (best_s22.len <= delta_hit.len));

  always_comb begin
    result_s22 = '0;
    if (slot_s22.vrf_en) begin
      if (delta_wins_s22) begin
        result_s22 = delta_hit.result;
      end else if (best_s22.valid) begin
        result_s22 = best_s22;
      end else if (def_s22.valid) begin
        result_s22 = '{valid: 1'b1, len: '0, nh: def_s22.nh};
      end
    end
    if (!result_s22.valid) begin
      result_s22 = '0;
    end
  end

  // ===========================================================================
  // Result pipeline
  // ===========================================================================

  typedef struct packed {
    slot_t  slot;
    route_t result;
    logic   strict;
    logic   loose_pass;
  } stage_t;

  stage_t stage_s22;
  stage_t stage_s23;
  stage_t stage_s24;
  stage_t stage_s25;
  logic   strict_s22;

  assign stage_s22 = '{
          slot: slot_s22,
          result: result_s22,
          strict: strict_s22,
          loose_pass: result_s22.valid && (result_s22.len != '0)
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_s23 <= '0;
      stage_s24 <= '0;
      stage_s25 <= '0;
    end else begin
      stage_s23 <= stage_s22;
      stage_s24 <= stage_s23;
      stage_s25 <= stage_s24;
    end
  end

  // ===========================================================================
  // Output selection
  // ===========================================================================

  stage_t emit_stage;
  logic   emit_valid;
  logic   emit_rpf_pass;

  if (RPF) begin : g_rpf

    // =========================================================================
    // Next-hop-to-port table
    // =========================================================================

    logic                     init_busy;
    logic [NHPORT_ADDR_W-1:0] init_addr;
    logic                     nhport_req_en;
    logic                     nhport_req_write;
    logic [NHPORT_ADDR_W-1:0] nhport_req_addr;
    logic [    NH_PORT_W-1:0] nhport_req_wdata;
    logic [    NH_PORT_W-1:0] nhport_rdata;
    logic                     source_read_s22;
    logic                     regs_serve;
    logic                     regs_serve_q1;
    logic                     regs_serve_q2;
    logic                     regs_rsp_q3;
    logic                     regs_busy;
    logic                     port_match_s25;

    assign strict_s22      = slot_s22.rpf_strict;
    assign source_read_s22 = slot_s22.valid && slot_s22.src;
    assign regs_busy       = regs_serve_q1 || regs_serve_q2 || regs_rsp_q3;
    assign regs_serve      = !init_busy && !source_read_s22 && regs_nhport_req_valid && !regs_busy;

    // Initialization writes every entry invalid
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_busy <= 1'b1;
        init_addr <= '0;
        init_done <= 1'b0;
      end else if (init_busy) begin
        init_addr <= init_addr + 1'b1;
        if (init_addr == NHPORT_ADDR_W'(NH_PORT_ENTRIES - 1)) begin
          init_busy <= 1'b0;
          init_done <= 1'b1;
        end
      end
    end

    // Request register, so the RAM sees only flops
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        nhport_req_en    <= 1'b0;
        nhport_req_write <= 1'b0;
        nhport_req_addr  <= '0;
        nhport_req_wdata <= '0;
      end else begin
        nhport_req_en    <= init_busy || source_read_s22 || regs_serve;
        nhport_req_write <= init_busy || (regs_serve && regs_nhport_req_write);
        if (init_busy) begin
          nhport_req_addr  <= init_addr;
          nhport_req_wdata <= '0;
        end else if (source_read_s22) begin
          nhport_req_addr <= NHPORT_ADDR_W'(result_s22.nh);
        end else if (regs_serve) begin
          nhport_req_addr  <= NHPORT_ADDR_W'(regs_nhport_req_addr);
          nhport_req_wdata <= regs_nhport_req_wdata;
        end
      end
    end

    chn_ram_sp #(
        .DEPTH(NH_PORT_ENTRIES),
        .WIDTH(NH_PORT_W)
    ) u_nhport_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_en   (nhport_req_en),
        .req_write(nhport_req_write),
        .req_addr (nhport_req_addr),
        .req_wdata(nhport_req_wdata),
        .rsp_rdata(nhport_rdata)
    );

    // Register access answers when the read data leaves the RAM
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        regs_serve_q1 <= 1'b0;
        regs_serve_q2 <= 1'b0;
        regs_rsp_q3   <= 1'b0;
      end else begin
        regs_serve_q1 <= regs_serve;
        regs_serve_q2 <= regs_serve_q1;
        regs_rsp_q3   <= regs_serve_q2;
      end
    end

    assign nhport_regs_rsp_valid = regs_rsp_q3;
    assign nhport_regs_rsp_rdata = nhport_rdata;

    // =========================================================================
    // Verdict
    // =========================================================================

    // The source slot is one cycle ahead of its destination, so its table
    // entry (cycle 25) meets the destination in the destination's cycle 24.
    assign port_match_s25        = nhport_rdata[NH_PORT_W-1] && (nhport_rdata[IN_PORT_W-1:0] == stage_s25.slot.in_port);
    assign emit_stage            = stage_s24;
    assign emit_valid            = stage_s24.slot.valid && !stage_s24.slot.src;
    assign emit_rpf_pass         = stage_s25.loose_pass && (!stage_s25.strict || port_match_s25);

  end else begin : g_no_rpf

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_done <= 1'b0;
      end else begin
        init_done <= 1'b1;
      end
    end

    // The slot of an engine without RPF has no strict flag
    assign strict_s22            = 1'b0;
    assign nhport_regs_rsp_valid = 1'b0;
    assign nhport_regs_rsp_rdata = '0;
    assign emit_stage            = stage_s25;
    assign emit_valid            = stage_s25.slot.valid;
    assign emit_rpf_pass         = 1'b0;

    logic unused_nhport;

    assign unused_nhport = ^{
      regs_nhport_req_valid,
      regs_nhport_req_write,
      regs_nhport_req_addr,
      regs_nhport_req_wdata,
      stage_s25.strict,
      stage_s25.loose_pass
    };

  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  logic [NUM_PORTS-1:0] rsp_valid_q;
  logic                 rsp_hit_q;
  logic [     NH_W-1:0] rsp_nh_q;
  logic [    LEN_W-1:0] rsp_len_q;
  logic [    TAG_W-1:0] rsp_tag_q;
  logic                 rsp_rpf_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        rsp_valid_q[port] <= emit_valid && (emit_stage.slot.port == PORT_W'(port));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (emit_valid) begin
      rsp_hit_q      <= emit_stage.result.valid;
      rsp_nh_q       <= emit_stage.result.nh;
      rsp_len_q      <= emit_stage.result.len;
      rsp_tag_q      <= emit_stage.slot.tag;
      rsp_rpf_pass_q <= emit_rpf_pass;
    end
  end

  always_comb begin
    resolve_regs_hit = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      lookup_rsp_valid[port]    = rsp_valid_q[port];
      lookup_rsp_hit[port]      = rsp_hit_q;
      lookup_rsp_nh[port]       = rsp_nh_q;
      lookup_rsp_len[port]      = rsp_len_q;
      lookup_rsp_tag[port]      = rsp_tag_q;
      lookup_rsp_rpf_pass[port] = rsp_rpf_pass_q;
      resolve_regs_hit[port]    = rsp_valid_q[port] && rsp_hit_q;
    end
  end

  assign resolve_regs_rpf_fail = RPF && (|rsp_valid_q) && !rsp_rpf_pass_q;

  // ===========================================================================
  // Unused fields
  // ===========================================================================

  logic unused_fields;

  assign unused_fields = ^{
    level_in.next,
    merge_def_req.addr,
    merge_def_req.wdata,
    def_s22.len,
    emit_stage.strict,
    emit_stage.loose_pass,
    stage_s25
  };

endmodule
