// =============================================================================
// chn_lpm6_merge_pkg.sv : IPv6 merge engine internal types
// =============================================================================

package chn_lpm6_merge_pkg;

  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned M6_QUEUE_DEPTH = 2;
  localparam int unsigned M6_QUEUE_COUNT_W = $clog2(M6_QUEUE_DEPTH + 1);
  localparam int unsigned M6_COVER_DEPTH = 256;
  localparam int unsigned M6_LEAF_WORD_W = L6_LEAF_W * L6_LEAVES_PER_WORD;  // 128
  localparam int unsigned M6_PATH_DEPTH = 3;

  // Cycles after a token grant until it has passed the default route RAM
  localparam int unsigned M6_TOKEN_FLIGHT = L6_LATENCY + 4;
  localparam int unsigned M6_FLIGHT_W = $clog2(M6_TOKEN_FLIGHT + 1);

  // ===========================================================================
  // Builder
  // ===========================================================================

  typedef struct packed {
    build_op_e              op;
    logic                   empty_node;
    logic [HEAD_W-1:0]      last_position;
    logic [HEAD_W-1:0]      range_low;
    logic [HEAD_W-1:0]      range_high;
    logic [L6_LEN_W-1:0]    level_top;
    logic [L6_LEN_W-1:0]    route_len;
    l6_leaf_t               new_leaf;
    logic [1:0]             set_valid;
    logic [1:0][HEAD_W-1:0] set_position;
    l6_leaf_t [1:0]         set_leaf;
  } m6_build_cfg_t;

  typedef struct packed {
    logic                   changed;
    logic                   occupied;
    logic                   routes;
    logic [1:0]             pointers;
    logic                   present;
    logic                   pointer_in_range;
    logic [POS_COUNT_W-1:0] count;
    l6_leaf_t               pointer_leaf;
  } m6_build_result_t;

  // ===========================================================================
  // Walk
  // ===========================================================================

  // One node on the walk and the leaf word that holds its path leaf
  typedef struct packed {
    logic [L6_STAGE_W-1:0]  stage;
    logic [POOL_ADDR_W-1:0] addr;
    logic                   dense;
    l6_cover_word_t         cover_word;
    logic [POOL_ADDR_W-1:0] leaf_addr;
    logic [1:0]             leaf_lane;
    l6_leaf_word_t          leaf_word;
  } m6_path_node_t;

  // Sequencer states, shared by the walk and the commit side
  typedef enum logic [4:0] {
    SEQ_IDLE,
    SEQ_DEF_READ,
    SEQ_DEF_WAIT,
    SEQ_GROUP,
    SEQ_HEADER_READ,
    SEQ_HEADER_WAIT,
    SEQ_DECODE,
    SEQ_LEAF_ADDR,
    SEQ_LEAF_READ,
    SEQ_LEAF_WAIT,
    SEQ_STEP,
    SEQ_SEGMENT,
    SEQ_BUILD,
    SEQ_BUILD_WAIT,
    SEQ_DECIDE,
    SEQ_STORE,
    SEQ_STORE_WAIT,
    SEQ_CHILD_READ,
    SEQ_CHILD_WAIT,
    SEQ_COMMIT,
    SEQ_COMMIT_WAIT,
    SEQ_COVERS,
    SEQ_COVERS_WAIT,
    SEQ_FINISH,
    SEQ_RELOC,
    SEQ_RELOC_WAIT
  } m6_seq_state_e;

  // Work of the node being built
  typedef enum logic [1:0] {
    JOB_ROUTE,
    JOB_NEW,
    JOB_BRANCH,
    JOB_PARENT
  } m6_job_e;

  // Case found by the walk
  typedef enum logic [1:0] {
    CASE_REBUILD,
    CASE_NEW,
    CASE_ABOVE,
    CASE_BRANCH
  } m6_case_e;

  // Walk state and the node being built, as the commit side sees them
  typedef struct packed {
    m6_seq_state_e state;
    m6_job_e job;
    m6_case_e case_found;
    logic parent_index;
    logic [L6_STAGE_W-1:0] route_stage;
    l6_route_t cover_route;
    m6_build_cfg_t rule_cfg;
    logic [HEAD_W-1:0] range_low;
    logic [HEAD_W-1:0] range_high;
    m6_path_node_t [M6_PATH_DEPTH-1:0] path;
    logic node_group;
    logic [L6_STAGE_W-1:0] node_stage;
    logic [POOL_ADDR_W-1:0] node_addr;
    logic node_dense;
    logic node_empty;
    l6_cover_word_t node_cover;
    l6_cover_word_t new_cover;
    logic [POS_COUNT_W-1:0] count;
    logic [POOL_ADDR_W-1:0] base;
    logic [POOL_ADDR_W-1:0] group_addr;
  } m6_walk_t;

  // Write of a node or a commit, handed to the store
  typedef enum logic [1:0] {
    M6_STORE_GROUP  = 2'd0,
    M6_STORE_CHUNK  = 2'd1,
    M6_STORE_COMMIT = 2'd2
  } m6_store_e;

  typedef struct packed {
    logic                     write;
    l6_ram_t                  ram;
    logic [POOL_ADDR_W-1:0]   addr;
    logic [L6_RAM_DATA_W-1:0] data;
  } m6_access_t;

  typedef struct packed {
    m6_store_e             kind;
    logic [L6_STAGE_W-1:0] stage;
    l6_cover_word_t        cover_word;
    m6_access_t            commit;
    logic                  commit_cover_valid;
    m6_access_t            commit_cover;
  } m6_store_cmd_t;

  // ===========================================================================
  // Reserve return
  // ===========================================================================

  // Blocks of the node a step stored, and the word that refers to the node:
  // the group word of a group, the parent's pointer leaf word of a chunk
  typedef struct packed {
    logic                   group;
    logic [L6_STAGE_W-1:0]  stage;
    logic                   dense;
    logic [POS_COUNT_W-1:0] words;
    logic [CLASS_W-1:0]     segment_class;
    logic                   segment_lent;
    logic [POOL_ADDR_W-1:0] segment_addr;
    logic                   chunk_lent;
    logic [POOL_ADDR_W-1:0] chunk_addr;
    l6_ram_t                ref_ram;
    logic [POOL_ADDR_W-1:0] ref_addr;
    logic [1:0]             ref_lane;
  } m6_reloc_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  typedef route_codec#(
      .LEAF_T     (l6_leaf_t),
      .ROUTE_T    (l6_route_t),
      .ROUTE_LEN_W(L6_LEN_W)
  ) m6_codec;

  // Covers as leaves and back, with their marks. An invalid cover is an empty
  // leaf, which keeps its mark.
  function automatic l6_leaf_t m6_cover_leaf(input l6_cover_t chunk_cover);
    l6_leaf_t       leaf;
    l6_route_data_t data;
    data      = '{mark: chunk_cover.mark, len: '0, nh: '0};
    leaf.kind = chunk_cover.route.valid ? LEAF_ROUTE : LEAF_EMPTY;
    if (chunk_cover.route.valid) begin
      data.len = chunk_cover.route.len;
      data.nh  = chunk_cover.route.nh;
    end
    leaf.data = data;
    return leaf;
  endfunction

  function automatic l6_cover_t m6_leaf_cover(input l6_leaf_t leaf);
    l6_route_data_t data;
    l6_cover_t      chunk_cover;
    data        = l6_route_data_t'(leaf.data);
    chunk_cover = '0;
    if (!leaf.kind[1]) begin
      chunk_cover.mark = data.mark;
    end
    if (leaf.kind == LEAF_ROUTE) begin
      chunk_cover.route = '{valid: 1'b1, len: data.len, nh: data.nh};
    end
    return chunk_cover;
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic l6_cover_t m6_word_cover(input l6_cover_word_t word);
    return '{mark: word.cover_mark, route: word.cover_route};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic l6_cover_word_t m6_cover_word(input logic [L6_PATH_W-1:0] path, input l6_cover_t chunk_cover);
    return '{path: path, cover_mark: chunk_cover.mark, cover_route: chunk_cover.route};
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic l6_pointer_t m6_leaf_pointer(input l6_leaf_t leaf);
    return l6_pointer_t'(leaf.data);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic l6_leaf_t m6_pointer_leaf(input logic [L6_STAGE_W-1:0] stage, input logic [POOL_ADDR_W-1:0] addr,
                                               input logic dense);
    l6_leaf_t    leaf;
    l6_pointer_t pointer;
    pointer.stage    = stage;
    pointer.reserved = '0;
    pointer.addr     = addr;
    leaf.kind        = dense ? LEAF_DENSE_PTR : LEAF_SPARSE_PTR;
    leaf.data        = pointer;
    return leaf;
  endfunction

  // Position of an address in a node of the stage: addr[117:112] in a group,
  // byte k at chunk stage k
  function automatic logic [HEAD_W-1:0] m6_position(input logic [L6_ADDR_W-1:0] addr,
                                                    input logic [L6_STAGE_W-1:0] stage);
    if (stage <= L6_STAGE_W'(1)) begin
      return HEAD_W'(addr[117:112]);
    end
    return addr[L6_ADDR_W-1-8*stage-:8];
  endfunction

  // Path of a chunk at the stage: the address bits above its byte, left-aligned
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [L6_PATH_W-1:0] m6_path(input logic [L6_ADDR_W-1:0] addr,
                                                   input logic [L6_STAGE_W-1:0] stage);
    logic [L6_PATH_W-1:0] mask;
    mask = ~({L6_PATH_W{1'b1}} >> (8 * stage));
    return addr[L6_ADDR_W-1-:L6_PATH_W] & mask;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Byte of an existing child at the stage of a new node above it
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [HEAD_W-1:0] m6_path_byte(input l6_cover_word_t word, input logic [L6_STAGE_W-1:0] stage);
    return m6_position({word.path, 8'h00}, stage);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // RAM and pool numbers of a stage. A stage below the first chunk stage
  // takes the group's RAMs and LF1, so every stage value numbers an entry
  // inside the 45 RAM and 29 pool arrays.
  function automatic l6_ram_t m6_ram_header(input logic [L6_STAGE_W-1:0] stage);
    return (stage < L6_STAGE_W'(L6_FIRST_CHUNK)) ? l6_ram_t'(L6_RAM_G1) : l6_ram_chunk(32'(stage));
  endfunction

  function automatic l6_ram_t m6_ram_cover(input logic [L6_STAGE_W-1:0] stage);
    return (stage < L6_STAGE_W'(L6_FIRST_CHUNK)) ? l6_ram_t'(L6_RAM_G1) : l6_ram_cover(32'(stage));
  endfunction

  function automatic l6_ram_t m6_ram_leaf(input logic [L6_STAGE_W-1:0] stage);
    return (stage < L6_STAGE_W'(L6_FIRST_CHUNK)) ? l6_ram_t'(L6_RAM_LF1) : l6_ram_leaf(32'(stage));
  endfunction

  function automatic l6_pool_t m6_pool_chunk(input logic [L6_STAGE_W-1:0] stage);
    return (stage < L6_STAGE_W'(L6_FIRST_CHUNK)) ? l6_pool_t'(L6_POOL_LF1) : l6_pool_chunk(32'(stage));
  endfunction

  function automatic l6_pool_t m6_pool_leaf(input logic [L6_STAGE_W-1:0] stage);
    return (stage < L6_STAGE_W'(L6_FIRST_CHUNK)) ? l6_pool_t'(L6_POOL_LF1) : l6_pool_leaf(32'(stage));
  endfunction

  // A RAM number that another unit hands over, held inside the RAM arrays
  function automatic l6_ram_t m6_ram_bound(input l6_ram_t ram);
    return (ram < l6_ram_t'(L6_NUM_RAMS)) ? ram : l6_ram_t'(L6_RAM_DEF);
  endfunction

  // Longest length a stage holds
  function automatic logic [L6_LEN_W-1:0] m6_level_top(input logic [L6_STAGE_W-1:0] stage);
    return (stage <= L6_STAGE_W'(1)) ? L6_LEN_W'(16) : L6_LEN_W'({stage, 3'b000} + 8'd8);
  endfunction

  // Build settings of a whole node of the stage
  function automatic m6_build_cfg_t m6_cfg_node(input logic [L6_STAGE_W-1:0] stage);
    m6_build_cfg_t cfg;
    cfg               = '0;
    cfg.last_position = (stage == L6_STAGE_W'(1)) ? HEAD_W'(GROUP_POSITIONS - 1) : HEAD_W'(CHUNK_POSITIONS - 1);
    cfg.level_top     = m6_level_top(stage);
    return cfg;
  endfunction

  // ===========================================================================
  // Route marks
  // ===========================================================================

  typedef logic [L6_MARK_LENS-1:0] m6_lens_t;

  // A mark tracks the lengths of its stage from base to the stage's longest
  // length less one: 10 to 15 in a group, 8k+1 to 8k+7 at chunk stage k
  function automatic logic [L6_LEN_W-1:0] m6_mark_base(input logic [L6_LEN_W-1:0] level_top);
    return (level_top == L6_LEN_W'(16)) ? L6_LEN_W'(10) : level_top - L6_LEN_W'(7);
  endfunction

  function automatic m6_lens_t m6_mark_bit(input logic [L6_LEN_W-1:0] level_top, input logic [L6_LEN_W-1:0] len);
    m6_lens_t lens;
    for (int unsigned j = 0; j < L6_MARK_LENS; j++) begin
      lens[j] = (len == m6_mark_base(level_top) + L6_LEN_W'(j)) && (len < level_top);
    end
    return lens;
  endfunction

  // Which leaves an entry replaces, as in the IPv4 engine
  typedef leaf_rule#(
      .LEAF_T     (l6_leaf_t),
      .CFG_T      (m6_build_cfg_t),
      .ROUTE_LEN_W(L6_LEN_W)
  ) m6_route_rule;

  // Leaf rule of the builder and the cover rewrite, which takes a cover as a
  // leaf: the replacement of m6_route_rule with the marks set. A mark names
  // the tracked routes of its stage that are merged and contain the position,
  // less the leaf's own route. A delete whose fallback passes over such a
  // route, because that route's delete committed and has not merged, leaves
  // it in the fallback's or the empty leaf's mark. A route is present where a
  // leaf in range holds it merged or names it.
  // verilator lint_off DECLFILENAME
  // verilator lint_off UNUSEDSIGNAL
  virtual class m6_mark_rule;
    static function automatic l6_leaf_t apply(input m6_build_cfg_t cfg, input l6_leaf_t old_leaf);
      l6_leaf_t       new_leaf;
      l6_route_data_t old_route;
      l6_route_data_t new_route;
      m6_lens_t       route_bit;
      m6_lens_t       old_bit;
      m6_lens_t       fallback_bit;
      logic           old_is_route;
      logic           old_longer;
      logic           replaced;

      new_leaf     = m6_route_rule::apply(cfg, old_leaf);
      old_route    = l6_route_data_t'(old_leaf.data);
      new_route    = l6_route_data_t'(new_leaf.data);
      route_bit    = m6_mark_bit(cfg.level_top, cfg.route_len);
      old_bit      = m6_mark_bit(cfg.level_top, old_route.len);
      fallback_bit = m6_mark_bit(cfg.level_top, new_route.len);
      old_is_route = old_leaf.kind == LEAF_ROUTE;
      old_longer   = old_is_route && (old_route.len > cfg.route_len);
      replaced     = (cfg.op == BUILD_ADD) ? !old_leaf.kind[1] && !old_longer : m6_route_rule::present(cfg, old_leaf);

      if ((cfg.op == BUILD_ADD) && replaced) begin
        // The added route takes the mark of what it replaces, and that route once merged
        new_route.mark.enclosing = old_route.mark.enclosing & ~route_bit;
        if (old_is_route && !old_route.mark.provisional && (old_route.len < cfg.route_len)) begin
          new_route.mark.enclosing = (old_route.mark.enclosing | old_bit) & ~route_bit;
        end
      end else if (cfg.op == BUILD_ADD) begin
        new_route.mark.enclosing = old_route.mark.enclosing | route_bit;
      end else if ((cfg.op == BUILD_DELETE) && replaced) begin
        // A fallback that the deleted route's mark lacks is not merged yet
        new_route.mark.enclosing = old_route.mark.enclosing & ~fallback_bit;
        new_route.mark.provisional = (new_leaf.kind == LEAF_ROUTE) && (fallback_bit != '0) &&
                                     ((old_route.mark.enclosing & fallback_bit) == '0);
      end else if (cfg.op == BUILD_DELETE) begin
        new_route.mark.enclosing = old_route.mark.enclosing & ~route_bit;
      end

      if (!new_leaf.kind[1] && ((cfg.op == BUILD_ADD) || (cfg.op == BUILD_DELETE))) begin
        new_leaf.data = new_route;
      end
      return new_leaf;
    endfunction

    static function automatic logic present(input m6_build_cfg_t cfg, input l6_leaf_t old_leaf);
      l6_route_data_t old_route;
      logic           named;
      old_route = l6_route_data_t'(old_leaf.data);
      named     = ((cfg.op == BUILD_ADD) || (cfg.op == BUILD_DELETE)) && !old_leaf.kind[1] &&
                  ((old_route.mark.enclosing & m6_mark_bit(cfg.level_top, cfg.route_len)) != '0);
      return (m6_route_rule::present(cfg, old_leaf) && !old_route.mark.provisional) || named;
    endfunction

    // An empty leaf that names a merged route keeps its node
    static function automatic logic holds(input l6_leaf_t leaf);
      l6_route_data_t data;
      data = l6_route_data_t'(leaf.data);
      return (leaf.kind == LEAF_ROUTE) || ((leaf.kind == LEAF_EMPTY) && (data.mark != '0));
    endfunction
  endclass
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on DECLFILENAME

endpackage
