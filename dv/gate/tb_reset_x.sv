// =============================================================================
// tb_reset_x.sv : netlist reset from unknown state, any block
// =============================================================================

`timescale 1ns / 1ps

// CHN_ECMP selects the ECMP resolver and CHN_LPM6 the IPv6 engine in place of
// the lpm4 build
`ifdef CHN_LPM6
`define CHN_GATE_TOP chn_lpm6_top
`else
`define CHN_GATE_TOP chn_lpm4_top
`endif

module tb;
`ifdef CHN_ECMP
  import chn_ecmp_pkg::*;
  localparam logic [31:0] ID_VALUE = 32'h4543_4D50;
  localparam int unsigned REQ_TAG_W = ECMP_TAG_W;
  localparam int unsigned CMD_W = ECMP_CMD_W;
  localparam int unsigned STS_W = ECMP_STS_W;
`elsif CHN_LPM6
  import chn_pkg::*;
  localparam logic [31:0] ID_VALUE = 32'h4348_4E36;
  localparam int unsigned REQ_TAG_W = TAG_W;
  localparam int unsigned REQ_ADDR_W = chn_lpm6_pkg::L6_ADDR_W;
  localparam int unsigned RSP_LEN_W = chn_lpm6_pkg::L6_LEN_W;
  localparam int unsigned CMD_W = CMD_DATA_W;
  localparam int unsigned STS_W = STS_DATA_W;
`else
  import chn_pkg::*;
  localparam logic [31:0] ID_VALUE = 32'h4348_4E4C;
  localparam int unsigned REQ_TAG_W = TAG_W;
  localparam int unsigned REQ_ADDR_W = ADDR_W;
  localparam int unsigned RSP_LEN_W = LEN_W;
  localparam int unsigned CMD_W = CMD_DATA_W;
  localparam int unsigned STS_W = STS_DATA_W;
`endif

  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned X_CYCLES = 4;
  localparam int unsigned RESET_CYCLES = 4;
  localparam int unsigned READY_LIMIT = 20_000 + 16;
  localparam int unsigned TAIL_CYCLES = 16;
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [15:0] ADDR_STATUS = 16'h0008;

  logic                                clk;
  logic                                rst_n;
  logic [NUM_PORTS-1:0]                lookup_req_valid;
  logic [NUM_PORTS-1:0]                lookup_req_ready;
  logic [NUM_PORTS-1:0][REQ_TAG_W-1:0] lookup_req_tag;
  logic [NUM_PORTS-1:0]                lookup_rsp_valid;
  logic [NUM_PORTS-1:0][REQ_TAG_W-1:0] lookup_rsp_tag;
  logic [NUM_PORTS-1:0]                lookup_credit_return;
  logic                                cmd_tvalid;
  logic                                cmd_tready;
  logic [    CMD_W-1:0]                cmd_tdata;
  logic                                cmd_tlast;
  logic                                sts_tvalid;
  logic                                sts_tready;
  logic [    STS_W-1:0]                sts_tdata;
  logic                                sts_tlast;
  logic                                apb_psel;
  logic                                apb_penable;
  logic                                apb_pwrite;
  logic [         15:0]                apb_paddr;
  logic [         31:0]                apb_pwdata;
  logic [          3:0]                apb_pstrb;
  logic [          2:0]                apb_pprot;
  logic [         31:0]                apb_prdata;
  logic                                apb_pready;
  logic                                apb_pslverr;

  logic                                checking;
  logic                                in_reset;
  int                                  failures;
  int                                  checked_cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

