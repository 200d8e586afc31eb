// =============================================================================
// tb_lpm6_update.sv : IPv6 update path and delta buffer testbench
// =============================================================================

module tb
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned NUM_VRF = 2
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned ENTRIES = DELTA_ENTRIES;
  localparam int unsigned SHARED_ENTRIES = ENTRIES - DELTA_RESERVED * NUM_VRF;
  localparam int unsigned HIT_CYCLES = L6_CYC_RESOLVE - L6_CYC_ISSUE;
  localparam int unsigned SEED = 32'h6c70_6d36;
  localparam int unsigned PHASE_CMDS = 700;
  localparam longint CYCLE_LIMIT = 600_000;
  localparam int unsigned DRAIN_LIMIT = 40_000;
  localparam int unsigned QUEUE_DEPTH = VRF_QUEUE_DEPTH;
  localparam int unsigned STATUS_AT_ONCE = 8;

  // Events reach the lookups two cycles after the cycle they are seen in:
  // a status transfer in cycle c is first seen by a slot in cycle c+2 (an
  // accept in c+1), and an entry retired in cycle r is last seen in r+1
  localparam int unsigned EVENT_DELAY = 2;

  typedef enum int {
    E_PENDING,
    E_FROZEN,
    E_SHADOWED
  } entry_state_e;

  typedef struct {
    l6_delta_route_t route;
    entry_state_e    state;
    bit              charged;
    bit              shared;
    int              idx;
  } entry_t;

  typedef struct {
    int              seq;
    bit              malformed;
    l6_delta_route_t route;
    longint          sent_cycle;
  } sent_t;

  typedef enum int {
    EV_COMMIT,
    EV_TAKE,
    EV_TRIE,
    EV_RETIRE
  } event_kind_e;

  typedef struct {
    event_kind_e     kind;
    longint          cycle;
    l6_delta_route_t route;
    bit              charged;
    bit              shared;
    int              idx;
  } event_t;

  typedef struct {
    l6_delta_hit_t delta;
    l6_route_t     trie;
    l6_route_t     lpm;
    l6_slot_t      slot;
  } expect_t;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                              clk;
  logic                              rst_n;
  logic                              init_done;
  logic            [    MAX_VRF-1:0] cfg_vrf_enable;
  logic                              cmd_tvalid;
  logic                              cmd_tready;
  logic            [ CMD_DATA_W-1:0] cmd_tdata;
  logic                              cmd_tlast;
  logic                              sts_tvalid;
  logic                              sts_tready;
  logic            [ STS_DATA_W-1:0] sts_tdata;
  logic                              sts_tlast;
  logic                              upd_delta_dec_valid;
  l6_cmd_t                           upd_delta_dec_cmd;
  logic                              delta_upd_dec_done;
  logic                              delta_upd_dec_ok;
  logic                              delta_upd_dec_charge;
  logic                              upd_delta_commit;
  logic                              upd_delta_commit_charged;
  logic                              upd_delta_cancel;
  logic                              upd_alloc_charge_valid;
  logic            [      VRF_W-1:0] upd_alloc_charge_vrf;
  logic            [   L6_LEN_W-1:0] upd_alloc_charge_len;
  logic                              alloc_upd_charge_done;
  status_e                           alloc_upd_charge_code;
  logic                              upd_regs_sts_valid;
  status_e                           upd_regs_sts_code;
  l6_slot_t                          slot_s1;
  l6_delta_hit_t                     delta_hit;
  logic                              delta_merge_valid;
  logic            [DELTA_IDX_W-1:0] delta_merge_idx;
  l6_delta_route_t                   delta_merge_route;
  logic                              delta_merge_charged;
  wire                               merge_delta_take;
  logic                              merge_delta_retire;
  logic            [DELTA_IDX_W-1:0] merge_delta_retire_idx;
  logic                              merge_delta_round_start;
  logic                              merge_delta_long_held;
  logic                              delta_merge_round_done;
  logic            [  DELTA_IDX_W:0] delta_regs_occupancy;

  initial clk = 1'b0;
  always #5 clk = !clk;

  chn_upd_proc #(
      .NUM_VRF  (NUM_VRF),
      .cmd_t     (l6_cmd_t),
      .cmd_head_t(l6_cmd_beat0_t),
      .ADDR_W    (L6_ADDR_W),
      .LEN_W     (L6_LEN_W),
      .CMD_BEATS (L6_CMD_BEATS)
  ) u_upd (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .init_done               (init_done),
      .cfg_vrf_enable          (cfg_vrf_enable),
      .cmd_tvalid              (cmd_tvalid),
      .cmd_tready              (cmd_tready),
      .cmd_tdata               (cmd_tdata),
      .cmd_tlast               (cmd_tlast),
      .sts_tvalid              (sts_tvalid),
      .sts_tready              (sts_tready),
      .sts_tdata               (sts_tdata),
      .sts_tlast               (sts_tlast),
      .upd_delta_dec_valid     (upd_delta_dec_valid),
      .upd_delta_dec_cmd       (upd_delta_dec_cmd),
      .delta_upd_dec_done      (delta_upd_dec_done),
      .delta_upd_dec_ok        (delta_upd_dec_ok),
      .delta_upd_dec_charge    (delta_upd_dec_charge),
      .upd_delta_commit        (upd_delta_commit),
      .upd_delta_commit_charged(upd_delta_commit_charged),
      .upd_delta_cancel        (upd_delta_cancel),
      .upd_alloc_charge_valid  (upd_alloc_charge_valid),
      .upd_alloc_charge_vrf    (upd_alloc_charge_vrf),
      .upd_alloc_charge_len    (upd_alloc_charge_len),
      .alloc_upd_charge_done   (alloc_upd_charge_done),
      .alloc_upd_charge_code   (alloc_upd_charge_code),
      .upd_regs_sts_valid      (upd_regs_sts_valid),
      .upd_regs_sts_code       (upd_regs_sts_code)
  );

  chn_delta_buf #(
      .NUM_VRF      (NUM_VRF),
      .slot_t       (l6_slot_t),
      .cmd_t        (l6_cmd_t),
      .delta_route_t(l6_delta_route_t),
      .delta_hit_t  (l6_delta_hit_t),
      .route_t      (l6_route_t),
      .ADDR_W       (L6_ADDR_W),
      .LEN_W        (L6_LEN_W),
      .HIT_CYCLES   (L6_CYC_RESOLVE - L6_CYC_ISSUE)
  ) u_delta (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .slot_s1                 (slot_s1),
      .delta_hit               (delta_hit),
      .upd_delta_dec_valid     (upd_delta_dec_valid),
      .upd_delta_dec_cmd       (upd_delta_dec_cmd),
      .delta_upd_dec_done      (delta_upd_dec_done),
      .delta_upd_dec_ok        (delta_upd_dec_ok),
      .delta_upd_dec_charge    (delta_upd_dec_charge),
      .upd_delta_commit        (upd_delta_commit),
      .upd_delta_commit_charged(upd_delta_commit_charged),
      .upd_delta_cancel        (upd_delta_cancel),
      .delta_merge_valid       (delta_merge_valid),
      .delta_merge_idx         (delta_merge_idx),
      .delta_merge_route       (delta_merge_route),
      .delta_merge_charged     (delta_merge_charged),
      .merge_delta_take        (merge_delta_take),
      .merge_delta_retire      (merge_delta_retire),
      .merge_delta_retire_idx  (merge_delta_retire_idx),
      .merge_delta_round_start (merge_delta_round_start),
      .merge_delta_long_held   (merge_delta_long_held),
      .delta_merge_round_done  (delta_merge_round_done),
      .delta_regs_occupancy    (delta_regs_occupancy)
  );

  // ===========================================================================
  // Results
  // ===========================================================================

  int unsigned passed;
  int unsigned failed;
  longint      cycle;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // ===========================================================================
  // Counters of what was exercised
  // ===========================================================================

  int unsigned rewrites;
  int unsigned overwrites;
  int unsigned shadows;
  int unsigned lookups_matched;
  int unsigned tombstones_matched;
  int unsigned statuses[4];
  int unsigned full_decided;
  int unsigned full_queue;
  int unsigned takes;
  int unsigned long_takes;
  int unsigned rounds;

  // ===========================================================================
  // Reference of the commit and match rules
  // ===========================================================================

  // Committed routes, the trie as the merge stub leaves it, and the entries
  typedef logic [L6_LEN_W+L6_ADDR_W-1:0] route_key_t;

  logic   [NH_W-1:0] committed[MAX_VRF] [route_key_t];
  logic   [NH_W-1:0] lpm_table[MAX_VRF] [route_key_t];
  logic   [NH_W-1:0] trie     [MAX_VRF] [route_key_t];
  entry_t            entries  [      $];
  event_t            events   [      $];

  function automatic logic [L6_ADDR_W-1:0] mask_of(input int len);
    return (len >= 128) ? {L6_ADDR_W{1'b1}} : ~({L6_ADDR_W{1'b1}} >> len);
  endfunction

  function automatic route_key_t key_of(input logic [L6_ADDR_W-1:0] prefix, input int len);
    return {L6_LEN_W'(len), prefix & mask_of(len)};
  endfunction

  function automatic bit same_key(input l6_delta_route_t first, input l6_delta_route_t second);
    return first.vrf == second.vrf && first.prefix == second.prefix && first.len == second.len;
  endfunction

  function automatic bit contains(input l6_delta_route_t outer, input logic [L6_ADDR_W-1:0] addr);
    return ((outer.prefix ^ addr) & mask_of(int'(outer.len))) == '0;
  endfunction

  typedef enum int {
    TABLE_COMMITTED,
    TABLE_LPM,
    TABLE_TRIE
  } table_e;

  function automatic bit table_has(input table_e which, input int vrf, input route_key_t key);
    case (which)
      TABLE_COMMITTED: return committed[vrf].exists(key);
      TABLE_LPM: return lpm_table[vrf].exists(key);
      default: return trie[vrf].exists(key);
    endcase
  endfunction

  function automatic logic [NH_W-1:0] table_nh(input table_e which, input int vrf, input route_key_t key);
    case (which)
      TABLE_COMMITTED: return committed[vrf][key];
      TABLE_LPM: return lpm_table[vrf][key];
      default: return trie[vrf][key];
    endcase
  endfunction

  // Longest route of a table containing an address, shorter than a limit
  function automatic l6_route_t longest(input int vrf, input table_e which, input logic [L6_ADDR_W-1:0] addr,
                                        input int below);
    l6_route_t found;
    found = '0;
    for (int len = below - 1; len >= 0; len--) begin
      route_key_t key;
      key = key_of(addr, len);
      if (table_has(which, vrf, key)) begin
        found.valid = 1'b1;
        found.len   = L6_LEN_W'(len);
        found.nh    = table_nh(which, vrf, key);
        return found;
      end
    end
    return found;
  endfunction

  function automatic int find_entry(input l6_delta_route_t key, input entry_state_e state);
    foreach (entries[position]) begin
      if (entries[position].state == state && same_key(entries[position].route, key)) return position;
    end
    return -1;
  endfunction

  function automatic int find_taken(input int idx);
    foreach (entries[position]) begin
      if (entries[position].state != E_PENDING && entries[position].idx == idx) return position;
    end
    return -1;
  endfunction

  // An entry whose retirement the buffer has seen but the reference not yet
  function automatic bit retiring(input int position, input longint now);
    foreach (events[event_index]) begin
      if (events[event_index].kind == EV_RETIRE && events[event_index].cycle <= now &&
          entries[position].state != E_PENDING && entries[position].idx == events[event_index].idx) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A new entry counts against the VRF's reserved entries or the shared ones.
  // A delete may take all 8 reserved and the last shared entry, an add or
  // modify only 7 reserved and never the last shared one.
  function automatic void new_entry_room(input int vrf, input bit del, input longint now, output bit room,
                                         output bit shared);
    int reserved_used;
    int shared_used;
    int limit;
    reserved_used = 0;
    shared_used   = 0;
    foreach (entries[position]) begin
      if (retiring(position, now)) continue;
      if (entries[position].shared) begin
        shared_used++;
      end else if (int'(entries[position].route.vrf) == vrf) begin
        reserved_used++;
      end
    end
    limit  = del ? DELTA_RESERVED : DELTA_RESERVED - 1;
    shared = (reserved_used >= limit);
    room   = !shared || (SHARED_ENTRIES - shared_used >= (del ? 1 : 2));
  endfunction

  // A commit overwrites a pending entry of its key or takes a new one, and
  // rewrites the fallback of every delete it covers
  function automatic void apply_commit(input l6_delta_route_t route, input bit charged, input bit shared);
    int         target;
    int         frozen;
    l6_route_t  new_fallback;
    route_key_t key;

    key = key_of(route.prefix, int'(route.len));
    if (route.del) begin
      lpm_table[route.vrf].delete(key);
      new_fallback = route.fallback;
    end else begin
      lpm_table[route.vrf][key] = route.nh;
      new_fallback = '{valid: 1'b1, len: route.len, nh: route.nh};
    end

    foreach (entries[position]) begin
      if (entries[position].state != E_SHADOWED && entries[position].route.del &&
          entries[position].route.vrf == route.vrf && route.len < entries[position].route.len &&
          contains(
              route, entries[position].route.prefix
          )) begin
        if (route.del ? (entries[position].route.fallback.valid && entries[position].route.fallback.len == route.len)
                      : (!entries[position].route.fallback.valid ||
                         route.len >= entries[position].route.fallback.len)) begin
          entries[position].route.fallback = new_fallback;
          rewrites++;
        end
      end
    end

    target = find_entry(route, E_PENDING);
    if (target >= 0) begin
      entries[target].route   = route;
      entries[target].charged = entries[target].charged || charged;
      overwrites++;
    end else begin
      entry_t fresh;
      frozen = find_entry(route, E_FROZEN);
      if (frozen >= 0) begin
        entries[frozen].state = E_SHADOWED;
        shadows++;
      end
      fresh.route   = route;
      fresh.state   = E_PENDING;
      fresh.charged = charged;
      fresh.shared  = shared;
      fresh.idx     = -1;
      entries.push_back(fresh);
    end
  endfunction

  function automatic void apply_event(input event_t happening);
    int position;
    case (happening.kind)
      EV_COMMIT: apply_commit(happening.route, happening.charged, happening.shared);
      EV_TAKE: begin
        position = find_entry(happening.route, E_PENDING);
        check(position >= 0, "take of an entry that is not pending");
        if (position >= 0) begin
          entries[position].state = E_FROZEN;
          entries[position].idx   = happening.idx;
        end
      end
      EV_TRIE: begin
        route_key_t key;
        key = key_of(happening.route.prefix, int'(happening.route.len));
        if (happening.route.del) begin
          trie[happening.route.vrf].delete(key);
        end else begin
          trie[happening.route.vrf][key] = happening.route.nh;
        end
      end
      EV_RETIRE: begin
        position = find_taken(happening.idx);
        check(position >= 0, "retire of an entry that was not taken");
        if (position >= 0) entries.delete(position);
      end
      default:   ;
    endcase
  endfunction

  // Longest visible entry, as the resolve stage will see it
  function automatic l6_delta_hit_t model_lookup(input l6_slot_t slot);
    l6_delta_hit_t hit;
    hit = '0;
    if (!slot.valid || slot.token) return hit;
    foreach (entries[position]) begin
      if (entries[position].state != E_SHADOWED && entries[position].route.vrf == slot.vrf && contains(
              entries[position].route, slot.addr
          ) && (!hit.match || entries[position].route.len > hit.len)) begin
        hit.match = 1'b1;
        hit.len   = entries[position].route.len;
        if (entries[position].route.del) begin
          hit.result = entries[position].route.fallback;
        end else begin
          hit.result = '{valid: 1'b1, len: entries[position].route.len, nh: entries[position].route.nh};
        end
      end
    end
    return hit;
  endfunction

  // The resolve rule: the entry decides when the trie match is none or no longer
  function automatic l6_route_t resolve(input l6_delta_hit_t hit, input l6_route_t trie_match);
    if (hit.match && (!trie_match.valid || hit.len >= trie_match.len)) return hit.result;
    return trie_match;
  endfunction

  // ===========================================================================
  // Command stimulus
  // ===========================================================================

  typedef enum int {
    PHASE_NORMAL,
    PHASE_FILL,
    PHASE_LONG,
    PHASE_DISABLED,
    PHASE_DIRECTED,
    PHASE_DONE
  } phase_e;

  phase_e                       phase;
  int unsigned                  next_seq;
  sent_t                        sent       [int];
  int                           outstanding[MAX_VRF];
  logic        [CMD_DATA_W-1:0] frame_beats[      $];
  bit                           frame_last [      $];
  int                           frame_seq;
  logic        [ L6_ADDR_W-1:0] bases      [      4];

  function automatic logic [L6_ADDR_W-1:0] random_addr();
    logic [L6_ADDR_W-1:0] addr;
    addr = {$urandom(), $urandom(), $urandom(), $urandom()};
    // Most addresses lie under a few /48 sites so that prefixes nest
    if ($urandom_range(0, 9) < 8) begin
      addr[127:80] = bases[$urandom_range(0, 3)][127:80];
      if ($urandom_range(0, 1)) addr[79:64] = 16'($urandom_range(0, 3));
      if ($urandom_range(0, 1)) addr[63:0] = 64'($urandom_range(0, 3));
    end
    return addr;
  endfunction

  function automatic int random_len(input bit long_ok);
    int pick;
    pick = $urandom_range(0, 19);
    case (pick)
      0: return 0;
      1: return long_ok ? $urandom_range(1, 9) : 12;
      2: return 16;
      3, 4: return 48;
      5, 6: return 56;
      7, 8, 9, 10: return 64;
      11: return 127;
      12, 13: return 128;
      14: return 32;
      default: return $urandom_range(17, 128);
    endcase
  endfunction

  function automatic bit delete_allowed(input int vrf, input logic [L6_ADDR_W-1:0] prefix, input int len);
    // No delete while a command of its VRF on a prefix containing it waits for its status
    foreach (sent[seq]) begin
      if (!sent[seq].malformed && int'(sent[seq].route.vrf) == vrf && int'(sent[seq].route.len) <= len && contains(
              sent[seq].route, prefix
          )) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void build_frame(input bit long_ok);
    l6_cmd_beat0_t                   head;
    logic            [L6_ADDR_W-1:0] prefix;
    int                              len;
    int                              vrf;
    int                              kind;
    bit                              malformed;
    int                              beats;
    l6_delta_route_t                 route;
    sent_t                           record;

    head = '0;
    vrf = $urandom_range(0, NUM_VRF - 1);
    len = random_len(long_ok);
    prefix = random_addr() & mask_of(len);
    // Keys of their own while the buffer is filled
    if (phase == PHASE_FILL && len >= 32) begin
      prefix = {$urandom(), $urandom(), $urandom(), $urandom()} & mask_of(len);
    end
    kind = $urandom_range(0, 9);
    malformed = 1'b0;
    beats = 2;

    head.vrf = VRF_W'(vrf);
    head.len = L6_LEN_W'(len);
    head.seq = SEQ_W'(next_seq);
    head.nh = NH_W'($urandom());
    head.opcode = 4'($urandom_range(1, 2));

    // Delete with the fallback taken from the committed routes
    if (kind < 4 && delete_allowed(vrf, prefix, len)) begin
      l6_route_t fallback;
      head.opcode   = 4'(OP_DELETE);
      head.nh       = '0;
      fallback      = longest(vrf, TABLE_COMMITTED, prefix, len);
      head.fb_valid = fallback.valid;
      head.fb_len   = fallback.valid ? fallback.len : L6_LEN_W'($urandom_range(0, 255));
      head.fb_nh    = fallback.valid ? fallback.nh : NH_W'($urandom());
      // A delete of a route that was never added, now and then
      if ($urandom_range(0, 3) != 0 && committed[vrf].num() > 0 && len > 0) begin
        route_key_t key;
        int         tries;
        tries = 0;
        void'(committed[vrf].first(key));
        repeat ($urandom_range(0, committed[vrf].num() - 1)) void'(committed[vrf].next(key));
        if (int'(key[L6_ADDR_W+:L6_LEN_W]) > 0 && delete_allowed(
                vrf, key[L6_ADDR_W-1:0], int'(key[L6_ADDR_W+:L6_LEN_W])
            )) begin
          len           = int'(key[L6_ADDR_W+:L6_LEN_W]);
          prefix        = key[L6_ADDR_W-1:0];
          head.len      = L6_LEN_W'(len);
          fallback      = longest(vrf, TABLE_COMMITTED, prefix, len);
          head.fb_valid = fallback.valid;
          head.fb_len   = fallback.valid ? fallback.len : '0;
          head.fb_nh    = fallback.valid ? fallback.nh : '0;
        end
      end
    end

    // Malformed frames
    if (kind == 9) begin
      malformed = 1'b1;
      case ($urandom_range(
          0, 7
      ))
        0: head.opcode = 4'($urandom_range(4, 15));
        1: head.opcode = 4'(0);
        2: head.len = L6_LEN_W'($urandom_range(129, 255));
        3: begin
          if (len < 128) begin
            prefix[127-len] = 1'b1;
          end else begin
            head.len = L6_LEN_W'(129);
          end
        end
        4: head.vrf = VRF_W'($urandom_range(NUM_VRF, MAX_VRF - 1));
        5: begin
          head.opcode   = 4'(OP_DELETE);
          head.fb_valid = 1'b1;
          head.fb_len   = L6_LEN_W'($urandom_range(len, 255));
        end
        6: beats = 1;
        default: beats = $urandom_range(3, 5);
      endcase
    end

    // Reserved fields carry noise, which must be ignored
    head.reserved1 = 2'($urandom());
    head.reserved2 = 1'($urandom());
    head.reserved3 = {$urandom(), 24'($urandom())};

    route          = '0;
    route.del      = (head.opcode == 4'(OP_DELETE));
    route.vrf      = head.vrf;
    route.prefix   = prefix;
    route.len      = head.len;
    route.nh       = route.del ? '0 : head.nh;
    if (route.del && head.fb_valid) begin
      route.fallback = '{valid: 1'b1, len: head.fb_len, nh: head.fb_nh};
    end

    record.seq        = next_seq;
    record.malformed  = malformed || !cfg_vrf_enable[head.vrf];
    record.route      = route;
    record.sent_cycle = cycle;
    sent[next_seq]    = record;
    if (!record.malformed) outstanding[vrf]++;

    frame_beats.push_back(CMD_DATA_W'(head));
    frame_last.push_back(beats == 1);
    if (beats >= 2) begin
      frame_beats.push_back(prefix);
      frame_last.push_back(beats == 2);
    end
    for (int extra = 2; extra < beats; extra++) begin
      frame_beats.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
      frame_last.push_back(extra == beats - 1);
    end
    next_seq = (next_seq + 1) % 65536;
  endfunction

  // ===========================================================================
  // Allocator stub: the code of a charge follows the command's sequence number
  // ===========================================================================

  bit stub_all_ok;

  function automatic status_e stub_code(input int seq);
    if (stub_all_ok) return STS_OK;
    if (seq % 13 == 7) return STS_QUOTA;
    if (seq % 17 == 3) return STS_FULL;
    return STS_OK;
  endfunction

  int charge_wait;
  int charge_seq;
  bit charge_busy;

  // ===========================================================================
  // Merge stub
  // ===========================================================================

  typedef enum int {
    M_IDLE,
    M_SHORT,
    M_LONG_STEP,
    M_ROUND
  } merge_state_e;

  merge_state_e    merge_state;
  int              merge_wait;
  int              merge_idx;
  l6_delta_route_t merge_route;
  bit              merge_trie_done;
  int              merge_trie_at;
  bit              round_done_seen;
  bit              merge_in_round;
  int              long_idx;
  l6_delta_route_t long_route;
  int              long_steps;
  bit              long_held;
  bit              long_last;
  int              take_percent;
  int              merge_min;
  int              merge_max;

  int unsigned     commands_sent;
  int unsigned     resets;
  int              round_wait;
  logic            take_want;

  // The stub takes whatever is offered while it wants an entry
  assign merge_delta_take = take_want && delta_merge_valid;

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  expect_t expected            [longint];
  int      dec_seq;
  longint  dec_cycle;
  bit      dec_ok;
  bit      dec_charge;
  bit      dec_charged;
  bit      dec_tolerate_take;
  bit      dec_tolerate_retire;
  longint  last_take_cycle     [route_key_t];
  longint  last_retire_cycle;
  status_e decided_code        [int];
  bit      decided_charged     [int];
  bit      decided             [int];
  bit      decided_shared      [int];
  status_e directed_code       [int];
  string   directed_case;
  bit      hold_ready;
  longint  last_beat_cycle;

  // ===========================================================================
  // Testbench process
  // ===========================================================================

  always @(posedge clk) begin
    cycle++;

    if (!rst_n) begin
      // Nothing active in reset, and everything in flight is dropped
      check(!sts_tvalid && !cmd_tready && !delta_merge_valid && !delta_hit.match, "outputs active in reset");
      clear_reference();
    end else begin
      l6_slot_t      slot;
      expect_t       expect_now;
      l6_delta_hit_t model_hit;

      // -----------------------------------------------------------------------
      // Reference events that reach this cycle's slot
      // -----------------------------------------------------------------------

      while (events.size() > 0 && events[0].cycle + EVENT_DELAY <= cycle) begin
        apply_event(events.pop_front());
      end

      // -----------------------------------------------------------------------
      // Lookup results
      // -----------------------------------------------------------------------

      if (expected.exists(cycle)) begin
        expect_t   want;
        l6_route_t result;
        want = expected[cycle];
        expected.delete(cycle);
        check(
            delta_hit.match == want.delta.match &&
              (!want.delta.match || (delta_hit.len == want.delta.len && delta_hit.result == want.delta.result)),
            $sformatf("delta hit %p, expected %p for %p", delta_hit, want.delta, want.slot));
        result = resolve(delta_hit, want.trie);
        if (want.slot.valid && !want.slot.token) begin
          check(result == want.lpm, $sformatf(
                "resolved %p, longest committed match %p for %p (delta %p, trie %p)",
                result,
                want.lpm,
                want.slot,
                want.delta,
                want.trie
                ));
        end
      end

      slot = slot_s1;
      model_hit = model_lookup(slot);
      if (model_hit.match) begin
        lookups_matched++;
        if (!model_hit.result.valid || model_hit.result.len != model_hit.len) tombstones_matched++;
      end
      expect_now.delta = model_hit;
      expect_now.slot = slot;
      expect_now.trie = (slot.valid && !slot.token) ? longest(int'(slot.vrf), TABLE_TRIE, slot.addr, 129) : '0;
      expect_now.lpm = (slot.valid && !slot.token) ? longest(int'(slot.vrf), TABLE_LPM, slot.addr, 129) : '0;
      expected[cycle+HIT_CYCLES] = expect_now;

      // -----------------------------------------------------------------------
      // Decisions and charges seen between the units
      // -----------------------------------------------------------------------

      if (upd_delta_dec_valid) begin
        l6_delta_route_t key;
        int              pending;
        bit              room;
        bit              shared;
        dec_seq   = int'(upd_delta_dec_cmd.seq);
        dec_cycle = cycle;
        check(sent.exists(dec_seq) && !sent[dec_seq].malformed, $sformatf("decision of seq %0d", dec_seq));
        key = '0;
        key.vrf    = upd_delta_dec_cmd.vrf;
        key.prefix = upd_delta_dec_cmd.prefix;
        key.len    = upd_delta_dec_cmd.len;
        if (sent.exists(dec_seq)) begin
          check(upd_delta_dec_cmd.del == sent[dec_seq].route.del && same_key(key, sent[dec_seq].route
                ) && upd_delta_dec_cmd.nh == sent[dec_seq].route.nh &&
                    upd_delta_dec_cmd.fallback == sent[dec_seq].route.fallback,
                "decided command differs from the frame");
        end
        pending = find_entry(key, E_PENDING);
        new_entry_room(int'(upd_delta_dec_cmd.vrf), upd_delta_dec_cmd.del, cycle, room, shared);
        dec_ok = (pending >= 0) || room;
        decided_shared[dec_seq] = shared;
        dec_charge = !upd_delta_dec_cmd.del && !(pending >= 0 && entries[pending].charged);
        dec_tolerate_take = last_take_cycle.exists(key_of(key.prefix, int'(key.len))) &&
            last_take_cycle[key_of(key.prefix, int'(key.len))] + 8 >= cycle;
        dec_tolerate_retire = (last_retire_cycle + 4 >= cycle);
        decided[dec_seq] = 1'b1;
      end

      if (delta_upd_dec_done) begin
        if (delta_upd_dec_ok != dec_ok) begin
          check(dec_tolerate_take || (delta_upd_dec_ok && (dec_tolerate_retire || last_retire_cycle + 10 >= cycle)),
                $sformatf("seq %0d decided %0d, expected %0d", dec_seq, delta_upd_dec_ok, dec_ok));
        end
        if (delta_upd_dec_ok && delta_upd_dec_charge != dec_charge) begin
          check(dec_tolerate_take || last_take_cycle.exists(
                key_of(sent[dec_seq].route.prefix, int'(sent[dec_seq].route.len))) && last_take_cycle[key_of(
                sent[dec_seq].route.prefix, int'(sent[dec_seq].route.len))] + 8 >= cycle, $sformatf(
                "seq %0d charge %0d, expected %0d", dec_seq, delta_upd_dec_charge, dec_charge));
        end
        if (!delta_upd_dec_ok) begin
          decided_code[dec_seq] = STS_FULL;
          full_decided++;
        end else if (!delta_upd_dec_charge) begin
          decided_code[dec_seq] = STS_OK;
        end
        decided_charged[dec_seq] = 1'b0;
      end

      if (upd_alloc_charge_valid) begin
        check(!charge_busy, "second charge while one is open");
        check(upd_alloc_charge_vrf == sent[dec_seq].route.vrf && upd_alloc_charge_len == sent[dec_seq].route.len,
              "charge request differs from the decided command");
        charge_busy <= 1'b1;
        charge_wait <= $urandom_range(1, 8);
        charge_seq  <= dec_seq;
      end

      alloc_upd_charge_done <= 1'b0;
      if (charge_busy) begin
        if (charge_wait == 0) begin
          alloc_upd_charge_done <= 1'b1;
          alloc_upd_charge_code <= stub_code(charge_seq);
          decided_code[charge_seq] = stub_code(charge_seq);
          decided_charged[charge_seq] = (stub_code(charge_seq) == STS_OK);
          charge_busy <= 1'b0;
        end else begin
          charge_wait <= charge_wait - 1;
        end
      end

      // -----------------------------------------------------------------------
      // Statuses
      // -----------------------------------------------------------------------

      if (sts_tvalid && sts_tready) begin
        sts_beat_t beat;
        int        seq;
        beat = sts_beat_t'(sts_tdata);
        seq  = int'(beat.seq);
        check(sts_tlast, "status without tlast");
        check(sent.exists(seq), $sformatf("status for seq %0d, which waits for none", seq));
        if (sent.exists(seq)) begin
          statuses[beat.code[1:0]]++;
          check(beat.code <= STS_MALFORMED, "status code out of range");
          if (sent[seq].malformed) begin
            check(beat.code == STS_MALFORMED, $sformatf("seq %0d answered %0d, expected malformed", seq, beat.code));
          end else if (!decided.exists(seq)) begin
            // Refused before a decision, so its queue was full
            check(beat.code == STS_FULL && outstanding[sent[seq].route.vrf] > QUEUE_DEPTH, $sformatf(
                  "seq %0d answered %0d without a decision", seq, beat.code));
            full_queue++;
          end else begin
            check(decided_code.exists(seq) && beat.code == decided_code[seq], $sformatf(
                  "seq %0d answered %0d, decided %0d", seq, beat.code, decided_code.exists(seq) ? decided_code[seq] : 9
                  ));
            if (beat.code == STS_OK) begin
              event_t     commit;
              route_key_t key;
              key = key_of(sent[seq].route.prefix, int'(sent[seq].route.len));
              if (sent[seq].route.del) begin
                committed[sent[seq].route.vrf].delete(key);
              end else begin
                committed[sent[seq].route.vrf][key] = sent[seq].route.nh;
              end
              commit.kind    = EV_COMMIT;
              commit.cycle   = cycle;
              commit.route   = sent[seq].route;
              commit.charged = decided_charged.exists(seq) && decided_charged[seq];
              commit.shared  = decided_shared.exists(seq) && decided_shared[seq];
              commit.idx     = -1;
              events.push_back(commit);
            end
          end
          if (!sent[seq].malformed) outstanding[sent[seq].route.vrf]--;
          sent.delete(seq);
          if (decided.exists(seq)) decided.delete(seq);
          if (decided_code.exists(seq)) decided_code.delete(seq);
          if (decided_charged.exists(seq)) decided_charged.delete(seq);
          if (decided_shared.exists(seq)) decided_shared.delete(seq);
          if (directed_code.exists(seq)) begin
            check(beat.code == directed_code[seq], $sformatf(
                  "%s: seq %0d answered %0d, the case expects %0d", directed_case, seq, beat.code, directed_code[seq]));
            directed_code.delete(seq);
          end
        end
      end
      sts_tready <= !hold_ready && ($urandom_range(0, 9) < 7);

      // -----------------------------------------------------------------------
      // Command stream
      // -----------------------------------------------------------------------

      if (cmd_tvalid && cmd_tready) begin
        if (cmd_tlast) last_beat_cycle = cycle;
        void'(frame_beats.pop_front());
        void'(frame_last.pop_front());
      end
      if (!cmd_tvalid || cmd_tready) begin
        if (frame_beats.size() == 0 && phase != PHASE_DONE && phase != PHASE_DIRECTED && sent.num() < 40 && $urandom_range(
                0, 99
            ) < ((phase == PHASE_FILL) ? 15 : 8)) begin
          build_frame(phase == PHASE_LONG || phase == PHASE_NORMAL);
          commands_sent++;
        end
        if (frame_beats.size() > 0 && $urandom_range(0, 3) != 0) begin
          cmd_tvalid <= 1'b1;
          cmd_tdata  <= frame_beats[0];
          cmd_tlast  <= frame_last[0];
        end else begin
          cmd_tvalid <= 1'b0;
        end
      end

      // -----------------------------------------------------------------------
      // Merge stub
      // -----------------------------------------------------------------------

      merge_delta_retire      <= 1'b0;
      merge_delta_round_start <= 1'b0;

      // Takes and retirements of this cycle, as the buffer saw them
      if (merge_delta_take) begin
        record_take();
        take_want <= 1'b0;
      end
      if (merge_delta_retire) begin
        event_t leave;
        leave.kind    = EV_RETIRE;
        leave.cycle   = cycle;
        leave.route   = '0;
        leave.charged = 1'b0;
        leave.idx     = int'(merge_delta_retire_idx);
        events.push_back(leave);
        last_retire_cycle = cycle;
      end

      // The round can end while its last entry is still merged
      if (merge_in_round && round_wait == 0 && delta_merge_round_done) begin
        round_done_seen = 1'b1;
      end

      case (merge_state)
        M_IDLE: begin
          if (!merge_delta_take && !take_want && $urandom_range(0, 99) < take_percent) begin
            take_want <= 1'b1;
          end
        end

        M_SHORT: begin
          if (merge_wait <= merge_trie_at && !merge_trie_done) begin
            push_trie(merge_route);
            merge_trie_done = 1'b1;
          end
          if (merge_wait == 0) begin
            retire(merge_idx);
            merge_state = merge_in_round ? M_ROUND : M_IDLE;
          end else begin
            merge_wait--;
          end
        end

        M_LONG_STEP: begin
          if (merge_wait == 0) begin
            // The last step commits the long entry, and its round runs without it
            if (long_steps == 0) begin
              push_trie(long_route);
              retire(long_idx);
              long_held = 1'b0;
            end
            merge_delta_round_start <= 1'b1;
            merge_in_round  = 1'b1;
            round_done_seen = 1'b0;
            rounds++;
            round_wait  = 1;
            merge_state = M_ROUND;
          end else begin
            merge_wait--;
          end
        end

        M_ROUND: begin
          if (round_wait > 0) begin
            round_wait--;
          end else if (round_done_seen && !merge_delta_take) begin
            take_want <= 1'b0;
            merge_in_round  = 1'b0;
            round_done_seen = 1'b0;
            if (long_held) begin
              long_steps--;
              merge_wait  = $urandom_range(20, 120);
              merge_state = M_LONG_STEP;
            end else begin
              merge_state = M_IDLE;
            end
          end else if (!merge_delta_take && !take_want && $urandom_range(0, 1)) begin
            take_want <= 1'b1;
          end
        end

        default: merge_state = M_IDLE;
      endcase
      merge_delta_long_held <= long_held;
    end
  end


  function automatic void push_trie(input l6_delta_route_t route);
    event_t change;
    change.kind    = EV_TRIE;
    change.cycle   = cycle;
    change.route   = route;
    change.charged = 1'b0;
    change.idx     = -1;
    events.push_back(change);
  endfunction

  function automatic void retire(input int idx);
    merge_delta_retire     <= 1'b1;
    merge_delta_retire_idx <= DELTA_IDX_W'(idx);
  endfunction

  function automatic void record_take();
    event_t take;
    if (merge_in_round)
      check(!l6_long_entry(delta_merge_route.len), $sformatf(
            "long entry taken in a round, state %0d open %0d", merge_state, u_delta.u_offer.round_open_q));
    if (long_held) check(!l6_long_entry(delta_merge_route.len), "long entry taken while one is held");
    take.kind    = EV_TAKE;
    take.cycle   = cycle;
    take.route   = delta_merge_route;
    take.charged = delta_merge_charged;
    take.idx     = int'(delta_merge_idx);
    events.push_back(take);
    last_take_cycle[key_of(delta_merge_route.prefix, int'(delta_merge_route.len))] = cycle;
    takes++;
    if (l6_long_entry(delta_merge_route.len)) begin
      long_takes++;
      long_idx    = int'(delta_merge_idx);
      long_route  = delta_merge_route;
      long_held   = 1'b1;
      long_steps  = $urandom_range(1, 3);
      merge_wait  = $urandom_range(20, 120);
      merge_state = M_LONG_STEP;
    end else begin
      merge_idx       = int'(delta_merge_idx);
      merge_route     = delta_merge_route;
      merge_trie_done = 1'b0;
      merge_wait      = $urandom_range(merge_min, merge_max);
      merge_trie_at   = merge_wait / 2;
      merge_state     = M_SHORT;
    end
  endfunction

  function automatic void clear_reference();
    entries.delete();
    events.delete();
    expected.delete();
    sent.delete();
    decided.delete();
    decided_code.delete();
    decided_charged.delete();
    decided_shared.delete();
    directed_code.delete();
    last_take_cycle.delete();
    frame_beats.delete();
    frame_last.delete();
    for (int vrf = 0; vrf < MAX_VRF; vrf++) begin
      committed[vrf].delete();
      lpm_table[vrf].delete();
      trie[vrf].delete();
      outstanding[vrf] = 0;
    end
    merge_state     = M_IDLE;
    merge_in_round  = 1'b0;
    round_done_seen = 1'b0;
    long_held       = 1'b0;
    take_want               <= 1'b0;
    cmd_tvalid              <= 1'b0;
    charge_busy             <= 1'b0;
    alloc_upd_charge_done   <= 1'b0;
    merge_delta_retire      <= 1'b0;
    merge_delta_round_start <= 1'b0;
    merge_delta_long_held   <= 1'b0;
  endfunction

  // ===========================================================================
  // Lookup slots
  // ===========================================================================

  always @(posedge clk) begin
    l6_slot_t next_slot;
    next_slot = '0;
    if (rst_n && $urandom_range(0, 9) != 0) begin
      next_slot.valid  = 1'b1;
      next_slot.token  = ($urandom_range(0, 15) == 0);
      next_slot.port   = PORT_W'($urandom());
      next_slot.vrf    = ($urandom_range(0, 19) == 0) ? VRF_W'($urandom()) : VRF_W'($urandom_range(0, NUM_VRF - 1));
      next_slot.vrf_en = 1'b1;
      next_slot.tag    = TAG_W'($urandom());
      next_slot.addr   = random_addr();
      // Often an address inside a route or entry, to reach long matches
      if ($urandom_range(0, 1) && entries.size() > 0) begin
        l6_delta_route_t chosen;
        chosen = entries[$urandom_range(0, entries.size()-1)].route;
        next_slot.vrf = chosen.vrf;
        next_slot.addr = (chosen.prefix & mask_of(int'(chosen.len))) | (random_addr() & ~mask_of(int'(chosen.len)));
      end
    end
    slot_s1 <= next_slot;
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic run_phase(input phase_e which, input int unsigned commands);
    int unsigned start;
    start = commands_sent;
    phase = which;
    while (commands_sent - start < commands && cycle < CYCLE_LIMIT) @(posedge clk);
  endtask

  task automatic drain();
    longint start;
    phase = PHASE_DONE;
    start = cycle;
    while ((sent.num() > 0 || frame_beats.size() > 0 || entries.size() > 0 || events.size() > 0 ||
            merge_state != M_IDLE) && cycle - start < DRAIN_LIMIT) begin
      @(posedge clk);
    end
    check(sent.num() == 0 && entries.size() == 0, $sformatf(
          "drain left %0d commands and %0d entries", sent.num(), entries.size()));
    repeat (HIT_CYCLES + 4) @(posedge clk);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  int unsigned directed_key;

  // One command, sent alone and answered before the next
  task automatic send_alone(input bit del, input int vrf, input status_e intended);
    l6_cmd_beat0_t                   head;
    logic            [L6_ADDR_W-1:0] prefix;
    l6_delta_route_t                 route;
    sent_t                           record;
    l6_route_t                       fallback;
    longint                          start;

    prefix = {16'h3fff, 16'(vrf), 32'h0, 32'h0, 32'(directed_key)};
    directed_key++;
    head         = '0;
    head.opcode  = del ? 4'(OP_DELETE) : 4'(OP_ADD);
    head.vrf     = VRF_W'(vrf);
    head.len     = L6_LEN_W'(128);
    head.seq     = SEQ_W'(next_seq);
    head.nh      = del ? '0 : NH_W'(directed_key);
    route        = '0;
    route.del    = del;
    route.vrf    = head.vrf;
    route.prefix = prefix;
    route.len    = head.len;
    route.nh     = head.nh;
    if (del) begin
      fallback      = longest(vrf, TABLE_COMMITTED, prefix, 128);
      head.fb_valid = fallback.valid;
      head.fb_len   = fallback.valid ? fallback.len : '0;
      head.fb_nh    = fallback.valid ? fallback.nh : '0;
      if (fallback.valid) route.fallback = fallback;
    end

    record.seq              = next_seq;
    record.malformed        = 1'b0;
    record.route            = route;
    record.sent_cycle       = cycle;
    sent[next_seq]          = record;
    directed_code[next_seq] = intended;
    outstanding[vrf]++;
    frame_beats.push_back(CMD_DATA_W'(head));
    frame_last.push_back(1'b0);
    frame_beats.push_back(prefix);
    frame_last.push_back(1'b1);
    next_seq = (next_seq + 1) % 65536;

    start = cycle;
    while (sent.num() > 0 && cycle - start < 2000) @(posedge clk);
    check(sent.num() == 0, $sformatf("%s: no status within 2000 cycles", directed_case));
  endtask

  // Adds stop one short of their VRF's reserve and leave the last shared
  // entry, so each VRF still has an entry for a delete
  task automatic directed_entries();
    // Off the clock edge, so the stub and the generator see one value
    @(negedge clk);
    phase         = PHASE_DIRECTED;
    stub_all_ok   = 1'b1;
    take_percent  = 0;
    directed_case = "LS-8";
    take_want <= 1'b0;
    @(posedge clk);
    for (int add = 0; add < DELTA_RESERVED - 1; add++) send_alone(1'b0, 1, STS_OK);
    for (int add = 0; add < DELTA_RESERVED - 1 + SHARED_ENTRIES - 1; add++) send_alone(1'b0, 0, STS_OK);
    send_alone(1'b0, 0, STS_FULL);
    send_alone(1'b0, 1, STS_FULL);
    send_alone(1'b1, 0, STS_OK);
    send_alone(1'b1, 1, STS_OK);
    send_alone(1'b1, 0, STS_OK);
    send_alone(1'b1, 1, STS_FULL);
    check(int'(delta_regs_occupancy) == ENTRIES, "LS-8: buffer not full after the case");
    stub_all_ok  = 1'b0;
    take_percent = 30;
    drain();
  endtask

  // A status source must not wait for ready before it asserts valid
  task automatic directed_status_at_once();
    l6_cmd_beat0_t head;
    longint        start;
    phase         = PHASE_DIRECTED;
    directed_case = "malformed frame with sts_tready low";
    hold_ready    = 1'b1;
    repeat (4) @(posedge clk);
    head                    = '0;
    head.opcode             = 4'(0);
    head.seq                = SEQ_W'(next_seq);
    sent[next_seq]          = '{seq: next_seq, malformed: 1'b1, route: '0, sent_cycle: cycle};
    directed_code[next_seq] = STS_MALFORMED;
    frame_beats.push_back(CMD_DATA_W'(head));
    frame_last.push_back(1'b0);
    frame_beats.push_back('0);
    frame_last.push_back(1'b1);
    next_seq = (next_seq + 1) % 65536;
    last_beat_cycle = -1;
    start = cycle;
    while (last_beat_cycle < 0 && cycle - start < 100) @(posedge clk);
    while (!sts_tvalid && cycle - last_beat_cycle < STATUS_AT_ONCE) @(posedge clk);
    check(sts_tvalid && last_beat_cycle >= 0, $sformatf(
          "%s: no sts_tvalid within %0d cycles of the last beat", directed_case, STATUS_AT_ONCE));
    hold_ready = 1'b0;
    drain();
  endtask

  initial begin
    void'($urandom(SEED));
    bases[0]                    = 128'h2001_0db8_0001_0000_0000_0000_0000_0000;
    bases[1]                    = 128'h2001_0db8_0001_0000_0000_0000_0000_0000 | (128'h1 << 80);
    bases[2]                    = 128'h2001_0db8_00a0_0000_0000_0000_0000_0000;
    bases[3]                    = 128'hfd00_0000_0000_0000_0000_0000_0000_0000;
    cycle                       = 0;
    rst_n                       = 1'b0;
    init_done                   = 1'b0;
    cfg_vrf_enable              = '0;
    cfg_vrf_enable[NUM_VRF-1:0] = '1;
    cmd_tvalid                  = 1'b0;
    cmd_tdata                   = '0;
    cmd_tlast                   = 1'b0;
    sts_tready                  = 1'b0;
    alloc_upd_charge_done       = 1'b0;
    alloc_upd_charge_code       = STS_OK;
    take_want                   = 1'b0;
    merge_delta_retire          = 1'b0;
    merge_delta_retire_idx      = '0;
    merge_delta_round_start     = 1'b0;
    merge_delta_long_held       = 1'b0;
    merge_state                 = M_IDLE;
    take_percent                = 30;
    merge_min                   = 10;
    merge_max                   = 60;
    last_retire_cycle           = -100;
    last_beat_cycle             = -1;
    hold_ready                  = 1'b0;
    stub_all_ok                 = 1'b0;
    directed_key                = 0;
    phase                       = PHASE_DONE;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    init_done <= 1'b1;
    repeat (3) @(posedge clk);

    // Mixed traffic with a steady merge
    run_phase(PHASE_NORMAL, PHASE_CMDS);

    // Bursts against a stalled merge, so the buffer and the queues fill
    take_percent = 0;
    run_phase(PHASE_FILL, PHASE_CMDS);

    // Reset with the buffer full and commands, statuses and lookups in flight
    resets++;
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    init_done <= 1'b1;
    take_percent = 30;
    merge_min    = 5;
    merge_max    = 20;
    run_phase(PHASE_NORMAL, PHASE_CMDS / 2);

    // Long entries merged in steps with rounds of short ones between
    merge_min = 10;
    merge_max = 60;
    run_phase(PHASE_LONG, PHASE_CMDS);
    drain();

    // A disabled VRF turns its commands malformed
    cfg_vrf_enable[NUM_VRF-1] <= 1'b0;
    run_phase(PHASE_DISABLED, PHASE_CMDS / 4);
    drain();
    cfg_vrf_enable[NUM_VRF-1] <= 1'b1;

    directed_entries();
    directed_status_at_once();

    $display("tb: %0d commands, statuses ok %0d quota %0d full %0d (decided %0d, queue %0d) malformed %0d",
             commands_sent, statuses[0], statuses[1], statuses[2], full_decided, full_queue, statuses[3]);
    $display("tb: %0d lookups matched an entry, %0d a tombstone; %0d fallback rewrites, %0d overwrites, %0d shadows",
             lookups_matched, tombstones_matched, rewrites, overwrites, shadows);
    $display("tb: %0d takes, %0d of long entries, %0d rounds, %0d resets in traffic, %0d cycles", takes, long_takes,
             rounds, resets, cycle);
    check(statuses[0] > 500 && statuses[1] > 0 && statuses[2] > 0 && statuses[3] > 0, "a status code never seen");
    check(full_decided > 0 && full_queue > 0, "the buffer or a queue never filled");
    check(rewrites > 0 && overwrites > 0 && shadows > 0 && long_takes > 0 && tombstones_matched > 0,
          "a rule was never exercised");
    check(cycle < CYCLE_LIMIT, "cycle limit reached");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > CYCLE_LIMIT + DRAIN_LIMIT) begin
      $error("watchdog: no finish after %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

endmodule
