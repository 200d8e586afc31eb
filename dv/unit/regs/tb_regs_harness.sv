// =============================================================================
// tb_regs_harness.sv : register file stimulus, map model and checks
// =============================================================================

`timescale 1ns / 1ps

module tb_regs_harness
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter bit          RPF       = 1'b0,
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned LF1_WORDS = 16384,
    parameter int unsigned C2_WORDS  = 16384,
    parameter int unsigned LF2_WORDS = 32768,
    parameter int unsigned C3_WORDS  = 16384,
    parameter int unsigned LF3_WORDS = 16384,
    parameter int unsigned SEED      = 1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam string BUILD = RPF ? "rpf2" : "lpm4";
  localparam int unsigned POOL_SIZE[NUM_POOLS] = '{LF1_WORDS, C2_WORDS, LF2_WORDS, C3_WORDS, LF3_WORDS};
  localparam int unsigned NUM_STS = 4;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic                                                    rst_n;
  logic                                                    apb_psel;
  logic                                                    apb_penable;
  logic                                                    apb_pwrite;
  logic        [         15:0]                             apb_paddr;
  logic        [         31:0]                             apb_pwdata;
  logic        [          3:0]                             apb_pstrb;
  logic        [          2:0]                             apb_pprot;
  logic        [         31:0]                             apb_prdata;
  logic                                                    apb_pready;
  logic                                                    apb_pslverr;
  config_t                                                 cfg;
  logic                                                    init_done;
  logic                                                    regs_nhport_req_valid;
  logic                                                    regs_nhport_req_write;
  logic        [         13:0]                             regs_nhport_req_addr;
  logic        [NH_PORT_W-1:0]                             regs_nhport_req_wdata;
  logic                                                    nhport_regs_rsp_valid;
  logic        [NH_PORT_W-1:0]                             nhport_regs_rsp_rdata;
  logic        [MAX_PORTS-1:0]                             fe_regs_accept;
  logic        [MAX_PORTS-1:0]                             resolve_regs_hit;
  logic                                                    resolve_regs_rpf_fail;
  logic                                                    upd_regs_sts_valid;
  status_e                                                 upd_regs_sts_code;
  logic                                                    merge_regs_done;
  logic        [DELTA_IDX_W:0]                             delta_regs_occupancy;
  logic        [  MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_live;
  logic        [  MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] alloc_regs_vrf_charged;
  pool_words_t                                             alloc_regs_pool_free;
  pool_words_t                                             alloc_regs_pool_live;
  pool_words_t                                             alloc_regs_pool_charged;

  chn_regs #(
      .NUM_PORTS(NUM_PORTS),
      .RPF      (RPF),
      .NUM_VRF  (NUM_VRF),
      .LF1_WORDS(LF1_WORDS),
      .C2_WORDS (C2_WORDS),
      .LF2_WORDS(LF2_WORDS),
      .C3_WORDS (C3_WORDS),
      .LF3_WORDS(LF3_WORDS)
  ) u_dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .apb_psel               (apb_psel),
      .apb_penable            (apb_penable),
      .apb_pwrite             (apb_pwrite),
      .apb_paddr              (apb_paddr),
      .apb_pwdata             (apb_pwdata),
      .apb_pstrb              (apb_pstrb),
      .apb_pprot              (apb_pprot),
      .apb_prdata             (apb_prdata),
      .apb_pready             (apb_pready),
      .apb_pslverr            (apb_pslverr),
      .cfg                    (cfg),
      .init_done              (init_done),
      .regs_nhport_req_valid  (regs_nhport_req_valid),
      .regs_nhport_req_write  (regs_nhport_req_write),
      .regs_nhport_req_addr   (regs_nhport_req_addr),
      .regs_nhport_req_wdata  (regs_nhport_req_wdata),
      .nhport_regs_rsp_valid  (nhport_regs_rsp_valid),
      .nhport_regs_rsp_rdata  (nhport_regs_rsp_rdata),
      .fe_regs_accept         (fe_regs_accept),
      .resolve_regs_hit       (resolve_regs_hit),
      .resolve_regs_rpf_fail  (resolve_regs_rpf_fail),
      .upd_regs_sts_valid     (upd_regs_sts_valid),
      .upd_regs_sts_code      (upd_regs_sts_code),
      .merge_regs_done        (merge_regs_done),
      .delta_regs_occupancy   (delta_regs_occupancy),
      .alloc_regs_vrf_live    (alloc_regs_vrf_live),
      .alloc_regs_vrf_charged (alloc_regs_vrf_charged),
      .alloc_regs_pool_free   (alloc_regs_pool_free),
      .alloc_regs_pool_live   (alloc_regs_pool_live),
      .alloc_regs_pool_charged(alloc_regs_pool_charged)
  );

  // ===========================================================================
  // Register map model
  // ===========================================================================

  typedef enum {
    K_UNMAPPED,
    K_RO,
    K_RW,
    K_COUNTER,
    K_PEAK,
    K_NH_DATA
  } kind_e;

  logic   [15:0] m_vrf_enable;
  logic   [15:0] m_rpf_strict;
  logic   [ 4:0] m_merge_share;
  logic   [ 7:0] m_weight      [MAX_PORTS];
  logic   [13:0] m_nh_addr;
  logic   [31:0] m_limit       [  MAX_VRF] [NUM_POOLS];
  longint        m_lookups     [MAX_PORTS];
  longint        m_hits        [MAX_PORTS];
  longint        m_sts         [  NUM_STS];
  longint        m_merges;
  longint        m_rpf_fail;
  int            m_peak;
  logic   [ 8:0] m_table       [int];
  logic   [ 8:0] nh_expected;

  logic   [15:0] present_mask;

  function automatic logic [31:0] strobed(input logic [31:0] old_value, input logic [31:0] new_value,
                                          input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

  function automatic void model_reset();
    present_mask  = 16'((32'd1 << NUM_VRF) - 1);
    m_vrf_enable  = present_mask;
    m_rpf_strict  = '0;
    m_merge_share = 5'd8;
    m_nh_addr     = '0;
    m_merges      = 0;
    m_rpf_fail    = 0;
    m_peak        = 0;
    for (int p = 0; p < MAX_PORTS; p++) begin
      m_weight[p]  = 8'd1;
      m_lookups[p] = 0;
      m_hits[p]    = 0;
    end
    for (int s = 0; s < NUM_STS; s++) m_sts[s] = 0;
    for (int v = 0; v < MAX_VRF; v++) begin
      for (int k = 0; k < NUM_POOLS; k++) begin
        m_limit[v][k] = {16'(POOL_SIZE[k]), 16'd0};
      end
    end
  endfunction

  // Kind and current value of the register at an address
  function automatic kind_e reg_lookup(input logic [15:0] addr, output logic [31:0] value);
    int word;
    int v;
    int k;
    int p;
    word  = int'(addr) & 'hFFFC;
    value = '0;
    if (word == 'h0000) begin
      value = 32'h4348_4E4C;
      return K_RO;
    end
    if (word == 'h0004) begin
      value = (NUM_VRF << 16) | (int'(RPF) << 8) | NUM_PORTS;
      return K_RO;
    end
    if (word == 'h0008) begin
      value = 32'(init_done);
      return K_RO;
    end
    if (word == 'h0010) begin
      value = 32'(m_vrf_enable);
      return K_RW;
    end
    if (word == 'h0014) begin
      value = 32'(m_rpf_strict);
      return K_RW;
    end
    if (word == 'h0018) begin
      value = 32'(m_merge_share);
      return K_RW;
    end
    if (word >= 'h0020 && word < 'h0030) begin
      p = (word - 'h0020) / 4;
      if (p >= NUM_PORTS) return K_UNMAPPED;
      value = 32'(m_weight[p]);
      return K_RW;
    end
    if (word == 'h0040) begin
      value = 32'(m_nh_addr);
      return K_RW;
    end
    if (word == 'h0044) begin
      if (!RPF) return K_UNMAPPED;
      value = m_table.exists(m_nh_addr) ? 32'(m_table[m_nh_addr]) : 32'd0;
      return K_NH_DATA;
    end
    if (word >= 'h0100 && word < 'h0300) begin
      v = (word - 'h0100) / 'h20;
      k = ((word - 'h0100) % 'h20) / 4;
      if (v >= NUM_VRF || k >= NUM_POOLS) return K_UNMAPPED;
      value = m_limit[v][k];
      return K_RW;
    end
    if (word >= 'h0300 && word < 'h0500) begin
      v = (word - 'h0300) / 'h20;
      k = ((word - 'h0300) % 'h20) / 4;
      if (v >= NUM_VRF || k >= NUM_POOLS) return K_UNMAPPED;
      value = {alloc_regs_vrf_charged[v][k][15:0], alloc_regs_vrf_live[v][k][15:0]};
      return K_RO;
    end
    if (word >= 'h0500 && word < 'h0520) begin
      p = (word - 'h0500) / 8;
      if (p >= NUM_PORTS) return K_UNMAPPED;
      value = (word & 4) ? 32'(m_hits[p]) : 32'(m_lookups[p]);
      return K_COUNTER;
    end
    if (word >= 'h0540 && word <= 'h054C) begin
      value = 32'(m_sts[(word-'h0540)/4]);
      return K_COUNTER;
    end
    if (word == 'h0550) begin
      value = 32'(m_merges);
      return K_COUNTER;
    end
    if (word == 'h0554) begin
      value = 32'(delta_regs_occupancy);
      return K_RO;
    end
    if (word == 'h0558) begin
      value = m_peak;
      return K_PEAK;
    end
    if (word == 'h055C) begin
      value = 32'(m_rpf_fail);
      return K_COUNTER;
    end
    for (int group = 0; group < 3; group++) begin
      if (word >= 'h0560 + 'h20 * group && word < 'h0560 + 'h20 * group + 4 * NUM_POOLS) begin
        k = (word - 'h0560 - 'h20 * group) / 4;
        case (group)
          0: value = 32'(alloc_regs_pool_free[k]);
          1: value = 32'(alloc_regs_pool_live[k]);
          default: value = 32'(alloc_regs_pool_charged[k]);
        endcase
        return K_RO;
      end
    end
    return K_UNMAPPED;
  endfunction

  // Expected error and effect of a write
  function automatic bit model_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strobe);
    logic  [31:0] old_value;
    logic  [31:0] new_value;
    kind_e        kind;
    int           word;
    int           v;
    int           k;
    int           p;
    word      = int'(addr) & 'hFFFC;
    kind      = reg_lookup(addr, old_value);
    new_value = strobed(old_value, data, strobe);
    case (kind)
      K_UNMAPPED, K_RO: return 1'b1;
      K_COUNTER: begin
        if (word >= 'h0500 && word < 'h0520) begin
          p = (word - 'h0500) / 8;
          if (word & 4) m_hits[p] = 0;
          else m_lookups[p] = 0;
        end else if (word >= 'h0540 && word <= 'h054C) begin
          m_sts[(word-'h0540)/4] = 0;
        end else if (word == 'h0550) begin
          m_merges = 0;
        end else begin
          m_rpf_fail = 0;
        end
        return 1'b0;
      end
      K_PEAK: begin
        m_peak = int'(delta_regs_occupancy);
        return 1'b0;
      end
      K_NH_DATA: begin
        nh_expected = new_value[8:0];
        return 1'b0;
      end
      default: ;
    endcase
    if (word == 'h0010) m_vrf_enable = new_value[15:0] & present_mask;
    else if (word == 'h0014) m_rpf_strict = new_value[15:0] & present_mask;
    else if (word == 'h0018) begin
      if (new_value[4:0] < 2) return 1'b1;
      m_merge_share = new_value[4:0];
    end else if (word >= 'h0020 && word < 'h0030) begin
      if (new_value[7:0] == 0) return 1'b1;
      m_weight[(word-'h0020)/4] = new_value[7:0];
    end else if (word == 'h0040) m_nh_addr = new_value[13:0];
    else begin
      v = (word - 'h0100) / 'h20;
      k = ((word - 'h0100) % 'h20) / 4;
      m_limit[v][k] = new_value;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", BUILD, what);
    end
  endfunction

  function automatic bit cfg_matches();
    bit ok;
    ok = cfg.vrf_enable == m_vrf_enable && cfg.rpf_strict == m_rpf_strict && cfg.merge_share == m_merge_share;
    for (int p = 0; p < MAX_PORTS; p++) begin
      ok &= cfg.port_weight[p] == (p < NUM_PORTS ? m_weight[p] : 8'd1);
    end
    for (int v = 0; v < MAX_VRF; v++) begin
      for (int k = 0; k < NUM_POOLS; k++) begin
        ok &= cfg.pool_min[v][k] == WORDS_W'(m_limit[v][k][15:0]);
        ok &= cfg.pool_max[v][k] == WORDS_W'(m_limit[v][k][31:16]);
      end
    end
    return ok;
  endfunction

  // ===========================================================================
  // APB master
  // ===========================================================================

  int last_waits;

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strobe, output logic [31:0] rdata, output bit error);
    @(posedge clk);
    #1;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = write ? strobe : 4'b0000;
    apb_pprot   = 3'($urandom);
    @(posedge clk);
    #1;
    apb_penable = 1'b1;
    last_waits  = 0;
    @(negedge clk);
    while (!apb_pready) begin
      last_waits++;
      @(negedge clk);
    end
    rdata = apb_prdata;
    error = apb_pslverr;
    @(posedge clk);
    #1;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_paddr   = 16'($urandom);
    apb_pwdata  = $urandom;
  endtask

  task automatic reg_read(input logic [15:0] addr, input string what);
    logic  [31:0] expected;
    logic  [31:0] rdata;
    bit           error;
    kind_e        kind;
    kind = reg_lookup(addr, expected);
    apb_transfer(1'b0, addr, '0, '0, rdata, error);
    if (kind == K_UNMAPPED) begin
      check(error, $sformatf("%s: read of unmapped %h gave no pslverr", what, addr));
    end else begin
      check(!error && rdata == expected, $sformatf(
            "%s: read %h = %h err %b, expected %h", what, addr, rdata, error, expected));
    end
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strobe,
                           input string what);
    logic [31:0] rdata;
    bit          error;
    bit          expected_error;
    expected_error = model_write(addr, data, strobe);
    apb_transfer(1'b1, addr, data, strobe, rdata, error);
    check(error == expected_error, $sformatf(
          "%s: write %h data %h strobe %b pslverr %b, expected %b", what, addr, data, strobe, error, expected_error));
  endtask

  // Every word address of the map and the ones around it
  task automatic read_all(input string what);
    for (int word = 0; word < 'h0600; word += 4) begin
      reg_read(16'(word), what);
    end
  endtask

  // ===========================================================================
  // Next-hop-to-port table responder
  // ===========================================================================

  int unsigned nh_latency_max;
  int unsigned nh_requests;

  initial begin
    nhport_regs_rsp_valid = 1'b0;
    nhport_regs_rsp_rdata = '0;
    forever begin
      @(posedge clk);
      #1;
      nhport_regs_rsp_valid = 1'b0;
      if (regs_nhport_req_valid && rst_n) begin
        repeat ($urandom_range(
            0, nh_latency_max
        )) begin
          @(posedge clk);
          #1;
        end
        nhport_regs_rsp_valid = 1'b1;
        nhport_regs_rsp_rdata = 9'($urandom);
        nh_requests++;
        if (regs_nhport_req_write) begin
          m_table[regs_nhport_req_addr] = regs_nhport_req_wdata;
        end else if (m_table.exists(regs_nhport_req_addr)) begin
          nhport_regs_rsp_rdata = m_table[regs_nhport_req_addr];
        end else begin
          nhport_regs_rsp_rdata = '0;
        end
      end
    end
  end

  // ===========================================================================
  // Event sources
  // ===========================================================================

  bit events_on;

  task automatic drive_events(input int unsigned cycles);
    events_on = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      #1;
      fe_regs_accept        = 4'($urandom);
      resolve_regs_hit      = 4'($urandom);
      resolve_regs_rpf_fail = 1'($urandom);
      upd_regs_sts_valid    = 1'($urandom);
      upd_regs_sts_code     = status_e'($urandom_range(0, 3));
      merge_regs_done       = 1'($urandom);
      delta_regs_occupancy  = 9'($urandom_range(0, 256));
      for (int p = 0; p < NUM_PORTS; p++) begin
        m_lookups[p] += fe_regs_accept[p];
        m_hits[p] += resolve_regs_hit[p];
      end
      if (upd_regs_sts_valid) m_sts[upd_regs_sts_code]++;
      m_merges += merge_regs_done;
      m_rpf_fail += resolve_regs_rpf_fail;
      if (int'(delta_regs_occupancy) > m_peak) m_peak = int'(delta_regs_occupancy);
    end
    @(posedge clk);
    #1;
    events_quiet();
    events_on = 1'b0;
  endtask

  function automatic void events_quiet();
    fe_regs_accept        = '0;
    resolve_regs_hit      = '0;
    resolve_regs_rpf_fail = 1'b0;
    upd_regs_sts_valid    = 1'b0;
    merge_regs_done       = 1'b0;
  endfunction

  function automatic void randomize_status();
    for (int v = 0; v < MAX_VRF; v++) begin
      for (int k = 0; k < NUM_POOLS; k++) begin
        alloc_regs_vrf_live[v][k]    = WORDS_W'($urandom);
        alloc_regs_vrf_charged[v][k] = WORDS_W'($urandom);
      end
    end
    for (int k = 0; k < NUM_POOLS; k++) begin
      alloc_regs_pool_free[k]    = WORDS_W'($urandom);
      alloc_regs_pool_live[k]    = WORDS_W'($urandom);
      alloc_regs_pool_charged[k] = WORDS_W'($urandom);
    end
  endfunction

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    logic  [31:0] rdata;
    logic  [31:0] value;
    logic  [ 3:0] strobe;
    logic  [15:0] addr;
    bit           error;
    kind_e        kind;

    done           = 1'b0;
    passed         = 0;
    failed         = 0;
    nh_latency_max = 4;
    nh_requests    = 0;
    void'($urandom(SEED));
    rst_n                = 1'b0;
    init_done            = 1'b0;
    apb_psel             = 1'b0;
    apb_penable          = 1'b0;
    apb_pwrite           = 1'b0;
    apb_paddr            = '0;
    apb_pwdata           = '0;
    apb_pstrb            = '0;
    apb_pprot            = '0;
    delta_regs_occupancy = '0;
    events_quiet();
    randomize_status();
    model_reset();
    wait (start);
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Reset values, readable before initialization
    read_all("reset values");
    check(cfg_matches(), "configuration output after reset");
    init_done = 1'b1;
    reg_read(16'h0008, "init done");

    // Read-write registers with random data and full strobes
    for (int round = 0; round < 4; round++) begin
      for (int word = 0; word < 'h0300; word += 4) begin
        kind = reg_lookup(16'(word), value);
        if (kind == K_RW && word != 'h0044) begin
          value = $urandom;
          if (word == 'h0018) value[4:0] = 5'($urandom_range(2, 31));
          if (word >= 'h0020 && word < 'h0030) value[7:0] = 8'($urandom_range(1, 255));
          reg_write(16'(word), value, 4'hF, "read-write");
        end
      end
      check(cfg_matches(), "configuration output after writes");
      read_all("read back");
    end

    // Byte strobes
    for (int round = 0; round < 200; round++) begin
      do begin
        addr = 16'($urandom_range(0, 'h02FF) & 'hFFFC);
        kind = reg_lookup(addr, value);
      end while (kind != K_RW || addr == 'h0044);
      strobe = 4'($urandom);
      value  = $urandom;
      reg_write(addr, value, strobe, "byte strobes");
      reg_read(addr, "byte strobes");
    end
    check(cfg_matches(), "configuration output after strobed writes");

    // Illegal values change nothing
    reg_write(16'h0018, 32'd0, 4'hF, "merge share 0");
    reg_write(16'h0018, 32'd1, 4'hF, "merge share 1");
    reg_write(16'h0018, 32'h0000_0F02, 4'hF, "merge share 2");
    reg_write(16'h0018, 32'd1, 4'h0, "merge share with no strobe");
    reg_write(16'h0018, 32'h20, 4'h1, "merge share 32");
    reg_read(16'h0018, "merge share");
    for (int p = 0; p < MAX_PORTS; p++) begin
      reg_write(16'(32'h20 + 4 * p), 32'hFFFF_FF00, 4'hF, "weight 0");
      reg_write(16'(32'h20 + 4 * p), 32'h0000_0000, 4'hE, "weight 0 on masked lane");
      reg_read(16'(32'h20 + 4 * p), "weight");
    end
    check(cfg_matches(), "configuration output after illegal writes");

    // Read-only and unmapped registers refuse writes over the whole map
    for (int word = 0; word < 'h0600; word += 4) begin
      kind = reg_lookup(16'(word), value);
      if (kind == K_RO || kind == K_UNMAPPED) begin
        reg_write(16'(word), $urandom, 4'(word / 4), "refused write");
      end
    end
    for (int bit_index = 2; bit_index < 16; bit_index++) begin
      reg_read(16'(32'd1 << bit_index), "single address bit");
    end
    reg_write(16'hFFFC, $urandom, 4'hF, "high address");
    read_all("after refused writes");
    check(cfg_matches(), "configuration output after refused writes");

    // A write takes effect in the cycle after its access phase
    reg_write(16'h0010, 32'hFFFF_FFFF, 4'hF, "vrf enable set");
    fork
      reg_write(16'h0010, 32'h0000_0000, 4'hF, "vrf enable timing");
      begin
        repeat (2) @(posedge clk);
        @(negedge clk);
        check(cfg.vrf_enable == present_mask, "vrf enable during the access phase");
        @(posedge clk);
        #1;
        check(cfg.vrf_enable == '0, "vrf enable in the cycle after the access phase");
      end
    join
    reg_write(16'h0010, 32'hFFFF_FFFF, 4'hF, "vrf enable restore");

    // Status registers follow their inputs
    for (int round = 0; round < 3; round++) begin
      randomize_status();
      for (int word = 'h0300; word < 'h0500; word += 4) reg_read(16'(word), "pool usage");
      for (int word = 'h0560; word < 'h05C0; word += 4) reg_read(16'(word), "pool totals");
    end

    // Counters count, and any write clears them
    drive_events(500);
    read_all("counters");
    for (int word = 'h0500; word < 'h0560; word += 4) begin
      kind = reg_lookup(16'(word), value);
      if (kind == K_COUNTER || kind == K_PEAK) begin
        reg_write(16'(word), $urandom, 4'($urandom), "counter clear");
      end
    end
    read_all("counters cleared");
    drive_events(300);
    read_all("counters after clear");

    // An event in the cycle of the clearing write is lost
    fork
      reg_write(16'h0550, 32'd0, 4'h0, "clear merges");
      begin
        @(posedge clk);
        @(posedge clk);
        #1;
        merge_regs_done = 1'b1;
        @(posedge clk);
        #1;
        merge_regs_done = 1'b0;
        @(posedge clk);
        #1;
        merge_regs_done = 1'b1;
        @(posedge clk);
        #1;
        merge_regs_done = 1'b0;
      end
    join
    m_merges = 1;
    reg_read(16'h0550, "event after the clearing write");

    // Peak restarts from the current occupancy
    delta_regs_occupancy = 9'd40;
    reg_write(16'h0558, 32'd0, 4'hF, "peak restart");
    reg_read(16'h0558, "peak after restart");
    delta_regs_occupancy = 9'd100;
    m_peak = 100;
    @(posedge clk);
    #1;
    delta_regs_occupancy = 9'd7;
    reg_read(16'h0558, "peak keeps the highest");
    reg_read(16'h0554, "occupancy");

    // Counters wrap at 32 bits
    force u_dut.u_core.u_merges.count = 32'hFFFF_FFFE;
    @(posedge clk);
    #1;
    release u_dut.u_core.u_merges.count;
    merge_regs_done = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    merge_regs_done = 1'b0;
    m_merges = 1;
    reg_read(16'h0550, "counter wraps");

    // Table access through NH_PORT_ADDR and NH_PORT_DATA
    if (RPF) begin
      for (int round = 0; round < 60; round++) begin
        nh_latency_max = round < 30 ? 0 : 6;
        reg_write(16'h0040, 32'($urandom_range(0, 7)), 4'hF, "table address");
        strobe = $urandom_range(0, 1) ? 4'hF : 4'($urandom);
        if ($urandom_range(0, 2) != 0) begin
          reg_write(16'h0044, $urandom, strobe, "table write");
          check((m_table.exists(m_nh_addr) ? m_table[m_nh_addr] : 9'd0) == nh_expected, $sformatf(
                "table entry %0d after write with strobe %b", m_nh_addr, strobe));
        end else begin
          reg_read(16'h0044, "table read");
        end
      end
      check(nh_requests > 60, $sformatf("table requests seen: %0d", nh_requests));
      nh_latency_max = 6;
      reg_read(16'h0044, "table wait");
      check(last_waits >= 1, $sformatf("table read had %0d wait states", last_waits));
    end else begin
      reg_write(16'h0044, $urandom, 4'hF, "table write in lpm4");
      reg_read(16'h0044, "table read in lpm4");
      check(nh_requests == 0, "no table request in lpm4");
    end

    // Reset returns every register to its reset value
    drive_events(50);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    delta_regs_occupancy = '0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    read_all("after reset");
    check(cfg_matches(), "configuration output after reset");

    done = 1'b1;
  end

endmodule
