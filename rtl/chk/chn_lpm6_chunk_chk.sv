// =============================================================================
// chn_lpm6_chunk_chk.sv : IPv6 chunk stage token, timing and leaf checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_lpm6_chunk_chk
  import chn_pkg::RAM_LATENCY;
  import chn_pkg::LEAF_EMPTY;
  import chn_pkg::LEAF_SPARSE_PTR;
  import chn_pkg::LEAF_DENSE_PTR;
  import chn_lpm6_pkg::*;
#(
    parameter int unsigned STAGE = 2
) (
    input logic        clk,
    input logic        rst_n,
    input l6_level_t   level_in,
    input l6_level_t   level_out,
    input l6_ram_req_t merge_chunk_req,
    input logic        chunk_merge_pop,
    input l6_ram_rsp_t chunk_merge_rsp,
    input l6_ram_req_t merge_cover_req,
    input logic        cover_merge_pop,
    input l6_ram_rsp_t cover_merge_rsp,
    input l6_ram_req_t merge_leaf_req,
    input logic        leaf_merge_pop,
    input l6_ram_rsp_t leaf_merge_rsp,
    input logic        leaf_walk,
    input logic        leaf_path_match,
    input l6_leaf_t    leaf_read
);

  // The checker samples the unit's asynchronous reset for its disable condition
  /* verilator lint_off SYNCASYNCNET */

  localparam int unsigned LEAF_OFFSET = 4;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Checks that look back over several cycles start once as many cycles have
  // passed since reset, because a short reset leaves older samples in $past
  localparam int unsigned SETTLE_CYCLES = 8;

  int unsigned settle_count;
  logic        settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_count <= 0;
    end else if (!settled) begin
      settle_count <= settle_count + 1;
    end
  end

  assign settled = settle_count >= SETTLE_CYCLES;

  l6_pointer_t target_in;
  l6_pointer_t target_out;
  logic        walk_in;
  logic        pointer_out;

  assign target_in = l6_pointer_t'(level_in.next.data);
  assign target_out = l6_pointer_t'(level_out.next.data);
  assign walk_in = level_in.slot.valid && (level_in.next.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR}) &&
      target_in.stage == L6_STAGE_W'(STAGE);
  assign pointer_out = level_out.next.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR};

  // ===========================================================================
  // Merge tokens
  // ===========================================================================

  a_chunk_pop_on_token :
  assert property (chunk_merge_pop == (level_in.slot.token && merge_chunk_req.valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d chunk pop without a token and a request, or a request skipped", STAGE);
  end

  a_cover_pop_on_token :
  assert property (cover_merge_pop == (level_in.slot.token && merge_cover_req.valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d cover pop without a token and a request, or a request skipped", STAGE);
  end

  a_leaf_pop_on_token :
  assert property (settled |-> leaf_merge_pop == ($past(level_in.slot.token, LEAF_OFFSET) && merge_leaf_req.valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d leaf pop without a token and a request, or a request skipped", STAGE);
  end

  // No read can answer before one was popped after reset
  a_chunk_no_early_response :
  assert property (settle_count < RAM_LATENCY |-> !(chunk_merge_rsp.valid || cover_merge_rsp.valid || leaf_merge_rsp.valid))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("read response within two cycles of reset");
  end

  a_chunk_read_response :
  assert property (settled |-> chunk_merge_rsp.valid == $past(chunk_merge_pop && !merge_chunk_req.write, RAM_LATENCY))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d chunk read response missing or without a read", STAGE);
  end

  a_cover_read_response :
  assert property (settled |-> cover_merge_rsp.valid == $past(cover_merge_pop && !merge_cover_req.write, RAM_LATENCY))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d cover read response missing or without a read", STAGE);
  end

  a_leaf_read_response :
  assert property (settled |-> leaf_merge_rsp.valid == $past(leaf_merge_pop && !merge_leaf_req.write, RAM_LATENCY))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d leaf read response missing or without a read", STAGE);
  end

  // ===========================================================================
  // Slot timing and pass-through
  // ===========================================================================

  a_slot_latency :
  assert property (level_in.slot.valid || level_in.slot.token |-> ##L6_CHUNK_CYCLES chn_lpm6_lookup_chk_pkg::slot_same(
      level_out.slot, $past(level_in.slot, L6_CHUNK_CYCLES)
  ))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d output slot is not the input slot of %0d cycles before", STAGE, L6_CHUNK_CYCLES);
  end

  a_no_extra_slot :
  assert property (level_out.slot.valid |-> $past(level_in.slot.valid, L6_CHUNK_CYCLES))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d output without an input slot", STAGE);
  end

  a_pass_through :
  assert property (level_in.slot.valid && !walk_in |-> ##L6_CHUNK_CYCLES level_out === $past(level_in, L6_CHUNK_CYCLES))
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d changed a lookup that had no pointer to it", STAGE);
  end

  // A walked lookup leaves with a pointer only to a deeper stage
  if (STAGE < L6_STAGES) begin : g_inner_stage
    a_walk_points_deeper :
    assert property (level_out.slot.valid && pointer_out && $past(
        walk_in, L6_CHUNK_CYCLES
    ) |-> target_out.stage > L6_STAGE_W'(STAGE))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("stage %0d passed on a pointer to stage %0d", STAGE, target_out.stage);
    end
  end

  // A path miss ends the descent with the route the lookup had after the cover
  a_miss_stops :
  assert property (leaf_walk && !leaf_path_match |=> level_out.next.kind == LEAF_EMPTY)
  else begin
    chn_lpm6_lookup_chk_pkg::failures++;
    $error("stage %0d lookup kept a pointer after a path miss", STAGE);
  end

  // ===========================================================================
  // Table errors
  // ===========================================================================

  if (STAGE == L6_STAGES) begin : g_last_stage
    a_no_pointer_at_last :
    assert property (leaf_walk && leaf_path_match |-> !(leaf_read.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR}))
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("pointer leaf read at stage %0d", STAGE);
    end

    a_no_pointer_out :
    assert property (level_out.next.kind == LEAF_EMPTY)
    else begin
      chn_lpm6_lookup_chk_pkg::failures++;
      $error("stage %0d passed on a pointer", STAGE);
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
