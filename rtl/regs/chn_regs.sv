// =============================================================================
// chn_regs.sv : IPv4 register map around the shared core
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
  // Register map of the IPv4 engine's own registers
  // ===========================================================================

  localparam logic [15:0] ADDR_RPF_STRICT = 16'h0014;
  localparam logic [15:0] ADDR_NH_PORT_ADDR = 16'h0040;
  localparam logic [15:0] ADDR_NH_PORT_DATA = 16'h0044;
  localparam logic [15:0] ADDR_POOL_LIMIT = 16'h0100;
  localparam logic [15:0] ADDR_POOL_USAGE = 16'h0300;
  localparam logic [15:0] ADDR_POOL_USAGE_END = 16'h0500;
  localparam logic [15:0] ADDR_RPF_FAIL = 16'h055C;
  localparam logic [15:0] ADDR_POOL_FREE = 16'h0560;
  localparam logic [15:0] ADDR_POOL_LIVE = 16'h0580;
  localparam logic [15:0] ADDR_POOL_CHARGED = 16'h05A0;

  localparam logic [31:0] ID_VALUE = 32'h4348_4E4C;
  localparam int unsigned VRF_BLOCK_W = 5;
  localparam int unsigned POOL_BLOCK_W = 9;
  localparam int unsigned LIMIT_W = 16;
  localparam int unsigned NH_ADDR_W = 14;
  localparam int unsigned COUNT_W = 32;

  localparam logic [MAX_VRF-1:0] VRF_PRESENT = MAX_VRF'((64'd1 << NUM_VRF) - 64'd1);

  localparam logic [NUM_POOLS-1:0][LIMIT_W-1:0] POOL_SIZE = {
    LIMIT_W'(LF3_WORDS), LIMIT_W'(C3_WORDS), LIMIT_W'(LF2_WORDS), LIMIT_W'(C2_WORDS), LIMIT_W'(LF1_WORDS)
  };

  localparam logic [31:0] BUILD_VALUE = {11'd0, 5'(NUM_VRF), 7'd0, RPF, 4'd0, 4'(NUM_PORTS)};

  typedef enum logic [2:0] {
    REG_NONE,
    REG_RPF_STRICT,
    REG_NH_PORT_ADDR,
    REG_NH_PORT_DATA,
    REG_POOL_LIMIT,
    REG_RPF_FAIL
  } reg_target_e;

  // ===========================================================================
  // Shared core
  // ===========================================================================

  logic        [  MAX_VRF-1:0]               core_vrf_enable;
  logic        [  SHARE_W-1:0]               core_merge_share;
  logic        [NUM_PORTS-1:0][WEIGHT_W-1:0] core_port_weight;
  logic                                      map_setup;
  logic        [         15:0]               word_addr;
  reg_target_e                               dec_target;
  logic                                      dec_mapped;
  logic                                      dec_writable;
  logic                                      dec_illegal;
  logic        [         31:0]               dec_rdata;
  reg_target_e                               acc_target;
  logic                                      write_fire;
  logic                                      acc_nh_wait;
  logic                                      acc_nh_data;
  logic                                      nh_done;
  logic        [NH_PORT_W-1:0]               nh_rdata;

  chn_regs_core #(
      .map_target_t (reg_target_e),
      .NUM_PORTS    (NUM_PORTS),
      .NUM_VRF      (NUM_VRF),
      .PORT_WEIGHT_W(WEIGHT_W),
      .MERGE_SHARE_W(SHARE_W),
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
      .fe_regs_accept      (fe_regs_accept[NUM_PORTS-1:0]),
      .resolve_regs_hit    (resolve_regs_hit[NUM_PORTS-1:0]),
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
      .map_wait            (acc_nh_wait),
      .map_late            (acc_nh_data),
      .map_late_rdata      (32'(nh_rdata))
  );

  // ===========================================================================
  // Register storage
  // ===========================================================================

  logic [     MAX_VRF-1:0]                               rpf_strict_q;
  logic [   NH_ADDR_W-1:0]                               nh_addr_q;
  logic [     NUM_VRF-1:0][NUM_POOLS-1:0][2*LIMIT_W-1:0] pool_limit_q;
  logic [     COUNT_W-1:0]                               rpf_fail_count;

  // ===========================================================================
  // Address decode in the setup phase
  // ===========================================================================

  logic [POOL_BLOCK_W-1:2]                               limit_offset;
  logic [POOL_BLOCK_W-1:2]                               usage_offset;
  logic [       VRF_W-1:0]                               limit_vrf;
  logic [       VRF_W-1:0]                               usage_vrf;
  logic [   POOL_ID_W-1:0]                               limit_pool;
  logic [   POOL_ID_W-1:0]                               usage_pool;
  logic [   POOL_ID_W-1:0]                               stat_pool;

  assign limit_offset = word_addr[POOL_BLOCK_W-1:2] - ADDR_POOL_LIMIT[POOL_BLOCK_W-1:2];
  assign usage_offset = word_addr[POOL_BLOCK_W-1:2] - ADDR_POOL_USAGE[POOL_BLOCK_W-1:2];
  assign limit_vrf    = limit_offset[POOL_BLOCK_W-1:VRF_BLOCK_W];
  assign usage_vrf    = usage_offset[POOL_BLOCK_W-1:VRF_BLOCK_W];
  assign limit_pool   = limit_offset[VRF_BLOCK_W-1:2];
  assign usage_pool   = usage_offset[VRF_BLOCK_W-1:2];
  assign stat_pool    = word_addr[VRF_BLOCK_W-1:2];

  // Indexed registers, selected by comparison because the VRF and pool counts
  // need not be powers of two
  logic [31:0] limit_rdata;
  logic [31:0] usage_rdata;
  logic [31:0] free_rdata;
  logic [31:0] live_rdata;
  logic [31:0] charged_rdata;

  always_comb begin
    limit_rdata   = '0;
    usage_rdata   = '0;
    free_rdata    = '0;
    live_rdata    = '0;
    charged_rdata = '0;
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

    if (word_addr == ADDR_RPF_STRICT) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_RPF_STRICT;
      dec_rdata    = 32'(rpf_strict_q);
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
    end else if (word_addr >= ADDR_POOL_USAGE && word_addr < ADDR_POOL_USAGE_END) begin
      if (32'(usage_vrf) < NUM_VRF && 32'(usage_pool) < NUM_POOLS) begin
        dec_mapped = 1'b1;
        dec_rdata  = usage_rdata;
      end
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
  // Access phase
  // ===========================================================================

  logic [    VRF_W-1:0] acc_vrf_q;
  logic [POOL_ID_W-1:0] acc_pool_q;

  always_ff @(posedge clk) begin
    if (map_setup) begin
      acc_vrf_q  <= limit_vrf;
      acc_pool_q <= limit_pool;
    end
  end

  // A table access holds the access phase until it is done
  assign acc_nh_data = acc_target == REG_NH_PORT_DATA;
  assign acc_nh_wait = acc_nh_data && !nh_done;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpf_strict_q <= '0;
      nh_addr_q    <= '0;
    end else if (write_fire) begin
      case (acc_target)
        REG_RPF_STRICT: begin
          rpf_strict_q <= apply_strobe(32'(rpf_strict_q), apb_pwdata, apb_pstrb) [MAX_VRF-1:0] & VRF_PRESENT;
        end
        REG_NH_PORT_ADDR: begin
          nh_addr_q <= apply_strobe(32'(nh_addr_q), apb_pwdata, apb_pstrb) [NH_ADDR_W-1:0];
        end
        default: ;
      endcase
    end
  end

  for (genvar v = 0; v < NUM_VRF; v++) begin : g_limit_vrf
    for (genvar k = 0; k < NUM_POOLS; k++) begin : g_limit_pool
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pool_limit_q[v][k] <= {POOL_SIZE[k], LIMIT_W'(0)};
        end else if (write_fire && acc_target == REG_POOL_LIMIT && acc_vrf_q == VRF_W'(v) &&
                     acc_pool_q == POOL_ID_W'(k)) begin
          pool_limit_q[v][k] <= apply_strobe(pool_limit_q[v][k], apb_pwdata, apb_pstrb);
        end
      end
    end
  end

  // Configuration output, absent VRFs and ports at fixed values
  always_comb begin
    cfg             = '0;
    cfg.vrf_enable  = core_vrf_enable;
    cfg.rpf_strict  = rpf_strict_q;
    cfg.merge_share = core_merge_share;
    for (int p = 0; p < MAX_PORTS; p++) begin
      cfg.port_weight[p] = (p < NUM_PORTS) ? core_port_weight[p] : WEIGHT_W'(DEFAULT_WEIGHT);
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
        .access_start         (map_setup && dec_target == REG_NH_PORT_DATA),
        .access_write         (apb_pwrite),
        .access_strobe        (apb_pstrb[1:0]),
        .access_wdata         (apb_pwdata[NH_PORT_W-1:0]),
        .access_phase         (apb_psel && apb_penable),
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
  // RPF failure counter
  // ===========================================================================

  chn_regs_counter #(
      .WIDTH(COUNT_W)
  ) u_rpf_fail (
      .clk      (clk),
      .rst_n    (rst_n),
      .event_inc(resolve_regs_rpf_fail),
      .clear    (write_fire && acc_target == REG_RPF_FAIL),
      .count    (rpf_fail_count)
  );

endmodule