`ifdef CHN_ECMP
  logic [NUM_PORTS-1:0][MEMBER_W-1:0] lookup_req_nh;
  logic [NUM_PORTS-1:0][  HASH_W-1:0] lookup_req_hash;
  logic [NUM_PORTS-1:0]               lookup_rsp_resolved;
  logic [NUM_PORTS-1:0]               lookup_rsp_group;
  logic [NUM_PORTS-1:0][MEMBER_W-1:0] lookup_rsp_nh;

  assign lookup_req_nh   = '0;
  assign lookup_req_hash = '0;

  chn_ecmp_top u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .lookup_req_valid    (lookup_req_valid),
      .lookup_req_ready    (lookup_req_ready),
      .lookup_req_nh       (lookup_req_nh),
      .lookup_req_hash     (lookup_req_hash),
      .lookup_req_tag      (lookup_req_tag),
      .lookup_rsp_valid    (lookup_rsp_valid),
      .lookup_rsp_resolved (lookup_rsp_resolved),
      .lookup_rsp_group    (lookup_rsp_group),
      .lookup_rsp_nh       (lookup_rsp_nh),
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
`else
  logic [NUM_PORTS-1:0][     VRF_W-1:0] lookup_req_vrf;
  logic [NUM_PORTS-1:0][REQ_ADDR_W-1:0] lookup_req_addr;
  logic [NUM_PORTS-1:0]                 lookup_rsp_hit;
  logic [NUM_PORTS-1:0][      NH_W-1:0] lookup_rsp_nh;
  logic [NUM_PORTS-1:0][ RSP_LEN_W-1:0] lookup_rsp_len;

  assign lookup_req_vrf  = '0;
  assign lookup_req_addr = '0;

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
`endif

  // ===========================================================================
  // Control outputs
  // ===========================================================================

  function automatic void fail(string text);
    failures++;
    $error("%0t: %s", $time, text);
  endfunction

  // Sampled at the falling edge, clear of the rising edge that moves them
  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      if ($isunknown(lookup_req_ready)) fail($sformatf("lookup_req_ready is %b", lookup_req_ready));
      if ($isunknown(lookup_rsp_valid)) fail($sformatf("lookup_rsp_valid is %b", lookup_rsp_valid));
      if ($isunknown(cmd_tready)) fail($sformatf("cmd_tready is %b", cmd_tready));
      if ($isunknown(sts_tvalid)) fail($sformatf("sts_tvalid is %b", sts_tvalid));
      if ($isunknown(apb_pready)) fail($sformatf("apb_pready is %b", apb_pready));
      if ($isunknown(apb_pslverr)) fail($sformatf("apb_pslverr is %b", apb_pslverr));
      if (in_reset && (lookup_req_ready != '0 || cmd_tready || sts_tvalid || lookup_rsp_valid != '0)) begin
        fail("a ready or valid output is high while rst_n is low");
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = address;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (apb_pready !== 1'b1);
    data = apb_prdata;
    if (apb_pslverr !== 1'b0) fail($sformatf("read of 0x%04h ends with pslverr %b", address, apb_pslverr));
    @(negedge clk);
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
  endtask

  initial begin
    int unsigned waited;
    logic [31:0] data;

    failures             = 0;
    checked_cycles       = 0;
    checking             = 1'b0;
    in_reset             = 1'b0;
    rst_n                = 1'b1;
    lookup_req_valid     = '0;
    lookup_req_tag       = '0;
    lookup_credit_return = '0;
    cmd_tvalid           = 1'b0;
    cmd_tdata            = '0;
    cmd_tlast            = 1'b0;
    sts_tready           = 1'b1;
    apb_psel             = 1'b0;
    apb_penable          = 1'b0;
    apb_pwrite           = 1'b0;
    apb_paddr            = '0;
    apb_pwdata           = '0;
    apb_pstrb            = '0;
    apb_pprot            = '0;

    // Clock runs from unknown state before reset
    repeat (X_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b0;
    in_reset = 1'b1;
    @(posedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n    = 1'b1;
    in_reset = 1'b0;

    // Initialization
    waited = 0;
    while (!(lookup_req_ready === '1 && cmd_tready === 1'b1) && waited < READY_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= READY_LIMIT) fail($sformatf("ports not ready %0d cycles after reset", READY_LIMIT));
    $display("ports ready %0d cycles after reset", waited);

    // Register reads
    apb_read(ADDR_STATUS, data);
    if (data[0] !== 1'b1) fail($sformatf("STATUS reads 0x%08h once ready", data));
    apb_read(ADDR_ID, data);
    if (data !== ID_VALUE) fail($sformatf("ID reads 0x%08h", data));

    repeat (TAIL_CYCLES) @(posedge clk);
    $display("%0d cycles checked, %0d failed", checked_cycles, failures);
    if (failures != 0 || checked_cycles == 0) $error("netlist reset from unknown state failed");
    $finish;
  end

endmodule
