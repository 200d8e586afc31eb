// =============================================================================
// chn_delay.sv : fixed-length pipeline delay line
// =============================================================================

module chn_delay #(
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned CYCLES   = 1,
    parameter bit          RESET_EN = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  if (CYCLES == 0) begin : g_wire
    assign out_data = in_data;
  end else begin : g_regs
    logic [CYCLES-1:0][WIDTH-1:0] stage_q;

    if (RESET_EN) begin : g_reset
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_q <= '0;
        end else begin
          stage_q[0] <= in_data;
          for (int unsigned index = 1; index < CYCLES; index++) begin
            stage_q[index] <= stage_q[index-1];
          end
        end
      end
    end else begin : g_plain
      logic unused_reset;

      assign unused_reset = rst_n;

      always_ff @(posedge clk) begin
        stage_q[0] <= in_data;
        for (int unsigned index = 1; index < CYCLES; index++) begin
          stage_q[index] <= stage_q[index-1];
        end
      end
    end

    assign out_data = stage_q[CYCLES-1];
  end

endmodule
