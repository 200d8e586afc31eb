// =============================================================================
// tb_delta.sv : delta buffer unit testbench with entry model
// =============================================================================

module tb
  import chn_pkg::*;
#(
    parameter int unsigned NUM_VRF = 2
);

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned ENTRIES = DELTA_ENTRIES;
  localparam int unsigned SHARED_ENTRIES = ENTRIES - DELTA_RESERVED * NUM_VRF;
  localparam int unsigned DECIDE_CYCLES = 5;
  localparam int unsigned HIT_CYCLES = CYC_DELTA_OUT - CYC_ISSUE;
  localparam int unsigned SEED = 32'h0de1_7a5e;
  localparam int unsigned RANDOM_CMDS = 3000;
  localparam longint CYCLE_LIMIT = 400_000;
  localparam int unsigned DRAIN_LIMIT = 20_000;

  localparam int RR_SETTLE = 8;

  localparam int M_RESERVED = 1;
  localparam int M_PENDING = 2;
  localparam int M_FROZEN = 3;
  localparam int M_SHADOWED = 4;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  slot_t                          slot_s1;
  delta_hit_t                     delta_hit;
  logic                           upd_delta_dec_valid;
  cmd_t                           upd_delta_dec_cmd;
  logic                           delta_upd_dec_done;
  logic                           delta_upd_dec_ok;
  logic                           delta_upd_dec_charge;
  logic                           upd_delta_commit;
  logic                           upd_delta_commit_charged;
  logic                           upd_delta_cancel;
  logic                           delta_merge_valid;
  logic         [DELTA_IDX_W-1:0] delta_merge_idx;
  delta_route_t                   delta_merge_route;
  logic                           merge_delta_take;
  logic                           merge_delta_retire;
  logic         [DELTA_IDX_W-1:0] merge_delta_retire_idx;
  logic                           delta_merge_charged;
  logic                           merge_delta_round_start;
  logic                           merge_delta_long_held;
  logic                           delta_merge_round_done;
  logic         [  DELTA_IDX_W:0] delta_regs_occupancy;

  initial clk = 1'b0;
  always #5 clk = !clk;

  chn_delta_buf #(
      .NUM_VRF(NUM_VRF)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slot_s1                  (slot_s1),
      .delta_hit                (delta_hit),
      .upd_delta_dec_valid      (upd_delta_dec_valid),
      .upd_delta_dec_cmd        (upd_delta_dec_cmd),
      .delta_upd_dec_done       (delta_upd_dec_done),
      .delta_upd_dec_ok         (delta_upd_dec_ok),
      .delta_upd_dec_charge     (delta_upd_dec_charge),
      .upd_delta_commit         (upd_delta_commit),
      .upd_delta_commit_charged (upd_delta_commit_charged),
      .upd_delta_cancel         (upd_delta_cancel),
      .delta_merge_valid        (delta_merge_valid),
      .delta_merge_idx          (delta_merge_idx),
      .delta_merge_route        (delta_merge_route),
      .delta_merge_charged      (delta_merge_charged),
      .merge_delta_take         (merge_delta_take),
      .merge_delta_retire       (merge_delta_retire),
      .merge_delta_retire_idx   (merge_delta_retire_idx),
      .merge_delta_round_start  (merge_delta_round_start),
      .merge_delta_long_held    (merge_delta_long_held),
      .delta_merge_round_done   (delta_merge_round_done),
      .delta_regs_occupancy     (delta_regs_occupancy)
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
  // Entry model
  // ===========================================================================

  typedef struct {
    bit           live;
    int           state;
    delta_route_t route;
    bit           charged;
    bit           shared;
    int           idx;
    longint       eligible_since;
    int           passed_over;
  } model_entry_t;

  model_entry_t model[ENTRIES];

  function automatic bit same_key(input delta_route_t first, input delta_route_t second);
    return first.vrf == second.vrf && first.prefix == second.prefix && first.len == second.len;
  endfunction

  function automatic bit covers(input delta_route_t outer, input delta_route_t inner);
    return outer.vrf == inner.vrf && outer.len < inner.len &&
        ((outer.prefix ^ inner.prefix) & prefix_mask(outer.len)) == '0;
  endfunction

  function automatic int model_total();
    int count = 0;
    foreach (model[slot]) begin
      if (model[slot].live) count++;
    end
    return count;
  endfunction

  // A new entry counts against its VRF's reserved entries or the shared ones until it leaves. A
  // delete may take all 8 reserved and the last shared entry, an add or modify 7 and never the last.
  function automatic void model_room(input int vrf, input bit del, output bit room, output bit shared);
    int reserved_used = 0;
    int shared_used = 0;
    int limit;
    foreach (model[slot]) begin
      if (!model[slot].live) continue;
      if (model[slot].shared) begin
        shared_used++;
      end else if (model[slot].route.vrf == vrf) begin
        reserved_used++;
      end
    end
    limit  = del ? DELTA_RESERVED : DELTA_RESERVED - 1;
    shared = reserved_used >= limit;
    room   = !shared || (SHARED_ENTRIES - shared_used >= (del ? 1 : 2));
  endfunction

  function automatic int find_pending(input delta_route_t key);
    foreach (model[slot]) begin
      if (model[slot].live && model[slot].state == M_PENDING && same_key(model[slot].route, key)) return slot;
    end
    return -1;
  endfunction

  function automatic int find_idx(input int idx);
    foreach (model[slot]) begin
      if (model[slot].live && model[slot].idx == idx) return slot;
    end
    return -1;
  endfunction

  function automatic int free_slot();
    foreach (model[slot]) begin
      if (!model[slot].live) return slot;
    end
    return -1;
  endfunction

  function automatic bit frozen_twin(input int slot);
    foreach (model[other]) begin
      if (other != slot && model[other].live &&
          (model[other].state == M_FROZEN || model[other].state == M_SHADOWED) &&
          same_key(
              model[other].route, model[slot].route
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Longest visible match, as the resolve stage will see it
  function automatic delta_hit_t model_lookup(input slot_t slot);
    delta_hit_t hit = '0;
    if (!slot.valid || slot.token) return hit;
    foreach (model[entry]) begin
      if (model[entry].live && (model[entry].state == M_PENDING || model[entry].state == M_FROZEN) &&
          model[entry].route.vrf == slot.vrf &&
          ((model[entry].route.prefix ^ slot.addr) & prefix_mask(
              model[entry].route.len
          )) == '0 && (!hit.match || model[entry].route.len > hit.len)) begin
        hit.match = 1'b1;
        hit.len   = model[entry].route.len;
        if (model[entry].route.del) begin
          hit.result = model[entry].route.fallback;
        end else begin
          hit.result = '{valid: 1'b1, len: model[entry].route.len, nh: model[entry].route.nh};
        end
      end
    end
    return hit;
  endfunction

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  bit                             dec_open;
  longint                         dec_issue_cycle;
  delta_route_t                   dec_route;
  bit                             dec_room;
  bit                             dec_shared;
  bit                             expect_done;
  longint                         expect_done_cycle;
  bit                             expect_ok;
  bit                             expect_charge;
  int                             lock_slot;
  bit                             lock_new;
  bit                             lock_held;

  delta_hit_t                     expect_hit         [longint];
  int                             retire_slot = -1;
  int                             reserve_slot = -1;
  int                             offer_run;
  int                             offer_run_vrf = -1;

  bit                             offer_valid_prev;
  bit                             held_prev;
  bit                             round_open;
  bit                             round_fresh;
  bit                             round_snapshot     [ENTRIES];
  bit                             snapshot_eligible_prev;
  int unsigned                    rounds_done;
  int unsigned                    round_offers;
  bit                             offer_take_prev;
  logic         [DELTA_IDX_W-1:0] offer_idx_prev;
  delta_route_t                   offer_route_prev;

  int unsigned                    lookups_matched;
  int unsigned                    offers_taken;
  int unsigned                    shadows_made;
  int unsigned                    rewrites_made;
  int unsigned                    refusals_seen;

  function automatic bit model_long(input int slot);
    return model[slot].route.len != 0 && model[slot].route.len < 10;
  endfunction

  function automatic bit model_eligible(input int slot);
    return model[slot].live && model[slot].state == M_PENDING && !(lock_held && !lock_new && lock_slot == slot) &&
        !frozen_twin(slot);
  endfunction

  // Another VRF has had an entry ready for the merge engine long enough for the round robin to see it
  function automatic bit other_vrf_waiting(input int vrf);
    foreach (model[slot]) begin
      if (model[slot].live && model[slot].route.vrf != vrf && model[slot].eligible_since >= 0 &&
          cycle - model[slot].eligible_since >= RR_SETTLE) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void apply_commit(input bit charged);
    int shadow[$];
    int rewrite[$];
    route_t new_fallback;
    if (dec_route.del) begin
      new_fallback = dec_route.fallback;
    end else begin
      new_fallback = '{valid: 1'b1, len: dec_route.len, nh: dec_route.nh};
    end
    foreach (model[slot]) begin
      if (!model[slot].live || slot == lock_slot) continue;
      if (lock_new && model[slot].state == M_FROZEN && same_key(model[slot].route, dec_route)) shadow.push_back(slot);
      if ((model[slot].state == M_PENDING || model[slot].state == M_FROZEN) && model[slot].route.del && covers(
              dec_route, model[slot].route
          )) begin
        if (dec_route.del ? (model[slot].route.fallback.valid && model[slot].route.fallback.len == dec_route.len)
                          : (!model[slot].route.fallback.valid || dec_route.len >= model[slot].route.fallback.len)) begin
          rewrite.push_back(slot);
        end
      end
    end
    foreach (shadow[position]) begin
      model[shadow[position]].state = M_SHADOWED;
      shadows_made++;
    end
    foreach (rewrite[position]) begin
      model[rewrite[position]].route.fallback = new_fallback;
      rewrites_made++;
    end
    model[lock_slot].route   = dec_route;
    model[lock_slot].state   = M_PENDING;
    model[lock_slot].charged = lock_new ? charged : (model[lock_slot].charged || charged);
  endfunction

  // ===========================================================================
  // Scoreboard, on the buffer state before each clock edge
  // ===========================================================================

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      check(
          !delta_merge_valid && !delta_upd_dec_done && !delta_hit.match &&
            delta_regs_occupancy == '0,
          "outputs active in reset");
      check(!delta_upd_dec_ok && !delta_upd_dec_charge, "decision flags set in reset");
      foreach (model[slot]) model[slot].live = 1'b0;
      expect_hit.delete();
      dec_open         = 1'b0;
      expect_done      = 1'b0;
      lock_held        = 1'b0;
      offer_valid_prev = 1'b0;
      held_prev        = 1'b0;
      round_open       = 1'b0;
      round_fresh      = 1'b0;
      retire_slot      = -1;
      reserve_slot     = -1;
    end else begin
      int         offer_slot;
      int         take_slot;
      int         target;
      int         slot;
      delta_hit_t expected;

      // Lookup result
      if (expect_hit.exists(cycle)) begin
        expected = expect_hit[cycle];
        expect_hit.delete(cycle);
        if (expected.match) begin
          lookups_matched++;
          check(delta_hit.match && delta_hit.len == expected.len && delta_hit.result == expected.result, $sformatf(
                "lookup hit %p, expected %p", delta_hit, expected));
        end else begin
          check(!delta_hit.match, $sformatf("lookup hit %p, expected no match", delta_hit));
        end
      end
      expect_hit[cycle+HIT_CYCLES] = model_lookup(slot_s1);

      // Occupancy
      check(32'(delta_regs_occupancy) == model_total(), $sformatf(
            "occupancy %0d, expected %0d", delta_regs_occupancy, model_total()));

      // Offer
      offer_slot = -1;
      if (delta_merge_valid) begin
        offer_slot = find_idx(int'(delta_merge_idx));
        if (offer_slot < 0) begin
          offer_slot = find_pending(delta_merge_route);
          if (offer_slot >= 0 && model[offer_slot].idx >= 0) offer_slot = -1;
        end
        check(offer_slot >= 0, $sformatf("offer of idx %0d matches no pending entry", delta_merge_idx));
        if (offer_slot >= 0) begin
          model[offer_slot].idx = int'(delta_merge_idx);
          check(model[offer_slot].state == M_PENDING, "offered entry is not pending");
          check(!(lock_held && !lock_new && lock_slot == offer_slot), "offered entry is locked");
          check(!frozen_twin(offer_slot), "offered entry has a frozen twin");
          check(delta_merge_route == model[offer_slot].route, "offered route differs from the entry");
          check(delta_merge_charged == model[offer_slot].charged, "offered charge flag differs from the entry");
        end
        if (offer_valid_prev && !offer_take_prev) begin
          check(delta_merge_idx == offer_idx_prev && delta_merge_route == offer_route_prev,
                "offer changed while valid");
        end
      end
      if (delta_merge_valid && (!offer_valid_prev || offer_take_prev)) begin
        if (int'(delta_merge_route.vrf) == offer_run_vrf && other_vrf_waiting(offer_run_vrf)) begin
          offer_run++;
        end else begin
          offer_run     = 1;
          offer_run_vrf = int'(delta_merge_route.vrf);
        end
        check(offer_run <= 2, $sformatf("VRF %0d offered again while another VRF waited", offer_run_vrf));
        foreach (model[slot]) begin
          if (slot != offer_slot && model[slot].live && model[slot].route.vrf == delta_merge_route.vrf &&
              model[slot].eligible_since >= 0 && cycle - model[slot].eligible_since >= RR_SETTLE) begin
            model[slot].passed_over++;
            check(model[slot].passed_over <= ENTRIES, "pending entry passed over by a full lap of its VRF");
          end
        end
      end
      foreach (model[slot]) begin
        if (!model_eligible(slot)) begin
          model[slot].eligible_since = -1;
          model[slot].passed_over    = 0;
        end else if (model[slot].eligible_since < 0) begin
          model[slot].eligible_since = cycle;
        end
      end
      take_slot = (merge_delta_take && delta_merge_valid) ? offer_slot : -1;
      if (merge_delta_take) check(delta_merge_valid, "take without offer");
      // Rounds between the steps of a held long entry
      if (delta_merge_valid && offer_slot >= 0) begin
        if (held_prev && merge_delta_long_held && !round_fresh) begin
          check(!model_long(offer_slot), "long entry offered while one is held");
        end
        if (round_open && !round_fresh) begin
          check(round_snapshot[offer_slot], "offer outside the round's snapshot");
          round_offers++;
        end
      end
      if (delta_merge_round_done) begin
        check(round_open && !round_fresh && !snapshot_eligible_prev, "round done with a snapshot entry eligible");
      end
      if (!round_open || round_fresh) begin
        check(!delta_merge_round_done, "round done outside a round");
      end
      snapshot_eligible_prev = 1'b0;
      foreach (model[slot]) begin
        if (round_open && round_snapshot[slot] && model_eligible(slot)) snapshot_eligible_prev = 1'b1;
      end
      round_fresh = 1'b0;
      if (merge_delta_round_start) begin
        foreach (model[slot]) round_snapshot[slot] = model_eligible(slot) && !model_long(slot);
        round_open  = 1'b1;
        round_fresh = 1'b1;
      end else if (!merge_delta_long_held) begin
        round_open = 1'b0;
      end
      held_prev = merge_delta_long_held;

      offer_valid_prev = delta_merge_valid;
      offer_take_prev  = merge_delta_take;
      offer_idx_prev   = delta_merge_idx;
      offer_route_prev = delta_merge_route;

      // The entry set aside for the last decision counts from this cycle on
      if (reserve_slot >= 0) begin
        model[reserve_slot] = '{
            live: 1'b1,
            state: M_RESERVED,
            route: dec_route,
            charged: 1'b0,
            shared: dec_shared,
            idx: -1,
            eligible_since: -1,
            passed_over: 0
        };
        reserve_slot = -1;
      end

      // Decision
      if (delta_upd_dec_done) begin
        check(expect_done && expect_done_cycle == cycle, "unexpected decision done");
        check(delta_upd_dec_ok == expect_ok && delta_upd_dec_charge == expect_charge, $sformatf(
              "decision ok %0b charge %0b, expected %0b %0b",
              delta_upd_dec_ok,
              delta_upd_dec_charge,
              expect_ok,
              expect_charge
              ));
        expect_done = 1'b0;
      end else if (expect_done && expect_done_cycle == cycle) begin
        check(1'b0, "decision done missing");
        expect_done = 1'b0;
      end
      if (upd_delta_dec_valid) begin
        dec_open           = 1'b1;
        dec_issue_cycle    = cycle;
        dec_route.del      = upd_delta_dec_cmd.del;
        dec_route.vrf      = upd_delta_dec_cmd.vrf;
        dec_route.prefix   = upd_delta_dec_cmd.prefix;
        dec_route.len      = upd_delta_dec_cmd.len;
        dec_route.nh       = upd_delta_dec_cmd.nh;
        dec_route.fallback = upd_delta_dec_cmd.fallback;
      end
      if (dec_open && cycle == dec_issue_cycle + 2) begin
        model_room(int'(dec_route.vrf), dec_route.del, dec_room, dec_shared);
      end
      if (dec_open && cycle == dec_issue_cycle + DECIDE_CYCLES - 1) begin
        target = find_pending(dec_route);
        if (target >= 0 && target == take_slot) target = -1;
        expect_done       = 1'b1;
        expect_done_cycle = cycle + 1;
        if (target >= 0) begin
          expect_ok     = 1'b1;
          expect_charge = !dec_route.del && !model[target].charged;
          lock_slot     = target;
          lock_new      = 1'b0;
          lock_held     = 1'b1;
        end else begin
          expect_ok     = dec_room;
          expect_charge = expect_ok && !dec_route.del;
          if (expect_ok) begin
            lock_slot    = free_slot();
            lock_new     = 1'b1;
            lock_held    = 1'b1;
            reserve_slot = lock_slot;
          end else begin
            dec_open = 1'b0;
            refusals_seen++;
          end
        end
      end

      // Commit or cancel
      if (upd_delta_commit) begin
        check(lock_held, "commit without a lock");
        if (lock_held) apply_commit(upd_delta_commit_charged);
        lock_held = 1'b0;
        dec_open  = 1'b0;
      end
      if (upd_delta_cancel) begin
        check(lock_held, "cancel without a lock");
        if (lock_held && lock_new) model[lock_slot].live = 1'b0;
        lock_held = 1'b0;
        dec_open  = 1'b0;
      end

      // Take and retire
      if (take_slot >= 0) begin
        model[take_slot].state = M_FROZEN;
        offers_taken++;
      end
      // Retirement lands one cycle after the request
      if (retire_slot >= 0) begin
        model[retire_slot].live = 1'b0;
        retire_slot             = -1;
      end
      if (merge_delta_retire) begin
        slot = find_idx(int'(merge_delta_retire_idx));
        check(slot >= 0 && (model[slot].state == M_FROZEN || model[slot].state == M_SHADOWED),
              "retire of an entry that is not frozen");
        retire_slot = slot;
      end

      if (cycle > CYCLE_LIMIT) begin
        $error("watchdog: no finish after %0d cycles", cycle);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $finish;
      end
    end
  end

  // ===========================================================================
  // Merge engine stand-in
  // ===========================================================================

  int unsigned take_percent;
  int unsigned retire_percent;
  int unsigned frozen_limit;
  int          taken_idx      [$];

  // A directed case sets retire_now after a rising edge to retire the oldest frozen entry in the next cycle
  bit          retire_now;

  // The held long entry is retired only by its directed case
  int          held_idx = -1;

  always @(negedge clk) begin
    int pick;
    merge_delta_take   <= 1'b0;
    merge_delta_retire <= 1'b0;
    if (!rst_n) begin
      taken_idx.delete();
    end else begin
      if (retire_now) begin
        merge_delta_retire     <= 1'b1;
        merge_delta_retire_idx <= DELTA_IDX_W'(taken_idx[0]);
        taken_idx.delete(0);
        retire_now = 1'b0;
      end else if (taken_idx.size() > 0 && $urandom_range(99) < retire_percent &&
                   !(taken_idx.size() == 1 && taken_idx[0] == held_idx)) begin
        do pick = $urandom_range(taken_idx.size() - 1); while (taken_idx[pick] == held_idx);
        merge_delta_retire     <= 1'b1;
        merge_delta_retire_idx <= DELTA_IDX_W'(taken_idx[pick]);
        taken_idx.delete(pick);
      end
      if (delta_merge_valid && taken_idx.size() < frozen_limit && $urandom_range(99) < take_percent) begin
        merge_delta_take <= 1'b1;
        taken_idx.push_back(int'(delta_merge_idx));
      end
    end
  end

  // ===========================================================================
  // Lookup source
  // ===========================================================================

  int unsigned lookup_percent;

  always @(negedge clk) begin
    slot_t        slot;
    int           live  [$];
    delta_route_t route;
    slot = '0;
    live.delete();
    if ($urandom_range(99) < lookup_percent) begin
      slot.valid = 1'b1;
      slot.vrf   = VRF_W'($urandom_range(NUM_VRF));
      slot.addr  = $urandom;
      foreach (model[entry]) begin
        if (model[entry].live) live.push_back(entry);
      end
      if (live.size() > 0 && $urandom_range(3) != 0) begin
        route     = model[live[$urandom_range(live.size()-1)]].route;
        slot.vrf  = route.vrf;
        slot.addr = route.prefix | ($urandom & ~prefix_mask(route.len));
      end else if ($urandom_range(1) == 0) begin
        slot.addr = 32'h0a01_0000 | ADDR_W'($urandom_range(16'hffff));
      end
    end else if ($urandom_range(9) == 0) begin
      slot.token = 1'b1;
      slot.addr  = $urandom;
    end
    slot_s1 <= slot;
  end

  // ===========================================================================
  // Update processor stand-in
  // ===========================================================================

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Decide, hold for the status transfer, then commit or cancel
  task automatic command(input cmd_t cmd, input int hold, input bit refuse_charge, output bit ok, input bit now = 1'b0);
    bit charge;
    if (!now) @(negedge clk);
    upd_delta_dec_valid <= 1'b1;
    upd_delta_dec_cmd   <= cmd;
    @(negedge clk);
    upd_delta_dec_valid <= 1'b0;
    while (!delta_upd_dec_done) @(negedge clk);
    ok     = delta_upd_dec_ok;
    charge = delta_upd_dec_charge;
    if (!ok) return;
    idle(1 + hold);
    if (charge && refuse_charge) begin
      upd_delta_cancel <= 1'b1;
      ok = 1'b0;
    end else begin
      upd_delta_commit         <= 1'b1;
      upd_delta_commit_charged <= charge;
    end
    @(negedge clk);
    upd_delta_commit         <= 1'b0;
    upd_delta_commit_charged <= 1'b0;
    upd_delta_cancel         <= 1'b0;
  endtask

  function automatic cmd_t make_cmd(input bit del, input int vrf, input logic [ADDR_W-1:0] prefix, input int len,
                                    input int nh, input bit fb_valid, input int fb_len, input int fb_nh);
    cmd_t cmd = '0;
    cmd.del    = del;
    cmd.vrf    = VRF_W'(vrf);
    cmd.len    = LEN_W'(len);
    cmd.prefix = prefix & prefix_mask(LEN_W'(len));
    cmd.seq    = SEQ_W'($urandom);
    if (del) begin
      if (fb_valid) cmd.fallback = '{valid: 1'b1, len: LEN_W'(fb_len), nh: NH_W'(fb_nh)};
    end else begin
      cmd.nh = NH_W'(nh);
    end
    return cmd;
  endfunction

  task automatic add(input int vrf, input logic [ADDR_W-1:0] prefix, input int len, input int nh, input int hold = 0);
    bit ok;
    command(make_cmd(1'b0, vrf, prefix, len, nh, 1'b0, 0, 0), hold, 1'b0, ok);
  endtask

  task automatic delete(input int vrf, input logic [ADDR_W-1:0] prefix, input int len, input bit fb_valid,
                        input int fb_len, input int fb_nh, input int hold = 0);
    bit ok;
    command(make_cmd(1'b1, vrf, prefix, len, 0, fb_valid, fb_len, fb_nh), hold, 1'b0, ok);
  endtask

  task automatic merge_knobs(input int take, input int retire, input int limit);
    take_percent   = take;
    retire_percent = retire;
    retire_now     = 1'b0;
    frozen_limit   = limit;
  endtask

  // Wait until the merge stand-in has emptied the buffer
  task automatic drain();
    int waited = 0;
    merge_knobs(100, 30, 4);
    while (model_total() != 0 || taken_idx.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > DRAIN_LIMIT) begin
        check(1'b0, $sformatf("buffer not drained, %0d entries left", model_total()));
        return;
      end
    end
    idle(HIT_CYCLES + 2);
  endtask

  // Wait until the entry with this key is frozen by the stand-in
  task automatic wait_taken(input int vrf, input logic [ADDR_W-1:0] prefix, input int len);
    int waited = 0;
    delta_route_t key = '0;
    key.vrf    = VRF_W'(vrf);
    key.prefix = prefix;
    key.len    = LEN_W'(len);
    while (find_pending(
        key
    ) >= 0) begin
      @(negedge clk);
      waited++;
      if (waited > 200) begin
        check(1'b0, "entry never taken");
        return;
      end
    end
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  localparam logic [ADDR_W-1:0] NET8 = 32'h0a00_0000;
  localparam logic [ADDR_W-1:0] NET16 = 32'h0a01_0000;
  localparam logic [ADDR_W-1:0] NET24 = 32'h0a01_0200;
  localparam logic [ADDR_W-1:0] HOST = 32'h0a01_0281;

  task automatic case_coalesce();
    merge_knobs(0, 0, 0);
    add(0, NET24, 24, 100);
    delete(0, NET24, 24, 1'b0, 0, 0);
    add(0, NET24, 24, 101);
    add(0, NET24, 24, 102, 3);
    add(0, NET24, 24, 103);
    delete(0, NET24, 24, 1'b1, 16, 7);
    add(1, 32'h0, 0, 55);
    delete(1, 32'h0, 0, 1'b0, 0, 0);
    idle(20);
    drain();
  endtask

  task automatic case_shadow();
    merge_knobs(0, 0, 0);
    add(0, NET16, 16, 200);
    merge_knobs(100, 0, 1);
    wait_taken(0, NET16, 16);
    merge_knobs(0, 0, 1);
    add(0, NET16, 16, 201);
    delete(0, NET16, 16, 1'b1, 8, 9);
    merge_knobs(100, 0, 2);
    idle(60);
    merge_knobs(100, 100, 2);
    idle(60);
    drain();
  endtask

  task automatic case_fallback();
    merge_knobs(0, 0, 0);
    add(0, NET8, 8, 300);
    add(0, NET16, 16, 301);
    delete(0, NET24, 24, 1'b1, 16, 301);
    delete(0, HOST, 32, 1'b1, 24, 999);
    add(0, NET16, 16, 302);
    add(0, NET16, 17, 303);
    delete(0, NET16, 16, 1'b1, 8, 300);
    add(0, NET8, 8, 304);
    delete(0, NET8, 8, 1'b0, 0, 0);
    idle(20);
    drain();
  endtask

  // Tombstone frozen by a slow merge while its covering route changes
  task automatic case_frozen_tombstone();
    merge_knobs(0, 0, 0);
    add(0, NET16, 16, 400);
    merge_knobs(100, 0, 1);
    wait_taken(0, NET16, 16);
    merge_knobs(0, 0, 1);
    delete(0, NET24, 24, 1'b1, 16, 400);
    merge_knobs(100, 0, 2);
    wait_taken(0, NET24, 24);
    merge_knobs(0, 0, 2);
    add(0, NET16, 16, 401);
    idle(10);
    delete(0, NET16, 16, 1'b1, 8, 402);
    idle(10);
    add(0, NET8, 8, 403);
    idle(20);
    drain();
  endtask

  // Short entries merged whole between the steps of a held long entry
  task automatic round_pulse();
    int waited = 0;
    @(negedge clk);
    merge_delta_round_start = 1'b1;
    @(negedge clk);
    merge_delta_round_start = 1'b0;
    while (!delta_merge_round_done) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        check(1'b0, "round never done");
        return;
      end
    end
    rounds_done++;
  endtask

  task automatic case_rounds();
    delta_route_t key;
    int           slot;
    merge_knobs(0, 0, 0);
    add(0, NET8, 8, 600);
    merge_knobs(100, 0, 1);
    wait_taken(0, NET8, 8);
    idle(1);
    merge_delta_long_held = 1'b1;
    held_idx              = taken_idx[0];
    merge_knobs(0, 0, 1);
    add(1, NET24, 24, 601);
    add(1, 32'h4000_0000, 4, 602);
    add(0, NET16, 16, 603);
    add(1, HOST, 32, 604);
    idle(40);

    // The snapshot holds the three short entries, an entry committed later waits for the next round
    merge_knobs(100, 100, 4);
    fork
      round_pulse();
      begin
        idle(3);
        add(0, 32'h0a02_0000, 16, 605);
      end
    join
    key        = '0;
    key.vrf    = VRF_W'(0);
    key.prefix = 32'h0a02_0000;
    key.len    = LEN_W'(16);
    check(find_pending(key) >= 0, "entry committed after the snapshot was merged in its round");
    round_pulse();
    check(find_pending(key) < 0, "entry of the second round not merged");
    key.vrf    = VRF_W'(1);
    key.prefix = 32'h4000_0000;
    key.len    = LEN_W'(4);
    check(find_pending(key) >= 0, "second long entry taken while one is held");

    // Retire the long entry, then the other long entry may go
    merge_knobs(0, 0, 4);
    idle(4);
    while (taken_idx.size() > 1) begin
      merge_knobs(0, 100, 4);
      idle(1);
    end
    merge_knobs(0, 0, 4);
    held_idx = -1;
    retire_now = 1'b1;
    idle(2);
    merge_delta_long_held = 1'b0;
    slot = find_pending(key);
    drain();
  endtask

  // Overwrite of a pending entry while the status transfer is held off
  task automatic case_locked_overwrite(input int len, input logic [ADDR_W-1:0] prefix);
    bit ok;
    merge_knobs(0, 0, 0);
    add(1, prefix, len, 500);
    idle(10);
    fork
      command(make_cmd(1'b0, 1, prefix, len, 501, 1'b0, 0, 0), 80, 1'b0, ok);
      begin
        idle(DECIDE_CYCLES + 2);
        merge_knobs(100, 0, 1);
      end
    join
    check(ok, "overwrite refused");
    idle(20);
    drain();
  endtask

  // Fill the buffer from one VRF, then the other to its reserve. Each VRF's first delete finds the
  // entry that its adds left.
  task automatic case_full();
    bit ok;
    int added = 0;
    merge_knobs(0, 0, 0);
    for (int index = 0; index < ENTRIES; index++) begin
      command(make_cmd(1'b0, 0, 32'h0b00_0000 + (index << 8), 24, index, 1'b0, 0, 0), 0, 1'b0, ok);
      if (!ok) break;
      added++;
    end
    check(added == DELTA_RESERVED - 1 + SHARED_ENTRIES - 1, $sformatf("%0d adds before full", added));
    command(make_cmd(1'b1, 0, 32'h0c00_0000, 24, 0, 1'b0, 0, 0), 0, 1'b0, ok);
    check(ok, "delete refused on the last reserved entry");
    command(make_cmd(1'b1, 0, 32'h0c00_0100, 24, 0, 1'b0, 0, 0), 0, 1'b0, ok);
    check(ok, "delete refused on the last shared entry");
    command(make_cmd(1'b1, 0, 32'h0c00_0200, 24, 0, 1'b0, 0, 0), 0, 1'b0, ok);
    check(!ok, "delete accepted with no entry left");
    command(make_cmd(1'b0, 0, 32'h0b00_0000, 24, 77, 1'b0, 0, 0), 0, 1'b0, ok);
    check(ok, "overwrite refused while full");
    for (int index = 0; index < DELTA_RESERVED; index++) begin
      command(make_cmd(1'b0, 1, 32'h0d00_0000 + (index << 8), 24, index, 1'b0, 0, 0), 0, 1'b0, ok);
      check(ok == (index < DELTA_RESERVED - 1), $sformatf("add %0d of the second VRF answered %0b", index, ok));
    end
    command(make_cmd(1'b1, 1, 32'h0e00_0000, 24, 0, 1'b0, 0, 0), 0, 1'b0, ok);
    check(ok, "first delete of the second VRF refused");
    command(make_cmd(1'b1, 1, 32'h0e00_0100, 24, 0, 1'b0, 0, 0), 0, 1'b0, ok);
    check(!ok, "second delete of the second VRF accepted with no entry left");
    command(make_cmd(1'b0, 1, 32'h0d00_0000, 24, 5, 1'b0, 0, 0), 0, 1'b1, ok);
    drain();
  endtask

  // Reset with entries frozen, a decision locked and lookups in flight, then use the first cycle after it
  task automatic case_reset();
    bit ok;
    merge_knobs(0, 0, 0);
    add(0, NET16, 16, 600);
    add(0, NET24, 24, 601);
    delete(1, NET8, 8, 1'b0, 0, 0);
    merge_knobs(100, 0, 1);
    wait_taken(0, NET16, 16);
    merge_knobs(0, 0, 1);
    @(negedge clk);
    upd_delta_dec_valid <= 1'b1;
    upd_delta_dec_cmd   <= make_cmd(1'b0, 0, NET24, 24, 602, 1'b0, 0, 0);
    @(negedge clk);
    upd_delta_dec_valid <= 1'b0;
    while (!delta_upd_dec_done) @(negedge clk);
    idle(3);
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    command(make_cmd(1'b0, 0, NET24, 24, 603, 1'b0, 0, 0), 0, 1'b0, ok, 1'b1);
    check(ok, "decision refused right after reset");
    idle(20);
    drain();
  endtask

  // Cancel and allocation in the cycle a retirement of the same VRF lands, around the reserve boundary
  task automatic case_counter_edges();
    merge_knobs(0, 0, 0);
    for (int index = 0; index < DELTA_RESERVED; index++) begin
      add(0, 32'h0f00_0000 + (index << 8), 24, index);
    end
    for (int round = 0; round < 2; round++) begin
      bit allocate;
      allocate = (round == 1);
      if (allocate) begin
        add(0, 32'h0f00_0000 + (DELTA_RESERVED << 8), 24, 1);
        add(0, 32'h0f00_0000 + ((DELTA_RESERVED + 1) << 8), 24, 2);
      end
      merge_knobs(100, 0, 1);
      wait_taken(0, 32'h0f00_0000 + (round << 8), 24);
      merge_knobs(0, 0, 1);
      idle(2);
      @(negedge clk);
      upd_delta_dec_valid <= 1'b1;
      upd_delta_dec_cmd   <= make_cmd(1'b0, 0, 32'h0f80_0000 + (round << 8), 24, 9, 1'b0, 0, 0);
      @(negedge clk);
      upd_delta_dec_valid <= 1'b0;

      // The entry set aside is counted one cycle after done, so the retirement lands then
      if (allocate) begin
        repeat (2) @(negedge clk);
        @(posedge clk);
        retire_now = 1'b1;
      end
      while (!delta_upd_dec_done) @(negedge clk);
      check(delta_upd_dec_ok && delta_upd_dec_charge, "new entry refused at the reserve boundary");
      if (!allocate) begin
        @(posedge clk);
        retire_now = 1'b1;
        @(negedge clk);
      end
      @(negedge clk);
      if (allocate) begin
        upd_delta_commit         <= 1'b1;
        upd_delta_commit_charged <= 1'b1;
      end else begin
        upd_delta_cancel <= 1'b1;
      end
      @(negedge clk);
      upd_delta_commit         <= 1'b0;
      upd_delta_commit_charged <= 1'b0;
      upd_delta_cancel         <= 1'b0;
      idle(4);
    end
    drain();
  endtask

  // Low entries of one VRF churn while a higher entry waits for its turn
  task automatic case_churn();
    bit           ok;
    int           waited;
    delta_route_t victim;
    merge_knobs(0, 0, 0);
    for (int index = 0; index < 6; index++) begin
      add(0, 32'h0e00_0000 + (index << 8), 24, index);
    end
    add(0, 32'h0e10_0000, 24, 99);
    victim        = '0;
    victim.prefix = 32'h0e10_0000;
    victim.len    = 24;
    merge_knobs(10, 100, 1);
    waited = 0;
    while (find_pending(
        victim
    ) >= 0 && waited < 400) begin
      for (int index = 0; index < 6; index++) begin
        delta_route_t churn = '0;
        churn.prefix = 32'h0e00_0000 + (index << 8);
        churn.len    = 24;
        if (find_pending(churn) < 0) begin
          command(make_cmd(1'b0, 0, churn.prefix, 24, index, 1'b0, 0, 0), 0, 1'b0, ok);
        end
      end
      idle(1);
      waited++;
    end
    $display("churn: waiting entry taken after %0d rounds", waited);
    check(find_pending(victim) < 0, "entry starved by churn in its VRF");
    drain();
  endtask

  // ===========================================================================
  // Random sequence
  // ===========================================================================

  typedef struct {
    logic [ADDR_W-1:0] prefix;
    int                len;
  } key_t;

  key_t keys[$];

  task automatic random_phase(input int commands);
    keys = '{
        '{32'h0, 0},
        '{NET8, 8},
        '{NET16, 16},
        '{NET16, 17},
        '{32'h0a01_8000, 17},
        '{NET24, 24},
        '{32'h0a01_0300, 24},
        '{32'h0a01_0280, 25},
        '{HOST, 32},
        '{32'h0a01_0200, 32},
        '{32'h0a00_0000, 9},
        '{32'hc0a8_0000, 16}
    };
    for (int index = 0; index < 16; index++) begin
      keys.push_back('{32'h0a01_4000 + (index << 8), 24});
      keys.push_back('{32'h0a01_4000 + (index << 8) + 32'h40, 28});
    end
    for (int count = 0; count < commands; count++) begin
      bit   ok;
      key_t key = keys[$urandom_range(keys.size()-1)];
      int   vrf = $urandom_range(NUM_VRF - 1);
      int   hold = ($urandom_range(19) == 0) ? $urandom_range(60) : $urandom_range(3);
      if (count % 500 == 0) begin
        merge_knobs($urandom_range(10, 100), $urandom_range(2, 40), $urandom_range(1, 3));
      end
      if ($urandom_range(2) == 0) begin
        key_t fallback[$];
        foreach (keys[index]) begin
          if (keys[index].len < key.len && ((keys[index].prefix ^ key.prefix) & prefix_mask(
                  LEN_W'(keys[index].len)
              )) == '0) begin
            fallback.push_back(keys[index]);
          end
        end
        if (fallback.size() > 0 && $urandom_range(3) != 0) begin
          key_t outer = fallback[$urandom_range(fallback.size()-1)];
          command(make_cmd(1'b1, vrf, key.prefix, key.len, 0, 1'b1, outer.len, $urandom_range(50)), hold, 1'b0, ok);
        end else begin
          command(make_cmd(1'b1, vrf, key.prefix, key.len, 0, 1'b0, 0, 0), hold, 1'b0, ok);
        end
      end else begin
        command(make_cmd(1'b0, vrf, key.prefix, key.len, $urandom_range(50), 1'b0, 0, 0), hold, $urandom_range(9) == 0,
                ok);
      end
      idle($urandom_range(2));
    end
    drain();
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    process::self().srandom(SEED);
    rst_n                    = 1'b0;
    upd_delta_dec_valid      = 1'b0;
    upd_delta_dec_cmd        = '0;
    upd_delta_commit         = 1'b0;
    upd_delta_commit_charged = 1'b0;
    upd_delta_cancel         = 1'b0;
    merge_delta_take         = 1'b0;
    merge_delta_retire       = 1'b0;
    merge_delta_retire_idx   = '0;
    merge_delta_round_start  = 1'b0;
    merge_delta_long_held    = 1'b0;
    slot_s1                  = '0;
    lookup_percent           = 90;
    merge_knobs(0, 0, 0);
    foreach (model[slot]) begin
      model[slot] = '{
          live: 1'b0,
          state: 0,
          route: '0,
          charged: 1'b0,
          shared: 1'b0,
          idx: -1,
          eligible_since: -1,
          passed_over: 0
      };
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    idle(4);

    case_coalesce();
    case_shadow();
    case_fallback();
    case_frozen_tombstone();
    case_locked_overwrite(24, NET24);
    case_locked_overwrite(0, 32'h0);
    case_full();
    case_reset();
    case_counter_edges();
    case_churn();
    case_rounds();
    random_phase(RANDOM_CMDS);

    check(lookups_matched > 1000, $sformatf("only %0d matching lookups", lookups_matched));
    check(shadows_made > 0 && rewrites_made > 0 && refusals_seen > 0, "a rule was never exercised");
    check(rounds_done == 2 && round_offers > 0, $sformatf("%0d rounds done, %0d offers in rounds", rounds_done,
                                                          round_offers));
    $display("lookups matched %0d, taken %0d, shadowed %0d, fallbacks rewritten %0d, refusals %0d", lookups_matched,
             offers_taken, shadows_made, rewrites_made, refusals_seen);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
