// =============================================================================
// chn_merge_step.sv : merge entry, long entry steps and holds
// =============================================================================

module chn_merge_step
  import chn_pkg::*;
  import chn_merge_pkg::*;
  import chn_merge_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Delta buffer
    input  logic                           delta_merge_valid,
    input  logic         [DELTA_IDX_W-1:0] delta_merge_idx,
    input  delta_route_t                   delta_merge_route,
    input  logic                           delta_merge_charged,
    output logic                           merge_delta_take,
    output logic                           merge_delta_retire,
    output logic         [DELTA_IDX_W-1:0] merge_delta_retire_idx,
    output logic                           merge_delta_round_start,
    output logic                           merge_delta_long_held,
    input  logic                           delta_merge_round_done,
    output logic                           merge_regs_done,

    // Sequencer
    input  seq_event_t seq_step_event,
    input  node_ref_t  seq_step_node,
    output step_ctl_t  step_seq_ctl,
    input  logic       ramq_seq_idle,
    input  logic       cover_step_issued,

    // Allocator
    output alloc_req_t                    step_alloc_req,
    input  logic        [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input  logic                          alloc_merge_rsp_page,
    input  logic                          alloc_merge_rsp_lent,
    input  logic        [  NUM_POOLS-1:0] alloc_merge_lent,
    input  logic                          alloc_merge_quiet,
    output logic                          merge_alloc_release_valid,
    output logic        [      VRF_W-1:0] merge_alloc_release_vrf,
    output pool_pages_t                   merge_alloc_release_pages,
    output logic        [  NUM_POOLS-1:0] merge_alloc_credit_valid,
    output logic        [      VRF_W-1:0] merge_alloc_credit_vrf,
    input  logic        [  NUM_POOLS-1:0] alloc_merge_credit,

    // Reserve return
    output reloc_rec_t [NUM_POOLS-1:0] step_reloc_rec
);

  seq_event_t seq;
  node_ref_t  node;

  assign seq  = seq_step_event;
  assign node = seq_step_node;

  // ===========================================================================
  // Registers
  // ===========================================================================

  // Running entry
  delta_route_t                   entry_q;
  logic                           entry_charged_q;
  pool_pages_t                    hold_left_q;
  logic         [DELTA_IDX_W-1:0] entry_idx_q;
  logic         [            1:0] target_q;
  logic         [ G1_INDEX_W-1:0] group_q;
  logic         [ G1_INDEX_W-1:0] group_last_q;
  logic                           entry_long_q;
  logic                           round_sent_q;
  logic                           ahead_q;

  // Long entry held across its steps
  logic                           long_held_q;
  delta_route_t                   long_entry_q;
  logic                           long_charged_q;
  pool_pages_t                    long_hold_q;
  logic         [DELTA_IDX_W-1:0] long_idx_q;
  logic         [ G1_INDEX_W-1:0] long_group_q;
  logic         [ G1_INDEX_W-1:0] long_last_q;

  // Blocks of the step lent from the merge reserve
  reloc_rec_t   [  NUM_POOLS-1:0] reloc_rec_q;
  logic                           ref_child_q;
  pool_e                          ref_child_pool_q;

  // ===========================================================================
  // Steps of a long entry
  // ===========================================================================

  logic                           take_long;
  logic                           resume;
  logic                           step_more;
  logic                           step_lent;
  logic                           step_quiet;
  logic                           step_end;
  logic                           round_start;
  logic                           ahead;
  logic                           ahead_end;

  // A step ends once its covers have drained and every reserve page is home again
  assign take_long = long_entry(delta_merge_route.len);
  assign resume = seq.idle && init_done && long_held_q && !delta_merge_valid && delta_merge_round_done;
  assign step_more = (target_q == LEVEL_1) && (group_q != group_last_q);
  assign step_quiet = ramq_seq_idle && (alloc_merge_lent == '0) && alloc_merge_quiet;
  assign step_end = seq.closing && step_quiet && !step_lent && !ahead;

  // The round of a long step starts once every cover read of the step has been issued, so it
  // is judged while the last covers drain. An empty round lets the next group load at once, and
  // that group is built only after the step before it has ended. A step that still ends takes
  // the snapshot again, so entries committed during the drain join its round.
  assign round_start = seq.closing && entry_long_q && ((!round_sent_q && cover_step_issued) || step_end);
  assign ahead = seq.closing && init_done && step_more && round_sent_q && delta_merge_round_done &&
      !delta_merge_valid && !step_lent;
  assign ahead_end = ahead_q && seq.build && step_quiet;

  always_comb begin
    step_lent = 1'b0;
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      step_lent = step_lent || reloc_rec_q[pool].valid;
    end
  end

  assign step_reloc_rec = reloc_rec_q;

  always_comb begin
    step_seq_ctl        = '0;
    step_seq_ctl.take   = merge_delta_take;
    step_seq_ctl.resume = resume;
    step_seq_ctl.ahead  = ahead;
    step_seq_ctl.hold   = ahead_q && !ahead_end;
    step_seq_ctl.lent   = step_lent;
    step_seq_ctl.done   = step_end;
    step_seq_ctl.entry  = entry_q;
    step_seq_ctl.target = target_q;
    step_seq_ctl.group  = group_q;
  end

  assign merge_delta_take = seq.idle && init_done && delta_merge_valid;
  assign merge_delta_retire = step_end && !step_more;
  assign merge_delta_retire_idx = entry_idx_q;
  // The last step starts a round too, so the short entries then pending go
  // ahead of the next long entry
  assign merge_delta_round_start = round_start;
  assign merge_delta_long_held = long_held_q;
  assign merge_regs_done = merge_delta_retire;

  // ===========================================================================
  // Allocation request
  // ===========================================================================

  always_comb begin
    step_alloc_req            = '0;
    step_alloc_req.vrf        = entry_q.vrf;
    step_alloc_req.pool       = node.alloc_chunk ? node.chunk_pool : node.leaf_pool;
    step_alloc_req.size_class = node.alloc_class;
    step_alloc_req.mode       = (hold_left_q[step_alloc_req.pool] != '0) ? ALLOC_HOLD : ALLOC_RESERVE;
  end

  // Word that refers to a block of the node: the parent leaf word for a chunk,
  // the group word or the chunk's own words for a leaf segment
  ram_e lent_ref_ram;

  always_comb begin
    if (node.alloc_chunk) begin
      lent_ref_ram = (node.level == LEVEL_2) ? RAM_LF1 : RAM_LF2;
    end else begin
      lent_ref_ram = (node.level == LEVEL_1) ? RAM_G1 : node.chunk_ram;
    end
  end

  // ===========================================================================
  // Hold refill and release
  // ===========================================================================

  // A page of the VRF that comes back whole during a merge refills the hold it
  // came out of, up to the entry's first hold. Without the refill a long add
  // that keeps replacing page-sized segments would use up its hold while its
  // usage stays flat, and then borrow a reserve page that no copy-back can
  // return. Every step ends only once the allocator is quiet, so all of its
  // page returns land while it is still the target.
  pool_pages_t                 hold_cap;
  pool_pages_t                 long_cap;
  pool_pages_t                 long_room;
  pool_pages_t                 long_moved;
  logic                        credit_run;
  logic                        credit_long;
  logic                        transfer;
  logic        [NUM_POOLS-1:0] run_credit;
  logic        [NUM_POOLS-1:0] long_credit;

  assign hold_cap = hold_pages(entry_q.len);
  assign long_cap = hold_pages(long_entry_q.len);
  assign credit_run = !seq.idle && entry_charged_q;
  assign credit_long = !seq.idle && !entry_charged_q && !entry_long_q && long_held_q && long_charged_q &&
      (long_entry_q.vrf == entry_q.vrf);

  // The unused hold of a short add goes to the held long add of its VRF
  assign transfer = merge_delta_retire && entry_charged_q && !entry_long_q && long_held_q && long_charged_q &&
      (long_entry_q.vrf == entry_q.vrf);

  always_comb begin
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      merge_alloc_credit_valid[pool] = credit_run ? (hold_left_q[pool] < hold_cap[pool]) :
                                       credit_long && (long_hold_q[pool] < long_cap[pool]);
      run_credit[pool] = credit_run && alloc_merge_credit[pool];
      long_credit[pool] = credit_long && alloc_merge_credit[pool];
      long_room[pool] = (long_hold_q[pool] < long_cap[pool]) ? long_cap[pool] - long_hold_q[pool] : '0;
      long_moved[pool] = !transfer ? '0 : (hold_left_q[pool] < long_room[pool]) ? hold_left_q[pool] : long_room[pool];
    end
  end

  assign merge_alloc_credit_vrf = entry_q.vrf;

  // Hold left unused goes back at retirement
  assign merge_alloc_release_valid = merge_delta_retire && entry_charged_q;
  assign merge_alloc_release_vrf = entry_q.vrf;

  always_comb begin
    for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
      merge_alloc_release_pages[pool] = hold_left_q[pool] - long_moved[pool];
    end
  end

  // ===========================================================================
  // Entry, hold and lent block bookkeeping
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q          <= '0;
      entry_charged_q  <= 1'b0;
      hold_left_q      <= '0;
      entry_idx_q      <= '0;
      target_q         <= '0;
      group_q          <= '0;
      group_last_q     <= '0;
      entry_long_q     <= 1'b0;
      round_sent_q     <= 1'b0;
      ahead_q          <= 1'b0;
      long_held_q      <= 1'b0;
      long_entry_q     <= '0;
      long_charged_q   <= 1'b0;
      long_hold_q      <= '0;
      long_idx_q       <= '0;
      long_group_q     <= '0;
      long_last_q      <= '0;
      reloc_rec_q      <= '0;
      ref_child_q      <= 1'b0;
      ref_child_pool_q <= POOL_LF1;
    end else begin
      for (int unsigned pool = 0; pool < NUM_POOLS; pool++) begin
        hold_left_q[pool] <= hold_left_q[pool] + HOLD_W'(run_credit[pool]);
        long_hold_q[pool] <= long_hold_q[pool] + HOLD_W'(long_credit[pool]) + long_moved[pool];
      end

      // Take
      if (merge_delta_take) begin
        entry_q <= delta_merge_route;
        entry_charged_q <= delta_merge_charged;
        hold_left_q <= delta_merge_charged ? hold_pages(delta_merge_route.len) : '0;
        entry_idx_q <= delta_merge_idx;
        entry_long_q <= take_long;
        if (take_long) begin
          long_held_q <= 1'b1;
        end
        target_q <= seq.take_level;
        group_q <= delta_merge_route.prefix[31:22];
        group_last_q <= delta_merge_route.prefix[31:22] |
                        G1_INDEX_W'((11'd1 << (LEN_W'(10) - delta_merge_route.len)) - 11'd1);
        if (delta_merge_route.len >= LEN_W'(10)) begin
          group_last_q <= delta_merge_route.prefix[31:22];
        end
      end else if (resume) begin
        // Resume at the next group, read again from the RAMs
        entry_q         <= long_entry_q;
        entry_charged_q <= long_charged_q;
        hold_left_q     <= long_hold_q;
        entry_idx_q     <= long_idx_q;
        entry_long_q    <= 1'b1;
        target_q        <= LEVEL_1;
        group_q         <= long_group_q;
        group_last_q    <= long_last_q;
      end else if (ahead) begin
        group_q <= group_q + 1'b1;
      end

      // Round of the step and the group loaded ahead
      if (step_end || ahead) begin
        round_sent_q <= 1'b0;
      end else if (round_start) begin
        round_sent_q <= 1'b1;
      end
      if (ahead) begin
        ahead_q <= 1'b1;
      end else if (ahead_end) begin
        ahead_q <= 1'b0;
      end

      // Blocks for the new node
      if (seq.alloc_done) begin
        if (alloc_merge_rsp_page) begin
          hold_left_q[step_alloc_req.pool] <= hold_left_q[step_alloc_req.pool] - 1'b1 +
                                              HOLD_W'(run_credit[step_alloc_req.pool]);
        end

        // Lent block and its referrer, as far as known now
        if (!reloc_rec_q[step_alloc_req.pool].valid) begin
          reloc_rec_q[step_alloc_req.pool] <= '{
              valid: alloc_merge_rsp_lent,
              pool: step_alloc_req.pool,
              addr: alloc_merge_rsp_addr,
              size_class: step_alloc_req.size_class,
              words: node.alloc_chunk ? POS_COUNT_W'(node.new_chunk_words) : node.new_words,
              ref_ram: lent_ref_ram,
              ref_addr: (!node.alloc_chunk && (node.level == LEVEL_1)) ? node.group_addr : '0,
              ref_lane: '0,
              ref_dense: node.new_dense
          };
        end
        if (node.alloc_chunk && reloc_rec_q[node.leaf_pool].valid) begin
          reloc_rec_q[node.leaf_pool].ref_addr <= alloc_merge_rsp_addr;
        end
      end

      // A lent chunk whose parent was rebuilt is referred to from the parent's new segment
      if (seq.write && ref_child_q) begin
        reloc_rec_q[ref_child_pool_q].ref_addr <= node.segment_new + POOL_ADDR_W'(node.ref_index >> 2);
        reloc_rec_q[ref_child_pool_q].ref_lane <= node.ref_index[1:0];
        ref_child_q                            <= 1'b0;
      end

      // Link of the new node into its parent
      if (seq.parent && node.up_pointer && reloc_rec_q[node.chunk_pool].valid) begin
        reloc_rec_q[node.chunk_pool].ref_addr <= node.parent_addr;
        reloc_rec_q[node.chunk_pool].ref_lane <= node.parent_lane;
        ref_child_q                           <= !node.parent_pointer;
        ref_child_pool_q                      <= node.chunk_pool;
      end

      // End of a step: retire or suspend
      if (step_end) begin
        if (step_more) begin
          long_entry_q   <= entry_q;
          long_charged_q <= entry_charged_q;
          long_hold_q    <= hold_left_q;
          long_idx_q     <= entry_idx_q;
          long_group_q   <= group_q + 1'b1;
          long_last_q    <= group_last_q;
        end else if (entry_long_q) begin
          long_held_q <= 1'b0;
        end
      end

      if (seq.reloc_done) begin
        reloc_rec_q <= '0;
      end
    end
  end

endmodule
