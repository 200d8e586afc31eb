// =============================================================================
// chn_merge_pkg.sv : merge engine internal types
// =============================================================================

package chn_merge_pkg;

  import chn_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned CHUNK_POSITIONS = 256;
  localparam int unsigned GROUP_POSITIONS = 64;
  localparam int unsigned BUF_WORDS = CHUNK_POSITIONS / LEAVES_PER_WORD;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_WORDS);
  localparam int unsigned POS_COUNT_W = $clog2(CHUNK_POSITIONS + 1);
  localparam int unsigned COUNT_GROUPS = CHUNK_POSITIONS / CODEWORD_W;
  localparam int unsigned DENSE_WORDS = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned COVER_FIFO_DEPTH = 128;
  localparam int unsigned FREE_SLOTS = 8;

  // Trie levels, level 0 being the default route register
  localparam logic [1:0] LEVEL_DEF = 2'd0;
  localparam logic [1:0] LEVEL_1 = 2'd1;
  localparam logic [1:0] LEVEL_2 = 2'd2;
  localparam logic [1:0] LEVEL_3 = 2'd3;

  localparam int unsigned CLASS_DENSE = 2;
  localparam int unsigned CLASS_SPARSE = 0;

  // ===========================================================================
  // Builder interface
  // ===========================================================================

  typedef enum logic [1:0] {
    BUILD_WALK   = 2'd0,
    BUILD_ADD    = 2'd1,
    BUILD_DELETE = 2'd2,
    BUILD_SET    = 2'd3
  } build_op_e;

  typedef struct packed {
    build_op_e         op;
    logic              empty_node;
    logic [HEAD_W-1:0] last_position;
    logic [HEAD_W-1:0] range_low;
    logic [HEAD_W-1:0] range_high;
    logic [LEN_W-1:0]  level_top;
    logic [LEN_W-1:0]  route_len;
    leaf_t             new_leaf;
  } build_cfg_t;

  typedef struct packed {
    logic                   changed;
    logic                   occupied;
    logic [POS_COUNT_W-1:0] count;
  } build_result_t;

  // ===========================================================================
  // Reserve return
  // ===========================================================================

  // One lent block of a step per pool. The referrer is the word that holds the block's address: the
  // group word (G1) of an LF1 segment, the chunk words (C2, C3) of an LF2 or LF3 segment, and the
  // parent leaf word (LF1, LF2) of a chunk. A parent leaf word can sit in an LF1 or LF2 segment that
  // is lent in the same step, so its address moves with that segment when leaf pools go first.
  typedef struct packed {
    logic                   valid;
    pool_e                  pool;
    logic [POOL_ADDR_W-1:0] addr;
    logic [CLASS_W-1:0]     size_class;
    logic [POS_COUNT_W-1:0] words;
    ram_e                   ref_ram;
    logic [POOL_ADDR_W-1:0] ref_addr;
    logic [1:0]             ref_lane;
    logic                   ref_dense;
  } reloc_rec_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Route leaf of either engine, whose leaf data is {len, nh}. A class is the
  // only way to hand types to a package function, and it is named for its job.
  // verilator lint_off DECLFILENAME
  virtual class route_codec #(
      parameter type         LEAF_T      = leaf_t,
      parameter type         ROUTE_T     = route_t,
      parameter int unsigned ROUTE_LEN_W = LEN_W
  );
    static function automatic LEAF_T to_leaf(input ROUTE_T route);
      LEAF_T leaf;
      leaf      = '0;
      leaf.kind = route.valid ? LEAF_ROUTE : LEAF_EMPTY;
      leaf.data = route.valid ? $bits(leaf.data)'({route.len, route.nh}) : '0;
      return leaf;
    endfunction

    static function automatic ROUTE_T to_route(input LEAF_T leaf);
      ROUTE_T route;
      route.valid = leaf.kind == LEAF_ROUTE;
      route.len   = route.valid ? leaf.data[NH_W+:ROUTE_LEN_W] : '0;
      route.nh    = route.valid ? leaf.data[NH_W-1:0] : '0;
      return route;
    endfunction
  endclass
  // verilator lint_on DECLFILENAME

  // Leaf rule of an add or delete at a position in range, whether the old
  // leaf there shows the entry's route, and whether a leaf holds a route that
  // keeps its node. An engine whose leaves carry more than {len, nh} hands the
  // builder a class of its own with the same functions.
  // verilator lint_off DECLFILENAME
  virtual class leaf_rule #(
      parameter type         LEAF_T      = leaf_t,
      parameter type         CFG_T       = build_cfg_t,
      parameter int unsigned ROUTE_LEN_W = LEN_W
  );
    static function automatic LEAF_T apply(input CFG_T cfg, input LEAF_T old_leaf);
      LEAF_T new_leaf;
      new_leaf = old_leaf;
      case (cfg.op)
        BUILD_ADD: begin
          if ((old_leaf.kind == LEAF_EMPTY) ||
              ((old_leaf.kind == LEAF_ROUTE) && (old_leaf.data[NH_W+:ROUTE_LEN_W] <= cfg.route_len))) begin
            new_leaf = cfg.new_leaf;
          end
        end
        BUILD_DELETE: begin
          if (present(cfg, old_leaf)) begin
            new_leaf = cfg.new_leaf;
          end
        end
        BUILD_SET: new_leaf = cfg.new_leaf;
        default:   new_leaf = old_leaf;
      endcase
      return new_leaf;
    endfunction

    // verilator lint_off UNUSEDSIGNAL
    static function automatic logic present(input CFG_T cfg, input LEAF_T old_leaf);
      return ((cfg.op == BUILD_ADD) || (cfg.op == BUILD_DELETE)) && (old_leaf.kind == LEAF_ROUTE) &&
             (old_leaf.data[NH_W+:ROUTE_LEN_W] == cfg.route_len);
    endfunction

    static function automatic logic holds(input LEAF_T leaf);
      return leaf.kind == LEAF_ROUTE;
    endfunction
    // verilator lint_on UNUSEDSIGNAL
  endclass
  // verilator lint_on DECLFILENAME

  function automatic leaf_t route_leaf(input route_t route);
    return route_codec#()::to_leaf(route);
  endfunction

  function automatic route_t leaf_route(input leaf_t leaf);
    return route_codec#()::to_route(leaf);
  endfunction

  // Size class of a segment holding count leaves
  function automatic logic [CLASS_W-1:0] segment_class(input logic [POS_COUNT_W-1:0] count);
    logic [POS_COUNT_W-1:0] words_minus_one;
    logic [    CLASS_W-1:0] size_class;
    words_minus_one = ((count + POS_COUNT_W'(3)) >> 2) - POS_COUNT_W'(1);
    size_class      = '0;
    for (int unsigned bit_index = 0; bit_index < POS_COUNT_W; bit_index++) begin
      if (words_minus_one[bit_index]) begin
        size_class = CLASS_W'(bit_index + 1);
      end
    end
    return size_class;
  endfunction

  function automatic logic [POS_COUNT_W-1:0] segment_words(input logic [POS_COUNT_W-1:0] count);
    return (count + POS_COUNT_W'(3)) >> 2;
  endfunction

endpackage
