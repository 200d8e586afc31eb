// =============================================================================
// chn_ecmp_engine_set.sv : member working set and bucket decisions
// =============================================================================

module chn_ecmp_engine_set
  import chn_ecmp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Command
    input logic                        set_clear,
    input ecmp_opcode_e                set_opcode,
    input logic         [MEMBER_W-1:0] set_member,
    input logic         [MEMBER_W-1:0] set_new_member,

    // Bucket words in index order, one pass at a time
    input logic         set_count_valid,
    input logic         set_rewrite_valid,
    input bucket_word_t set_bucket,

    // Count pass results
    output logic [MEMBER_COUNT_W-1:0] set_size,
    output logic                      set_member_found,
    output logic                      set_new_found,
    output logic                      set_overflow,

    // Targets
    input  logic                                            set_append,
    input  logic                                            set_prepare,
    input  logic [GROUP_BUCKETS_W-1:0]                      set_quotient,
    input  logic [    MAX_MEMBERS-1:0]                      set_plus,
    output logic [    MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] set_counts,
    output logic [    MAX_MEMBERS-1:0]                      set_stay,

    // Rewrite decisions, two cycles after each bucket
    output logic         set_decide_valid,
    output logic         set_write_valid,
    output bucket_word_t set_write_word
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  logic [   MAX_MEMBERS-1:0][       MEMBER_W-1:0] member_q;
  logic [   MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] count_q;
  logic [   MAX_MEMBERS-1:0]                      valid_q;
  logic [   MAX_MEMBERS-1:0]                      below_q;
  logic [   MAX_MEMBERS-1:0]                      above_q;
  logic [MEMBER_COUNT_W-1:0]                      size_q;
  logic [MEMBER_INDEX_W-1:0]                      member_index_q;
  logic [MEMBER_INDEX_W-1:0]                      new_index_q;
  logic                                           member_found_q;
  logic                                           new_found_q;
  logic                                           overflow_q;
  logic                                           add_open_q;

  logic [   MAX_MEMBERS-1:0]                      removed;
  logic [   MAX_MEMBERS-1:0]                      added;
  logic [   MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] target;
  logic [   MAX_MEMBERS-1:0]                      next_slot;
  logic                                           is_remove;
  logic                                           is_add;
  logic                                           is_replace;
  logic                                           remove_last;

  assign is_remove   = set_opcode == ECMP_REMOVE;
  assign is_add      = set_opcode == ECMP_ADD;
  assign is_replace  = set_opcode == ECMP_REPLACE;
  assign remove_last = is_remove && (size_q == MEMBER_COUNT_W'(1));
  assign next_slot   = ~valid_q & {valid_q[MAX_MEMBERS-2:0], 1'b1};

  // Targets
  always_comb begin
    for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
      removed[entry] = is_remove && (member_index_q == MEMBER_INDEX_W'(entry));
      added[entry] = is_add && (new_index_q == MEMBER_INDEX_W'(entry));
      set_stay[entry] = valid_q[entry] && !removed[entry] && !added[entry];
      if (set_stay[entry]) begin
        target[entry] = set_quotient + GROUP_BUCKETS_W'(set_plus[entry]);
      end else if (added[entry]) begin
        target[entry] = set_quotient;
      end else begin
        target[entry] = '0;
      end
    end
  end

  assign set_counts = count_q;

  // ===========================================================================
  // Member match
  // ===========================================================================

  logic [MAX_MEMBERS-1:0] hit;
  logic                   hit_any;
  logic                   bucket_is_member;
  logic                   bucket_is_new;

  always_comb begin
    for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
      hit[entry] = set_bucket.valid && valid_q[entry] && (member_q[entry] == set_bucket.member);
    end
  end

  assign hit_any          = |hit;
  assign bucket_is_member = set_bucket.valid && (set_bucket.member == set_member);
  assign bucket_is_new    = set_bucket.valid && (set_bucket.member == set_new_member);

  // ===========================================================================
  // Rewrite match stage
  // ===========================================================================

  logic                   match_valid_q;
  logic [MAX_MEMBERS-1:0] match_hit_q;
  logic                   match_is_member_q;
  logic                   match_empty_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid_q <= 1'b0;
    end else begin
      match_valid_q <= set_rewrite_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (set_rewrite_valid) begin
      match_hit_q       <= hit;
      match_is_member_q <= bucket_is_member;
      match_empty_q     <= !set_bucket.valid;
    end
  end

  // ===========================================================================
  // Rewrite decision
  // ===========================================================================

  logic         [MAX_MEMBERS-1:0] receiver_q;
  logic         [MAX_MEMBERS-1:0] below_next;
  logic         [   MEMBER_W-1:0] receiver_member;
  logic                           donor_above;
  logic                           give;
  bucket_word_t                   write_word;
  logic         [MAX_MEMBERS-1:0] increment;
  logic         [MAX_MEMBERS-1:0] decrement;

  // The lowest-index entry still below its target is kept in a register,
  // found from the next below flags, to keep the search off the decision path
  function automatic logic [MAX_MEMBERS-1:0] first_one(input logic [MAX_MEMBERS-1:0] flags);
    logic [MAX_MEMBERS-1:0] lower;
    lower = '0;
    for (int unsigned entry = 1; entry < MAX_MEMBERS; entry++) begin
      lower[entry] = lower[entry-1] || flags[entry-1];
    end
    return flags & ~lower;
  endfunction

  always_comb begin
    receiver_member = '0;
    for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
      receiver_member = receiver_member | (member_q[entry] & {MEMBER_W{receiver_q[entry]}});
    end
  end

  assign donor_above = |(match_hit_q & above_q);

  always_comb begin
    give       = 1'b0;
    write_word = '0;
    increment  = '0;
    decrement  = '0;
    if (match_valid_q) begin
      if (is_remove && match_is_member_q) begin
        give      = 1'b1;
        decrement = removed;
        if (!remove_last) begin
          write_word.valid  = 1'b1;
          write_word.member = receiver_member;
          increment         = receiver_q;
        end
      end else if (is_add && add_open_q && (match_empty_q || donor_above)) begin
        give              = 1'b1;
        write_word.valid  = 1'b1;
        write_word.member = set_member;
        increment         = added;
        decrement         = match_hit_q;
      end else if (is_replace && match_is_member_q) begin
        give              = 1'b1;
        write_word.valid  = 1'b1;
        write_word.member = set_new_member;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_decide_valid <= 1'b0;
      set_write_valid  <= 1'b0;
    end else begin
      set_decide_valid <= match_valid_q;
      set_write_valid  <= give;
    end
  end

  always_ff @(posedge clk) begin
    if (match_valid_q) begin
      set_write_word <= write_word;
    end
  end

  // ===========================================================================
  // Entry updates
  // ===========================================================================

  logic                                            clear_q;
  logic                                            append_q;
  logic                                            prepare_q;
  logic                                            append_seen;
  logic                                            add_give;
  logic [GROUP_BUCKETS_W-1:0]                      new_count_q;
  logic [GROUP_BUCKETS_W-1:0]                      quotient_next;
  logic [    MAX_MEMBERS-1:0]                      above_next;
  logic [    MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] count_up;
  logic [    MAX_MEMBERS-1:0][GROUP_BUCKETS_W-1:0] count_down;

  // Steps are taken one cycle after their strobe, to keep the engine's state
  // decode off the entry registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q   <= 1'b0;
      append_q  <= 1'b0;
      prepare_q <= 1'b0;
    end else begin
      clear_q   <= set_clear;
      append_q  <= set_append;
      prepare_q <= set_prepare;
    end
  end

  assign append_seen   = set_count_valid && set_bucket.valid && !hit_any;
  assign add_give      = is_add && give;
  assign quotient_next = set_quotient + 1'b1;

  // Flags after one step, compared without the per-entry target adder
  always_comb begin
    for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
      count_up[entry] = count_q[entry] + 1'b1;
      count_down[entry] = count_q[entry] - 1'b1;
      below_next[entry] = increment[entry] ? ((set_plus[entry] ? count_q[entry] : count_up[entry]) != set_quotient) :
          below_q[entry];
      above_next[entry] = (set_plus[entry] ? count_down[entry] : count_q[entry]) != quotient_next;
    end
  end

  // Count pass results and the new member
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q        <= '0;
      size_q         <= '0;
      member_index_q <= '0;
      new_index_q    <= '0;
      member_found_q <= 1'b0;
      new_found_q    <= 1'b0;
      overflow_q     <= 1'b0;
      add_open_q     <= 1'b0;
      new_count_q    <= '0;
      member_q       <= '0;
    end else if (clear_q) begin
      valid_q        <= '0;
      size_q         <= '0;
      member_index_q <= '0;
      new_index_q    <= '0;
      member_found_q <= 1'b0;
      new_found_q    <= 1'b0;
      overflow_q     <= 1'b0;
      add_open_q     <= 1'b0;
      new_count_q    <= '0;
    end else if (set_count_valid) begin
      if (bucket_is_member) begin
        member_found_q <= 1'b1;
      end
      if (bucket_is_new) begin
        new_found_q <= 1'b1;
      end
      if (append_seen && (size_q == MEMBER_COUNT_W'(MAX_MEMBERS))) begin
        overflow_q <= 1'b1;
      end else if (append_seen) begin
        size_q <= size_q + 1'b1;
        if (bucket_is_member) begin
          member_index_q <= MEMBER_INDEX_W'(size_q);
        end
      end
      for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
        if (append_seen && next_slot[entry]) begin
          valid_q[entry]  <= 1'b1;
          member_q[entry] <= set_bucket.member;
        end
      end
    end else if (append_q) begin
      size_q      <= size_q + 1'b1;
      new_index_q <= MEMBER_INDEX_W'(size_q);
      for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
        if (next_slot[entry]) begin
          valid_q[entry]  <= 1'b1;
          member_q[entry] <= set_member;
        end
      end
    end else if (prepare_q) begin
      add_open_q <= is_add;
    end else if (add_give) begin
      new_count_q <= new_count_q + 1'b1;
      add_open_q  <= (new_count_q + 1'b1) != set_quotient;
    end
  end

  // Counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
        if (clear_q || (append_q && next_slot[entry])) begin
          count_q[entry] <= '0;
        end else if (hit[entry] && set_count_valid) begin
          count_q[entry] <= count_up[entry];
        end else if (append_seen && next_slot[entry]) begin
          count_q[entry] <= GROUP_BUCKETS_W'(1);
        end else if (increment[entry]) begin
          count_q[entry] <= count_up[entry];
        end else if (decrement[entry]) begin
          count_q[entry] <= count_down[entry];
        end
      end
    end
  end

  // Distance to the targets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below_q    <= '0;
      above_q    <= '0;
      receiver_q <= '0;
    end else begin
      receiver_q <= first_one(below_next);
      if (clear_q) begin
        below_q <= '0;
        above_q <= '0;
      end else if (prepare_q) begin
        for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
          below_q[entry] <= count_q[entry] < target[entry];
          above_q[entry] <= count_q[entry] > target[entry];
        end
      end else begin
        below_q <= below_next;
        for (int unsigned entry = 0; entry < MAX_MEMBERS; entry++) begin
          if (decrement[entry]) begin
            above_q[entry] <= above_next[entry];
          end
        end
      end
    end
  end

  assign set_size         = size_q;
  assign set_member_found = member_found_q;
  assign set_new_found    = new_found_q;
  assign set_overflow     = overflow_q;

endmodule
