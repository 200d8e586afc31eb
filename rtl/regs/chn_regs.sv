// =============================================================================
// chn_regs.sv : APB4 register file, configuration and counters
// =============================================================================

module chn_regs
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter bit          RPF       = 1'b0,
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned LF1_WORDS = 16384,
    parameter int unsigned C2_WORDS  = 16384,
    parameter int unsigned LF2_WORDS = 32768,
    parameter int unsigned C3_WORDS  = 16384,
    parameter int unsigned LF3_WORDS = 16384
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
    output config_t cfg,
    input  logic    init_done,

    // Next-hop-to-port table access
    output logic                 regs_nhport_req_valid,
    output logic                 regs_nhport_req_write,
    output logic [         13:0] regs_nhport_req_addr,
    output logic [NH_PORT_W-1:0] regs_nhport_req_wdata,
    // The lpm4 build has no table behind these
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 nhport_regs_rsp_valid,
    input  logic [NH_PORT_W-1:0] nhport_regs_rsp_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Events and status
    // Ports above NUM_PORTS and bit 16 of the per-VRF words are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic        [MAX_PORTS-1:0]                             fe_regs_accept,
    input logic        [MAX_PORTS-1:0]                             resolve_regs_hit,
    input logic                                                    resolve_regs_rpf_fail,
    input logic                                                    upd_regs_sts_valid,
    input status_e                                                 upd_regs_sts_code,
    input logic                                                    merge_regs_done,
    input logic        [DELTA_IDX_W:0]                             delta_regs_occupancy,
    input logic        [  MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_live,
    input logic        [  MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_charged,
    /* verilator lint_on UNUSEDSIGNAL */
    input pool_words_t                                             alloc_regs_pool_free,
    input pool_words_t                                             alloc_regs_pool_live,
    input pool_words_t                                             alloc_regs_pool_charged
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_VRF_ENABLE = 16'h0010;
  localparam logic [15:0] ADDR_RPF_STRICT = 16'h0014;
  localparam logic [15:0] ADDR_MERGE_SHARE = 16'h0018;
  localparam logic [15:0] ADDR_PORT_WEIGHT = 16'h0020;
  localparam logic [15:0] ADDR_NH_PORT_ADDR = 16'h0040;
  localparam logic [15:0] ADDR_NH_PORT_DATA = 16'h0044;
  localparam logic [15:0] ADDR_POOL_LIMIT = 16'h0100;
  localparam logic [15:0] ADDR_POOL_USAGE = 16'h0300;
  localparam logic [15:0] ADDR_PORT_COUNT = 16'h0500;
  localparam logic [15:0] ADDR_STS_OK = 16'h0540;
  localparam logic [15:0] ADDR_STS_MALFORMED = 16'h054C;
  localparam logic [15:0] ADDR_MERGES = 16'h0550;
  localparam logic [15:0] ADDR_DELTA_OCC = 16'h0554;
  localparam logic [15:0] ADDR_DELTA_PEAK = 16'h0558;
  localparam logic [15:0] ADDR_RPF_FAIL = 16'h055C;
  localparam logic [15:0] ADDR_POOL_FREE = 16'h0560;
  localparam logic [15:0] ADDR_POOL_LIVE = 16'h0580;
  localparam logic [15:0] ADDR_POOL_CHARGED = 16'h05A0;

  localparam logic [31:0] ID_VALUE = 32'h4348_4E4C;
  localparam int unsigned VRF_BLOCK_W = 5;
  localparam int unsigned POOL_BLOCK_W = 9;
  localparam int unsigned LIMIT_W = 16;
  localparam int unsigned NH_ADDR_W = 14;
  localparam int unsigned OCC_W = DELTA_IDX_W + 1;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned NUM_STS = 4;

  localparam logic [MAX_VRF-1:0] VRF_PRESENT = MAX_VRF'((64'd1 << NUM_VRF) - 64'd1);

  localparam logic [NUM_POOLS-1:0][LIMIT_W-1:0] POOL_SIZE = {
    LIMIT_W'(LF3_WORDS), LIMIT_W'(C3_WORDS), LIMIT_W'(LF2_WORDS), LIMIT_W'(C2_WORDS), LIMIT_W'(LF1_WORDS)
  };

  localparam logic [31:0] BUILD_VALUE = {11'd0, 5'(NUM_VRF), 7'd0, RPF, 4'd0, 4'(NUM_PORTS)};

  typedef enum logic [4:0] {
    REG_NONE,
    REG_VRF_ENABLE,
    REG_RPF_STRICT,
    REG_MERGE_SHARE,
    REG_PORT_WEIGHT,
    REG_NH_PORT_ADDR,
    REG_NH_PORT_DATA,
    REG_POOL_LIMIT,
    REG_LOOKUPS,
    REG_HITS,
    REG_STS_COUNT,
    REG_MERGES,
    REG_DELTA_PEAK,
    REG_RPF_FAIL
  } reg_target_e;

  // ===========================================================================
  // Register storage
  // ===========================================================================

  logic [     MAX_VRF-1:0]                               vrf_enable_q;
  logic [     MAX_VRF-1:0]                               rpf_strict_q;
  logic [     SHARE_W-1:0]                               merge_share_q;
  logic [   NUM_PORTS-1:0][ WEIGHT_W-1:0]                port_weight_q;
  logic [   NH_ADDR_W-1:0]                               nh_addr_q;
  logic [     NUM_VRF-1:0][NUM_POOLS-1:0][2*LIMIT_W-1:0] pool_limit_q;

  logic [   NUM_PORTS-1:0][  COUNT_W-1:0]                lookup_count;
  logic [   NUM_PORTS-1:0][  COUNT_W-1:0]                hit_count;
  logic [     NUM_STS-1:0][  COUNT_W-1:0]                sts_count;
  logic [     COUNT_W-1:0]                               merge_count;
  logic [     COUNT_W-1:0]                               rpf_fail_count;
  logic [       OCC_W-1:0]                               delta_peak_q;

  logic                                                  nh_done;
  logic [   NH_PORT_W-1:0]                               nh_rdata;

  // ===========================================================================
  // Address decode in the setup phase
  // ===========================================================================

  logic                                                  apb_setup;
  logic                                                  apb_access;
  logic [            15:0]                               word_addr;
  logic [POOL_BLOCK_W-1:2]                               limit_offset;
  logic [POOL_BLOCK_W-1:2]                               usage_offset;
  logic [       VRF_W-1:0]                               limit_vrf;
  logic [       VRF_W-1:0]                               usage_vrf;
  logic [   POOL_ID_W-1:0]                               limit_pool;
  logic [   POOL_ID_W-1:0]                               usage_pool;
  logic [   POOL_ID_W-1:0]                               stat_pool;
  logic [      PORT_W-1:0]                               weight_port;
  logic [      PORT_W-1:0]                               count_port;

  assign apb_setup    = apb_psel && !apb_penable;
  assign apb_access   = apb_psel && apb_penable;
  assign word_addr    = {apb_paddr[15:2], 2'b00};
  assign limit_offset = word_addr[POOL_BLOCK_W-1:2] - ADDR_POOL_LIMIT[POOL_BLOCK_W-1:2];
  assign usage_offset = word_addr[POOL_BLOCK_W-1:2] - ADDR_POOL_USAGE[POOL_BLOCK_W-1:2];
  assign limit_vrf    = limit_offset[POOL_BLOCK_W-1:VRF_BLOCK_W];
  assign usage_vrf    = usage_offset[POOL_BLOCK_W-1:VRF_BLOCK_W];
  assign limit_pool   = limit_offset[VRF_BLOCK_W-1:2];
  assign usage_pool   = usage_offset[VRF_BLOCK_W-1:2];
  assign stat_pool    = word_addr[VRF_BLOCK_W-1:2];
  assign weight_port  = word_addr[3:2];
  assign count_port   = word_addr[4:3];

  reg_target_e        dec_target;
  logic               dec_mapped;
  logic               dec_writable;
  logic               dec_illegal;
  logic        [31:0] dec_rdata;
  logic        [ 7:0] write_low;

  // Indexed registers, selected by comparison because the VRF, port and pool
  // counts need not be powers of two
  logic        [31:0] weight_rdata;
  logic        [31:0] limit_rdata;
  logic        [31:0] usage_rdata;
  logic        [31:0] lookup_rdata;
  logic        [31:0] hit_rdata;
  logic        [31:0] free_rdata;
  logic        [31:0] live_rdata;
  logic        [31:0] charged_rdata;

  always_comb begin
    weight_rdata  = '0;
    limit_rdata   = '0;
    usage_rdata   = '0;
    lookup_rdata  = '0;
    hit_rdata     = '0;
    free_rdata    = '0;
    live_rdata    = '0;
    charged_rdata = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (weight_port == PORT_W'(p)) begin
        weight_rdata = 32'(port_weight_q[p]);
      end
      if (count_port == PORT_W'(p)) begin
        lookup_rdata = lookup_count[p];
        hit_rdata    = hit_count[p];
      end
    end
    for (int v = 0; v < NUM_VRF; v++) begin
      for (int k = 0; k < NUM_POOLS; k++) begin
        if (limit_vrf == VRF_W'(v) && limit_pool == POOL_ID_W'(k)) begin
          limit_rdata = pool_limit_q[v][k];
        end
        if (usage_vrf == VRF_W'(v) && usage_pool == POOL_ID_W'(k)) begin
          usage_rdata = {alloc_regs_vrf_charged[v][k][LIMIT_W-1:0], alloc_regs_vrf_live[v][k][LIMIT_W-1:0]};
        end
      end
    end
    for (int k = 0; k < NUM_POOLS; k++) begin
      if (stat_pool == POOL_ID_W'(k)) begin
        free_rdata    = 32'(alloc_regs_pool_free[k]);
        live_rdata    = 32'(alloc_regs_pool_live[k]);
        charged_rdata = 32'(alloc_regs_pool_charged[k]);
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
    end else if (word_addr == ADDR_RPF_STRICT) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_RPF_STRICT;
      dec_rdata    = 32'(rpf_strict_q);
    end else if (word_addr == ADDR_MERGE_SHARE) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_MERGE_SHARE;
      dec_rdata    = 32'(merge_share_q);
      write_low    = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb)[7:0];
      dec_illegal  = write_low[SHARE_W-1:0] < SHARE_W'(2);
    end else if (word_addr[15:4] == ADDR_PORT_WEIGHT[15:4]) begin
      if (32'(weight_port) < NUM_PORTS) begin
        dec_mapped   = 1'b1;
        dec_writable = 1'b1;
        dec_target   = REG_PORT_WEIGHT;
        dec_rdata    = weight_rdata;
        write_low    = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb)[7:0];
        dec_illegal  = write_low[WEIGHT_W-1:0] == '0;
      end
    end else if (word_addr == ADDR_NH_PORT_ADDR) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_NH_PORT_ADDR;
      dec_rdata    = 32'(nh_addr_q);
    end else if (word_addr == ADDR_NH_PORT_DATA) begin
      if (RPF) begin
        dec_mapped   = 1'b1;
        dec_writable = 1'b1;
        dec_target   = REG_NH_PORT_DATA;
      end
    end else if (word_addr >= ADDR_POOL_LIMIT && word_addr < ADDR_POOL_USAGE) begin
      if (32'(limit_vrf) < NUM_VRF && 32'(limit_pool) < NUM_POOLS) begin
        dec_mapped   = 1'b1;
        dec_writable = 1'b1;
        dec_target   = REG_POOL_LIMIT;
        dec_rdata    = limit_rdata;
      end
    end else if (word_addr >= ADDR_POOL_USAGE && word_addr < ADDR_PORT_COUNT) begin
      if (32'(usage_vrf) < NUM_VRF && 32'(usage_pool) < NUM_POOLS) begin
        dec_mapped = 1'b1;
        dec_rdata  = usage_rdata;
      end
    end else if (word_addr[15:5] == ADDR_PORT_COUNT[15:5]) begin
      if (32'(count_port) < NUM_PORTS) begin
        dec_mapped   = 1'b1;
        dec_writable = 1'b1;
        dec_target   = word_addr[2] ? REG_HITS : REG_LOOKUPS;
        dec_rdata    = word_addr[2] ? hit_rdata : lookup_rdata;
      end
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
    end else if (word_addr == ADDR_RPF_FAIL) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_RPF_FAIL;
      dec_rdata    = rpf_fail_count;
    end else if (word_addr[15:5] == ADDR_POOL_FREE[15:5]) begin
      if (32'(stat_pool) < NUM_POOLS) begin
        dec_mapped = 1'b1;
        dec_rdata  = free_rdata;
      end
    end else if (word_addr[15:5] == ADDR_POOL_LIVE[15:5]) begin
      if (32'(stat_pool) < NUM_POOLS) begin
        dec_mapped = 1'b1;
        dec_rdata  = live_rdata;
      end
    end else if (word_addr[15:5] == ADDR_POOL_CHARGED[15:5]) begin
      if (32'(stat_pool) < NUM_POOLS) begin
        dec_mapped = 1'b1;
        dec_rdata  = charged_rdata;
      end
    end
  end

  // ===========================================================================
  // Access phase state
  // ===========================================================================

  reg_target_e                 acc_target_q;
  logic                        acc_error_q;
  logic                        acc_pslverr_q;
  logic        [         31:0] acc_rdata_q;
  logic        [    VRF_W-1:0] acc_vrf_q;
  logic        [POOL_ID_W-1:0] acc_pool_q;
  logic        [   PORT_W-1:0] acc_port_q;
  logic        [          1:0] acc_sts_q;
  logic                        dec_error;
  logic                        acc_nh_wait;
  logic                        write_fire;
  logic        [         31:0] write_data;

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

  // Slave error is registered so that no input reaches an output in the same
  // cycle. An errored access never waits, so it is high for exactly the access
  // phase that follows the setup.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_pslverr_q <= 1'b0;
    end else begin
      acc_pslverr_q <= apb_setup && dec_error;
    end
  end

  always_ff @(posedge clk) begin
    if (apb_setup) begin
      acc_rdata_q <= dec_error ? '0 : dec_rdata;
      acc_vrf_q   <= limit_vrf;
      acc_pool_q  <= limit_pool;
      acc_port_q  <= word_addr[15:4] == ADDR_PORT_WEIGHT[15:4] ? weight_port : count_port;
      acc_sts_q   <= word_addr[3:2];
    end
  end

  // Ready is held low while the core is in reset, so no transfer completes
  // against registers that are held in reset
  assign acc_nh_wait = acc_target_q == REG_NH_PORT_DATA && !nh_done;
  assign apb_pready  = rst_n && !acc_nh_wait;
  assign apb_pslverr = acc_pslverr_q;
  assign apb_prdata  = acc_target_q == REG_NH_PORT_DATA ? 32'(nh_rdata) : acc_rdata_q;

  // Writes land at the end of the access phase
  assign write_fire  = apb_access && apb_pwrite && apb_pready && !acc_error_q;
  assign write_data  = apb_pwdata;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrf_enable_q  <= VRF_PRESENT;
      rpf_strict_q  <= '0;
      merge_share_q <= SHARE_W'(DEFAULT_MERGE_SHARE);
      nh_addr_q     <= '0;
    end else if (write_fire) begin
      case (acc_target_q)
        REG_VRF_ENABLE: begin
          vrf_enable_q <= apply_strobe(32'(vrf_enable_q), write_data, apb_pstrb) [MAX_VRF-1:0] & VRF_PRESENT;
        end
        REG_RPF_STRICT: begin
          rpf_strict_q <= apply_strobe(32'(rpf_strict_q), write_data, apb_pstrb) [MAX_VRF-1:0] & VRF_PRESENT;
        end
        REG_MERGE_SHARE: begin
          merge_share_q <= apply_strobe(32'(merge_share_q), write_data, apb_pstrb) [SHARE_W-1:0];
        end
        REG_NH_PORT_ADDR: begin
          nh_addr_q <= apply_strobe(32'(nh_addr_q), write_data, apb_pstrb) [NH_ADDR_W-1:0];
        end
        default: ;
      endcase
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_weight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_weight_q[p] <= WEIGHT_W'(DEFAULT_WEIGHT);
      end else if (write_fire && acc_target_q == REG_PORT_WEIGHT && acc_port_q == PORT_W'(p)) begin
        port_weight_q[p] <= apply_strobe(32'(port_weight_q[p]), write_data, apb_pstrb) [WEIGHT_W-1:0];
      end
    end
  end

  for (genvar v = 0; v < NUM_VRF; v++) begin : g_limit_vrf
    for (genvar k = 0; k < NUM_POOLS; k++) begin : g_limit_pool
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pool_limit_q[v][k] <= {POOL_SIZE[k], LIMIT_W'(0)};
        end else if (write_fire && acc_target_q == REG_POOL_LIMIT && acc_vrf_q == VRF_W'(v) &&
                     acc_pool_q == POOL_ID_W'(k)) begin
          pool_limit_q[v][k] <= apply_strobe(pool_limit_q[v][k], write_data, apb_pstrb);
        end
      end
    end
  end

  // Configuration output, absent VRFs and ports at fixed values
  always_comb begin
    cfg             = '0;
    cfg.vrf_enable  = vrf_enable_q;
    cfg.rpf_strict  = rpf_strict_q;
    cfg.merge_share = merge_share_q;
    for (int p = 0; p < MAX_PORTS; p++) begin
      cfg.port_weight[p] = (p < NUM_PORTS) ? port_weight_q[p] : WEIGHT_W'(DEFAULT_WEIGHT);
    end
    for (int v = 0; v < MAX_VRF; v++) begin
      for (int k = 0; k < NUM_POOLS; k++) begin
        if (v < NUM_VRF) begin
          cfg.pool_min[v][k] = WORDS_W'(pool_limit_q[v][k][LIMIT_W-1:0]);
          cfg.pool_max[v][k] = WORDS_W'(pool_limit_q[v][k][2*LIMIT_W-1:LIMIT_W]);
        end else begin
          cfg.pool_min[v][k] = '0;
          cfg.pool_max[v][k] = WORDS_W'(POOL_SIZE[k]);
        end
      end
    end
  end

  // ===========================================================================
  // Next-hop-to-port table access
  // ===========================================================================

  if (RPF) begin : g_nhport
    chn_regs_nhport u_nhport (
        .clk                  (clk),
        .rst_n                (rst_n),
        .access_start         (apb_setup && !dec_error && dec_target == REG_NH_PORT_DATA),
        .access_write         (apb_pwrite),
        .access_strobe        (apb_pstrb[1:0]),
        .access_wdata         (apb_pwdata[NH_PORT_W-1:0]),
        .access_phase         (apb_access),
        .table_addr           (nh_addr_q),
        .access_done          (nh_done),
        .access_rdata         (nh_rdata),
        .regs_nhport_req_valid(regs_nhport_req_valid),
        .regs_nhport_req_write(regs_nhport_req_write),
        .regs_nhport_req_addr (regs_nhport_req_addr),
        .regs_nhport_req_wdata(regs_nhport_req_wdata),
        .nhport_regs_rsp_valid(nhport_regs_rsp_valid),
        .nhport_regs_rsp_rdata(nhport_regs_rsp_rdata)
    );
  end else begin : g_no_nhport
    assign nh_done               = 1'b0;
    assign nh_rdata              = '0;
    assign regs_nhport_req_valid = 1'b0;
    assign regs_nhport_req_write = 1'b0;
    assign regs_nhport_req_addr  = '0;
    assign regs_nhport_req_wdata = '0;
  end

  // ===========================================================================
  // Event counters
  // ===========================================================================

  logic clear_merges;
  logic clear_rpf_fail;

  assign clear_merges   = write_fire && acc_target_q == REG_MERGES;
  assign clear_rpf_fail = write_fire && acc_target_q == REG_RPF_FAIL;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_count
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
      .clear    (clear_merges),
      .count    (merge_count)
  );

  chn_regs_counter #(
      .WIDTH(COUNT_W)
  ) u_rpf_fail (
      .clk      (clk),
      .rst_n    (rst_n),
      .event_inc(resolve_regs_rpf_fail),
      .clear    (clear_rpf_fail),
      .count    (rpf_fail_count)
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
