// =============================================================================
// chn_ecmp_pkg.sv : ECMP resolver types, widths and timing
// =============================================================================

package chn_ecmp_pkg;

  // ===========================================================================
  // Field widths
  // ===========================================================================

  localparam int unsigned ECMP_PORTS = 4;
  localparam int unsigned ECMP_PORT_W = 2;
  localparam int unsigned MEMBER_W = 14;
  localparam int unsigned HASH_W = 16;
  localparam int unsigned ECMP_TAG_W = 8;

  localparam int unsigned GROUPS = 1024;
  localparam int unsigned GROUP_W = 10;
  localparam int unsigned GROUP_FIELD_W = 16;
  localparam int unsigned GROUP_SELECT_W = MEMBER_W - GROUP_W;  // 4

  localparam int unsigned BUCKETS = 65536;
  localparam int unsigned BUCKET_W = 16;
  localparam int unsigned UNIT_BUCKETS = 64;
  localparam int unsigned UNIT_SHIFT = 6;
  localparam int unsigned UNITS = BUCKETS / UNIT_BUCKETS;  // 1,024
  localparam int unsigned UNIT_W = 10;
  localparam int unsigned UNIT_COUNT_W = UNIT_W + 1;

  // B = 64 << size class, class 0 to 6
  localparam int unsigned SIZE_CLASSES = 7;
  localparam int unsigned SIZE_CLASS_W = 3;
  localparam int unsigned MIN_GROUP_BUCKETS = 64;
  localparam int unsigned MAX_GROUP_BUCKETS = 4096;
  localparam int unsigned GROUP_BUCKETS_W = 13;

  localparam int unsigned MAX_MEMBERS = 64;
  localparam int unsigned MEMBER_INDEX_W = 6;
  localparam int unsigned MEMBER_COUNT_W = 7;

  localparam int unsigned ECMP_CMD_W = 128;
  localparam int unsigned ECMP_STS_W = 32;
  localparam int unsigned ECMP_SEQ_W = 16;
  localparam int unsigned CMD_QUEUE_DEPTH = 8;

  // ===========================================================================
  // Timing, in cycles after the accept cycle (cycle 0)
  // ===========================================================================

  localparam int unsigned ECMP_LATENCY = 12;
  localparam int unsigned ECMP_COMMIT_DELAY = 1;

  // Read data of a maintenance access returns this many cycles after its grant
  localparam int unsigned MAINT_RSP_DELAY = 8;

  // ===========================================================================
  // Reset values of configuration
  // ===========================================================================

  localparam int unsigned ECMP_CREDITS = 32;
  localparam logic [MEMBER_W-1:0] DEFAULT_GROUP_BASE = 14'd15360;
  localparam int unsigned DEFAULT_MAINT_SHARE = 8;

  // ===========================================================================
  // Front end and pipeline slot
  // ===========================================================================

  localparam int unsigned ECMP_QUEUE_DEPTH = 8;
  localparam int unsigned ECMP_WEIGHT_W = 8;
  localparam int unsigned ECMP_SHARE_W = 5;
  localparam int unsigned DEFAULT_PORT_WEIGHT = 1;

  typedef struct packed {
    logic                   valid;
    logic [ECMP_PORT_W-1:0] port;
    logic [MEMBER_W-1:0]    nh;
    logic [HASH_W-1:0]      hash;
    logic [ECMP_TAG_W-1:0]  tag;
  } ecmp_slot_t;

  // ===========================================================================
  // Commands and status
  // ===========================================================================

  typedef enum logic [3:0] {
    ECMP_CREATE  = 4'd1,
    ECMP_DESTROY = 4'd2,
    ECMP_ADD     = 4'd3,
    ECMP_REMOVE  = 4'd4,
    ECMP_REPLACE = 4'd5
  } ecmp_opcode_e;

  typedef enum logic [2:0] {
    ECMP_STS_OK        = 3'd0,
    ECMP_STS_MALFORMED = 3'd1,
    ECMP_STS_ABSENT    = 3'd2,
    ECMP_STS_EXISTS    = 3'd3,
    ECMP_STS_FULL      = 3'd4,
    ECMP_STS_LIMIT     = 3'd5
  } ecmp_status_e;

  localparam int unsigned ECMP_STATUS_CODES = 6;

  typedef struct packed {
    logic [33:0]              reserved3;
    logic [MEMBER_W-1:0]      new_member;
    logic [1:0]               reserved2;
    logic [MEMBER_W-1:0]      member;
    logic [15:0]              buckets;
    logic [GROUP_FIELD_W-1:0] group;
    logic [ECMP_SEQ_W-1:0]    seq;
    logic [11:0]              reserved1;
    logic [3:0]               opcode;
  } ecmp_cmd_beat_t;

  typedef struct packed {
    logic [ECMP_STS_W-ECMP_SEQ_W-3-1:0] reserved;
    ecmp_status_e                       code;
    logic [ECMP_SEQ_W-1:0]              seq;
  } ecmp_sts_beat_t;

  // Command as it leaves the parser, checked for the malformed rules
  typedef struct packed {
    logic                    malformed;
    ecmp_opcode_e            opcode;
    logic [ECMP_SEQ_W-1:0]   seq;
    logic [GROUP_W-1:0]      group;
    logic [SIZE_CLASS_W-1:0] size_class;
    logic [MEMBER_W-1:0]     member;
    logic [MEMBER_W-1:0]     new_member;
  } ecmp_cmd_t;

  // ===========================================================================
  // Table formats
  // ===========================================================================

  typedef struct packed {
    logic                      active;
    logic [UNIT_W-1:0]         base;
    logic [SIZE_CLASS_W-1:0]   size_class;
    logic [MEMBER_COUNT_W-1:0] members;
  } group_word_t;

  localparam int unsigned GROUP_WORD_W = $bits(group_word_t);  // 21

  typedef struct packed {
    logic                valid;
    logic [MEMBER_W-1:0] member;
  } bucket_word_t;

  localparam int unsigned BUCKET_WORD_W = $bits(bucket_word_t);  // 15

  // ===========================================================================
  // Maintenance accesses
  // ===========================================================================

  // One access rides one pipeline slot and reaches its RAM at the stage a
  // lookup of that slot would
  typedef enum logic [1:0] {
    MAINT_GROUP_READ   = 2'd0,
    MAINT_GROUP_WRITE  = 2'd1,
    MAINT_BUCKET_READ  = 2'd2,
    MAINT_BUCKET_WRITE = 2'd3
  } maint_op_e;

  typedef struct packed {
    maint_op_e               op;
    logic [BUCKET_W-1:0]     addr;
    logic [GROUP_WORD_W-1:0] wdata;
  } maint_req_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [GROUP_BUCKETS_W-1:0] class_buckets(input logic [SIZE_CLASS_W-1:0] size_class);
    return GROUP_BUCKETS_W'(MIN_GROUP_BUCKETS) << size_class;
  endfunction

  function automatic logic names_group(input logic [MEMBER_W-1:0] next_hop, input logic [MEMBER_W-1:0] group_base);
    return next_hop[MEMBER_W-1:GROUP_W] == group_base[MEMBER_W-1:GROUP_W];
  endfunction

  // ===========================================================================
  // Maintenance engine
  // ===========================================================================

  localparam int unsigned MAINT_QUEUE_DEPTH = 16;
  localparam int unsigned REGION_DRAIN_CYCLES = ECMP_LATENCY + 4;

  typedef enum logic [4:0] {
    ENGINE_INIT       = 5'd0,
    ENGINE_INIT_WAIT  = 5'd1,
    ENGINE_IDLE       = 5'd2,
    ENGINE_GROUP_READ = 5'd3,
    ENGINE_GROUP_WAIT = 5'd4,
    ENGINE_DISPATCH   = 5'd5,
    ENGINE_ALLOC      = 5'd6,
    ENGINE_CLEAR      = 5'd7,
    ENGINE_COUNT      = 5'd8,
    ENGINE_COUNT_END  = 5'd9,
    ENGINE_DIVIDE     = 5'd10,
    ENGINE_RANK       = 5'd11,
    ENGINE_PREPARE    = 5'd12,
    ENGINE_REWRITE    = 5'd13,
    ENGINE_COMMIT     = 5'd14,
    ENGINE_FINISH     = 5'd15,
    ENGINE_DRAIN      = 5'd16,
    ENGINE_FREE       = 5'd17,
    ENGINE_DONE       = 5'd18
  } engine_state_e;

endpackage
