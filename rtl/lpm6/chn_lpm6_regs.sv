// =============================================================================
// chn_lpm6_regs.sv : IPv6 APB4 register file and counters
// =============================================================================

module chn_lpm6_regs
  import chn_pkg::VRF_W;
  import chn_pkg::MAX_VRF;
  import chn_pkg::PORT_W;
  import chn_pkg::DELTA_IDX_W;
  import chn_pkg::DEFAULT_MERGE_SHARE;
  import chn_pkg::DEFAULT_WEIGHT;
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
  // Register map
  // ===========================================================================

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_VRF_ENABLE = 16'h0010;
  localparam logic [15:0] ADDR_MERGE_SHARE = 16'h0018;
  localparam logic [15:0] ADDR_PORT_WEIGHT = 16'h0020;
  localparam logic [15:0] ADDR_POOL_SELECT = 16'h0040;
  localparam logic [15:0] ADDR_POOL_PAGES = 16'h0044;
  localparam logic [15:0] ADDR_POOL_FREE = 16'h0048;
  localparam logic [15:0] ADDR_POOL_OWNED = 16'h004C;
  localparam logic [15:0] ADDR_POOL_HELD = 16'h0050;
  localparam logic [15:0] ADDR_VRF_LIMIT = 16'h0100;
  localparam logic [15:0] ADDR_VRF_ROUTES = 16'h0200;
  localparam logic [15:0] ADDR_PORT_COUNT = 16'h0500;
  localparam logic [15:0] ADDR_STS_OK = 16'h0540;
  localparam logic [15:0] ADDR_STS_MALFORMED = 16'h054C;
  localparam logic [15:0] ADDR_MERGES = 16'h0550;
  localparam logic [15:0] ADDR_DELTA_OCC = 16'h0554;
  localparam logic [15:0] ADDR_DELTA_PEAK = 16'h0558;

  localparam logic [31:0] ID_VALUE = 32'h4348_4E36;
  localparam logic [31:0] BUILD_VALUE = {11'd0, 5'(NUM_VRF), 12'd0, 4'(L6_PORTS)};
  localparam int unsigned ROUTES_W = 18;
  localparam int unsigned OCC_W = DELTA_IDX_W + 1;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned NUM_STS = 4;
  localparam int unsigned SETTLE_CYCLES = 2;
  localparam logic [L6_FRAC_W-1:0] FRAC_WHOLE = L6_FRAC_W'(256);

  localparam logic [MAX_VRF-1:0] VRF_PRESENT = MAX_VRF'((64'd1 << NUM_VRF) - 64'd1);

  // Pages of each pool in this build
  function automatic logic [L6_NUM_POOLS-1:0][L6_PAGES_W-1:0] pool_pages_table();
    logic [L6_NUM_POOLS-1:0][L6_PAGES_W-1:0] pages;
    for (int unsigned pool = 0; pool < L6_NUM_POOLS; pool++) begin
      pages[pool] = L6_PAGES_W'(l6_pool_words(pool, POOL_SHIFT) >> l6_pool_top(pool));
    end
    return pages;
  endfunction

  localparam logic [L6_NUM_POOLS-1:0][L6_PAGES_W-1:0] POOL_PAGES = pool_pages_table();

  typedef enum logic [3:0] {
    REG_NONE,
    REG_VRF_ENABLE,
    REG_MERGE_SHARE,
    REG_PORT_WEIGHT,
    REG_POOL_SELECT,
    REG_POOL_FREE,
    REG_POOL_OWNED,
    REG_POOL_HELD,
    REG_VRF_MIN,
    REG_VRF_MAX,
    REG_LOOKUPS,
    REG_HITS,
    REG_STS_COUNT,
    REG_MERGES,
    REG_DELTA_PEAK
  } reg_target_e;

  // ===========================================================================
  // Register storage
  // ===========================================================================

  logic     [   MAX_VRF-1:0]                  vrf_enable_q;
  logic     [L6_SHARE_W-1:0]                  merge_share_q;
  logic     [  L6_PORTS-1:0][L6_WEIGHT_W-1:0] port_weight_q;
  l6_pool_t                                   select_pool_q;
  logic     [     VRF_W-1:0]                  select_vrf_q;
  logic     [   NUM_VRF-1:0][  L6_FRAC_W-1:0] vrf_min_q;
  logic     [   NUM_VRF-1:0][  L6_FRAC_W-1:0] vrf_max_q;
  logic     [   NUM_VRF-1:0][   ROUTES_W-1:0] vrf_routes_q;

  logic     [  L6_PORTS-1:0][    COUNT_W-1:0] lookup_count;
  logic     [  L6_PORTS-1:0][    COUNT_W-1:0] hit_count;
  logic     [   NUM_STS-1:0][    COUNT_W-1:0] sts_count;
  logic     [   COUNT_W-1:0]                  merge_count;
  logic     [     OCC_W-1:0]                  delta_peak_q;
  logic     [           1:0]                  select_settle_q;

  // ===========================================================================
  // Address decode in the setup phase
  // ===========================================================================

  logic                                       apb_setup;
  logic                                       apb_access;
  logic     [          15:0]                  word_addr;
  logic     [    PORT_W-1:0]                  weight_port;
  logic     [    PORT_W-1:0]                  count_port;
  logic     [     VRF_W-1:0]                  limit_vrf;
  logic     [     VRF_W-1:0]                  routes_vrf;
  logic     [          11:0]                  write_low;

  assign apb_setup   = apb_psel && !apb_penable;
  assign apb_access  = apb_psel && apb_penable;
  assign word_addr   = {apb_paddr[15:2], 2'b00};
  assign weight_port = word_addr[3:2];
  assign count_port  = word_addr[4:3];
  assign limit_vrf   = word_addr[6:3];
  assign routes_vrf  = word_addr[5:2];

  reg_target_e        dec_target;
  logic               dec_mapped;
  logic               dec_writable;
  logic               dec_illegal;
  logic        [31:0] dec_rdata;

  // Indexed registers, selected by comparison because the VRF count need not
  // be a power of two
  logic        [31:0] weight_rdata;
  logic        [31:0] lookup_rdata;
  logic        [31:0] hit_rdata;
  logic        [31:0] min_rdata;
  logic        [31:0] max_rdata;
  logic        [31:0] routes_rdata;
  logic        [31:0] pages_rdata;

  always_comb begin
    weight_rdata = '0;
    lookup_rdata = '0;
    hit_rdata    = '0;
    min_rdata    = '0;
    max_rdata    = '0;
    routes_rdata = '0;
    pages_rdata  = '0;
    for (int p = 0; p < L6_PORTS; p++) begin
      if (weight_port == PORT_W'(p)) begin
        weight_rdata = 32'(port_weight_q[p]);
      end
      if (count_port == PORT_W'(p)) begin
        lookup_rdata = lookup_count[p];
        hit_rdata    = hit_count[p];
      end
    end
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
    write_low    = '0;

    if (word_addr == ADDR_ID) begin
      dec_mapped = 1'b1;
      dec_rdata  = ID_VALUE;
    end else if (word_addr == ADDR_BUILD) begin
      dec_mapped = 1'b1;
      dec_rdata  = BUILD_VALUE;
    end else if (word_addr == ADDR_STATUS) begin
      dec_mapped = 1'b1;
      dec_rdata  = {31'd0, init_done};
    end else if (word_addr == ADDR_VRF_ENABLE) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_VRF_ENABLE;
      dec_rdata    = 32'(vrf_enable_q);
    end else if (word_addr == ADDR_MERGE_SHARE) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_MERGE_SHARE;
      dec_rdata    = 32'(merge_share_q);
      write_low    = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb) [11:0];
      dec_illegal  = write_low[L6_SHARE_W-1:0] < L6_SHARE_W'(2);
    end else if (word_addr[15:4] == ADDR_PORT_WEIGHT[15:4]) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_PORT_WEIGHT;
      dec_rdata    = weight_rdata;
      write_low    = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb) [11:0];
      dec_illegal  = write_low[L6_WEIGHT_W-1:0] == '0;
    end else if (word_addr == ADDR_POOL_SELECT) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_POOL_SELECT;
      dec_rdata    = {20'd0, select_vrf_q, 3'd0, select_pool_q};
      write_low    = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb) [11:0];
      dec_illegal  = 32'(write_low[4:0]) >= L6_NUM_POOLS || 32'(write_low[11:8]) >= NUM_VRF;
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
    end else if (word_addr[15:5] == ADDR_PORT_COUNT[15:5]) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = word_addr[2] ? REG_HITS : REG_LOOKUPS;
      dec_rdata    = word_addr[2] ? hit_rdata : lookup_rdata;
    end else if (word_addr >= ADDR_STS_OK && word_addr <= ADDR_STS_MALFORMED) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_STS_COUNT;
      dec_rdata    = sts_count[word_addr[3:2]];
    end else if (word_addr == ADDR_MERGES) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_MERGES;
      dec_rdata    = merge_count;
    end else if (word_addr == ADDR_DELTA_OCC) begin
      dec_mapped = 1'b1;
      dec_rdata  = 32'(delta_regs_occupancy);
    end else if (word_addr == ADDR_DELTA_PEAK) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_DELTA_PEAK;
      dec_rdata    = 32'(delta_peak_q);
    end
  end

  // ===========================================================================
  // Access phase state
  // ===========================================================================

  reg_target_e              acc_target_q;
  logic                     acc_error_q;
  logic        [      31:0] acc_rdata_q;
  logic        [ VRF_W-1:0] acc_vrf_q;
  logic        [PORT_W-1:0] acc_port_q;
  logic        [       1:0] acc_sts_q;
  logic                     dec_error;
  logic                     acc_query;
  logic                     acc_wait;
  logic                     write_fire;

  assign dec_error = !dec_mapped || (apb_pwrite && (!dec_writable || dec_illegal));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_target_q <= REG_NONE;
      acc_error_q  <= 1'b0;
    end else if (apb_setup) begin
      acc_target_q <= dec_error ? REG_NONE : dec_target;
      acc_error_q  <= dec_error;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_setup) begin
      acc_rdata_q <= dec_error ? '0 : dec_rdata;
      acc_vrf_q   <= limit_vrf;
      acc_port_q  <= word_addr[15:4] == ADDR_PORT_WEIGHT[15:4] ? weight_port : count_port;
      acc_sts_q   <= word_addr[3:2];
    end
  end

  // Pool query reads wait until the allocator's answer for the current select
  // has settled, and take its value at the end of the access phase.
  assign acc_query = acc_target_q inside {REG_POOL_FREE, REG_POOL_OWNED, REG_POOL_HELD};
  assign acc_wait = acc_query && select_settle_q != '0;

  // Ready is low while the core is in reset, so no transfer completes against
  // registers held in reset
  assign apb_pready = rst_n && !acc_wait;
  assign apb_pslverr = apb_access && acc_error_q;

  always_comb begin
    case (acc_target_q)
      REG_POOL_FREE:  apb_prdata = 32'(alloc_regs_pool_free_pages);
      REG_POOL_OWNED: apb_prdata = 32'(alloc_regs_pool_owned_pages);
      REG_POOL_HELD:  apb_prdata = 32'(alloc_regs_pool_held_pages);
      default:        apb_prdata = acc_rdata_q;
    endcase
  end

  // Writes land at the end of the access phase
  assign write_fire = apb_access && apb_pwrite && apb_pready && !acc_error_q;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrf_enable_q  <= VRF_PRESENT;
      merge_share_q <= L6_SHARE_W'(DEFAULT_MERGE_SHARE);
      select_pool_q <= '0;
      select_vrf_q  <= '0;
    end else if (write_fire) begin
      case (acc_target_q)
        REG_VRF_ENABLE: begin
          vrf_enable_q <= apply_strobe(32'(vrf_enable_q), apb_pwdata, apb_pstrb) [MAX_VRF-1:0] & VRF_PRESENT;
        end
        REG_MERGE_SHARE: begin
          merge_share_q <= apply_strobe(32'(merge_share_q), apb_pwdata, apb_pstrb) [L6_SHARE_W-1:0];
        end
        REG_POOL_SELECT: begin
          select_pool_q <= apply_strobe(32'(select_pool_q), apb_pwdata, apb_pstrb) [L6_POOL_ID_W-1:0];
          select_vrf_q  <= apply_strobe({20'd0, select_vrf_q, 8'd0}, apb_pwdata, apb_pstrb) [11:8];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_settle_q <= '0;
    end else if (write_fire && acc_target_q == REG_POOL_SELECT) begin
      select_settle_q <= 2'(SETTLE_CYCLES);
    end else if (select_settle_q != '0) begin
      select_settle_q <= select_settle_q - 1'b1;
    end
  end

  assign regs_alloc_query_pool = select_pool_q;
  assign regs_alloc_query_vrf  = select_vrf_q;

  for (genvar p = 0; p < L6_PORTS; p++) begin : g_weight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_weight_q[p] <= L6_WEIGHT_W'(DEFAULT_WEIGHT);
      end else if (write_fire && acc_target_q == REG_PORT_WEIGHT && acc_port_q == PORT_W'(p)) begin
        port_weight_q[p] <= apply_strobe(32'(port_weight_q[p]), apb_pwdata, apb_pstrb) [L6_WEIGHT_W-1:0];
      end
    end
  end

  for (genvar v = 0; v < NUM_VRF; v++) begin : g_limit
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vrf_min_q[v] <= '0;
        vrf_max_q[v] <= FRAC_WHOLE;
      end else if (write_fire && acc_vrf_q == VRF_W'(v)) begin
        if (acc_target_q == REG_VRF_MIN) begin
          vrf_min_q[v] <= apply_strobe(32'(vrf_min_q[v]), apb_pwdata, apb_pstrb) [L6_FRAC_W-1:0];
        end
        if (acc_target_q == REG_VRF_MAX) begin
          vrf_max_q[v] <= apply_strobe(32'(vrf_max_q[v]), apb_pwdata, apb_pstrb) [L6_FRAC_W-1:0];
        end
      end
    end
  end

  // Configuration output, absent VRFs at their reset values and fractions
  // above the whole pool taken as the whole pool
  always_comb begin
    cfg             = '0;
    cfg.vrf_enable  = vrf_enable_q;
    cfg.merge_share = merge_share_q;
    cfg.port_weight = port_weight_q;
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

  // ===========================================================================
  // Event counters
  // ===========================================================================

  for (genvar p = 0; p < L6_PORTS; p++) begin : g_port_count
    chn_regs_counter #(
        .WIDTH(COUNT_W)
    ) u_lookups (
        .clk      (clk),
        .rst_n    (rst_n),
        .event_inc(fe_regs_accept[p]),
        .clear    (write_fire && acc_target_q == REG_LOOKUPS && acc_port_q == PORT_W'(p)),
        .count    (lookup_count[p])
    );

    chn_regs_counter #(
        .WIDTH(COUNT_W)
    ) u_hits (
        .clk      (clk),
        .rst_n    (rst_n),
        .event_inc(resolve_regs_hit[p]),
        .clear    (write_fire && acc_target_q == REG_HITS && acc_port_q == PORT_W'(p)),
        .count    (hit_count[p])
    );
  end

  for (genvar s = 0; s < NUM_STS; s++) begin : g_sts_count
    chn_regs_counter #(
        .WIDTH(COUNT_W)
    ) u_sts (
        .clk      (clk),
        .rst_n    (rst_n),
        .event_inc(upd_regs_sts_valid && upd_regs_sts_code == status_e'(s)),
        .clear    (write_fire && acc_target_q == REG_STS_COUNT && acc_sts_q == 2'(s)),
        .count    (sts_count[s])
    );
  end

  chn_regs_counter #(
      .WIDTH(COUNT_W)
  ) u_merges (
      .clk      (clk),
      .rst_n    (rst_n),
      .event_inc(merge_regs_done),
      .clear    (write_fire && acc_target_q == REG_MERGES),
      .count    (merge_count)
  );

  // Peak occupancy, a write restarts it from the current value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_peak_q <= '0;
    end else if (write_fire && acc_target_q == REG_DELTA_PEAK) begin
      delta_peak_q <= delta_regs_occupancy;
    end else if (delta_regs_occupancy > delta_peak_q) begin
      delta_peak_q <= delta_regs_occupancy;
    end
  end

endmodule
