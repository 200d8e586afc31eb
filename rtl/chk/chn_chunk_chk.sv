// =============================================================================
// chn_chunk_chk.sv : chunk stage token, response and leaf checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_chunk_chk
  import chn_pkg::*;
#(
    parameter int unsigned LEVEL = 2
) (
    input logic     clk,
    input logic     rst_n,
    input level_t   level_in,
    input level_t   level_out,
    input ram_req_t merge_chunk_req,
    input logic     chunk_merge_pop,
    input ram_rsp_t chunk_merge_rsp,
    input ram_req_t merge_cover_req,
    input logic     cover_merge_pop,
    input ram_rsp_t cover_merge_rsp,
    input ram_req_t merge_leaf_req,
    input logic     leaf_merge_pop,
    input ram_rsp_t leaf_merge_rsp,
    input logic     leaf_walk,
    input leaf_t    leaf_read
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic pointer_in;

  assign pointer_in = level_in.next.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR};

  // ===========================================================================
  // Merge tokens
  // ===========================================================================

  a_chunk_pop_on_token :
  assert property (chunk_merge_pop == (level_in.slot.token && merge_chunk_req.valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d chunk pop without a token and a request, or a request skipped", LEVEL);
  end

  a_cover_pop_on_token :
  assert property (cover_merge_pop == (level_in.slot.token && merge_cover_req.valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d cover pop without a token and a request, or a request skipped", LEVEL);
  end

  a_leaf_pop_on_token :
  assert property (leaf_merge_pop == ($past(level_in.slot.token, CHUNK_LEAF_OFS) && merge_leaf_req.valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d leaf pop without a token and a request, or a request skipped", LEVEL);
  end

  a_chunk_read_response :
  assert property (chunk_merge_pop && !merge_chunk_req.write |-> ##RAM_LATENCY chunk_merge_rsp.valid)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d chunk read response missing", LEVEL);
  end

  a_chunk_response_after_read :
  assert property (chunk_merge_rsp.valid |-> $past(chunk_merge_pop && !merge_chunk_req.write, RAM_LATENCY))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d chunk response without a read", LEVEL);
  end

  a_cover_read_response :
  assert property (cover_merge_pop && !merge_cover_req.write |-> ##RAM_LATENCY cover_merge_rsp.valid)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d cover read response missing", LEVEL);
  end

  a_cover_response_after_read :
  assert property (cover_merge_rsp.valid |-> $past(cover_merge_pop && !merge_cover_req.write, RAM_LATENCY))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d cover response without a read", LEVEL);
  end

  a_leaf_read_response :
  assert property (leaf_merge_pop && !merge_leaf_req.write |-> ##RAM_LATENCY leaf_merge_rsp.valid)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d leaf read response missing", LEVEL);
  end

  a_leaf_response_after_read :
  assert property (leaf_merge_rsp.valid |-> $past(leaf_merge_pop && !merge_leaf_req.write, RAM_LATENCY))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d leaf response without a read", LEVEL);
  end

  // ===========================================================================
  // Slot timing and pass-through
  // ===========================================================================

  a_slot_latency :
  assert property (level_in.slot.valid || level_in.slot.token |-> ##CHUNK_CYCLES chn_lookup_chk_pkg::slot_same(
      level_out.slot, $past(level_in.slot, CHUNK_CYCLES)
  ))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d output slot is not the input slot of %0d cycles before", LEVEL, CHUNK_CYCLES);
  end

  a_no_extra_slot :
  assert property (level_out.slot.valid |-> $past(level_in.slot.valid, CHUNK_CYCLES))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d output without an input slot", LEVEL);
  end

  a_pass_through :
  assert property (level_in.slot.valid && !pointer_in |-> ##CHUNK_CYCLES level_out === $past(level_in, CHUNK_CYCLES))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d changed a lookup that had no pointer", LEVEL);
  end

  // ===========================================================================
  // Table errors
  // ===========================================================================

  if (LEVEL == 3) begin : g_last_level
    a_no_pointer_at_level3 :
    assert property (leaf_walk |-> !(leaf_read.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR}))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("pointer leaf read at level 3");
    end

    a_no_pointer_out :
    assert property (level_out.next.kind == LEAF_EMPTY)
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("level 3 passed on a pointer");
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
