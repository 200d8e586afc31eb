// =============================================================================
// chn_delta_buf.sv : committed route changes awaiting merge
// =============================================================================

module chn_delta_buf
  import chn_pkg::DELTA_ENTRIES;
  import chn_pkg::DELTA_IDX_W;
  import chn_pkg::DELTA_RESERVED;
  import chn_pkg::VRF_W;
  import chn_delta_pkg::*;
#(
    parameter int unsigned NUM_VRF       = 16,
    parameter type         slot_t        = chn_pkg::slot_t,
    parameter type         cmd_t         = chn_pkg::cmd_t,
    parameter type         delta_route_t = chn_pkg::delta_route_t,
    parameter type         delta_hit_t   = chn_pkg::delta_hit_t,
    parameter type         route_t       = chn_pkg::route_t,
    parameter int unsigned ADDR_W        = chn_pkg::ADDR_W,
    parameter int unsigned LEN_W         = chn_pkg::LEN_W,
    parameter int unsigned HIT_CYCLES    = MATCH_CYCLES
) (
    input logic clk,
    input logic rst_n,

    // Lookup
    input  slot_t      slot_s1,
    output delta_hit_t delta_hit,

    // Commit decisions
    input  logic upd_delta_dec_valid,
    // The sequence number stays with the update processor
    /* verilator lint_off UNUSEDSIGNAL */
    input  cmd_t upd_delta_dec_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic delta_upd_dec_done,
    output logic delta_upd_dec_ok,
    output logic delta_upd_dec_charge,
    input  logic upd_delta_commit,
    input  logic upd_delta_commit_charged,
    input  logic upd_delta_cancel,

    // Merge hand-off
    output logic                           delta_merge_valid,
    output logic         [DELTA_IDX_W-1:0] delta_merge_idx,
    output delta_route_t                   delta_merge_route,
    output logic                           delta_merge_charged,
    input  logic                           merge_delta_take,
    input  logic                           merge_delta_retire,
    input  logic         [DELTA_IDX_W-1:0] merge_delta_retire_idx,
    input  logic                           merge_delta_round_start,
    input  logic                           merge_delta_long_held,
    output logic                           delta_merge_round_done,

    output logic [DELTA_IDX_W:0] delta_regs_occupancy
);

  localparam int unsigned ENTRIES = DELTA_ENTRIES;
  localparam int unsigned RESERVED_TOTAL = DELTA_RESERVED * NUM_VRF;
  localparam int unsigned SHARED_ENTRIES = ENTRIES - RESERVED_TOTAL;
  localparam int unsigned DEC_STAGES = DECIDE_LATENCY - 1;

  // Key of a route, as compared by decisions and retirement
  typedef struct packed {
    logic [VRF_W-1:0]  vrf;
    logic [ADDR_W-1:0] prefix;
    logic [LEN_W-1:0]  len;
  } delta_key_t;

  // ===========================================================================
  // Entries
  // ===========================================================================

  entry_state_e [ENTRIES-1:0] entry_state_q;
  logic         [ENTRIES-1:0] entry_charged_q;
  logic         [ENTRIES-1:0] entry_twin_q;
  logic         [ENTRIES-1:0] entry_shared_q;
  delta_route_t [ENTRIES-1:0] entry_route_q;

  logic         [ENTRIES-1:0] entry_free;
  logic         [ENTRIES-1:0] entry_pending;
  logic         [ENTRIES-1:0] entry_frozen;
  logic         [ENTRIES-1:0] entry_shadowed;
  logic         [ENTRIES-1:0] entry_visible;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_free[entry]     = (entry_state_q[entry] == ENTRY_FREE);
      entry_pending[entry]  = (entry_state_q[entry] == ENTRY_PENDING);
      entry_frozen[entry]   = (entry_state_q[entry] == ENTRY_FROZEN);
      entry_shadowed[entry] = (entry_state_q[entry] == ENTRY_SHADOWED);
    end
    entry_visible = entry_pending | entry_frozen;
  end

  // ===========================================================================
  // Lookup match
  // ===========================================================================

  delta_hit_t match_hit;

  chn_delta_match #(
      .slot_t       (slot_t),
      .delta_route_t(delta_route_t),
      .delta_hit_t  (delta_hit_t),
      .route_t      (route_t),
      .ADDR_W       (ADDR_W),
      .LEN_W        (LEN_W)
  ) u_match (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_s1      (slot_s1),
      .entry_visible(entry_visible),
      .entry_route  (entry_route_q),
      .delta_hit    (match_hit)
  );

  // Delay to the resolve stage, where the core does not delay the hit itself
  if (HIT_CYCLES == MATCH_CYCLES) begin : g_hit_direct
    assign delta_hit = match_hit;
  end else begin : g_hit_delay
    chn_delay #(
        .WIDTH   ($bits(delta_hit_t)),
        .CYCLES  (HIT_CYCLES - MATCH_CYCLES),
        .RESET_EN(1'b1)
    ) u_hit_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_data (match_hit),
        .out_data(delta_hit)
    );
  end

  // ===========================================================================
  // Decision pipeline
  // ===========================================================================

  logic                          dec_open_q;
  logic         [DEC_STAGES-1:0] dec_stage_q;
  delta_route_t                  dec_cmd_q;
  logic         [   ENTRIES-1:0] dec_key_eq_q;
  logic                          dec_room_q;
  logic                          dec_shared_q;
  logic                          dec_final;

  assign dec_final = dec_stage_q[DEC_STAGES-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_stage_q <= '0;
    end else begin
      dec_stage_q <= {dec_stage_q[DEC_STAGES-2:0], upd_delta_dec_valid && !dec_open_q};
    end
  end

  always_ff @(posedge clk) begin
    if (upd_delta_dec_valid && !dec_open_q) begin
      dec_cmd_q.del      <= upd_delta_dec_cmd.del;
      dec_cmd_q.vrf      <= upd_delta_dec_cmd.vrf;
      dec_cmd_q.prefix   <= upd_delta_dec_cmd.prefix;
      dec_cmd_q.len      <= upd_delta_dec_cmd.len;
      dec_cmd_q.nh       <= upd_delta_dec_cmd.nh;
      dec_cmd_q.fallback <= upd_delta_dec_cmd.fallback;
    end
  end

  // Same key anywhere in the buffer, held until the write
  always_ff @(posedge clk) begin
    if (dec_stage_q[0]) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        dec_key_eq_q[entry] <= (entry_pending[entry] || entry_frozen[entry] || entry_shadowed[entry]) &&
            (entry_route_q[entry].vrf == dec_cmd_q.vrf) && (entry_route_q[entry].prefix == dec_cmd_q.prefix) &&
            (entry_route_q[entry].len == dec_cmd_q.len);
      end
    end
  end

  // Pending twin and free entry search
  logic                   hit_any_s4;
  logic [DELTA_IDX_W-1:0] hit_idx_s4;
  logic                   free_any_s4;
  logic [DELTA_IDX_W-1:0] free_idx_s4;

  chn_delta_find #(
      .WIDTH(ENTRIES)
  ) u_find_hit (
      .clk         (clk),
      .find_bits   (dec_key_eq_q & entry_pending),
      .found_any_s2(hit_any_s4),
      .found_idx_s2(hit_idx_s4)
  );

  chn_delta_find #(
      .WIDTH(ENTRIES)
  ) u_find_free (
      .clk         (clk),
      .find_bits   (entry_free),
      .found_any_s2(free_any_s4),
      .found_idx_s2(free_idx_s4)
  );

  // ===========================================================================
  // Reservation counters
  // ===========================================================================

  // Every entry counts against its VRF's reserved entries or the shared ones
  // until it retires. Adds and modifies stop one short of the reserve and
  // leave the last shared entry, so a VRF always has an entry for a delete.
  logic [NUM_VRF-1:0][COUNT_W-1:0] vrf_reserved_q;
  logic [COUNT_W-1:0]              shared_used_q;
  logic [COUNT_W-1:0]              total_used_q;
  logic [COUNT_W-1:0]              cmd_reserved;
  logic [COUNT_W-1:0]              reserved_limit;
  logic [COUNT_W-1:0]              shared_free;
  logic [COUNT_W-1:0]              shared_needed;

  always_comb begin
    cmd_reserved = '0;
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      if (dec_cmd_q.vrf == VRF_W'(vrf)) begin
        cmd_reserved = vrf_reserved_q[vrf];
      end
    end
    reserved_limit = dec_cmd_q.del ? COUNT_W'(DELTA_RESERVED) : COUNT_W'(DELTA_RESERVED - 1);
    shared_needed  = dec_cmd_q.del ? COUNT_W'(1) : COUNT_W'(2);
    shared_free    = COUNT_W'(SHARED_ENTRIES) - shared_used_q;
  end

  // Counts are sampled in the same cycle as the free search input
  always_ff @(posedge clk) begin
    if (dec_stage_q[1]) begin
      dec_shared_q <= (cmd_reserved >= reserved_limit);
      dec_room_q   <= (cmd_reserved < reserved_limit) || (shared_free >= shared_needed);
    end
  end

  // ===========================================================================
  // Decision result
  // ===========================================================================

  logic                   offer_take;
  logic [    ENTRIES-1:0] take_onehot;
  logic                   target_pending;
  logic                   new_ok;
  logic                   dec_ok;
  logic                   dec_charge;
  logic                   alloc_now;
  logic                   lock_valid_q;
  logic                   lock_new_q;
  logic [DELTA_IDX_W-1:0] lock_idx_q;

  assign offer_take = merge_delta_take && delta_merge_valid;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      take_onehot[entry] = offer_take && (delta_merge_idx == DELTA_IDX_W'(entry));
    end
  end

  // The pending twin is checked again on the current state. A take in this cycle freezes it, so the
  // command then needs a new entry.
  assign target_pending = hit_any_s4 && |(dec_key_eq_q & entry_pending & ~take_onehot);
  assign new_ok         = free_any_s4 && dec_room_q;
  assign dec_ok         = target_pending || new_ok;
  assign dec_charge     = !dec_cmd_q.del && !(target_pending && entry_charged_q[hit_idx_s4]);
  assign alloc_now      = dec_final && !target_pending && new_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta_upd_dec_done   <= 1'b0;
      delta_upd_dec_ok     <= 1'b0;
      delta_upd_dec_charge <= 1'b0;
    end else begin
      delta_upd_dec_done   <= dec_final;
      delta_upd_dec_ok     <= dec_final && dec_ok;
      delta_upd_dec_charge <= dec_final && dec_ok && dec_charge;
    end
  end

  // ===========================================================================
  // Lock and decision state
  // ===========================================================================

  logic commit_now;
  logic cancel_now;

  assign commit_now = upd_delta_commit && lock_valid_q;
  assign cancel_now = upd_delta_cancel && lock_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_open_q   <= 1'b0;
      lock_valid_q <= 1'b0;
      lock_new_q   <= 1'b0;
      lock_idx_q   <= '0;
    end else begin
      if (upd_delta_dec_valid && !dec_open_q) begin
        dec_open_q <= 1'b1;
      end else if ((dec_final && !dec_ok) || commit_now || cancel_now) begin
        dec_open_q <= 1'b0;
      end

      if (dec_final && dec_ok) begin
        lock_valid_q <= 1'b1;
        lock_new_q   <= !target_pending;
        lock_idx_q   <= target_pending ? hit_idx_s4 : free_idx_s4;
      end else if (commit_now || cancel_now) begin
        lock_valid_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Retirement
  // ===========================================================================

  // A retirement takes effect one cycle after the request. The entry's key and VRF are read
  // here, so the counter update does not sit behind a 256-way read of the request index.
  logic                         retire_q;
  logic       [DELTA_IDX_W-1:0] retire_idx_q;
  logic                         retire_shared_q;
  delta_key_t                   retire_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_q <= 1'b0;
    end else begin
      retire_q <= merge_delta_retire;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_delta_retire) begin
      retire_idx_q        <= merge_delta_retire_idx;
      retire_shared_q     <= entry_shared_q[merge_delta_retire_idx];
      retire_key_q.vrf    <= entry_route_q[merge_delta_retire_idx].vrf;
      retire_key_q.prefix <= entry_route_q[merge_delta_retire_idx].prefix;
      retire_key_q.len    <= entry_route_q[merge_delta_retire_idx].len;
    end
  end

  // ===========================================================================
  // Write cycle effects
  // ===========================================================================

  logic   [ ADDR_W-1:0] dec_mask_q;
  logic   [ENTRIES-1:0] rewrite_hit;
  logic   [ENTRIES-1:0] retire_onehot;
  logic   [ENTRIES-1:0] target_onehot;
  route_t               new_fallback;
  logic                 new_twin;

  always_ff @(posedge clk) begin
    if (dec_stage_q[0]) begin
      for (int position = 0; position < ADDR_W; position++) begin
        dec_mask_q[ADDR_W-1-position] <= (dec_cmd_q.len > LEN_W'(position));
      end
    end
  end

  assign new_fallback = dec_cmd_q.del ? dec_cmd_q.fallback : '{valid: 1'b1, len: dec_cmd_q.len, nh: dec_cmd_q.nh};

  // Tombstones that the command covers, with the fallback rule of the command kind
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic covered;
      logic replace;
      covered  = (entry_pending[entry] || entry_frozen[entry]) && entry_route_q[entry].del &&
          (entry_route_q[entry].vrf == dec_cmd_q.vrf) && (dec_cmd_q.len < entry_route_q[entry].len) &&
          (((entry_route_q[entry].prefix ^ dec_cmd_q.prefix) & dec_mask_q) == '0);
      if (dec_cmd_q.del) begin
        replace = entry_route_q[entry].fallback.valid && (entry_route_q[entry].fallback.len == dec_cmd_q.len);
      end else begin
        replace = !entry_route_q[entry].fallback.valid || (dec_cmd_q.len >= entry_route_q[entry].fallback.len);
      end
      rewrite_hit[entry]   = commit_now && covered && replace;
      retire_onehot[entry] = retire_q && (retire_idx_q == DELTA_IDX_W'(entry));
      target_onehot[entry] = lock_idx_q == DELTA_IDX_W'(entry);
    end
  end

  // A twin freed at the write edge is not counted, because that edge clears keys of the old contents only
  assign new_twin = |(dec_key_eq_q & (entry_frozen | entry_shadowed) & ~retire_onehot & ~target_onehot);

  // ===========================================================================
  // Entry update
  // ===========================================================================

  logic                   alloc_q;
  logic [DELTA_IDX_W-1:0] alloc_idx_q;
  logic [    ENTRIES-1:0] alloc_onehot;

  // The entry set aside is marked one cycle after the decision, which keeps the take check off the
  // state and counter update. Nothing reads it before the next cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
    end else begin
      alloc_q <= alloc_now;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_now) begin
      alloc_idx_q <= free_idx_s4;
    end
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      alloc_onehot[entry] = alloc_q && (alloc_idx_q == DELTA_IDX_W'(entry));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        entry_state_q[entry] <= ENTRY_FREE;
      end
      entry_charged_q <= '0;
      entry_twin_q    <= '0;
      entry_shared_q  <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (retire_onehot[entry]) begin
          entry_state_q[entry] <= ENTRY_FREE;
        end else if (alloc_onehot[entry]) begin
          entry_state_q[entry] <= ENTRY_RESERVED;
        end else if (lock_new_q && target_onehot[entry] && cancel_now) begin
          entry_state_q[entry] <= ENTRY_FREE;
        end else if (lock_new_q && target_onehot[entry] && commit_now) begin
          entry_state_q[entry] <= ENTRY_PENDING;
        end else if (take_onehot[entry]) begin
          entry_state_q[entry] <= ENTRY_FROZEN;
        end else if (commit_now && dec_key_eq_q[entry] && entry_frozen[entry] && !target_onehot[entry]) begin
          entry_state_q[entry] <= ENTRY_SHADOWED;
        end

        if (alloc_onehot[entry]) begin
          entry_shared_q[entry] <= dec_shared_q;
        end

        if (alloc_onehot[entry]) begin
          entry_charged_q[entry] <= 1'b0;
        end else if (commit_now && target_onehot[entry]) begin
          entry_charged_q[entry] <= entry_charged_q[entry] || upd_delta_commit_charged;
        end

        if (alloc_onehot[entry]) begin
          entry_twin_q[entry] <= 1'b0;
        end else if (commit_now && lock_new_q && target_onehot[entry]) begin
          entry_twin_q[entry] <= new_twin;
        end else if (retire_q && (entry_route_q[entry].vrf == retire_key_q.vrf) &&
                     (entry_route_q[entry].prefix == retire_key_q.prefix) &&
                     (entry_route_q[entry].len == retire_key_q.len)) begin
          entry_twin_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (commit_now && target_onehot[entry]) begin
        entry_route_q[entry] <= dec_cmd_q;
      end else if (rewrite_hit[entry]) begin
        entry_route_q[entry].fallback <= new_fallback;
      end
    end
  end

  // ===========================================================================
  // Counter update
  // ===========================================================================

  logic                            free_cancel;
  logic                            reserved_take;
  logic                            reserved_cancel;
  logic                            reserved_retire;
  logic [NUM_VRF-1:0][COUNT_W-1:0] vrf_reserved_next;
  logic [COUNT_W-1:0]              shared_used_next;
  logic [COUNT_W-1:0]              total_used_next;

  assign free_cancel     = cancel_now && lock_new_q;
  assign reserved_take   = alloc_q && !dec_shared_q;
  assign reserved_cancel = free_cancel && !dec_shared_q;
  assign reserved_retire = retire_q && !retire_shared_q;

  // An entry returns to the part it was counted in
  always_comb begin
    for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
      vrf_reserved_next[vrf] = vrf_reserved_q[vrf];
      if (reserved_take && (dec_cmd_q.vrf == VRF_W'(vrf))) begin
        vrf_reserved_next[vrf] = vrf_reserved_next[vrf] + 1'b1;
      end
      if (reserved_cancel && (dec_cmd_q.vrf == VRF_W'(vrf))) begin
        vrf_reserved_next[vrf] = vrf_reserved_next[vrf] - 1'b1;
      end
      if (reserved_retire && (retire_key_q.vrf == VRF_W'(vrf))) begin
        vrf_reserved_next[vrf] = vrf_reserved_next[vrf] - 1'b1;
      end
    end
    shared_used_next = shared_used_q + COUNT_W'(alloc_q && dec_shared_q) - COUNT_W'(free_cancel && dec_shared_q) -
        COUNT_W'(retire_q && retire_shared_q);
    total_used_next = total_used_q + COUNT_W'(alloc_q) - COUNT_W'(free_cancel) - COUNT_W'(retire_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vrf_reserved_q <= '0;
      shared_used_q  <= '0;
      total_used_q   <= '0;
    end else begin
      vrf_reserved_q <= vrf_reserved_next;
      shared_used_q  <= shared_used_next;
      total_used_q   <= total_used_next;
    end
  end

  assign delta_regs_occupancy = total_used_q;

  // ===========================================================================
  // Merge hand-off
  // ===========================================================================

  logic [ENTRIES-1:0] entry_eligible;
  logic [ENTRIES-1:0] entry_disturb;
  logic [ENTRIES-1:0] lock_onehot;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      lock_onehot[entry] = lock_valid_q && !lock_new_q && target_onehot[entry];
      entry_eligible[entry] = entry_pending[entry] && !entry_twin_q[entry] && !lock_onehot[entry];
      entry_disturb[entry]  = (dec_final && target_pending && (hit_idx_s4 == DELTA_IDX_W'(entry))) ||
          (commit_now && target_onehot[entry]) || rewrite_hit[entry];
    end
  end

  chn_delta_offer #(
      .NUM_VRF      (NUM_VRF),
      .delta_route_t(delta_route_t),
      .LEN_W        (LEN_W)
  ) u_offer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .entry_eligible         (entry_eligible),
      .entry_disturb          (entry_disturb),
      .hold_load              (commit_now || dec_final),
      .entry_route            (entry_route_q),
      .delta_merge_valid      (delta_merge_valid),
      .delta_merge_idx        (delta_merge_idx),
      .delta_merge_route      (delta_merge_route),
      .merge_delta_take       (merge_delta_take),
      .merge_delta_round_start(merge_delta_round_start),
      .merge_delta_long_held  (merge_delta_long_held),
      .delta_merge_round_done (delta_merge_round_done)
  );

  // An overwrite of the offered entry drops the offer, so the flag is stable until the take
  assign delta_merge_charged = entry_charged_q[delta_merge_idx];

endmodule
