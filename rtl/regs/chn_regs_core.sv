// =============================================================================
// chn_regs_core.sv : register block core shared by the LPM engines
// =============================================================================

module chn_regs_core
  import chn_pkg::MAX_VRF;
  import chn_pkg::PORT_W;
  import chn_pkg::DELTA_IDX_W;
  import chn_pkg::DEFAULT_MERGE_SHARE;
  import chn_pkg::DEFAULT_WEIGHT;
  import chn_pkg::status_e;
  import chn_pkg::apply_strobe;
#(
    // Engine register targets, the all-zero value being none
    parameter type                map_target_t  = logic             [2:0],
    parameter int unsigned        NUM_PORTS     = 4,
    parameter int unsigned        NUM_VRF       = 16,
    parameter int unsigned        PORT_WEIGHT_W = chn_pkg::WEIGHT_W,
    parameter int unsigned        MERGE_SHARE_W = chn_pkg::SHARE_W,
    parameter logic        [31:0] ID_VALUE      = 32'h0,
    parameter logic        [31:0] BUILD_VALUE   = 32'h0
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [15:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic        apb_pready,
    output logic        apb_pslverr,

    // Configuration common to the engines
    output logic [      MAX_VRF-1:0]                    cfg_vrf_enable,
    output logic [MERGE_SHARE_W-1:0]                    cfg_merge_share,
    output logic [    NUM_PORTS-1:0][PORT_WEIGHT_W-1:0] cfg_port_weight,
    input  logic                                        init_done,

    // Events and status
    input logic    [NUM_PORTS-1:0] fe_regs_accept,
    input logic    [NUM_PORTS-1:0] resolve_regs_hit,
    input logic                    upd_regs_sts_valid,
    input status_e                 upd_regs_sts_code,
    input logic                    merge_regs_done,
    input logic    [DELTA_IDX_W:0] delta_regs_occupancy,

    // Engine registers, decoded in the setup phase beside the common ones
    output logic               map_setup,
    output logic        [15:0] map_word_addr,
    input  map_target_t        map_dec_target,
    input  logic               map_dec_mapped,
    input  logic               map_dec_writable,
    input  logic               map_dec_illegal,
    input  logic        [31:0] map_dec_rdata,
    output map_target_t        map_target,
    output logic               map_write,
    input  logic               map_wait,
    input  logic               map_late,
    input  logic        [31:0] map_late_rdata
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
  localparam logic [15:0] ADDR_PORT_COUNT = 16'h0500;
  localparam logic [15:0] ADDR_STS_OK = 16'h0540;
  localparam logic [15:0] ADDR_STS_MALFORMED = 16'h054C;
  localparam logic [15:0] ADDR_MERGES = 16'h0550;
  localparam logic [15:0] ADDR_DELTA_OCC = 16'h0554;
  localparam logic [15:0] ADDR_DELTA_PEAK = 16'h0558;

  localparam int unsigned OCC_W = DELTA_IDX_W + 1;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned NUM_STS = 4;

  localparam logic [MAX_VRF-1:0] VRF_PRESENT = MAX_VRF'((64'd1 << NUM_VRF) - 64'd1);

  typedef enum logic [3:0] {
    REG_NONE,
    REG_VRF_ENABLE,
    REG_MERGE_SHARE,
    REG_PORT_WEIGHT,
    REG_LOOKUPS,
    REG_HITS,
    REG_STS_COUNT,
    REG_MERGES,
    REG_DELTA_PEAK
  } reg_target_e;

  typedef struct packed {
    reg_target_e common;
    map_target_t map;
  } target_t;

  // ===========================================================================
  // Register storage
  // ===========================================================================

  logic [      MAX_VRF-1:0]                    vrf_enable_q;
  logic [MERGE_SHARE_W-1:0]                    merge_share_q;
  logic [    NUM_PORTS-1:0][PORT_WEIGHT_W-1:0] port_weight_q;

  logic [    NUM_PORTS-1:0][      COUNT_W-1:0] lookup_count;
  logic [    NUM_PORTS-1:0][      COUNT_W-1:0] hit_count;
  logic [      NUM_STS-1:0][      COUNT_W-1:0] sts_count;
  logic [      COUNT_W-1:0]                    merge_count;
  logic [        OCC_W-1:0]                    delta_peak_q;

  // ===========================================================================
  // Address decode in the setup phase
  // ===========================================================================

  logic                                        apb_setup;
  logic [             15:0]                    word_addr;
  logic [       PORT_W-1:0]                    weight_port;
  logic [       PORT_W-1:0]                    count_port;

  assign weight_port = word_addr[3:2];
  assign count_port  = word_addr[4:3];

  reg_target_e        dec_target;
  logic               dec_mapped;
  logic               dec_writable;
  logic               dec_illegal;
  logic        [31:0] dec_rdata;
  // Only the field of the register written is judged
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [31:0] write_value;
  /* verilator lint_on UNUSEDSIGNAL */

  // Indexed registers, selected by comparison because the port count need not
  // be a power of two
  logic        [31:0] weight_rdata;
  logic        [31:0] lookup_rdata;
  logic        [31:0] hit_rdata;

  always_comb begin
    weight_rdata = '0;
    lookup_rdata = '0;
    hit_rdata    = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (weight_port == PORT_W'(p)) begin
        weight_rdata = 32'(port_weight_q[p]);
      end
      if (count_port == PORT_W'(p)) begin
        lookup_rdata = lookup_count[p];
        hit_rdata    = hit_count[p];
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
      write_value  = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb);
      dec_illegal  = write_value[MERGE_SHARE_W-1:0] < MERGE_SHARE_W'(2);
    end else if (word_addr[15:4] == ADDR_PORT_WEIGHT[15:4]) begin
      if (32'(weight_port) < NUM_PORTS) begin
        dec_mapped   = 1'b1;
        dec_writable = 1'b1;
        dec_target   = REG_PORT_WEIGHT;
        dec_rdata    = weight_rdata;
        write_value  = apply_strobe(dec_rdata, apb_pwdata, apb_pstrb);
        dec_illegal  = write_value[PORT_WEIGHT_W-1:0] == '0;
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
    end
  end

  // ===========================================================================
  // Access phase
  // ===========================================================================

  // The engine's offsets never meet the common ones, so at most one side
  // decodes an address and the two are merged by OR.
  target_t              access_dec_target;
  target_t              acc_target;
  logic                 write_fire;
  logic    [PORT_W-1:0] acc_port_q;
  logic    [       1:0] acc_sts_q;

  assign access_dec_target.common = dec_target;
  assign access_dec_target.map    = map_dec_target;

  chn_regs_access #(
      .target_t(target_t)
  ) u_access (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_psel         (apb_psel),
      .apb_penable      (apb_penable),
      .apb_pwrite       (apb_pwrite),
      .apb_paddr        (apb_paddr),
      .apb_prdata       (apb_prdata),
      .apb_pready       (apb_pready),
      .apb_pslverr      (apb_pslverr),
      .access_setup     (apb_setup),
      .access_word_addr (word_addr),
      .dec_target       (access_dec_target),
      .dec_mapped       (dec_mapped || map_dec_mapped),
      .dec_writable     (dec_writable || map_dec_writable),
      .dec_illegal      (dec_illegal || map_dec_illegal),
      .dec_rdata        (dec_rdata | map_dec_rdata),
      .access_target    (acc_target),
      .access_write     (write_fire),
      .access_wait      (map_wait),
      .access_late      (map_late),
      .access_late_rdata(map_late_rdata)
  );

  always_ff @(posedge clk) begin
    if (apb_setup) begin
      acc_port_q <= word_addr[15:4] == ADDR_PORT_WEIGHT[15:4] ? weight_port : count_port;
      acc_sts_q  <= word_addr[3:2];
    end
  end

  assign map_setup     = apb_setup;
  assign map_word_addr = word_addr;
  assign map_target    = acc_target.map;
  assign map_write     = write_fire;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrf_enable_q  <= VRF_PRESENT;
      merge_share_q <= MERGE_SHARE_W'(DEFAULT_MERGE_SHARE);
    end else if (write_fire) begin
      case (acc_target.common)
        REG_VRF_ENABLE: begin
          vrf_enable_q <= apply_strobe(32'(vrf_enable_q), apb_pwdata, apb_pstrb) [MAX_VRF-1:0] & VRF_PRESENT;
        end
        REG_MERGE_SHARE: begin
          merge_share_q <= apply_strobe(32'(merge_share_q), apb_pwdata, apb_pstrb) [MERGE_SHARE_W-1:0];
        end
        default: ;
      endcase
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_weight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_weight_q[p] <= PORT_WEIGHT_W'(DEFAULT_WEIGHT);
      end else if (write_fire && acc_target.common == REG_PORT_WEIGHT && acc_port_q == PORT_W'(p)) begin
        port_weight_q[p] <= apply_strobe(32'(port_weight_q[p]), apb_pwdata, apb_pstrb) [PORT_WEIGHT_W-1:0];
      end
    end
  end

  assign cfg_vrf_enable  = vrf_enable_q;
  assign cfg_merge_share = merge_share_q;
  assign cfg_port_weight = port_weight_q;

  // ===========================================================================
  // Event counters
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_count
    chn_regs_counter #(
        .WIDTH(COUNT_W)
    ) u_lookups (
        .clk      (clk),
        .rst_n    (rst_n),
        .event_inc(fe_regs_accept[p]),
        .clear    (write_fire && acc_target.common == REG_LOOKUPS && acc_port_q == PORT_W'(p)),
        .count    (lookup_count[p])
    );

    chn_regs_counter #(
        .WIDTH(COUNT_W)
    ) u_hits (
        .clk      (clk),
        .rst_n    (rst_n),
        .event_inc(resolve_regs_hit[p]),
        .clear    (write_fire && acc_target.common == REG_HITS && acc_port_q == PORT_W'(p)),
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
        .clear    (write_fire && acc_target.common == REG_STS_COUNT && acc_sts_q == 2'(s)),
        .count    (sts_count[s])
    );
  end

  chn_regs_counter #(
      .WIDTH(COUNT_W)
  ) u_merges (
      .clk      (clk),
      .rst_n    (rst_n),
      .event_inc(merge_regs_done),
      .clear    (write_fire && acc_target.common == REG_MERGES),
      .count    (merge_count)
  );

  // Peak occupancy, a write restarts it from the current value
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_peak_q <= '0;
    end else if (write_fire && acc_target.common == REG_DELTA_PEAK) begin
      delta_peak_q <= delta_regs_occupancy;
    end else if (delta_regs_occupancy > delta_peak_q) begin
      delta_peak_q <= delta_regs_occupancy;
    end
  end

endmodule
