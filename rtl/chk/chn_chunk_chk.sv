// =============================================================================
// chn_chunk_chk.sv : chunk stage token, response and leaf checks
// =============================================================================

// Checkers watch only some fields of each bundle
// verilator lint_off UNUSEDSIGNAL
module chn_chunk_chk
  import chn_pkg::CHUNK_CYCLES;
  import chn_pkg::CHUNK_LEAF_OFS;
  import chn_pkg::RAM_LATENCY;
  import chn_pkg::LEAF_EMPTY;
  import chn_pkg::LEAF_SPARSE_PTR;
  import chn_pkg::LEAF_DENSE_PTR;
#(
    parameter int unsigned LEVEL      = 2,
    parameter int unsigned LAST_LEVEL = 3,
    parameter int unsigned STAGE_W    = 0,
    parameter type         slot_t     = chn_pkg::slot_t,
    parameter type         level_t    = chn_pkg::level_t,
    parameter type         leaf_t     = chn_pkg::leaf_t,
    parameter type         ram_req_t  = chn_pkg::ram_req_t,
    parameter type         ram_rsp_t  = chn_pkg::ram_rsp_t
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
    input logic     walk_t6,
    input logic     path_match_t6,
    input leaf_t    leaf_t6
);

  localparam int unsigned LEAF_DATA_W = $bits(level_in.next.data);

  // Checks that look back over several cycles wait as many cycles after
  // reset, because a short reset leaves older samples in $past
  localparam int unsigned SETTLE_CYCLES = 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic pointer_in;
  logic pointer_out;
  logic target_in;
  logic walk_in;

  assign pointer_in  = level_in.next.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR};
  assign pointer_out = level_out.next.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR};
  assign walk_in     = level_in.slot.valid && pointer_in && target_in;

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
  assert property (rst_n [* SETTLE_CYCLES] |-> leaf_merge_pop == ($past(
      level_in.slot.token, CHUNK_LEAF_OFS
  ) && merge_leaf_req.valid))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d leaf pop without a token and a request, or a request skipped", LEVEL);
  end

  // No read can answer before one was popped after reset
  a_no_early_response :
  assert property (!$past(
      rst_n
  ) || !$past(
      rst_n, 2
  ) |-> !chunk_merge_rsp.valid && !cover_merge_rsp.valid && !leaf_merge_rsp.valid)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d read response within two cycles of reset", LEVEL);
  end

  a_chunk_read_response :
  assert property (rst_n [* SETTLE_CYCLES] |-> chunk_merge_rsp.valid == $past(
      chunk_merge_pop && !merge_chunk_req.write, RAM_LATENCY
  ))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d chunk read response missing or without a read", LEVEL);
  end

  a_cover_read_response :
  assert property (rst_n [* SETTLE_CYCLES] |-> cover_merge_rsp.valid == $past(
      cover_merge_pop && !merge_cover_req.write, RAM_LATENCY
  ))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d cover read response missing or without a read", LEVEL);
  end

  a_leaf_read_response :
  assert property (rst_n [* SETTLE_CYCLES] |-> leaf_merge_rsp.valid == $past(
      leaf_merge_pop && !merge_leaf_req.write, RAM_LATENCY
  ))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d leaf read response missing or without a read", LEVEL);
  end

  // ===========================================================================
  // Slot timing and pass-through
  // ===========================================================================

  a_slot_latency :
  assert property (level_in.slot.valid || level_in.slot.token |-> ##CHUNK_CYCLES
                   chn_lookup_chk_pkg::slot_compare#(slot_t)::same(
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
  assert property (level_in.slot.valid && !walk_in |-> ##CHUNK_CYCLES level_out === $past(level_in, CHUNK_CYCLES))
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d changed a lookup that had no pointer to it", LEVEL);
  end

  // A path miss ends the descent with the route the lookup had after the cover
  a_miss_stops :
  assert property (walk_t6 && !path_match_t6 |=> level_out.next.kind == LEAF_EMPTY)
  else begin
    chn_lookup_chk_pkg::failures++;
    $error("level %0d lookup kept a pointer after a path miss", LEVEL);
  end

  // ===========================================================================
  // Pointer targets
  // ===========================================================================

  if (STAGE_W != 0) begin : g_stage_target
    logic [STAGE_W-1:0] stage_in;
    logic [STAGE_W-1:0] stage_out;

    assign stage_in  = level_in.next.data[LEAF_DATA_W-1-:STAGE_W];
    assign stage_out = level_out.next.data[LEAF_DATA_W-1-:STAGE_W];
    assign target_in = (stage_in == STAGE_W'(LEVEL));

    // A walked lookup leaves with a pointer only to a deeper stage
    if (LEVEL < LAST_LEVEL) begin : g_inner
      a_walk_points_deeper :
      assert property (level_out.slot.valid && pointer_out && $past(
          walk_in, CHUNK_CYCLES
      ) |-> stage_out > STAGE_W'(LEVEL))
      else begin
        chn_lookup_chk_pkg::failures++;
        $error("stage %0d passed on a pointer to stage %0d", LEVEL, stage_out);
      end
    end
  end else begin : g_next_target
    assign target_in = 1'b1;
  end

  // ===========================================================================
  // IPv6 engine cover points
  // ===========================================================================

  // Only the IPv6 engine's stages name a target stage and compare a path, so
  // the IPv4 runs carry none of these points. The path compare is read six
  // cycles after the pointer arrives.
  if (STAGE_W != 0) begin : g_lpm6
    localparam int unsigned PATH_CYCLES = 6;

    logic sparse_in;
    logic dense_in;
    logic path_miss;

    assign sparse_in = level_in.slot.valid && level_in.next.kind == LEAF_SPARSE_PTR;
    assign dense_in  = level_in.slot.valid && level_in.next.kind == LEAF_DENSE_PTR;
    assign path_miss = walk_t6 && !path_match_t6;

    c6_pass_sparse :
    cover property (sparse_in && !target_in);

    c6_pass_dense :
    cover property (dense_in && !target_in);

    c6_path_miss_sparse :
    cover property (path_miss && $past(sparse_in, PATH_CYCLES));

    c6_path_miss_dense :
    cover property (path_miss && $past(dense_in, PATH_CYCLES));
  end

  // ===========================================================================
  // Table errors
  // ===========================================================================

  if (LEVEL == LAST_LEVEL) begin : g_last_level
    a_no_pointer_at_last :
    assert property (walk_t6 && path_match_t6 |-> !(leaf_t6.kind inside {LEAF_SPARSE_PTR, LEAF_DENSE_PTR}))
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("pointer leaf read at level %0d", LEVEL);
    end

    a_no_pointer_out :
    assert property (level_out.next.kind == LEAF_EMPTY)
    else begin
      chn_lookup_chk_pkg::failures++;
      $error("level %0d passed on a pointer", LEVEL);
    end
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
