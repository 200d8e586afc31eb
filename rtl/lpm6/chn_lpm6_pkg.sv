// =============================================================================
// chn_lpm6_pkg.sv : IPv6 engine types, widths and timing
// =============================================================================

package chn_lpm6_pkg;

  import chn_pkg::VRF_W;
  import chn_pkg::MAX_VRF;
  import chn_pkg::NH_W;
  import chn_pkg::TAG_W;
  import chn_pkg::SEQ_W;
  import chn_pkg::PORT_W;
  import chn_pkg::POOL_ADDR_W;
  import chn_pkg::NODE_WORD_W;
  import chn_pkg::CLASS_W;
  import chn_pkg::leaf_type_e;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned L6_PORTS = 4;
  localparam int unsigned L6_ADDR_W = 128;
  localparam int unsigned L6_LEN_W = 8;
  localparam int unsigned L6_MAX_LEN = 128;

  // Stage 1 is the level-1 stage, stages 2 to 15 are the chunk stages
  localparam int unsigned L6_STAGES = 15;
  localparam int unsigned L6_STAGE_W = 4;
  localparam int unsigned L6_FIRST_CHUNK = 2;
  localparam int unsigned L6_PATH_W = 120;

  localparam int unsigned L6_LEAF_DATA_W = 30;
  localparam int unsigned L6_LEAF_W = 32;
  localparam int unsigned L6_LEAVES_PER_WORD = 4;
  localparam int unsigned L6_MARK_LENS = 7;
  localparam int unsigned L6_RAM_DATA_W = 151;

  localparam int unsigned L6_CMD_BEATS = 2;
  localparam int unsigned L6_WEIGHT_W = 8;
  localparam int unsigned L6_SHARE_W = 5;
  localparam int unsigned L6_CREDIT_W = 8;
  localparam int unsigned L6_FRAC_W = 9;

  // ===========================================================================
  // Pipeline timing, in cycles after the accept cycle (cycle 0)
  // ===========================================================================

  localparam int unsigned L6_CHUNK_CYCLES = 7;
  localparam int unsigned L6_CYC_ISSUE = 1;
  localparam int unsigned L6_CYC_L1_OUT = 8;
  localparam int unsigned L6_CYC_RESOLVE = L6_CYC_L1_OUT + (L6_STAGES - 1) * L6_CHUNK_CYCLES;  // 106
  localparam int unsigned L6_LATENCY = L6_CYC_RESOLVE + 4;  // 110
  localparam int unsigned L6_COMMIT_DELAY = 1;
  localparam int unsigned L6_RECLAIM_MARGIN = 8;
  localparam int unsigned L6_RECLAIM_DELAY = L6_LATENCY + L6_RECLAIM_MARGIN;

  // Output cycle of chunk stage k
  function automatic int unsigned l6_stage_out_cycle(input int unsigned stage);
    return L6_CYC_L1_OUT + (stage - 1) * L6_CHUNK_CYCLES;
  endfunction

  // ===========================================================================
  // Pools and trie RAMs
  // ===========================================================================

  // LF1, then C_k and LF_k for k = 2..15 (C_k = 2k-3, LF_k = 2k-2)
  localparam int unsigned L6_NUM_POOLS = 29;
  localparam int unsigned L6_POOL_ID_W = 5;
  localparam int unsigned L6_POOL_LF1 = 0;

  // G1, LF1, then C_k, COV_k and LF_k for k = 2..15 (3k-4, 3k-3, 3k-2), then
  // the default routes
  localparam int unsigned L6_NUM_RAMS = 45;
  localparam int unsigned L6_RAM_ID_W = 6;
  localparam int unsigned L6_RAM_G1 = 0;
  localparam int unsigned L6_RAM_LF1 = 1;
  localparam int unsigned L6_RAM_DEF = 44;

  typedef logic [L6_POOL_ID_W-1:0] l6_pool_t;
  typedef logic [L6_RAM_ID_W-1:0] l6_ram_t;

  function automatic l6_pool_t l6_pool_chunk(input int unsigned stage);
    return l6_pool_t'(2 * stage - 3);
  endfunction

  function automatic l6_pool_t l6_pool_leaf(input int unsigned stage);
    return l6_pool_t'(2 * stage - 2);
  endfunction

  function automatic l6_ram_t l6_ram_chunk(input int unsigned stage);
    return l6_ram_t'(3 * stage - 4);
  endfunction

  function automatic l6_ram_t l6_ram_cover(input int unsigned stage);
    return l6_ram_t'(3 * stage - 3);
  endfunction

  function automatic l6_ram_t l6_ram_leaf(input int unsigned stage);
    return l6_ram_t'(3 * stage - 2);
  endfunction

  // Page size of each pool as the class of its largest block: 16 words in
  // LF1, 4 in a chunk pool (one dense chunk), 64 in a leaf pool
  localparam int unsigned L6_TOP_LF1 = 4;
  localparam int unsigned L6_TOP_CHUNK = 2;
  localparam int unsigned L6_TOP_LEAF = 6;

  function automatic logic [CLASS_W-1:0] l6_pool_top(input int unsigned pool);
    if (pool == L6_POOL_LF1) begin
      return CLASS_W'(L6_TOP_LF1);
    end
    return (pool % 2 == 1) ? CLASS_W'(L6_TOP_CHUNK) : CLASS_W'(L6_TOP_LEAF);
  endfunction

  // Words of each pool in the full build
  function automatic int unsigned l6_full_words(input int unsigned pool);
    int unsigned stage;
    if (pool == L6_POOL_LF1) begin
      return 16384;
    end
    stage = (pool + 3) / 2;
    if (pool % 2 == 1) begin
      case (stage)
        5, 6, 15: return 4096;
        7:        return 16384;
        8:        return 2048;
        default:  return 1024;
      endcase
    end
    case (stage)
      5, 6, 15: return 8192;
      7:        return 16384;
      8:        return 4096;
      default:  return 2048;
    endcase
  endfunction

  // Words of a pool at 1/2^shift of the full size, at least 16 pages
  function automatic int unsigned l6_pool_words(input int unsigned pool, input int unsigned shift);
    int unsigned words;
    int unsigned floor_words;
    words = l6_full_words(pool) >> shift;
    floor_words = 16 << l6_pool_top(pool);
    return (words > floor_words) ? words : floor_words;
  endfunction

  // ===========================================================================
  // Table formats
  // ===========================================================================

  typedef struct packed {
    logic                valid;
    logic [L6_LEN_W-1:0] len;
    logic [NH_W-1:0]     nh;
  } l6_route_t;

  localparam int unsigned L6_ROUTE_W = $bits(l6_route_t);  // 23

  // Route mark: the shorter routes of the holding stage that are merged and
  // enclose the route, one bit a length, and whether a delete wrote the route
  // as its fallback before the route itself was merged
  typedef struct packed {
    logic                    provisional;
    logic [L6_MARK_LENS-1:0] enclosing;
  } l6_mark_t;

  // Route leaf data is {mark, len, nh}, pointer leaf data {stage, 10'b0, addr}
  typedef struct packed {
    leaf_type_e                kind;
    logic [L6_LEAF_DATA_W-1:0] data;
  } l6_leaf_t;

  typedef struct packed {
    l6_mark_t            mark;
    logic [L6_LEN_W-1:0] len;
    logic [NH_W-1:0]     nh;
  } l6_route_data_t;

  typedef struct packed {
    logic [L6_STAGE_W-1:0]                            stage;
    logic [L6_LEAF_DATA_W-L6_STAGE_W-POOL_ADDR_W-1:0] reserved;
    logic [POOL_ADDR_W-1:0]                           addr;
  } l6_pointer_t;

  typedef l6_leaf_t [L6_LEAVES_PER_WORD-1:0] l6_leaf_word_t;

  // Cover of a chunk, the route in its low bits as the lookup reads it
  typedef struct packed {
    l6_mark_t  mark;
    l6_route_t route;
  } l6_cover_t;

  // Cover RAM word of a chunk at stage k: the path holds addr[127:128-8k]
  // left-aligned in addr[127:8], with the bits below the path zero
  typedef struct packed {
    logic [L6_PATH_W-1:0] path;
    l6_mark_t             cover_mark;
    l6_route_t            cover_route;
  } l6_cover_word_t;

  localparam int unsigned L6_COVER_W = $bits(l6_cover_word_t);  // 151

  function automatic int unsigned l6_cover_width(input int unsigned stage);
    return $bits(l6_cover_t) + 8 * stage;
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================

  // Beat 0 of a command; beat 1 carries prefix[127:0]
  typedef struct packed {
    logic [55:0]         reserved3;
    logic [NH_W-1:0]     fb_nh;
    logic                reserved2;
    logic                fb_valid;
    logic [L6_LEN_W-1:0] fb_len;
    logic [1:0]          reserved1;
    logic [NH_W-1:0]     nh;
    logic [SEQ_W-1:0]    seq;
    logic [L6_LEN_W-1:0] len;
    logic [VRF_W-1:0]    vrf;
    logic [3:0]          opcode;
  } l6_cmd_beat0_t;

  typedef struct packed {
    logic                 del;
    logic [VRF_W-1:0]     vrf;
    logic [L6_ADDR_W-1:0] prefix;
    logic [L6_LEN_W-1:0]  len;
    logic [NH_W-1:0]      nh;
    l6_route_t            fallback;
    logic [SEQ_W-1:0]     seq;
  } l6_cmd_t;

  // ===========================================================================
  // Lookup pipeline
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    logic                 token;
    logic [PORT_W-1:0]    port;
    logic [VRF_W-1:0]     vrf;
    logic                 vrf_en;
    logic [L6_ADDR_W-1:0] addr;
    logic [TAG_W-1:0]     tag;
  } l6_slot_t;

  // Hand-over between stages. A stage walks a lookup whose next leaf points
  // at it, and passes every other lookup through unchanged.
  typedef struct packed {
    l6_slot_t  slot;
    l6_route_t best;
    l6_leaf_t  next;
  } l6_level_t;

  typedef struct packed {
    logic                match;
    logic [L6_LEN_W-1:0] len;
    l6_route_t           result;
  } l6_delta_hit_t;

  typedef struct packed {
    logic                valid;
    logic                hit;
    logic [NH_W-1:0]     nh;
    logic [L6_LEN_W-1:0] len;
    logic [TAG_W-1:0]    tag;
    logic [PORT_W-1:0]   port;
  } l6_result_t;

  // ===========================================================================
  // Merge engine access to the trie RAMs
  // ===========================================================================

  typedef struct packed {
    logic                     valid;
    logic                     write;
    logic [POOL_ADDR_W-1:0]   addr;
    logic [L6_RAM_DATA_W-1:0] wdata;
  } l6_ram_req_t;

  typedef struct packed {
    logic                     valid;
    logic [L6_RAM_DATA_W-1:0] rdata;
  } l6_ram_rsp_t;

  // ===========================================================================
  // Delta buffer entries
  // ===========================================================================

  typedef struct packed {
    logic                 del;
    logic [VRF_W-1:0]     vrf;
    logic [L6_ADDR_W-1:0] prefix;
    logic [L6_LEN_W-1:0]  len;
    logic [NH_W-1:0]      nh;
    l6_route_t            fallback;
  } l6_delta_route_t;

  // ===========================================================================
  // Allocator
  // ===========================================================================

  localparam int unsigned L6_HOLD_W = 6;
  localparam int unsigned L6_PAGES_W = 13;

  typedef logic [L6_NUM_POOLS-1:0][L6_HOLD_W-1:0] l6_pool_pages_t;

  typedef struct packed {
    logic [VRF_W-1:0]     vrf;
    l6_pool_t             pool;
    logic [CLASS_W-1:0]   size_class;
    chn_pkg::alloc_mode_e mode;
  } l6_alloc_req_t;

  typedef struct packed {
    logic [VRF_W-1:0]       vrf;
    l6_pool_t               pool;
    logic [CLASS_W-1:0]     size_class;
    logic [POOL_ADDR_W-1:0] addr;
  } l6_free_req_t;

  // ===========================================================================
  // Configuration from the register file
  // ===========================================================================

  // Minimum and maximum are fractions of every pool in 1/256 steps, 256 the
  // whole pool
  typedef struct packed {
    logic [MAX_VRF-1:0]                   vrf_enable;
    logic [L6_PORTS-1:0][L6_WEIGHT_W-1:0] port_weight;
    logic [L6_SHARE_W-1:0]                merge_share;
    logic [MAX_VRF-1:0][L6_FRAC_W-1:0]    vrf_min;
    logic [MAX_VRF-1:0][L6_FRAC_W-1:0]    vrf_max;
  } l6_config_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Stage that holds a route of this length: 1 for 1..16, byte index above
  function automatic logic [L6_STAGE_W-1:0] l6_stage_of_len(input logic [L6_LEN_W-1:0] len);
    if (len <= L6_LEN_W'(16)) begin
      return L6_STAGE_W'(1);
    end
    return L6_STAGE_W'((len - 1'b1) >> 3);
  endfunction

  // An entry shorter than the group index spans several level-1 groups
  function automatic logic l6_long_entry(input logic [L6_LEN_W-1:0] len);
    return (len != '0) && (len < L6_LEN_W'(10));
  endfunction

  function automatic logic [L6_ADDR_W-1:0] l6_prefix_mask(input logic [L6_LEN_W-1:0] len);
    return (len >= L6_LEN_W'(L6_MAX_LEN)) ? {L6_ADDR_W{1'b1}} : ~({L6_ADDR_W{1'b1}} >> len);
  endfunction

  // Pages an add holds from commit to retirement: the level-1 segment, and
  // one page in the chunk and leaf pools of every stage from 2 down to the
  // route's own, where its route node, a branch node and a rebuilt parent
  // may be built
  function automatic l6_pool_pages_t l6_hold_pages(input logic [L6_LEN_W-1:0] len);
    l6_pool_pages_t pages;
    logic [L6_STAGE_W-1:0] stage;
    pages = '0;
    stage = l6_stage_of_len(len);
    if (len >= L6_LEN_W'(1) && len <= L6_LEN_W'(5)) begin
      pages[L6_POOL_LF1] = L6_HOLD_W'(1) << (6 - len);
    end else if (len >= L6_LEN_W'(6)) begin
      pages[L6_POOL_LF1] = L6_HOLD_W'(1);
    end
    if (len >= L6_LEN_W'(17)) begin
      for (int unsigned k = L6_FIRST_CHUNK; k <= L6_STAGES; k++) begin
        if (k <= stage) begin
          pages[2*k-3] = L6_HOLD_W'(1);
          pages[2*k-2] = L6_HOLD_W'(1);
        end
      end
    end
    return pages;
  endfunction

endpackage
