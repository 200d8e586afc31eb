// =============================================================================
// chn_trie_ram.sv : trie RAM and its merge read response flag
// =============================================================================

module chn_trie_ram
  import chn_pkg::RAM_LATENCY;
#(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 104
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     req_en,
    input  logic                     req_write,
    input  logic [$clog2(DEPTH)-1:0] req_addr,
    input  logic [        WIDTH-1:0] req_wdata,
    output logic [        WIDTH-1:0] rsp_rdata,
    input  logic                     merge_read,
    output logic                     merge_rsp_valid
);

  chn_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_en   (req_en),
      .req_write(req_write),
      .req_addr (req_addr),
      .req_wdata(req_wdata),
      .rsp_rdata(rsp_rdata)
  );

  // Merge reads answer when their read data leaves the RAM
  chn_delay #(
      .WIDTH   (1),
      .CYCLES  (RAM_LATENCY),
      .RESET_EN(1'b1)
  ) u_read_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_data (merge_read),
      .out_data(merge_rsp_valid)
  );

endmodule
