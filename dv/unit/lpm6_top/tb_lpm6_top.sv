// =============================================================================
// tb_lpm6_top.sv : IPv6 engine smoke run at the reduced size
// =============================================================================

module tb;

  import chn_pkg::*;
  import chn_lpm6_pkg::*;

  localparam time CLOCK_PERIOD = 1667ps;
  localparam int unsigned WATCHDOG_CYCLES = 30000;
  localparam int unsigned INIT_BOUND = 20000;

  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_BUILD = 16'h0004;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;
  localparam logic [15:0] ADDR_MERGE_SHARE = 16'h0018;
  localparam logic [15:0] ADDR_PORT_WEIGHT = 16'h0020;
  localparam logic [15:0] ADDR_POOL_SELECT = 16'h0040;
  localparam logic [15:0] ADDR_LOOKUPS = 16'h0500;
  localparam logic [15:0] ADDR_HITS = 16'h0504;
  localparam logic [15:0] ADDR_STS_OK = 16'h0540;
  localparam logic [15:0] ADDR_MERGES = 16'h0550;
  localparam logic [15:0] ADDR_DELTA_OCC = 16'h0554;
  localparam logic [15:0] ADDR_VRF_ROUTES = 16'h0200;
  localparam int unsigned MERGE_BOUND = 16000;

  // ===========================================================================
  // Clock, reset and design
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  logic [           3:0]                lookup_req_valid;
  logic [           3:0]                lookup_req_ready;
  logic [           3:0][    VRF_W-1:0] lookup_req_vrf;
  logic [           3:0][L6_ADDR_W-1:0] lookup_req_addr;
  logic [           3:0][    TAG_W-1:0] lookup_req_tag;
  logic [           3:0]                lookup_rsp_valid;
  logic [           3:0]                lookup_rsp_hit;
  logic [           3:0][     NH_W-1:0] lookup_rsp_nh;
  logic [           3:0][ L6_LEN_W-1:0] lookup_rsp_len;
  logic [           3:0][    TAG_W-1:0] lookup_rsp_tag;
  logic [           3:0]                lookup_credit_return;
  logic                                 cmd_tvalid;
  logic                                 cmd_tready;
  logic [CMD_DATA_W-1:0]                cmd_tdata;
  logic                                 cmd_tlast;
  logic                                 sts_tvalid;
  logic                                 sts_tready;
  logic [STS_DATA_W-1:0]                sts_tdata;
  logic                                 sts_tlast;
  logic                                 apb_psel;
  logic                                 apb_penable;
  logic                                 apb_pwrite;
  logic [          15:0]                apb_paddr;
  logic [          31:0]                apb_pwdata;
  logic [           3:0]                apb_pstrb;
  logic [           2:0]                apb_pprot;
  logic [          31:0]                apb_prdata;
  logic                                 apb_pready;
  logic                                 apb_pslverr;

  chn_lpm6_top #(
      .NUM_VRF   (2),
      .POOL_SHIFT(4)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_vrf      (lookup_req_vrf),
      .lookup_req_addr     (lookup_req_addr),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp_hit      (lookup_rsp_hit),
      .lookup_rsp_nh       (lookup_rsp_nh),
      .lookup_rsp_len      (lookup_rsp_len),
      .lookup_rsp_tag      (lookup_rsp_tag),
      .lookup_credit_return(lookup_credit_return),
      .cmd_tvalid          (cmd_tvalid),
      .cmd_tready          (cmd_tready),
      .cmd_tdata           (cmd_tdata),
      .cmd_tlast           (cmd_tlast),
      .sts_tvalid          (sts_tvalid),
      .sts_tready          (sts_tready),
      .sts_tdata           (sts_tdata),
      .sts_tlast           (sts_tlast),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_prdata          (apb_prdata),
      .apb_pready          (apb_pready),
      .apb_pslverr         (apb_pslverr)
  );

  // ===========================================================================
  // Checks and cycle count
  // ===========================================================================

  int unsigned pass_count;
  int unsigned fail_count;
  longint      cyc;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  task automatic check(bit condition, string message);
    if (condition) begin
      pass_count++;
    end else begin
      fail_count++;
      $error("%s", message);
    end
  endtask

  // ===========================================================================
  // Register access
  // ===========================================================================

  task automatic apb_access(bit write, logic [15:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
                            output bit error);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = addr;
    apb_pwdata  = wdata;
    apb_pstrb   = 4'hF;
    @(negedge clk);
    apb_penable = 1'b1;
    do begin
      @(posedge clk);
      rdata = apb_prdata;
      error = apb_pslverr;
    end while (!apb_pready);
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_read(logic [15:0] addr, output logic [31:0] rdata);
    bit error;
    apb_access(1'b0, addr, '0, rdata, error);
    check(!error, $sformatf("read of %h refused", addr));
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] wdata, bit expect_error);
    logic [31:0] rdata;
    bit          error;
    apb_access(1'b1, addr, wdata, rdata, error);
    check(error == expect_error, $sformatf(
          "write of %h to %h: error %0b, expected %0b", wdata, addr, error, expect_error));
  endtask

  // ===========================================================================
  // Commands and lookups
  // ===========================================================================

  task automatic send_command(opcode_e opcode, int unsigned vrf, logic [L6_ADDR_W-1:0] prefix, int unsigned len,
                              int unsigned nh, int unsigned seq);
    l6_cmd_beat0_t beat0;
    beat0        = '0;
    beat0.opcode = opcode;
    beat0.vrf    = VRF_W'(vrf);
    beat0.len    = L6_LEN_W'(len);
    beat0.seq    = SEQ_W'(seq);
    beat0.nh     = NH_W'(nh);
    @(negedge clk);
    cmd_tvalid = 1'b1;
    cmd_tdata  = beat0;
    cmd_tlast  = 1'b0;
    do @(posedge clk); while (!cmd_tready);
    @(negedge clk);
    cmd_tdata = prefix;
    cmd_tlast = 1'b1;
    do @(posedge clk); while (!cmd_tready);
    @(negedge clk);
    cmd_tvalid = 1'b0;
    cmd_tlast  = 1'b0;
  endtask

  task automatic expect_status(int unsigned seq, status_e code);
    sts_beat_t   beat;
    int unsigned waited;
    waited = 0;
    @(negedge clk);
    sts_tready = 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!sts_tvalid && waited < 2000);
    beat = sts_beat_t'(sts_tdata);
    check(sts_tvalid && sts_tlast && beat.seq == SEQ_W'(seq) && beat.code == code, $sformatf(
          "status valid %0b seq %h code %0d, expected seq %h code %0d", sts_tvalid, beat.seq, beat.code, seq, code));
    @(negedge clk);
    sts_tready = 1'b0;
  endtask

  // One lookup on a port, checked at exactly L6_LATENCY cycles after its
  // accept cycle; the accept event follows the accept cycle by one
  task automatic lookup(int unsigned port, int unsigned vrf, logic [L6_ADDR_W-1:0] addr, logic [TAG_W-1:0] tag, bit hit,
                        int unsigned nh, int unsigned len);
    longint accepted;
    longint answered;
    @(negedge clk);
    lookup_req_valid[port] = 1'b1;
    lookup_req_vrf[port]   = VRF_W'(vrf);
    lookup_req_addr[port]  = addr;
    lookup_req_tag[port]   = tag;
    do @(posedge clk); while (!lookup_req_ready[port]);
    @(negedge clk);
    lookup_req_valid[port] = 1'b0;
    while (!u_dut.fe_regs_accept[port]) @(posedge clk);
    accepted = cyc - 1;
    do @(posedge clk); while (!lookup_rsp_valid[port] && cyc < accepted + 200);
    answered = cyc;
    check(lookup_rsp_valid[port] && answered - accepted == L6_LATENCY, $sformatf(
          "port %0d result at %0d cycles after acceptance, expected %0d", port, answered - accepted, L6_LATENCY));
    check(
        lookup_rsp_hit[port] == hit && lookup_rsp_nh[port] == NH_W'(nh) && lookup_rsp_len[port] == L6_LEN_W'(len)
            && lookup_rsp_tag[port] == tag,
        $sformatf(
        "port %0d result hit %0b nh %0d len %0d tag %h, expected hit %0b nh %0d len %0d tag %h",
        port,
        lookup_rsp_hit[port],
        lookup_rsp_nh[port],
        lookup_rsp_len[port],
        lookup_rsp_tag[port],
        hit,
        nh,
        len,
        tag
        ));
    repeat (2) @(negedge clk);
    lookup_credit_return[port] = 1'b1;
    @(negedge clk);
    lookup_credit_return[port] = 1'b0;
  endtask

  task automatic wait_merges(int unsigned count);
    logic        [31:0] rdata;
    int unsigned        waited;
    bit                 error;
    waited = 0;
    do begin
      apb_access(1'b0, ADDR_MERGES, '0, rdata, error);
      waited += 4;
    end while (rdata < count && waited < MERGE_BOUND);
    check(rdata == count, $sformatf("MERGES reads %0d after %0d cycles, expected %0d", rdata, waited, count));
  endtask

  // ===========================================================================
  // Smoke run
  // ===========================================================================

  initial begin
    logic        [31:0] rdata;
    int unsigned        waited;

    pass_count           = 0;
    fail_count           = 0;
    cyc                  = 0;
    rst_n                = 1'b0;
    lookup_req_valid     = '0;
    lookup_req_vrf       = '0;
    lookup_req_addr      = '0;
    lookup_req_tag       = '0;
    lookup_credit_return = '0;
    cmd_tvalid           = 1'b0;
    cmd_tdata            = '0;
    cmd_tlast            = 1'b0;
    sts_tready           = 1'b0;
    apb_psel             = 1'b0;
    apb_penable          = 1'b0;
    apb_pwrite           = 1'b0;
    apb_paddr            = '0;
    apb_pwdata           = '0;
    apb_pstrb            = '0;
    apb_pprot            = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Identification, then initialization
    repeat (3) @(negedge clk);
    apb_read(ADDR_ID, rdata);
    check(rdata == 32'h4348_4E36, $sformatf("ID reads %h", rdata));
    apb_read(ADDR_BUILD, rdata);
    check(rdata == 32'h0002_0004, $sformatf("BUILD reads %h", rdata));
    waited = 0;
    do begin
      bit error;
      apb_access(1'b0, ADDR_STATUS, '0, rdata, error);
      waited += 4;
    end while (rdata[0] !== 1'b1 && waited < INIT_BOUND);
    check(rdata[0] === 1'b1, "initialization did not finish");

    // Illegal values are refused
    apb_write(ADDR_MERGE_SHARE, 32'd1, 1'b1);
    apb_write(ADDR_PORT_WEIGHT, 32'd0, 1'b1);
    apb_write(ADDR_POOL_SELECT, 32'h0000_001D, 1'b1);
    apb_read(ADDR_MERGE_SHARE, rdata);
    check(rdata == 32'd8, $sformatf("MERGE_SHARE reads %0d after a refused write", rdata));

    // One add, then a hit and a miss
    send_command(OP_ADD, 0, 128'h2001_0db8_0001_0000_0000_0000_0000_0000, 48, 77, 16'h1234);
    expect_status(16'h1234, STS_OK);
    lookup(1, 0, 128'h2001_0db8_0001_0000_0000_0000_0000_0005, 8'h5A, 1'b1, 77, 48);
    lookup(1, 0, 128'h2001_0db8_0002_0000_0000_0000_0000_0005, 8'h5B, 1'b0, 0, 0);
    lookup(2, 1, 128'h2001_0db8_0001_0000_0000_0000_0000_0005, 8'h5C, 1'b0, 0, 0);

    // Counters
    apb_read(ADDR_STS_OK, rdata);
    check(rdata == 32'd1, $sformatf("STS_OK reads %0d", rdata));
    apb_read(ADDR_LOOKUPS + 16'd8, rdata);
    check(rdata == 32'd2, $sformatf("LOOKUPS[1] reads %0d", rdata));
    apb_read(ADDR_HITS + 16'd8, rdata);
    check(rdata == 32'd1, $sformatf("HITS[1] reads %0d", rdata));
    apb_read(ADDR_DELTA_OCC, rdata);
    check(rdata <= 32'd1, $sformatf("DELTA_OCC reads %0d", rdata));

    // Once merged, the route is found in the trie, and a /64 under it in a
    // chunk stage whose pointer skips bytes
    wait_merges(1);
    apb_read(ADDR_VRF_ROUTES, rdata);
    check(rdata == 32'd1, $sformatf("VRF_ROUTES[0] reads %0d", rdata));
    lookup(0, 0, 128'h2001_0db8_0001_0000_0000_0000_0000_0009, 8'h60, 1'b1, 77, 48);
    send_command(OP_ADD, 0, 128'h2001_0db8_0001_0100_0000_0000_0000_0000, 64, 78, 16'h1235);
    expect_status(16'h1235, STS_OK);
    wait_merges(2);
    lookup(3, 0, 128'h2001_0db8_0001_0100_0000_0000_0000_0009, 8'h61, 1'b1, 78, 64);
    lookup(3, 0, 128'h2001_0db8_0001_0101_0000_0000_0000_0009, 8'h62, 1'b1, 77, 48);
    lookup(3, 0, 128'h2001_0db8_0000_0100_0000_0000_0000_0009, 8'h63, 1'b0, 0, 0);

    finish_run();
  end

  // ===========================================================================
  // Completion and watchdog
  // ===========================================================================

  task automatic finish_run();
    int unsigned failed;
    failed = fail_count + chn_lpm6_lookup_chk_pkg::failures + chn_lookup_chk_pkg::failures;
    $display("%0d passed, %0d failed", pass_count, failed);
    if (failed != 0) begin
      $error("lpm6 top smoke run failed");
    end
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: smoke run did not finish in %0d cycles", WATCHDOG_CYCLES);
    fail_count++;
    finish_run();
  end

endmodule
