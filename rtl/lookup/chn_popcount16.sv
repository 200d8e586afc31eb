// =============================================================================
// chn_popcount16.sv : population count of a 16-bit vector
// =============================================================================

module chn_popcount16 (
    input  logic [15:0] bits,
    output logic [ 4:0] count
);

  // Adder tree
  logic [7:0][1:0] pair_sum;
  logic [3:0][2:0] quad_sum;
  logic [1:0][3:0] octet_sum;

  always_comb begin
    for (int unsigned index = 0; index < 8; index++) begin
      pair_sum[index] = 2'(bits[2*index]) + 2'(bits[2*index+1]);
    end
    for (int unsigned index = 0; index < 4; index++) begin
      quad_sum[index] = 3'(pair_sum[2*index]) + 3'(pair_sum[2*index+1]);
    end
    for (int unsigned index = 0; index < 2; index++) begin
      octet_sum[index] = 4'(quad_sum[2*index]) + 4'(quad_sum[2*index+1]);
    end
    count = 5'(octet_sum[0]) + 5'(octet_sum[1]);
  end

endmodule
