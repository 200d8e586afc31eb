// =============================================================================
// tb_replay.sv : netlist replay of a recorded top-level test
// =============================================================================

`timescale 1ns / 1ps

// CHN_LPM6 selects the IPv6 engine in place of the lpm4 build
`ifdef CHN_LPM6
`define CHN_GATE_TOP chn_lpm6_top
`else
`define CHN_GATE_TOP chn_lpm4_top
`endif

module tb;
  import chn_pkg::*;

`ifdef CHN_LPM6
  localparam int unsigned REQ_ADDR_W = chn_lpm6_pkg::L6_ADDR_W;
  localparam int unsigned RSP_LEN_W = chn_lpm6_pkg::L6_LEN_W;
`else
  localparam int unsigned REQ_ADDR_W = ADDR_W;
  localparam int unsigned RSP_LEN_W = LEN_W;
`endif
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned STIMULUS_W = 1 + NUM_PORTS * (1 + VRF_W + REQ_ADDR_W + TAG_W + 1) + 1 + CMD_DATA_W + 1 +
      1 + 1 + 1 + 1 + 16 + 32 + 4 + 3;
  localparam int unsigned ERROR_LIMIT = 20;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic                 hit;
    logic [NH_W-1:0]      nh;
    logic [RSP_LEN_W-1:0] len;
  } result_t;

  logic                                     clk;
  logic                                     rst_n;
  logic    [ NUM_PORTS-1:0]                 lookup_req_valid;
  logic    [ NUM_PORTS-1:0]                 lookup_req_ready;
  logic    [ NUM_PORTS-1:0][     VRF_W-1:0] lookup_req_vrf;
  logic    [ NUM_PORTS-1:0][REQ_ADDR_W-1:0] lookup_req_addr;
  logic    [ NUM_PORTS-1:0][     TAG_W-1:0] lookup_req_tag;
  logic    [ NUM_PORTS-1:0]                 lookup_rsp_valid;
  logic    [ NUM_PORTS-1:0]                 lookup_rsp_hit;
  logic    [ NUM_PORTS-1:0][      NH_W-1:0] lookup_rsp_nh;
  logic    [ NUM_PORTS-1:0][ RSP_LEN_W-1:0] lookup_rsp_len;
  logic    [ NUM_PORTS-1:0][     TAG_W-1:0] lookup_rsp_tag;
  logic    [ NUM_PORTS-1:0]                 lookup_credit_return;
  logic                                     cmd_tvalid;
  logic                                     cmd_tready;
  logic    [CMD_DATA_W-1:0]                 cmd_tdata;
  logic                                     cmd_tlast;
  logic                                     sts_tvalid;
  logic                                     sts_tready;
  logic    [STS_DATA_W-1:0]                 sts_tdata;
  logic                                     sts_tlast;
  logic                                     apb_psel;
  logic                                     apb_penable;
  logic                                     apb_pwrite;
  logic    [          15:0]                 apb_paddr;
  logic    [          31:0]                 apb_pwdata;
  logic    [           3:0]                 apb_pstrb;
  logic    [           2:0]                 apb_pprot;
  logic    [          31:0]                 apb_prdata;
  logic                                     apb_pready;
  logic                                     apb_pslverr;

  logic    [STIMULUS_W-1:0]                 stimulus;
  result_t                                  expected             [NUM_PORTS][$];
  int                                       failures;
  int                                       results;
  int                                       cycles;
  logic                                     done;

  // Same clock as the recording run: high at time 0, 2 ns period
  initial clk = 1'b1;
  always #1 clk = ~clk;

  assign {rst_n, lookup_req_valid, lookup_req_vrf, lookup_req_addr, lookup_req_tag, lookup_credit_return, cmd_tvalid,
          cmd_tdata, cmd_tlast, sts_tready, apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb,
          apb_pprot} = stimulus;

  `CHN_GATE_TOP u_dut (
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

  function automatic void fail(string text);
    failures++;
    $error("%0t: %s", $time, text);
    if (failures >= ERROR_LIMIT) begin
      $display("%0d results checked, %0d failed", results, failures);
      $fatal(1, "replay stopped after %0d failures", failures);
    end
  endfunction

  // ===========================================================================
  // Model results
  // ===========================================================================

  initial begin
    string   path;
    int      file;
    int      port;
    int      fields;
    result_t result;

    if (!$value$plusargs("expected=%s", path)) $fatal(1, "no +expected= file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(
        file
    )) begin
      fields = $fscanf(file, "%d %h %b %h %h\n", port, result.tag, result.hit, result.nh, result.len);
      if (fields == 5) expected[port].push_back(result);
      else if (fields > 0) $fatal(1, "%s: unparsed line after %0d results", path, results);
    end
    $fclose(file);
  end

  // ===========================================================================
  // Result check
  // ===========================================================================

  // Sampled at the falling edge, clear of the rising edge that moves them
  always @(negedge clk) begin
    if (!done && rst_n === 1'b1) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (lookup_rsp_valid[port] === 1'b1) begin
          result_t seen;
          result_t want;
          results++;
          seen = '{lookup_rsp_tag[port], lookup_rsp_hit[port], lookup_rsp_nh[port], lookup_rsp_len[port]};
          if (expected[port].size() == 0) begin
            fail($sformatf("port %0d: result tag %h with none expected", port, seen.tag));
          end else begin
            want = expected[port].pop_front();
            if (seen !== want) begin
              fail($sformatf(
                   "port %0d: tag %h hit %b nh %0d len %0d, model gives tag %h hit %b nh %0d len %0d",
                   port,
                   seen.tag,
                   seen.hit,
                   seen.nh,
                   seen.len,
                   want.tag,
                   want.hit,
                   want.nh,
                   want.len
                   ));
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  initial begin
    string path;
    int    file;
    int    fields;

    failures = 0;
    results  = 0;
    cycles   = 0;
    done     = 1'b0;
    stimulus = '0;
    if (!$value$plusargs("stimulus=%s", path)) $fatal(1, "no +stimulus= file");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);

    // Each line is applied at a falling edge, as it was sampled
    while (!$feof(
        file
    )) begin
      @(negedge clk);
      fields = $fscanf(file, "%b\n", stimulus);
      if (fields != 1) $fatal(1, "%s: unparsed line at cycle %0d", path, cycles);
      cycles++;
    end
    $fclose(file);
    @(negedge clk);
    done = 1'b1;

    for (int port = 0; port < NUM_PORTS; port++) begin
      if (expected[port].size() != 0)
        fail($sformatf("port %0d: %0d expected results never came", port, expected[port].size()));
    end
    $display("%0d cycles replayed, %0d results checked, %0d failed", cycles, results, failures);
    if (failures != 0 || results == 0) $error("netlist replay failed");
    $finish;
  end

endmodule
