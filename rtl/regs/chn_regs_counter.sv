// =============================================================================
// chn_regs_counter.sv : wrapping event counter with clear
// =============================================================================

module chn_regs_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             event_inc,
    input  logic             clear,
    output logic [WIDTH-1:0] count
);

  // A clear wins over an event in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= '0;
    end else if (event_inc) begin
      count <= count + 1'b1;
    end
  end

endmodule
