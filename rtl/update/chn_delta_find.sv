// =============================================================================
// chn_delta_find.sv : two-stage first-set search over entry vectors
// =============================================================================

module chn_delta_find
  import chn_pkg::*;
  import chn_delta_pkg::*;
#(
    parameter int unsigned WIDTH   = DELTA_ENTRIES,
    parameter int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               clk,
    input  logic [  WIDTH-1:0] find_bits,
    output logic               found_any_s2,
    output logic [INDEX_W-1:0] found_idx_s2
);

  localparam int unsigned GROUPS = WIDTH / FIND_GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUPS);

  logic [ GROUPS-1:0]                   group_any_s1;
  logic [ GROUPS-1:0][FIND_LOCAL_W-1:0] group_idx_s1;
  logic [GROUP_W-1:0]                   first_group;

  // Per-group search
  always_ff @(posedge clk) begin
    for (int group = 0; group < GROUPS; group++) begin
      group_any_s1[group] <= |find_bits[group*FIND_GROUP+:FIND_GROUP];
      group_idx_s1[group] <= first_of_group(find_bits[group*FIND_GROUP+:FIND_GROUP]);
    end
  end

  // Group select
  always_comb begin
    first_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any_s1[group]) begin
        first_group = GROUP_W'(group);
      end
    end
  end

  always_ff @(posedge clk) begin
    found_any_s2 <= |group_any_s1;
    found_idx_s2 <= {first_group, group_idx_s1[first_group]};
  end

endmodule
