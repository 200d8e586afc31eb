// =============================================================================
// chn_pkg.sv : shared types, widths and pipeline constants
// =============================================================================

package chn_pkg;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned VRF_W = 4;
  localparam int unsigned MAX_VRF = 16;
  localparam int unsigned ADDR_W = 32;
  localparam int unsigned LEN_W = 6;
  localparam int unsigned NH_W = 14;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned IN_PORT_W = 8;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned PORT_W = 2;

  localparam int unsigned LEAF_W = 22;
  localparam int unsigned LEAVES_PER_WORD = 4;
  localparam int unsigned LEAF_WORD_W = LEAF_W * LEAVES_PER_WORD;  // 88
  localparam int unsigned NODE_WORD_W = 104;
  localparam int unsigned RAM_DATA_W = NODE_WORD_W;
  localparam int unsigned POOL_ADDR_W = 16;
  localparam int unsigned PTR_W = 20;
  localparam int unsigned CODEWORD_W = 16;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned SPARSE_HEADS = 8;
  localparam int unsigned HEAD_W = 8;
  localparam int unsigned GROUPS_PER_VRF = 1024;
  localparam int unsigned G1_INDEX_W = 10;

  localparam int unsigned CMD_DATA_W = 128;
  localparam int unsigned STS_DATA_W = 32;

  localparam int unsigned DELTA_ENTRIES = 256;
  localparam int unsigned DELTA_IDX_W = 8;
  localparam int unsigned DELTA_RESERVED = 8;
  localparam int unsigned VRF_QUEUE_DEPTH = 4;

  localparam int unsigned NUM_POOLS = 5;
  localparam int unsigned POOL_ID_W = 3;
  localparam int unsigned CLASS_W = 3;
  localparam int unsigned WORDS_W = 17;

  localparam int unsigned NH_PORT_ENTRIES = 16384;
  localparam int unsigned NH_PORT_W = 9;

  // ===========================================================================
  // Pipeline timing, in cycles after the accept cycle (cycle 0)
  // ===========================================================================

  localparam int unsigned LATENCY = 26;
  localparam int unsigned COMMIT_DELAY = 1;
  localparam int unsigned RAM_LATENCY = 2;

  localparam int unsigned CYC_ISSUE = 1;
  localparam int unsigned CYC_G1_ADDR = 1;
  localparam int unsigned CYC_LF1_ADDR = 5;
  localparam int unsigned CYC_L1_OUT = 8;
  localparam int unsigned CHUNK_CYCLES = 7;
  localparam int unsigned CHUNK_LEAF_OFS = 4;
  localparam int unsigned CYC_L2_IN = CYC_L1_OUT;
  localparam int unsigned CYC_L2_OUT = CYC_L2_IN + CHUNK_CYCLES;
  localparam int unsigned CYC_L3_IN = CYC_L2_OUT;
  localparam int unsigned CYC_L3_OUT = CYC_L3_IN + CHUNK_CYCLES;
  localparam int unsigned CYC_RESOLVE = CYC_L3_OUT;
  localparam int unsigned CYC_DELTA_OUT = 6;

  // Reclaim waits this long after the commit token was issued
  localparam int unsigned RECLAIM_MARGIN = 8;
  localparam int unsigned RECLAIM_DELAY = LATENCY + RECLAIM_MARGIN;

  // ===========================================================================
  // Reset values of configuration
  // ===========================================================================

  localparam int unsigned DEFAULT_CREDITS = 32;
  localparam int unsigned DEFAULT_MERGE_SHARE = 8;
  localparam int unsigned DEFAULT_WEIGHT = 1;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned SHARE_W = 5;
  localparam int unsigned CREDIT_W = 8;

  // ===========================================================================
  // Encodings
  // ===========================================================================

  typedef enum logic [1:0] {
    LEAF_EMPTY      = 2'd0,
    LEAF_ROUTE      = 2'd1,
    LEAF_SPARSE_PTR = 2'd2,
    LEAF_DENSE_PTR  = 2'd3
  } leaf_type_e;

  typedef enum logic [3:0] {
    OP_ADD    = 4'd1,
    OP_MODIFY = 4'd2,
    OP_DELETE = 4'd3
  } opcode_e;

  typedef enum logic [2:0] {
    STS_OK        = 3'd0,
    STS_QUOTA     = 3'd1,
    STS_FULL      = 3'd2,
    STS_MALFORMED = 3'd3
  } status_e;

  typedef enum logic [POOL_ID_W-1:0] {
    POOL_LF1 = 3'd0,
    POOL_C2  = 3'd1,
    POOL_LF2 = 3'd2,
    POOL_C3  = 3'd3,
    POOL_LF3 = 3'd4
  } pool_e;

  // Trie RAMs that merge tokens reach, in pipeline order
  localparam int unsigned NUM_RAMS = 9;
  typedef enum logic [3:0] {
    RAM_G1   = 4'd0,
    RAM_LF1  = 4'd1,
    RAM_C2   = 4'd2,
    RAM_COV2 = 4'd3,
    RAM_LF2  = 4'd4,
    RAM_C3   = 4'd5,
    RAM_COV3 = 4'd6,
    RAM_LF3  = 4'd7,
    RAM_DEF  = 4'd8
  } ram_e;

  // ===========================================================================
  // Table formats
  // ===========================================================================

  typedef struct packed {
    logic             valid;
    logic [LEN_W-1:0] len;
    logic [NH_W-1:0]  nh;
  } route_t;

  localparam int unsigned ROUTE_W = $bits(route_t);

  typedef struct packed {
    leaf_type_e       kind;
    logic [PTR_W-1:0] data;
  } leaf_t;

  typedef leaf_t [LEAVES_PER_WORD-1:0] leaf_word_t;

  // Group word (G1) and each word of a dense chunk
  typedef struct packed {
    logic [POOL_ADDR_W-1:0]     base;
    logic [3:0][OFFSET_W-1:0]   offset;
    logic [3:0][CODEWORD_W-1:0] codeword;
  } code_word_t;

  // Sparse chunk word, heads in ascending order and head 0 always zero
  typedef struct packed {
    logic [NODE_WORD_W-POOL_ADDR_W-4-SPARSE_HEADS*HEAD_W-1:0] reserved;
    logic [POOL_ADDR_W-1:0]                                   base;
    logic [3:0]                                               count;
    logic [SPARSE_HEADS-1:0][HEAD_W-1:0]                      head;
  } sparse_word_t;

  // ===========================================================================
  // Commands and status
  // ===========================================================================

  typedef struct packed {
    logic [26-1:0]     reserved3;
    logic [NH_W-1:0]   fb_nh;
    logic              fb_valid;
    logic              reserved2;
    logic [LEN_W-1:0]  fb_len;
    logic [1:0]        reserved1;
    logic [NH_W-1:0]   nh;
    logic [ADDR_W-1:0] prefix;
    logic [SEQ_W-1:0]  seq;
    logic [1:0]        reserved0;
    logic [LEN_W-1:0]  len;
    logic [VRF_W-1:0]  vrf;
    logic [3:0]        opcode;
  } cmd_beat_t;

  typedef struct packed {
    logic [STS_DATA_W-SEQ_W-3-1:0] reserved;
    status_e                       code;
    logic [SEQ_W-1:0]              seq;
  } sts_beat_t;

  // Validated command as it leaves the parser
  typedef struct packed {
    logic              del;
    logic [VRF_W-1:0]  vrf;
    logic [ADDR_W-1:0] prefix;
    logic [LEN_W-1:0]  len;
    logic [NH_W-1:0]   nh;
    route_t            fallback;
    logic [SEQ_W-1:0]  seq;
  } cmd_t;

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    logic                 token;
    logic [PORT_W-1:0]    port;
    logic                 src;
    logic [VRF_W-1:0]     vrf;
    logic                 vrf_en;
    logic                 rpf_strict;
    logic [ADDR_W-1:0]    addr;
    logic [TAG_W-1:0]     tag;
    logic [IN_PORT_W-1:0] in_port;
  } slot_t;

  // Hand-over between trie levels
  typedef struct packed {
    slot_t  slot;
    route_t best;
    leaf_t  next;
  } level_t;

  // Longest delta match, carried to the resolve stage
  typedef struct packed {
    logic             match;
    logic [LEN_W-1:0] len;
    route_t           result;
  } delta_hit_t;

  typedef struct packed {
    logic              valid;
    logic              hit;
    logic [NH_W-1:0]   nh;
    logic [LEN_W-1:0]  len;
    logic [TAG_W-1:0]  tag;
    logic [PORT_W-1:0] port;
    logic              rpf_pass;
  } result_t;

  // ===========================================================================
  // Merge engine access to the trie RAMs
  // ===========================================================================

  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [POOL_ADDR_W-1:0] addr;
    logic [RAM_DATA_W-1:0]  wdata;
  } ram_req_t;

  typedef struct packed {
    logic                  valid;
    logic [RAM_DATA_W-1:0] rdata;
  } ram_rsp_t;

  // ===========================================================================
  // Delta buffer entries
  // ===========================================================================

  typedef struct packed {
    logic              del;
    logic [VRF_W-1:0]  vrf;
    logic [ADDR_W-1:0] prefix;
    logic [LEN_W-1:0]  len;
    logic [NH_W-1:0]   nh;
    route_t            fallback;
  } delta_route_t;

  // ===========================================================================
  // Allocator
  // ===========================================================================

  typedef logic [NUM_POOLS-1:0][WORDS_W-1:0] pool_words_t;

  // Page size of each pool, as the class of its largest block
  localparam logic [NUM_POOLS-1:0][CLASS_W-1:0] POOL_TOP = {3'd6, 3'd2, 3'd6, 3'd2, 3'd4};

  // Whole pages a pending add holds, at most 32 (a /1 in LF1)
  localparam int unsigned HOLD_W = 6;

  typedef logic [NUM_POOLS-1:0][HOLD_W-1:0] pool_pages_t;

  // Where an allocation may look once the VRF's own free blocks do not fit
  typedef enum logic [1:0] {
    ALLOC_OWN     = 2'd0,
    ALLOC_HOLD    = 2'd1,
    ALLOC_RESERVE = 2'd2
  } alloc_mode_e;

  typedef struct packed {
    logic [VRF_W-1:0]   vrf;
    pool_e              pool;
    logic [CLASS_W-1:0] size_class;
    alloc_mode_e        mode;
  } alloc_req_t;

  typedef struct packed {
    logic [VRF_W-1:0]       vrf;
    pool_e                  pool;
    logic [CLASS_W-1:0]     size_class;
    logic [POOL_ADDR_W-1:0] addr;
  } free_req_t;

  // ===========================================================================
  // Configuration from the register file
  // ===========================================================================

  typedef struct packed {
    logic [MAX_VRF-1:0]                             vrf_enable;
    logic [MAX_VRF-1:0]                             rpf_strict;
    logic [MAX_PORTS-1:0][WEIGHT_W-1:0]             port_weight;
    logic [SHARE_W-1:0]                             merge_share;
    logic [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] pool_min;
    logic [MAX_VRF-1:0][NUM_POOLS-1:0][WORDS_W-1:0] pool_max;
  } config_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Words an add may grow each pool by, held from commit until retirement
  function automatic pool_words_t add_charge(input logic [LEN_W-1:0] len);
    pool_words_t charge;
    charge = '0;
    if (len >= 6'd1 && len <= 6'd9) begin
      charge[POOL_LF1] = WORDS_W'(1) << (6'd10 - len);
    end else if (len >= 6'd10) begin
      charge[POOL_LF1] = WORDS_W'(8);
    end
    if (len >= 6'd17) begin
      charge[POOL_C2]  = WORDS_W'(4);
      charge[POOL_LF2] = WORDS_W'(32);
    end
    if (len >= 6'd25) begin
      charge[POOL_C3]  = WORDS_W'(4);
      charge[POOL_LF3] = WORDS_W'(32);
    end
    return charge;
  endfunction

  // Pages held from commit until retirement, the charge rounded up to pages
  function automatic pool_pages_t hold_pages(input logic [LEN_W-1:0] len);
    pool_words_t charge;
    pool_pages_t pages;
    charge = add_charge(len);
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      pages[pool] = HOLD_W'((charge[pool] + ((WORDS_W'(1) << POOL_TOP[pool]) - 1'b1)) >> POOL_TOP[pool]);
    end
    return pages;
  endfunction

  // An entry shorter than the group index spans several level-1 groups, the
  // default route none
  function automatic logic long_entry(input logic [LEN_W-1:0] len);
    return (len != '0) && (len < LEN_W'(G1_INDEX_W));
  endfunction

  function automatic logic [ADDR_W-1:0] prefix_mask(input logic [LEN_W-1:0] len);
    return ~({ADDR_W{1'b1}} >> len);
  endfunction

  // APB4 write data after byte strobes, against the current register value
  function automatic logic [31:0] apply_strobe(input logic [31:0] old_value, input logic [31:0] new_value,
                                               input logic [3:0] strobe);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
    end
    return result;
  endfunction

endpackage
