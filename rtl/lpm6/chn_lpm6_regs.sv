// =============================================================================
// chn_lpm6_regs.sv : IPv6 register map around the shared core
// =============================================================================

module chn_lpm6_regs
  import chn_pkg::VRF_W;
  import chn_pkg::MAX_VRF;
  import chn_pkg::DELTA_IDX_W;
  import chn_pkg::status_e;
  import chn_pkg::apply_strobe;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF    = 16,
    parameter int unsigned POOL_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    // Byte offset within a register is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [15:0] apb_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    // Protection attributes are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // Configuration
    output l6_config_t cfg,
    input  logic       init_done,

    // Events and status
    input logic    [ L6_PORTS-1:0] fe_regs_accept,
    input logic    [ L6_PORTS-1:0] resolve_regs_hit,
    input logic                    upd_regs_sts_valid,
    input status_e                 upd_regs_sts_code,
    input logic                    merge_regs_done,
    input logic    [DELTA_IDX_W:0] delta_regs_occupancy,
    input logic                    merge_regs_route_valid,
    input logic    [    VRF_W-1:0] merge_regs_route_vrf,
    input logic                    merge_regs_route_add,

    // Pool query
    output l6_pool_t                  regs_alloc_query_pool,
    output logic     [     VRF_W-1:0] regs_alloc_query_vrf,
    input  logic     [L6_PAGES_W-1:0] alloc_regs_pool_free_pages,
    input  logic     [L6_PAGES_W-1:0] alloc_regs_pool_owned_pages,
    input  logic     [L6_PAGES_W-1:0] alloc_regs_pool_held_pages
);

  // ===========================================================================
  // Register map of the IPv6 engine's own registers
  // ===========================================================================

  localparam logic [15:0] ADDR_POOL_SELECT = 16'h0040;
  localparam logic [15:0] ADDR_POOL_PAGES = 16'h0044;
  localparam logic [15:0] ADDR_POOL_FREE = 16'h0048;
  localparam logic [15:0] ADDR_POOL_OWNED = 16'h004C;
  localparam logic [15:0] ADDR_POOL_HELD = 16'h0050;
  localparam logic [15:0] ADDR_VRF_LIMIT = 16'h0100;
  localparam logic [15:0] ADDR_VRF_ROUTES = 16'h0200;

  localparam logic [31:0] ID_VALUE = 32'h4348_4E36;
  localparam logic [31:0] BUILD_VALUE = {11'd0, 5'(NUM_VRF), 12'd0, 4'(L6_PORTS)};
  localparam int unsigned ROUTES_W = 18;
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam logic [L6_FRAC_W-1:0] FRAC_WHOLE = L6_FRAC_W'(256);

  // Pages of each pool in this build
  function automatic logic [L6_NUM_POOLS-1:0][L6_PAGES_W-1:0] pool_pages_table();
    logic [L6_NUM_POOLS-1:0][L6_PAGES_W-1:0] pages;
    for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
      pages[pool] = L6_PAGES_W'(l6_pool_words(pool, POOL_SHIFT) >> l6_pool_top(pool));
    end
    return pages;
  endfunction

  localparam logic [L6_NUM_POOLS-1:0][L6_PAGES_W-1:0] POOL_PAGES = pool_pages_table();

  typedef enum logic [2:0] {
    REG_NONE,
    REG_POOL_SELECT,
    REG_POOL_FREE,
    REG_POOL_OWNED,
    REG_POOL_HELD,
    REG_VRF_MIN,
    REG_VRF_MAX
  } reg_target_e;

  // ===========================================================================
  // Shared core
  // ===========================================================================

  logic        [   MAX_VRF-1:0]                  core_vrf_enable;
  logic        [L6_SHARE_W-1:0]                  core_merge_share;
  logic        [  L6_PORTS-1:0][L6_WEIGHT_W-1:0] core_port_weight;
  logic        [          15:0]                  word_addr;
  logic                                          map_setup;
  reg_target_e                                   dec_target;
  logic                                          dec_mapped;
  logic                                          dec_writable;
  logic                                          dec_illegal;
  logic        [          31:0]                  dec_rdata;
  reg_target_e                                   acc_target;
  logic                                          write_fire;
  logic                                          acc_query;
  logic                                          acc_wait;
  logic        [          31:0]                  query_rdata;

  chn_regs_core #(
      .map_target_t (reg_target_e),
      .NUM_PORTS    (L6_PORTS),
      .NUM_VRF      (NUM_VRF),
      .PORT_WEIGHT_W(L6_WEIGHT_W),
      .MERGE_SHARE_W(L6_SHARE_W),
      .ID_VALUE     (ID_VALUE),
      .BUILD_VALUE  (BUILD_VALUE)
  ) u_core (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr),
      .cfg_vrf_enable      (core_vrf_enable),
      .cfg_merge_share     (core_merge_share),
      .cfg_port_weight     (core_port_weight),
      .init_done           (init_done),
      .fe_regs_accept      (fe_regs_accept),
      .resolve_regs_hit    (resolve_regs_hit),
      .upd_regs_sts_valid  (upd_regs_sts_valid),
      .upd_regs_sts_code   (upd_regs_sts_code),
      .merge_regs_done     (merge_regs_done),
      .delta_regs_occupancy(delta_regs_occupancy),
      .map_setup           (map_setup),
      .map_word_addr       (word_addr),
      .map_dec_target      (dec_target),
      .map_dec_mapped      (dec_mapped),
      .map_dec_writable    (dec_writable),
      .map_dec_illegal     (dec_illegal),
      .map_dec_rdata       (dec_rdata),
      .map_target          (acc_target),
      .map_write           (write_fire),
      .map_wait            (acc_wait),
      .map_late            (acc_query),
      .map_late_rdata      (query_rdata)
  );

  // ===========================================================================
  // Register storage
  // ===========================================================================

  l6_pool_t                              select_pool_q;
  logic     [  VRF_W-1:0]                select_vrf_q;
  logic     [NUM_VRF-1:0][L6_FRAC_W-1:0] vrf_min_q;
  logic     [NUM_VRF-1:0][L6_FRAC_W-1:0] vrf_max_q;
  logic     [NUM_VRF-1:0][ ROUTES_W-1:0] vrf_routes_q;
  logic     [        1:0]                select_settle_q;

  // ===========================================================================
  // Address decode in the setup phase
  // ===========================================================================

  logic     [  VRF_W-1:0]                limit_vrf;
  logic     [  VRF_W-1:0]                routes_vrf;
  // Only the select fields are judged
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [       31:0]                write_value;
  /* verilator lint_on UNUSEDSIGNAL */

  assign limit_vrf  = word_addr[6:3];
  assign routes_vrf = word_addr[5:2];

  // Indexed registers, selected by comparison because the VRF count need not
  // be a power of two
  logic [31:0] min_rdata;
  logic [31:0] max_rdata;
  logic [31:0] routes_rdata;
  logic [31:0] pages_rdata;

  always_comb begin
    min_rdata    = '0;
    max_rdata    = '0;
    routes_rdata = '0;
    pages_rdata  = '0;
    for (int v = 0; v < NUM_VRF; v++) begin
      if (limit_vrf == VRF_W'(v)) begin
        min_rdata = 32'(vrf_min_q[v]);
        max_rdata = 32'(vrf_max_q[v]);
      end
      if (routes_vrf == VRF_W'(v)) begin
        routes_rdata = 32'(vrf_routes_q[v]);
      end
    end
    for (int k = 0; k < L6_NUM_POOLS; k++) begin
      if (select_pool_q == L6_POOL_ID_W'(k)) begin
        pages_rdata = 32'(POOL_PAGES[k]);
      end
    end
  end

  always_comb begin
    dec_target   = REG_NONE;
    dec_mapped   = 1'b0;
    dec_writable = 1'b0;
    dec_illegal  = 1'b0;
    dec_rdata    = '0;
    write_value  = '0;

    if (word_addr == ADDR_POOL_SELECT) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_POOL_SELECT;
      dec_rdata    = {20'd0, select_vrf_q, 3'd0, select_pool_q};
      write_value  = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb);
      dec_illegal  = 32'(write_value[4:0]) >= L6_NUM_POOLS || 32'(write_value[11:8]) >= NUM_VRF;
    end else if (word_addr == ADDR_POOL_PAGES) begin
      dec_mapped = 1'b1;
      dec_rdata  = pages_rdata;
    end else if (word_addr == ADDR_POOL_FREE) begin
      dec_mapped = 1'b1;
      dec_target = REG_POOL_FREE;
    end else if (word_addr == ADDR_POOL_OWNED) begin
      dec_mapped = 1'b1;
      dec_target = REG_POOL_OWNED;
    end else if (word_addr == ADDR_POOL_HELD) begin
      dec_mapped = 1'b1;
      dec_target = REG_POOL_HELD;
    end else if (word_addr[15:7] == ADDR_VRF_LIMIT[15:7]) begin
      if (32'(limit_vrf) < NUM_VRF) begin
        dec_mapped   = 1'b1;
        dec_writable = 1'b1;
        dec_target   = word_addr[2] ? REG_VRF_MAX : REG_VRF_MIN;
        dec_rdata    = word_addr[2] ? max_rdata : min_rdata;
      end
    end else if (word_addr[15:6] == ADDR_VRF_ROUTES[15:6]) begin
      if (32'(routes_vrf) < NUM_VRF) begin
        dec_mapped = 1'b1;
        dec_rdata  = routes_rdata;
      end
    end
  end

  // ===========================================================================
  // Access phase
  // ===========================================================================

  logic [VRF_W-1:0] acc_vrf_q;

  always_ff @(posedge clk) begin
    if (map_setup) begin
      acc_vrf_q <= limit_vrf;
    end
  end

  // Pool query reads wait until the allocator's answer for the current select
  // has settled, and take its value at the end of the access phase.
  assign acc_query = acc_target inside {REG_POOL_FREE, REG_POOL_OWNED, REG_POOL_HELD};
  assign acc_wait  = acc_query && select_settle_q != '0;

  always_comb begin
    case (acc_target)
      REG_POOL_FREE:  query_rdata = 32'(alloc_regs_pool_free_pages);
      REG_POOL_OWNED: query_rdata = 32'(alloc_regs_pool_owned_pages);
      REG_POOL_HELD:  query_rdata = 32'(alloc_regs_pool_held_pages);
      default:        query_rdata = '0;
    endcase
  end

  // ===========================================================================
  // Pool query select
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_pool_q <= '0;
      select_vrf_q  <= '0;
    end else if (write_fire && acc_target == REG_POOL_SELECT) begin
      select_pool_q <= apply_strobe(32'(select_pool_q), apb_pwdata, apb_pstrb) [L6_POOL_ID_W-1:0];
      select_vrf_q  <= apply_strobe({20'd0, select_vrf_q, 8'd0}, apb_pwdata, apb_pstrb) [11:8];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_settle_q <= '0;
    end else if (write_fire && acc_target == REG_POOL_SELECT) begin
      select_settle_q <= 2'(SETTLE_CYCLES);
    end else if (select_settle_q != '0) begin
      select_settle_q <= select_settle_q - 1'b1;
    end
  end

  assign regs_alloc_query_pool = select_pool_q;
  assign regs_alloc_query_vrf  = select_vrf_q;

  // ===========================================================================
  // VRF limits
  // ===========================================================================

  for (genvar v = 0; v < NUM_VRF; v++) begin : g_limit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vrf_min_q[v] <= '0;
        vrf_max_q[v] <= FRAC_WHOLE;
      end else if (write_fire && acc_vrf_q == VRF_W'(v)) begin
        if (acc_target == REG_VRF_MIN) begin
          vrf_min_q[v] <= apply_strobe(32'(vrf_min_q[v]), apb_pwdata, apb_pstrb) [L6_FRAC_W-1:0];
        end
        if (acc_target == REG_VRF_MAX) begin
          vrf_max_q[v] <= apply_strobe(32'(vrf_max_q[v]), apb_pwdata, apb_pstrb) [L6_FRAC_W-1:0];
        end
      end
    end
  end

  // Configuration output, absent VRFs at their reset values and fractions
  // above the whole pool taken as the whole pool
  always_comb begin
    cfg             = '0;
    cfg.vrf_enable  = core_vrf_enable;
    cfg.merge_share = core_merge_share;
    cfg.port_weight = core_port_weight;
    for (int v = 0; v < MAX_VRF; v++) begin
      cfg.vrf_min[v] = '0;
      cfg.vrf_max[v] = FRAC_WHOLE;
      if (v < NUM_VRF) begin
        cfg.vrf_min[v] = (vrf_min_q[v] > FRAC_WHOLE) ? FRAC_WHOLE : vrf_min_q[v];
        cfg.vrf_max[v] = (vrf_max_q[v] > FRAC_WHOLE) ? FRAC_WHOLE : vrf_max_q[v];
      end
    end
  end

  // ===========================================================================
  // Route counts
  // ===========================================================================

  for (genvar v = 0; v < NUM_VRF; v++) begin : g_routes
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vrf_routes_q[v] <= '0;
      end else if (merge_regs_route_valid && merge_regs_route_vrf == VRF_W'(v)) begin
        vrf_routes_q[v] <= merge_regs_route_add ? vrf_routes_q[v] + 1'b1 : vrf_routes_q[v] - 1'b1;
      end
    end
  end

endmodule
