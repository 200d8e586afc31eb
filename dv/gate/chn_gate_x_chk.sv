// =============================================================================
// chn_gate_x_chk.sv : unknown values on the LPM netlist ports
// =============================================================================

module chn_gate_x_chk
  import chn_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 4,
    parameter int unsigned RSP_LEN_W = LEN_W
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic [NUM_PORTS-1:0]                 lookup_req_ready,
    input logic [NUM_PORTS-1:0]                 lookup_rsp_valid,
    input logic [NUM_PORTS-1:0]                 lookup_rsp_hit,
    input logic [NUM_PORTS-1:0][      NH_W-1:0] lookup_rsp_nh,
    input logic [NUM_PORTS-1:0][ RSP_LEN_W-1:0] lookup_rsp_len,
    input logic [NUM_PORTS-1:0][     TAG_W-1:0] lookup_rsp_tag,
    input logic                                 cmd_tready,
    input logic                                 sts_tvalid,
    input logic [STS_DATA_W-1:0]                sts_tdata,
    input logic                                 sts_tlast,
    input logic                                 apb_psel,
    input logic                                 apb_penable,
    input logic                                 apb_pwrite,
    input logic [          31:0]                apb_prdata,
    input logic                                 apb_pready,
    input logic                                 apb_pslverr
);

  // Checks start in the second cycle of the first reset, once the clears have
  // reached every flop; before that every state is allowed to be unknown.
  logic [1:0] reset_cycles;
  logic       armed;

  initial begin
    reset_cycles = '0;
    armed        = 1'b0;
  end

  always @(negedge clk) begin
    if (rst_n === 1'b0 && !armed) begin
      reset_cycles = reset_cycles + 1'b1;
      armed        = reset_cycles == 2'd2;
    end
  end

  // Sampled at the falling edge, clear of the rising edge that moves them
  always @(negedge clk) begin
    if (armed) begin
      if ($isunknown(lookup_req_ready)) $error("lookup_req_ready is %b", lookup_req_ready);
      if ($isunknown(lookup_rsp_valid)) $error("lookup_rsp_valid is %b", lookup_rsp_valid);
      if ($isunknown(cmd_tready)) $error("cmd_tready is %b", cmd_tready);
      if ($isunknown(sts_tvalid)) $error("sts_tvalid is %b", sts_tvalid);
      if ($isunknown(apb_pready)) $error("apb_pready is %b", apb_pready);
      if ($isunknown(apb_pslverr)) $error("apb_pslverr is %b", apb_pslverr);

      for (int port = 0; port < NUM_PORTS; port++) begin
        if (lookup_rsp_valid[port] === 1'b1 && $isunknown(
                {lookup_rsp_hit[port], lookup_rsp_nh[port], lookup_rsp_len[port], lookup_rsp_tag[port]}
            )) begin
          $error("port %0d result has unknown bits: hit %b nh %h len %h tag %h", port, lookup_rsp_hit[port],
                 lookup_rsp_nh[port], lookup_rsp_len[port], lookup_rsp_tag[port]);
        end
      end

      if (sts_tvalid === 1'b1 && $isunknown({sts_tdata, sts_tlast})) begin
        $error("status beat has unknown bits: %h last %b", sts_tdata, sts_tlast);
      end

      if (apb_psel === 1'b1 && apb_penable === 1'b1 && apb_pready === 1'b1 && apb_pwrite === 1'b0 &&
          $isunknown(apb_prdata)) begin
        $error("APB read data has unknown bits: %h", apb_prdata);
      end
    end
  end

endmodule
