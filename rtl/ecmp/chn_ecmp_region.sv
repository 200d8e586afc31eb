// =============================================================================
// chn_ecmp_region.sv : aligned bucket region allocator
// =============================================================================

module chn_ecmp_region
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation
    input  logic                    alloc_req,
    input  logic [SIZE_CLASS_W-1:0] alloc_class,
    output logic                    alloc_done,
    output logic                    alloc_ok,
    output logic [      UNIT_W-1:0] alloc_base,

    // Release
    input logic                    free_req,
    input logic [      UNIT_W-1:0] free_base,
    input logic [SIZE_CLASS_W-1:0] free_class,

    output logic [UNIT_COUNT_W-1:0] free_units
);

  // A region of the largest class fills one block, so a region never spans
  // two blocks and the search walks the blocks in ascending order
  localparam int unsigned BLOCK_UNITS = 1 << (SIZE_CLASSES - 1);
  localparam int unsigned BLOCK_OFFSET_W = SIZE_CLASSES - 1;
  localparam int unsigned BLOCKS = UNITS / BLOCK_UNITS;
  localparam int unsigned BLOCK_W = UNIT_W - BLOCK_OFFSET_W;

  logic [BLOCKS-1:0][BLOCK_UNITS-1:0] used_q;

  // ===========================================================================
  // Region masks
  // ===========================================================================

  function automatic logic [BLOCK_UNITS-1:0] region_mask(input logic [BLOCK_OFFSET_W-1:0] offset,
                                                         input logic [SIZE_CLASS_W-1:0] size_class);
    logic [BLOCK_OFFSET_W-1:0] high;
    high = ~((BLOCK_OFFSET_W'(1) << size_class) - 1'b1);
    for (int unsigned unit = 0; unit < BLOCK_UNITS; unit++) begin
      region_mask[unit] = ((BLOCK_OFFSET_W'(unit) ^ offset) & high) == '0;
    end
  endfunction

  // ===========================================================================
  // Search walk
  // ===========================================================================

  // The walk takes the smallest free block that holds the class, a block
  // being free when all its units are free and its buddy is not, and takes
  // the lowest part of it. Among free blocks of one size the lowest start wins.
  logic                                       walk_active_q;
  logic [       BLOCK_W-1:0]                  walk_block_q;
  logic [  SIZE_CLASS_W-1:0]                  class_q;

  // Word stage
  logic                                       word_valid_q;
  logic                                       word_last_q;
  logic [       BLOCK_W-1:0]                  word_block_q;
  logic [   BLOCK_UNITS-1:0]                  word_q;

  // Free block stage
  logic                                       free_valid_q;
  logic                                       free_last_q;
  logic [       BLOCK_W-1:0]                  free_block_q;
  logic [  SIZE_CLASSES-1:0][BLOCK_UNITS-1:0] level;
  logic [  SIZE_CLASSES-1:0][BLOCK_UNITS-1:0] whole;
  logic [  SIZE_CLASSES-1:0][BLOCK_UNITS-1:0] whole_q;

  // Result
  logic                                       found_q;
  logic [        UNIT_W-1:0]                  found_base_q;
  logic [  SIZE_CLASS_W-1:0]                  found_size_q;
  logic                                       pick_valid;
  logic [  SIZE_CLASS_W-1:0]                  pick_size;
  logic [BLOCK_OFFSET_W-1:0]                  pick_index;
  logic                                       commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_block_q  <= '0;
      class_q       <= '0;
    end else begin
      if (alloc_req) begin
        walk_active_q <= 1'b1;
        walk_block_q  <= '0;
        class_q       <= alloc_class;
      end else if (walk_active_q) begin
        walk_block_q <= walk_block_q + 1'b1;
        if (walk_block_q == BLOCK_W'(BLOCKS - 1)) begin
          walk_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_q <= 1'b0;
      free_valid_q <= 1'b0;
    end else begin
      word_valid_q <= walk_active_q;
      free_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_active_q) begin
      word_q       <= used_q[walk_block_q];
      word_block_q <= walk_block_q;
      word_last_q  <= walk_block_q == BLOCK_W'(BLOCKS - 1);
    end
    if (word_valid_q) begin
      whole_q      <= whole;
      free_block_q <= word_block_q;
      free_last_q  <= word_last_q;
    end
  end

  // Free aligned blocks of every size, then those whose buddy is not free
  always_comb begin
    level    = '0;
    level[0] = ~word_q;
    for (int unsigned size_class = 1; size_class < SIZE_CLASSES; size_class++) begin
      for (int unsigned region = 0; region < (BLOCK_UNITS >> size_class); region++) begin
        level[size_class][region] = level[size_class-1][2*region] && level[size_class-1][2*region+1];
      end
    end
    whole = '0;
    for (int unsigned size = 0; size < SIZE_CLASSES; size++) begin
      for (int unsigned block = 0; block < (BLOCK_UNITS >> size); block++) begin
        if (size == SIZE_CLASSES - 1) begin
          whole[size][block] = level[size][block];
        end else begin
          whole[size][block] = level[size][block] && !level[size+1][block/2];
        end
      end
    end
  end

  // Smallest free block of this word that holds the class, lowest first
  always_comb begin
    pick_valid = 1'b0;
    pick_size  = '0;
    pick_index = '0;
    for (int size = SIZE_CLASSES - 1; size >= 0; size--) begin
      if (SIZE_CLASS_W'(size) >= class_q && whole_q[size] != '0) begin
        pick_valid = 1'b1;
        pick_size  = SIZE_CLASS_W'(size);
        for (int block = BLOCK_UNITS - 1; block >= 0; block--) begin
          if (whole_q[size][block]) begin
            pick_index = BLOCK_OFFSET_W'(block << size);
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      found_q      <= 1'b0;
      found_base_q <= '0;
      found_size_q <= '0;
      commit_q     <= 1'b0;
    end else begin
      commit_q <= free_valid_q && free_last_q;
      if (alloc_req) begin
        found_q <= 1'b0;
      end else if (free_valid_q && pick_valid && (!found_q || pick_size < found_size_q)) begin
        found_q      <= 1'b1;
        found_base_q <= {free_block_q, pick_index};
        found_size_q <= pick_size;
      end
    end
  end

  assign alloc_done = commit_q;
  assign alloc_ok   = found_q;
  assign alloc_base = found_base_q;

  // ===========================================================================
  // Unit map and free count
  // ===========================================================================

  logic                    take;
  logic [ BLOCK_UNITS-1:0] take_mask;
  logic [ BLOCK_UNITS-1:0] free_mask;
  logic [UNIT_COUNT_W-1:0] take_units;
  logic [UNIT_COUNT_W-1:0] free_units_of_class;

  assign take                = commit_q && found_q;
  assign take_mask           = region_mask(found_base_q[BLOCK_OFFSET_W-1:0], class_q);
  assign free_mask           = region_mask(free_base[BLOCK_OFFSET_W-1:0], free_class);
  assign take_units          = UNIT_COUNT_W'(1) << class_q;
  assign free_units_of_class = UNIT_COUNT_W'(1) << free_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q     <= '0;
      free_units <= UNIT_COUNT_W'(UNITS);
    end else begin
      if (take) begin
        used_q[found_base_q[UNIT_W-1:BLOCK_OFFSET_W]] <= used_q[found_base_q[UNIT_W-1:BLOCK_OFFSET_W]] | take_mask;
        free_units                                    <= free_units - take_units;
      end else if (free_req) begin
        used_q[free_base[UNIT_W-1:BLOCK_OFFSET_W]] <= used_q[free_base[UNIT_W-1:BLOCK_OFFSET_W]] & ~free_mask;
        free_units                                 <= free_units + free_units_of_class;
      end
    end
  end

endmodule
