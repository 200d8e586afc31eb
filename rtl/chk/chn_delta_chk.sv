// =============================================================================
// chn_delta_chk.sv : delta buffer entry and hand-off assertions
// =============================================================================

module chn_delta_chk
  import chn_pkg::DELTA_ENTRIES;
  import chn_pkg::DELTA_IDX_W;
  import chn_pkg::DELTA_RESERVED;
  import chn_pkg::VRF_W;
  import chn_pkg::NH_W;
  import chn_pkg::G1_INDEX_W;
  import chn_delta_pkg::*;
#(
    parameter int unsigned NUM_VRF = 16,
    parameter int unsigned ADDR_W  = chn_pkg::ADDR_W,
    parameter int unsigned LEN_W   = chn_pkg::LEN_W,
    parameter int unsigned ROUTE_W = $bits(chn_pkg::delta_route_t)
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [DELTA_ENTRIES-1:0][ENTRY_STATE_W-1:0] entry_state_q,
    input logic [DELTA_ENTRIES-1:0]                    entry_twin_q,
    input logic [DELTA_ENTRIES-1:0]                    entry_shared_q,
    input logic [DELTA_ENTRIES-1:0][      ROUTE_W-1:0] entry_route_q,
    input logic [        VRF_W-1:0]                    dec_vrf,
    input logic                                        dec_del,
    input logic                                        dec_shared_q,
    input logic                                        dec_open_q,
    input logic                                        lock_valid_q,
    input logic                                        lock_new_q,
    input logic                                        alloc_q,
    input logic                                        retire_q,
    input logic [  DELTA_IDX_W-1:0]                    retire_idx_q,
    input logic [  DELTA_IDX_W-1:0]                    lock_idx_q,
    input logic [      NUM_VRF-1:0][      COUNT_W-1:0] vrf_reserved_q,
    input logic [      COUNT_W-1:0]                    shared_used_q,
    input logic [      COUNT_W-1:0]                    total_used_q,
    input logic                                        upd_delta_dec_valid,
    input logic                                        delta_upd_dec_done,
    input logic                                        delta_upd_dec_ok,
    input logic                                        upd_delta_commit,
    input logic                                        upd_delta_cancel,
    input logic                                        delta_merge_valid,
    input logic [  DELTA_IDX_W-1:0]                    delta_merge_idx,
    input logic [      ROUTE_W-1:0]                    delta_merge_route,
    input logic                                        merge_delta_take,
    input logic                                        merge_delta_retire,
    input logic [  DELTA_IDX_W-1:0]                    merge_delta_retire_idx,
    input logic                                        merge_delta_long_held,
    input logic                                        round_open_q,
    input logic [DELTA_ENTRIES-1:0]                    round_snapshot_q,
    input logic [DELTA_ENTRIES-1:0]                    rewrite_hit,
    input logic                                        new_twin
);

  // Entries are bound as vectors, because a bind passes values and not types. Both engines'
  // entries lead with the kind and the key.
  typedef struct packed {
    logic                                    del;
    logic [VRF_W-1:0]                        vrf;
    logic [ADDR_W-1:0]                       prefix;
    logic [LEN_W-1:0]                        len;
    logic [ROUTE_W-1-VRF_W-ADDR_W-LEN_W-1:0] result;
  } entry_view_t;

  // Only the key of an entry and the length of the offer are read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_view_t [DELTA_ENTRIES-1:0]                         entry_view;
  entry_view_t                                             offer_view;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [DELTA_ENTRIES-1:0][VRF_W+ADDR_W+LEN_W-1:0] entry_key;

  assign entry_view = entry_route_q;
  assign offer_view = delta_merge_route;

  always_comb begin
    for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
      entry_key[entry] = {entry_view[entry].vrf, entry_view[entry].prefix, entry_view[entry].len};
    end
  end

  function automatic int vrf_slot(input logic [VRF_W-1:0] vrf);
    return (int'(vrf) < NUM_VRF) ? int'(vrf) : 0;
  endfunction

  function automatic bit is_visible(input logic [ENTRY_STATE_W-1:0] state);
    return state == ENTRY_PENDING || state == ENTRY_FROZEN;
  endfunction

  function automatic bit is_frozen(input logic [ENTRY_STATE_W-1:0] state);
    return state == ENTRY_FROZEN || state == ENTRY_SHADOWED;
  endfunction

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // Derived state
  // ===========================================================================

  logic                   written_q;
  logic [DELTA_IDX_W-1:0] written_idx_q;
  logic                   written_unique;
  logic                   counts_match;
  logic                   offer_twin;
  logic                   entries_present;
  logic                   decision_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q     <= 1'b0;
      written_idx_q <= '0;
    end else begin
      written_q     <= upd_delta_commit && lock_valid_q;
      written_idx_q <= lock_idx_q;
    end
  end

  always_comb begin
    int key_count;
    key_count = 0;
    for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
      if (is_visible(entry_state_q[entry]) && entry_key[entry] == entry_key[written_idx_q]) begin
        key_count++;
      end
    end
    written_unique = (key_count == 1);
  end

  // Counters against the entry states, with the set-aside entry counted for the open decision
  always_comb begin
    int reserved_used[NUM_VRF];
    int total;
    int shared;
    int set_aside;
    total     = 0;
    shared    = 0;
    set_aside = 0;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      reserved_used[vrf] = 0;
    end
    for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
      if (entry_state_q[entry] != ENTRY_FREE) begin
        total++;
        if (entry_state_q[entry] == ENTRY_RESERVED) set_aside++;
        if (entry_shared_q[entry]) begin
          shared++;
        end else if (entry_state_q[entry] == ENTRY_RESERVED) begin
          reserved_used[vrf_slot(dec_vrf)]++;
        end else begin
          reserved_used[vrf_slot(entry_view[entry].vrf)]++;
        end
      end
    end
    counts_match = (total == int'(total_used_q)) && (set_aside <= 1);
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      counts_match = counts_match && (reserved_used[vrf] == int'(vrf_reserved_q[vrf])) &&
          (reserved_used[vrf] <= DELTA_RESERVED);
    end
    counts_match = counts_match && (shared == int'(shared_used_q)) &&
        (shared <= DELTA_ENTRIES - DELTA_RESERVED * NUM_VRF);
  end

  always_comb begin
    entries_present = 1'b1;
    for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
      if (entry_state_q[entry] != ENTRY_FREE && entry_state_q[entry] != ENTRY_RESERVED &&
          int'(entry_view[entry].vrf) >= NUM_VRF) begin
        entries_present = 1'b0;
      end
    end
  end

  always_comb begin
    offer_twin = 1'b0;
    for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
      if (is_frozen(entry_state_q[entry]) && entry_key[entry] == entry_key[delta_merge_idx]) begin
        offer_twin = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision_open_q <= 1'b0;
    end else if (upd_delta_dec_valid) begin
      decision_open_q <= 1'b1;
    end else if ((delta_upd_dec_done && !delta_upd_dec_ok) || upd_delta_commit || upd_delta_cancel) begin
      decision_open_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Entry invariants
  // ===========================================================================

  a_one_visible_per_key :
  assert property (@(posedge clk) disable iff (!rst_n) written_q |-> written_unique)
  else $error("two visible entries share a key");

  a_counts_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) counts_match)
  else $error("reservation counters disagree with the entries");

  a_entry_vrf_present :
  assert property (@(posedge clk) disable iff (!rst_n) entries_present)
  else $error("entry owned by an absent VRF");

  // Adds and modifies leave a VRF its last reserved entry and the last shared one
  a_add_keeps_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_q && !dec_del && !dec_shared_q |-> int'(vrf_reserved_q[vrf_slot(
      dec_vrf
  )]) < DELTA_RESERVED - 1)
  else $error("add took the last reserved entry of its VRF");

  a_add_keeps_shared :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_q && !dec_del && dec_shared_q |-> int'(shared_used_q) + 2 <= DELTA_ENTRIES - DELTA_RESERVED * NUM_VRF)
  else $error("add took the last shared entry");

  a_lock_target_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_valid_q && !alloc_q |-> (lock_new_q ? entry_state_q[lock_idx_q] == ENTRY_RESERVED
                                             : entry_state_q[lock_idx_q] == ENTRY_PENDING))
  else $error("locked entry in the wrong state");

  a_set_aside_before_close :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_q |-> !upd_delta_commit && !upd_delta_cancel)
  else $error("decision closed before its entry was set aside");

  a_shadowed_has_no_twin_offer :
  assert property (@(posedge clk) disable iff (!rst_n) delta_merge_valid |-> !offer_twin)
  else $error("offered entry has a frozen twin");

  // ===========================================================================
  // Merge hand-off
  // ===========================================================================

  a_offer_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    delta_merge_valid |-> entry_state_q[delta_merge_idx] == ENTRY_PENDING && !entry_twin_q[delta_merge_idx] &&
        !(lock_valid_q && !lock_new_q && lock_idx_q == delta_merge_idx))
  else $error("offered entry is locked, frozen or not visible");

  a_offer_route :
  assert property (@(posedge clk) disable iff (!rst_n)
    delta_merge_valid |-> delta_merge_route == entry_route_q[delta_merge_idx])
  else $error("offered route differs from the entry");

  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    delta_merge_valid && !merge_delta_take |=>
        !delta_merge_valid || ($stable(
      delta_merge_idx
  ) && $stable(
      delta_merge_route
  )))
  else $error("offer changed while valid");

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_take |-> delta_merge_valid)
  else $error("take without an offer");

  a_retire_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_retire |-> is_frozen(
      entry_state_q[merge_delta_retire_idx]
  ))
  else $error("retire of an entry that is not frozen");

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_delta_retire && retire_q |-> merge_delta_retire_idx != retire_idx_q)
  else $error("entry retired twice");

  // ===========================================================================
  // Decision handshake
  // ===========================================================================

  a_decide_closed :
  assert property (@(posedge clk) disable iff (!rst_n) upd_delta_dec_valid |-> !decision_open_q && !dec_open_q)
  else $error("decision requested while one is open");

  a_decide_latency :
  assert property (@(posedge clk) disable iff (!rst_n) upd_delta_dec_valid |-> ##DECIDE_LATENCY delta_upd_dec_done)
  else $error("decision done late");

  a_close_with_lock :
  assert property (@(posedge clk) disable iff (!rst_n) (upd_delta_commit || upd_delta_cancel) |-> lock_valid_q)
  else $error("commit or cancel without a locked decision");

  a_close_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(upd_delta_commit && upd_delta_cancel))
  else $error("commit and cancel together");

  /* verilator lint_on SYNCASYNCNET */

  // ===========================================================================
  // Rounds between the steps of a long entry
  // ===========================================================================

  logic take_long;

  assign take_long = (offer_view.len != '0) && (offer_view.len < LEN_W'(G1_INDEX_W));

  a_no_long_take_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) merge_delta_take && merge_delta_long_held |-> !take_long);

  a_take_from_snapshot :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_delta_take && round_open_q |-> round_snapshot_q[delta_merge_idx]);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */

  logic [DELTA_ENTRIES-1:0] entry_pending;
  logic [DELTA_ENTRIES-1:0] entry_frozen;
  logic [DELTA_ENTRIES-1:0] entry_shadowed;

  always_comb begin
    for (int entry = 0; entry < DELTA_ENTRIES; entry++) begin
      entry_pending[entry]  = entry_state_q[entry] == ENTRY_PENDING;
      entry_frozen[entry]   = entry_state_q[entry] == ENTRY_FROZEN;
      entry_shadowed[entry] = entry_state_q[entry] == ENTRY_SHADOWED;
    end
  end

  c_full_delta :
  cover property (@(posedge clk) disable iff (!rst_n) delta_upd_dec_done && !delta_upd_dec_ok);

  c_overwrite_pending :
  cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && lock_valid_q && !lock_new_q);

  c_new_beside_frozen :
  cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && lock_valid_q && lock_new_q && new_twin);

  c_fallback_rewrite_pending :
  cover property (@(posedge clk) disable iff (!rst_n) (rewrite_hit & entry_pending) != '0);

  c_fallback_rewrite_frozen :
  cover property (@(posedge clk) disable iff (!rst_n) (rewrite_hit & entry_frozen) != '0);

  c_entry_shadowed :
  cover property (@(posedge clk) disable iff (!rst_n) entry_shadowed != '0);

  c_shared_entry_used :
  cover property (@(posedge clk) disable iff (!rst_n) shared_used_q != '0);

  c_take_in_round :
  cover property (@(posedge clk) disable iff (!rst_n) merge_delta_take && round_open_q);

  // ===========================================================================
  // IPv6 engine cover points
  // ===========================================================================

  // Only the IPv6 engine's instance has 128-bit keys, so the IPv4 runs carry
  // none of these points
  if (ADDR_W == 128) begin : g_lpm6
    logic reserved_last;

    // A delete takes its VRF's eighth reserved entry
    assign reserved_last = int'(vrf_reserved_q[vrf_slot(dec_vrf)]) == DELTA_RESERVED - 1;

    c6_full_delta :
    cover property (@(posedge clk) disable iff (!rst_n) delta_upd_dec_done && !delta_upd_dec_ok);

    c6_delete_last_reserved :
    cover property (@(posedge clk) disable iff (!rst_n) alloc_q && dec_del && !dec_shared_q && reserved_last);

    c6_overwrite_pending :
    cover property (@(posedge clk) disable iff (!rst_n) upd_delta_commit && lock_valid_q && !lock_new_q);

    c6_entry_shadowed :
    cover property (@(posedge clk) disable iff (!rst_n) entry_shadowed != '0);

    c6_fallback_rewrite_pending :
    cover property (@(posedge clk) disable iff (!rst_n) (rewrite_hit & entry_pending) != '0);

    c6_fallback_rewrite_frozen :
    cover property (@(posedge clk) disable iff (!rst_n) (rewrite_hit & entry_frozen) != '0);

    c6_take_in_round :
    cover property (@(posedge clk) disable iff (!rst_n) merge_delta_take && round_open_q);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule
