// =============================================================================
// tb_ecmp_maint_ref.svh : group, bucket and region reference model
// =============================================================================

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct {
    bit          active;
    int unsigned base;
    int unsigned size_class;
    int unsigned members;
  } ref_group_t;

  typedef struct {
    logic [ECMP_CMD_W-1:0] beat;
    int unsigned           beats;  // 2 stands for two or more
    logic [MEMBER_W-1:0]   group_base;
    longint unsigned       transfer_cycle;
  } frame_t;

  // Expected effect of one command, filled by ref_execute
  typedef struct {
    ecmp_status_e code;
    int           opcode;
    int unsigned  group;
    int unsigned  buckets;
    int unsigned  base;
    int unsigned  written [$];
    bit           counted;
  } effect_t;

  ref_group_t  ref_group [GROUPS];
  logic [14:0] ref_bucket [BUCKETS];
  bit          ref_unit_used [UNITS];

  // Working set of the count pass
  logic [MEMBER_W-1:0] work_member [MAX_MEMBERS + 1];
  int                  work_count  [MAX_MEMBERS + 1];
  int                  work_target [MAX_MEMBERS + 1];
  int                  work_size;

  function automatic void ref_reset();
    for (int g = 0; g < GROUPS; g++) begin
      ref_group[g] = '{active: 1'b0, base: 0, size_class: 0, members: 0};
    end
    for (int u = 0; u < UNITS; u++) begin
      ref_unit_used[u] = 1'b0;
    end
  endfunction

  function automatic int ref_free_buckets();
    int total;
    total = 0;
    for (int u = 0; u < UNITS; u++) begin
      total += ref_unit_used[u] ? 0 : UNIT_BUCKETS;
    end
    return total;
  endfunction

  function automatic int ref_active_groups();
    int total;
    total = 0;
    for (int g = 0; g < GROUPS; g++) begin
      total += ref_group[g].active;
    end
    return total;
  endfunction

  function automatic int group_buckets(input int g);
    return MIN_GROUP_BUCKETS << ref_group[g].size_class;
  endfunction

  function automatic int bucket_address(input int g, input int index);
    return ref_group[g].base * UNIT_BUCKETS + index;
  endfunction

  // ===========================================================================
  // Validation
  // ===========================================================================

  function automatic bit in_group_range(input logic [MEMBER_W-1:0] next_hop, input logic [MEMBER_W-1:0] group_base);
    return (next_hop >> 10) == (group_base >> 10);
  endfunction

  function automatic bit malformed(input frame_t frame);
    logic [3:0]  opcode;
    logic [15:0] buckets;
    bit          power_of_two;
    opcode  = frame.beat[3:0];
    buckets = frame.beat[63:48];
    if (frame.beats != 1) return 1'b1;
    if ((opcode < 1) || (opcode > 5)) return 1'b1;
    if ((frame.beat[15:4] != 0) || (frame.beat[79:78] != 0) || (frame.beat[127:94] != 0)) return 1'b1;
    if (frame.beat[47:32] >= GROUPS) return 1'b1;
    if ((opcode != ECMP_CREATE) && (buckets != 0)) return 1'b1;
    if (((opcode == ECMP_CREATE) || (opcode == ECMP_DESTROY)) && (frame.beat[77:64] != 0)) return 1'b1;
    if ((opcode != ECMP_REPLACE) && (frame.beat[93:80] != 0)) return 1'b1;
    if (opcode == ECMP_CREATE) begin
      power_of_two = 1'b0;
      for (int size = 64; size <= 4096; size *= 2) begin
        power_of_two |= (buckets == size);
      end
      if (!power_of_two) return 1'b1;
    end
    if ((opcode == ECMP_ADD) && in_group_range(frame.beat[77:64], frame.group_base)) return 1'b1;
    if ((opcode == ECMP_REPLACE) && in_group_range(frame.beat[93:80], frame.group_base)) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Regions
  // ===========================================================================

  function automatic bit ref_units_free(input int start, input int units);
    for (int u = start; u < start + units; u++) begin
      if (ref_unit_used[u]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Lowest part of the smallest free block that holds the class. A free block
  // is an aligned run of free units whose buddy is not all free, and among
  // blocks of one size the lowest start wins.
  function automatic int ref_find_region(input int size_class);
    for (int size = 1 << size_class; size <= 64; size *= 2) begin
      for (int start = 0; start < UNITS; start += size) begin
        if (ref_units_free(start, size) && ((size == 64) || !ref_units_free(start ^ size, size))) begin
          return start;
        end
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // Rebalance rule
  // ===========================================================================

  function automatic int work_index(input logic [MEMBER_W-1:0] member);
    for (int i = 0; i < work_size; i++) begin
      if (work_member[i] == member) return i;
    end
    return -1;
  endfunction

  // Members in first-seen order with their bucket counts
  function automatic void count_pass(input int g);
    int index;
    work_size = 0;
    for (int b = 0; b < group_buckets(g); b++) begin
      if (ref_bucket[bucket_address(g, b)][14]) begin
        index = work_index(ref_bucket[bucket_address(g, b)][13:0]);
        if (index < 0) begin
          work_member[work_size] = ref_bucket[bucket_address(g, b)][13:0];
          work_count[work_size]  = 0;
          index                  = work_size;
          work_size++;
        end
        work_count[index]++;
      end
    end
  endfunction

  // The r largest counts among the members that remain get q + 1, the lower
  // index on equal counts. removed and added are -1 when unused.
  function automatic void set_targets(input int buckets, input int members_after, input int removed,
                                      input int added);
    int  q;
    int  r;
    int  best;
    bit  chosen [MAX_MEMBERS + 1];
    q = buckets / members_after;
    r = buckets % members_after;
    for (int i = 0; i < work_size; i++) begin
      work_target[i] = (i == removed) ? 0 : q;
      chosen[i]      = 1'b0;
    end
    repeat (r) begin
      best = -1;
      for (int i = 0; i < work_size; i++) begin
        if ((i != removed) && (i != added) && !chosen[i] && ((best < 0) || (work_count[i] > work_count[best]))) begin
          best = i;
        end
      end
      chosen[best]      = 1'b1;
      work_target[best] = q + 1;
    end
  endfunction

  function automatic void write_bucket(inout effect_t effect, input int g, input int index, input bit valid,
                                       input logic [MEMBER_W-1:0] member);
    ref_bucket[bucket_address(g, index)] = {valid, valid ? member : 14'd0};
    effect.written.push_back(bucket_address(g, index));
  endfunction

  function automatic void model_fault(input string message);
    failed++;
    $error("[%0d] reference model: %s", cycle, message);
  endfunction

  function automatic void check_targets_met(input string name);
    for (int i = 0; i < work_size; i++) begin
      if (work_count[i] != work_target[i]) begin
        model_fault($sformatf("%s: index %0d ends at %0d, target %0d", name, i, work_count[i], work_target[i]));
      end
    end
  endfunction

  // ===========================================================================
  // Commands
  // ===========================================================================

  function automatic void ref_create(inout effect_t effect, input int g, input int size_class);
    int start;
    if (ref_group[g].active) begin
      effect.code = ECMP_STS_EXISTS;
      return;
    end
    start = ref_find_region(size_class);
    if (start < 0) begin
      effect.code = ECMP_STS_FULL;
      return;
    end
    for (int u = start; u < start + (1 << size_class); u++) begin
      ref_unit_used[u] = 1'b1;
    end
    ref_group[g] = '{active: 1'b1, base: start, size_class: size_class, members: 0};
    for (int b = 0; b < group_buckets(g); b++) begin
      write_bucket(effect, g, b, 1'b0, '0);
    end
  endfunction

  function automatic void ref_destroy(inout effect_t effect, input int g);
    if (!ref_group[g].active) begin
      effect.code = ECMP_STS_ABSENT;
      return;
    end
    for (int u = ref_group[g].base; u < ref_group[g].base + (1 << ref_group[g].size_class); u++) begin
      ref_unit_used[u] = 1'b0;
    end
    ref_group[g].active = 1'b0;
  endfunction

  function automatic void ref_add(inout effect_t effect, input int g, input logic [MEMBER_W-1:0] member);
    int q;
    int holder;
    logic [14:0] word;
    if (!ref_group[g].active) begin
      effect.code = ECMP_STS_ABSENT;
      return;
    end
    count_pass(g);
    effect.counted = 1'b1;
    if (work_index(member) >= 0) begin
      effect.code = ECMP_STS_EXISTS;
      return;
    end
    if (work_size >= MAX_MEMBERS) begin
      effect.code = ECMP_STS_LIMIT;
      return;
    end
    work_member[work_size] = member;
    work_count[work_size]  = 0;
    work_size++;
    set_targets(group_buckets(g), work_size, -1, work_size - 1);
    q = group_buckets(g) / work_size;
    for (int b = 0; b < group_buckets(g); b++) begin
      if (work_count[work_size-1] < q) begin
        word   = ref_bucket[bucket_address(g, b)];
        holder = word[14] ? work_index(word[13:0]) : -1;
        if ((holder < 0) || (work_count[holder] > work_target[holder])) begin
          if (holder >= 0) work_count[holder]--;
          work_count[work_size-1]++;
          write_bucket(effect, g, b, 1'b1, member);
        end
      end
    end
    check_targets_met("ADD");
    if (effect.written.size() != q) begin
      model_fault($sformatf("ADD wrote %0d buckets, the minimum is %0d", effect.written.size(), q));
    end
    ref_group[g].members = work_size;
  endfunction

  function automatic void ref_remove(inout effect_t effect, input int g, input logic [MEMBER_W-1:0] member);
    int removed;
    int held_before;
    int receiver;
    if (!ref_group[g].active) begin
      effect.code = ECMP_STS_ABSENT;
      return;
    end
    count_pass(g);
    effect.counted = 1'b1;
    removed = work_index(member);
    if (removed < 0) begin
      effect.code = ECMP_STS_ABSENT;
      return;
    end
    held_before = work_count[removed];
    if (work_size == 1) begin
      for (int b = 0; b < group_buckets(g); b++) begin
        write_bucket(effect, g, b, 1'b0, '0);
      end
    end else begin
      set_targets(group_buckets(g), work_size - 1, removed, -1);
      for (int b = 0; b < group_buckets(g); b++) begin
        if (ref_bucket[bucket_address(g, b)] == {1'b1, member}) begin
          receiver = -1;
          for (int i = work_size - 1; i >= 0; i--) begin
            if ((i != removed) && (work_count[i] < work_target[i])) receiver = i;
          end
          if (receiver < 0) begin
            model_fault($sformatf("REMOVE found no receiver for bucket %0d", b));
            return;
          end
          work_count[receiver]++;
          work_count[removed]--;
          write_bucket(effect, g, b, 1'b1, work_member[receiver]);
        end
      end
      check_targets_met("REMOVE");
    end
    if (effect.written.size() != held_before) begin
      model_fault($sformatf("REMOVE wrote %0d buckets, the minimum is %0d", effect.written.size(), held_before));
    end
    ref_group[g].members = work_size - 1;
  endfunction

  function automatic void ref_replace(inout effect_t effect, input int g, input logic [MEMBER_W-1:0] member,
                                      input logic [MEMBER_W-1:0] new_member);
    if (!ref_group[g].active) begin
      effect.code = ECMP_STS_ABSENT;
      return;
    end
    count_pass(g);
    effect.counted = 1'b1;
    if (work_index(member) < 0) begin
      effect.code = ECMP_STS_ABSENT;
      return;
    end
    if (work_index(new_member) >= 0) begin
      effect.code = ECMP_STS_EXISTS;
      return;
    end
    for (int b = 0; b < group_buckets(g); b++) begin
      if (ref_bucket[bucket_address(g, b)] == {1'b1, member}) begin
        write_bucket(effect, g, b, 1'b1, new_member);
      end
    end
  endfunction

  // Applies one command in execution order and returns what the design must do
  function automatic effect_t ref_execute(input frame_t frame);
    effect_t effect;
    int      g;
    effect.code    = ECMP_STS_OK;
    effect.opcode  = frame.beat[3:0];
    effect.group   = frame.beat[41:32];
    effect.counted = 1'b0;
    effect.written = {};
    if (malformed(frame)) begin
      effect.code = ECMP_STS_MALFORMED;
      return effect;
    end
    g = effect.group;
    case (effect.opcode)
      ECMP_CREATE: ref_create(effect, g, $clog2(frame.beat[63:48]) - 6);
      ECMP_DESTROY: begin
        effect.buckets = ref_group[g].active ? group_buckets(g) : 0;
        effect.base    = ref_group[g].base;
        ref_destroy(effect, g);
        return effect;
      end
      ECMP_ADD: ref_add(effect, g, frame.beat[77:64]);
      ECMP_REMOVE: ref_remove(effect, g, frame.beat[77:64]);
      default: ref_replace(effect, g, frame.beat[77:64], frame.beat[93:80]);
    endcase
    effect.buckets = ref_group[g].active ? group_buckets(g) : 0;
    effect.base    = ref_group[g].base;
    return effect;
  endfunction
