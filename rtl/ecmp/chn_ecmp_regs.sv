// =============================================================================
// chn_ecmp_regs.sv : resolver APB4 registers and counters
// =============================================================================

module chn_ecmp_regs
  import chn_pkg::apply_strobe;
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 completer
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
    output logic [    MEMBER_W-1:0]                    cfg_group_base,
    output logic [ECMP_SHARE_W-1:0]                    cfg_maint_share,
    output logic [  ECMP_PORTS-1:0][ECMP_WEIGHT_W-1:0] cfg_port_weight,

    // Events and status
    input logic         [             ECMP_PORTS-1:0] fe_regs_accept,
    input logic                                       pipe_regs_resolved,
    input logic                                       pipe_regs_unresolved,
    input logic                                       maint_init_done,
    input logic                                       maint_regs_busy,
    input logic                                       maint_regs_sts_valid,
    input ecmp_status_e                               maint_regs_sts_code,
    input logic                                       maint_regs_rewrite,
    input logic         [UNIT_COUNT_W+UNIT_SHIFT-1:0] maint_regs_free_buckets,
    input logic         [                  GROUP_W:0] maint_regs_groups
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_GROUP_BASE = 16'h0010;
  localparam logic [15:0] ADDR_MAINT_SHARE = 16'h0014;
  localparam logic [15:0] ADDR_PORT_WEIGHT = 16'h0020;
  localparam logic [15:0] ADDR_LOOKUPS = 16'h0040;
  localparam logic [15:0] ADDR_RESOLVED = 16'h0050;
  localparam logic [15:0] ADDR_UNRESOLVED = 16'h0054;
  localparam logic [15:0] ADDR_STS_COUNT = 16'h0060;
  localparam logic [15:0] ADDR_REWRITES = 16'h0080;
  localparam logic [15:0] ADDR_FREE_BUCKETS = 16'h0084;
  localparam logic [15:0] ADDR_GROUPS = 16'h0088;

  localparam logic [31:0] ID_VALUE = 32'h4543_4D50;
  localparam int unsigned TABLE_SIZE_BASE = 12;
  localparam logic [31:0] BUILD_VALUE = {20'd0, 4'($clog2(BUCKETS) - TABLE_SIZE_BASE), 4'd0, 4'(ECMP_PORTS)};
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned GROUP_ALIGN_W = GROUP_W;

  // Counters in one array: lookups per port, results, status codes, rewrites
  localparam int unsigned CNT_LOOKUPS = 0;
  localparam int unsigned CNT_RESOLVED = ECMP_PORTS;
  localparam int unsigned CNT_UNRESOLVED = ECMP_PORTS + 1;
  localparam int unsigned CNT_STS = ECMP_PORTS + 2;
  localparam int unsigned CNT_REWRITES = CNT_STS + ECMP_STATUS_CODES;
  localparam int unsigned COUNTERS = CNT_REWRITES + 1;
  localparam int unsigned COUNTER_ID_W = $clog2(COUNTERS);

  typedef enum logic [1:0] {
    REG_NONE,
    REG_CONFIG,
    REG_COUNTER
  } reg_target_e;

  typedef enum logic [1:0] {
    CFG_GROUP_BASE,
    CFG_MAINT_SHARE,
    CFG_PORT_WEIGHT
  } config_id_e;

  // ===========================================================================
  // Register storage
  // ===========================================================================

  logic [    MEMBER_W-1:0]                    group_base_q;
  logic [ECMP_SHARE_W-1:0]                    maint_share_q;
  logic [  ECMP_PORTS-1:0][ECMP_WEIGHT_W-1:0] port_weight_q;
  logic [    COUNTERS-1:0][      COUNT_W-1:0] counter_value;

  // ===========================================================================
  // Address decode in the setup phase
  // ===========================================================================

  logic                                       apb_setup;
  logic                                       apb_access;
  logic [            15:0]                    word_addr;
  logic [ ECMP_PORT_W-1:0]                    addr_port;
  logic [             2:0]                    addr_code;

  assign apb_setup  = apb_psel && !apb_penable;
  assign apb_access = apb_psel && apb_penable;
  assign word_addr  = {apb_paddr[15:2], 2'b00};
  assign addr_port  = word_addr[3:2];
  assign addr_code  = word_addr[4:2];

  reg_target_e                    dec_target;
  config_id_e                     dec_config;
  logic        [COUNTER_ID_W-1:0] dec_counter;
  logic                           dec_mapped;
  logic                           dec_writable;
  logic                           dec_illegal;
  logic        [            31:0] dec_rdata;
  // Bits above the widest field are reserved and never stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [            31:0] dec_wdata;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    dec_target   = REG_NONE;
    dec_config   = CFG_GROUP_BASE;
    dec_counter  = '0;
    dec_mapped   = 1'b0;
    dec_writable = 1'b0;
    dec_illegal  = 1'b0;
    dec_rdata    = '0;
    dec_wdata    = '0;

    if (word_addr == ADDR_ID) begin
      dec_mapped = 1'b1;
      dec_rdata  = ID_VALUE;
    end else if (word_addr == ADDR_BUILD) begin
      dec_mapped = 1'b1;
      dec_rdata  = BUILD_VALUE;
    end else if (word_addr == ADDR_STATUS) begin
      dec_mapped = 1'b1;
      dec_rdata  = {30'd0, maint_regs_busy, maint_init_done};
    end else if (word_addr == ADDR_GROUP_BASE) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_CONFIG;
      dec_config   = CFG_GROUP_BASE;
      dec_rdata    = 32'(group_base_q);
      dec_wdata    = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb);
      dec_illegal  = dec_wdata[GROUP_ALIGN_W-1:0] != '0;
    end else if (word_addr == ADDR_MAINT_SHARE) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_CONFIG;
      dec_config   = CFG_MAINT_SHARE;
      dec_rdata    = 32'(maint_share_q);
      dec_wdata    = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb);
      dec_illegal  = dec_wdata[ECMP_SHARE_W-1:0] < ECMP_SHARE_W'(2);
    end else if (word_addr[15:4] == ADDR_PORT_WEIGHT[15:4]) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_CONFIG;
      dec_config   = CFG_PORT_WEIGHT;
      dec_rdata    = 32'(port_weight_q[addr_port]);
      dec_wdata    = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb);
      dec_illegal  = dec_wdata[ECMP_WEIGHT_W-1:0] == '0;
    end else if (word_addr[15:4] == ADDR_LOOKUPS[15:4]) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_COUNTER;
      dec_counter  = COUNTER_ID_W'(CNT_LOOKUPS) + COUNTER_ID_W'(addr_port);
    end else if (word_addr == ADDR_RESOLVED) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_COUNTER;
      dec_counter  = COUNTER_ID_W'(CNT_RESOLVED);
    end else if (word_addr == ADDR_UNRESOLVED) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_COUNTER;
      dec_counter  = COUNTER_ID_W'(CNT_UNRESOLVED);
    end else if (word_addr[15:5] == ADDR_STS_COUNT[15:5]) begin
      if (32'(addr_code) < ECMP_STATUS_CODES) begin
        dec_mapped   = 1'b1;
        dec_writable = 1'b1;
        dec_target   = REG_COUNTER;
        dec_counter  = COUNTER_ID_W'(CNT_STS) + COUNTER_ID_W'(addr_code);
      end
    end else if (word_addr == ADDR_REWRITES) begin
      dec_mapped   = 1'b1;
      dec_writable = 1'b1;
      dec_target   = REG_COUNTER;
      dec_counter  = COUNTER_ID_W'(CNT_REWRITES);
    end else if (word_addr == ADDR_FREE_BUCKETS) begin
      dec_mapped = 1'b1;
      dec_rdata  = 32'(maint_regs_free_buckets);
    end else if (word_addr == ADDR_GROUPS) begin
      dec_mapped = 1'b1;
      dec_rdata  = 32'(maint_regs_groups);
    end

    // Selected by comparison, because the counter count is not a power of two
    if (dec_target == REG_COUNTER) begin
      for (int k = 0; k < COUNTERS; k++) begin
        if (dec_counter == COUNTER_ID_W'(k)) begin
          dec_rdata = counter_value[k];
        end
      end
    end
  end

  // ===========================================================================
  // Access phase
  // ===========================================================================

  reg_target_e                    acc_target_q;
  config_id_e                     acc_config_q;
  logic        [COUNTER_ID_W-1:0] acc_counter_q;
  logic        [ ECMP_PORT_W-1:0] acc_port_q;
  logic                           acc_error_q;
  logic                           acc_pslverr_q;
  logic        [            31:0] acc_rdata_q;
  logic        [    MEMBER_W-1:0] acc_wdata_q;
  logic                           dec_error;
  logic                           write_fire;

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
      acc_config_q  <= dec_config;
      acc_counter_q <= dec_counter;
      acc_port_q    <= addr_port;
      acc_rdata_q   <= dec_error ? '0 : dec_rdata;
      acc_wdata_q   <= dec_wdata[MEMBER_W-1:0];
    end
  end

  // The access phase completes in one cycle, and a write lands at its end. Ready
  // is held low while the core is in reset, so no transfer completes then.
  assign apb_pready  = rst_n;
  assign apb_pslverr = acc_pslverr_q;
  assign apb_prdata  = acc_rdata_q;
  assign write_fire  = apb_access && apb_pwrite && !acc_error_q;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  logic config_write;

  assign config_write = write_fire && acc_target_q == REG_CONFIG;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_base_q  <= DEFAULT_GROUP_BASE;
      maint_share_q <= ECMP_SHARE_W'(DEFAULT_MAINT_SHARE);
    end else if (config_write) begin
      if (acc_config_q == CFG_GROUP_BASE) begin
        group_base_q <= acc_wdata_q[MEMBER_W-1:0];
      end
      if (acc_config_q == CFG_MAINT_SHARE) begin
        maint_share_q <= acc_wdata_q[ECMP_SHARE_W-1:0];
      end
    end
  end

  for (genvar p = 0; p < ECMP_PORTS; p++) begin : g_weight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_weight_q[p] <= ECMP_WEIGHT_W'(DEFAULT_PORT_WEIGHT);
      end else if (config_write && acc_config_q == CFG_PORT_WEIGHT && acc_port_q == ECMP_PORT_W'(p)) begin
        port_weight_q[p] <= acc_wdata_q[ECMP_WEIGHT_W-1:0];
      end
    end
  end

  assign cfg_group_base  = group_base_q;
  assign cfg_maint_share = maint_share_q;
  assign cfg_port_weight = port_weight_q;

  // ===========================================================================
  // Event counters
  // ===========================================================================

  // Any write to a counter clears it, whatever its strobes
  logic [COUNTERS-1:0] counter_event;
  logic [COUNTERS-1:0] counter_clear;

  always_comb begin
    counter_event = '0;
    for (int p = 0; p < ECMP_PORTS; p++) begin
      counter_event[CNT_LOOKUPS+p] = fe_regs_accept[p];
    end
    counter_event[CNT_RESOLVED]   = pipe_regs_resolved;
    counter_event[CNT_UNRESOLVED] = pipe_regs_unresolved;
    for (int c = 0; c < ECMP_STATUS_CODES; c++) begin
      counter_event[CNT_STS+c] = maint_regs_sts_valid && maint_regs_sts_code == ecmp_status_e'(c);
    end
    counter_event[CNT_REWRITES] = maint_regs_rewrite;
  end

  for (genvar k = 0; k < COUNTERS; k++) begin : g_counter
    assign counter_clear[k] = write_fire && acc_target_q == REG_COUNTER && acc_counter_q == COUNTER_ID_W'(k);

    chn_regs_counter #(
        .WIDTH(COUNT_W)
    ) u_counter (
        .clk      (clk),
        .rst_n    (rst_n),
        .event_inc(counter_event[k]),
        .clear    (counter_clear[k]),
        .count    (counter_value[k])
    );
  end

endmodule
