// =============================================================================
// chn_merge.sv : merge engine folding delta entries into the trie
// =============================================================================

module chn_merge
  import chn_pkg::*;
  import chn_merge_pkg::*;
  import chn_merge_seq_pkg::*;
#(
    // Pool sizes are fixed by the allocator, the engine only carries addresses
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned NUM_VRF   = 16,
    parameter int unsigned LF1_WORDS = 16384,
    parameter int unsigned C2_WORDS  = 16384,
    parameter int unsigned LF2_WORDS = 32768,
    parameter int unsigned C3_WORDS  = 16384,
    parameter int unsigned LF3_WORDS = 16384
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Merge tokens, consumed where the pipeline pops the queues
    output logic merge_fe_want,
    // verilator lint_off UNUSEDSIGNAL
    input  logic fe_merge_grant,
    // verilator lint_on UNUSEDSIGNAL

    // Delta buffer hand-off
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

    // Trie RAM request queues
    output ram_req_t [NUM_RAMS-1:0] merge_ram_req,
    input  logic     [NUM_RAMS-1:0] ram_merge_pop,
    input  ram_rsp_t [NUM_RAMS-1:0] ram_merge_rsp,

    // Allocator
    output logic                          merge_alloc_req_valid,
    input  logic                          alloc_merge_req_ready,
    output alloc_req_t                    merge_alloc_req,
    input  logic                          alloc_merge_rsp_valid,
    input  logic        [POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input  logic                          alloc_merge_rsp_page,
    input  logic                          alloc_merge_rsp_lent,
    input  logic        [  NUM_POOLS-1:0] alloc_merge_lent,
    input  logic                          alloc_merge_quiet,
    output logic                          merge_alloc_free_valid,
    input  logic                          alloc_merge_free_ready,
    output free_req_t                     merge_alloc_free,
    output logic                          merge_alloc_release_valid,
    output logic        [      VRF_W-1:0] merge_alloc_release_vrf,
    output pool_pages_t                   merge_alloc_release_pages,
    output logic        [  NUM_POOLS-1:0] merge_alloc_credit_valid,
    output logic        [      VRF_W-1:0] merge_alloc_credit_vrf,
    input  logic        [  NUM_POOLS-1:0] alloc_merge_credit,

    output logic merge_regs_done
);

  localparam int unsigned REQ_W = $bits(ram_req_t) - 1;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic          [       NUM_RAMS-1:0]                    seq_ramq_push_valid;
  ram_req_t      [       NUM_RAMS-1:0]                    seq_ramq_push_req;
  logic          [       NUM_RAMS-1:0]                    ramq_push_valid;
  // Watched by the checker only
  // verilator lint_off UNUSEDSIGNAL
  logic          [       NUM_RAMS-1:0]                    ramq_push_ready;
  logic                                                   seq_busy;
  logic                                                   step_commit_push;
  // verilator lint_on UNUSEDSIGNAL
  logic                                                   seq_commit_push;
  ram_req_t      [       NUM_RAMS-1:0]                    ramq_push_req;
  logic          [       NUM_RAMS-1:0][        REQ_W-1:0] ramq_push_data;
  logic          [       NUM_RAMS-1:0][QUEUE_COUNT_W-1:0] ramq_count;
  logic          [       NUM_RAMS-1:0]                    ramq_empty;
  logic                                                   ramq_barrier;
  logic                                                   ramq_idle;

  logic                                                   seq_build_load_valid;
  logic          [     BUF_ADDR_W-1:0]                    seq_build_load_addr;
  logic          [    LEAF_WORD_W-1:0]                    seq_build_load_data;
  logic                                                   seq_build_start;
  build_cfg_t                                             seq_build_cfg;
  logic          [CHUNK_POSITIONS-1:0]                    seq_build_heads_old;
  logic                                                   build_seq_done;
  build_result_t                                          build_seq_result;
  logic          [CHUNK_POSITIONS-1:0]                    build_seq_heads_new;
  logic          [   COUNT_GROUPS-1:0][  POS_COUNT_W-1:0] build_seq_count_before;
  logic          [   SPARSE_HEADS-1:0][       HEAD_W-1:0] build_seq_sparse_head;
  logic                                                   seq_build_read_valid;
  logic          [     BUF_ADDR_W-1:0]                    seq_build_read_addr;
  logic                                                   build_seq_read_valid;
  logic          [    LEAF_WORD_W-1:0]                    build_seq_read_data;
  logic                                                   build_cover_push_valid;
  logic          [    POOL_ADDR_W-1:0]                    build_cover_push_ptr;

  logic                                                   seq_cover_delete;
  logic          [          LEN_W-1:0]                    seq_cover_len;
  logic          [           NH_W-1:0]                    seq_cover_nh;
  route_t                                                 seq_cover_fallback;
  ram_e                                                   seq_cover_ram;
  logic                                                   cover_ramq_push_valid;
  ram_req_t                                               cover_ramq_push_req;
  logic                                                   cover_seq_busy;
  logic                                                   cover_seq_room;
  logic                                                   cover_step_issued;

  logic                                                   seq_alloc_req_valid;
  alloc_req_t                                             step_alloc_req;
  logic                                                   seq_alloc_free_valid;
  free_req_t                                              seq_alloc_free;
  logic                                                   seq_reloc_start;
  reloc_rec_t    [      NUM_POOLS-1:0]                    step_reloc_rec;
  logic                                                   reloc_seq_done;
  logic          [       NUM_RAMS-1:0]                    reloc_ramq_push_valid;
  ram_req_t      [       NUM_RAMS-1:0]                    reloc_ramq_push_req;
  logic                                                   reloc_commit_push;
  logic                                                   reloc_alloc_req_valid;
  alloc_req_t                                             reloc_alloc_req;
  logic                                                   reloc_alloc_free_valid;
  free_req_t                                              reloc_alloc_free;
  logic                                                   reloc_busy;
  logic          [       NUM_RAMS-1:0]                    step_ramq_push_valid;
  seq_event_t                                             seq_step_event;
  node_ref_t                                              seq_step_node;
  step_ctl_t                                              step_seq_ctl;
  ram_req_t      [       NUM_RAMS-1:0]                    step_ramq_push_req;

  // ===========================================================================
  // Step bookkeeping, sequencer, builder and cover engine
  // ===========================================================================

  chn_merge_step u_step (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .init_done                (init_done),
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
      .merge_regs_done          (merge_regs_done),
      .seq_step_event           (seq_step_event),
      .seq_step_node            (seq_step_node),
      .step_seq_ctl             (step_seq_ctl),
      .ramq_seq_idle            (ramq_idle),
      .cover_step_issued        (cover_step_issued),
      .step_alloc_req           (step_alloc_req),
      .alloc_merge_rsp_addr     (alloc_merge_rsp_addr),
      .alloc_merge_rsp_page     (alloc_merge_rsp_page),
      .alloc_merge_rsp_lent     (alloc_merge_rsp_lent),
      .alloc_merge_lent         (alloc_merge_lent),
      .alloc_merge_quiet        (alloc_merge_quiet),
      .merge_alloc_release_valid(merge_alloc_release_valid),
      .merge_alloc_release_vrf  (merge_alloc_release_vrf),
      .merge_alloc_release_pages(merge_alloc_release_pages),
      .merge_alloc_credit_valid (merge_alloc_credit_valid),
      .merge_alloc_credit_vrf   (merge_alloc_credit_vrf),
      .alloc_merge_credit       (alloc_merge_credit),
      .step_reloc_rec           (step_reloc_rec)
  );

  chn_merge_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .delta_merge_route     (delta_merge_route),
      .seq_step_event        (seq_step_event),
      .seq_step_node         (seq_step_node),
      .step_seq_ctl          (step_seq_ctl),
      .seq_ramq_push_valid   (seq_ramq_push_valid),
      .seq_ramq_push_req     (seq_ramq_push_req),
      .ramq_seq_count        (ramq_count),
      .ram_merge_rsp         (ram_merge_rsp),
      .ramq_seq_barrier      (ramq_barrier),
      .ramq_seq_idle         (ramq_idle),
      .seq_commit_push       (seq_commit_push),
      .merge_alloc_req_valid (seq_alloc_req_valid),
      .alloc_merge_req_ready (alloc_merge_req_ready),
      .alloc_merge_rsp_valid (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr  (alloc_merge_rsp_addr),
      .alloc_merge_quiet     (alloc_merge_quiet),
      .merge_alloc_free_valid(seq_alloc_free_valid),
      .alloc_merge_free_ready(alloc_merge_free_ready),
      .merge_alloc_free      (seq_alloc_free),
      .seq_reloc_start       (seq_reloc_start),
      .reloc_seq_done        (reloc_seq_done),
      .seq_build_load_valid  (seq_build_load_valid),
      .seq_build_load_addr   (seq_build_load_addr),
      .seq_build_load_data   (seq_build_load_data),
      .seq_build_start       (seq_build_start),
      .seq_build_cfg         (seq_build_cfg),
      .seq_build_heads_old   (seq_build_heads_old),
      .build_seq_done        (build_seq_done),
      .build_seq_result      (build_seq_result),
      .build_seq_heads_new   (build_seq_heads_new),
      .build_seq_count_before(build_seq_count_before),
      .build_seq_sparse_head (build_seq_sparse_head),
      .seq_build_read_valid  (seq_build_read_valid),
      .seq_build_read_addr   (seq_build_read_addr),
      .build_seq_read_valid  (build_seq_read_valid),
      .build_seq_read_data   (build_seq_read_data),
      .seq_cover_delete      (seq_cover_delete),
      .seq_cover_len         (seq_cover_len),
      .seq_cover_nh          (seq_cover_nh),
      .seq_cover_fallback    (seq_cover_fallback),
      .seq_cover_ram         (seq_cover_ram),
      .cover_seq_room        (cover_seq_room),
      .seq_busy              (seq_busy)
  );

  chn_merge_build u_build (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_build_load_valid  (seq_build_load_valid),
      .seq_build_load_addr   (seq_build_load_addr),
      .seq_build_load_data   (seq_build_load_data),
      .seq_build_start       (seq_build_start),
      .seq_build_cfg         (seq_build_cfg),
      .seq_build_heads_old   (seq_build_heads_old),
      .build_seq_done        (build_seq_done),
      .build_seq_result      (build_seq_result),
      .build_seq_heads_new   (build_seq_heads_new),
      .build_seq_count_before(build_seq_count_before),
      .build_seq_sparse_head (build_seq_sparse_head),
      .seq_build_read_valid  (seq_build_read_valid),
      .seq_build_read_addr   (seq_build_read_addr),
      .build_seq_read_valid  (build_seq_read_valid),
      .build_seq_read_data   (build_seq_read_data),
      .build_cover_push_valid(build_cover_push_valid),
      .build_cover_push_ptr  (build_cover_push_ptr)
  );

  chn_merge_cover u_cover (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_cover_delete      (seq_cover_delete),
      .seq_cover_len         (seq_cover_len),
      .seq_cover_nh          (seq_cover_nh),
      .seq_cover_fallback    (seq_cover_fallback),
      .build_cover_push_valid(build_cover_push_valid),
      .build_cover_push_ptr  (build_cover_push_ptr),
      .cover_ramq_push_valid (cover_ramq_push_valid),
      .cover_ramq_push_req   (cover_ramq_push_req),
      .ramq_cover_count      ((seq_cover_ram == RAM_COV2) ? ramq_count[RAM_COV2] : ramq_count[RAM_COV3]),
      .ram_cover_rsp         ((seq_cover_ram == RAM_COV2) ? ram_merge_rsp[RAM_COV2] : ram_merge_rsp[RAM_COV3]),
      .cover_seq_busy        (cover_seq_busy),
      .cover_seq_room        (cover_seq_room),
      .cover_step_issued     (cover_step_issued)
  );

  // ===========================================================================
  // Reserve return
  // ===========================================================================

  chn_merge_reloc u_reloc (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .reloc_start           (seq_reloc_start),
      .reloc_rec             (step_reloc_rec),
      .reloc_vrf             (step_alloc_req.vrf),
      .alloc_merge_lent      (alloc_merge_lent),
      .reloc_done            (reloc_seq_done),
      .reloc_ramq_push_valid (reloc_ramq_push_valid),
      .reloc_ramq_push_req   (reloc_ramq_push_req),
      .ramq_seq_count        (ramq_count),
      .ram_merge_rsp         (ram_merge_rsp),
      .ramq_seq_barrier      (ramq_barrier),
      .ramq_seq_idle         (ramq_idle),
      .reloc_commit_push     (reloc_commit_push),
      .reloc_alloc_req_valid (reloc_alloc_req_valid),
      .alloc_merge_req_ready (alloc_merge_req_ready),
      .reloc_alloc_req       (reloc_alloc_req),
      .alloc_merge_rsp_valid (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr  (alloc_merge_rsp_addr),
      .reloc_alloc_free_valid(reloc_alloc_free_valid),
      .alloc_merge_free_ready(alloc_merge_free_ready),
      .reloc_alloc_free      (reloc_alloc_free),
      .reloc_busy            (reloc_busy)
  );

  // The sequencer waits while the relocation runs, so the two never drive a path together
  assign step_ramq_push_valid   = seq_ramq_push_valid | reloc_ramq_push_valid;
  assign step_ramq_push_req     = reloc_busy ? reloc_ramq_push_req : seq_ramq_push_req;
  assign step_commit_push       = seq_commit_push || reloc_commit_push;
  assign merge_alloc_req_valid  = seq_alloc_req_valid || reloc_alloc_req_valid;
  assign merge_alloc_req        = reloc_busy ? reloc_alloc_req : step_alloc_req;
  assign merge_alloc_free_valid = seq_alloc_free_valid || reloc_alloc_free_valid;
  assign merge_alloc_free       = reloc_busy ? reloc_alloc_free : seq_alloc_free;

  // ===========================================================================
  // Per-RAM request queues
  // ===========================================================================

  // Cover updates and sequencer pushes never target one RAM together
  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ramq
    logic cover_select;

    assign cover_select       = cover_ramq_push_valid && (seq_cover_ram == ram_e'(r));
    assign ramq_push_valid[r] = step_ramq_push_valid[r] || cover_select;
    assign ramq_push_req[r]   = cover_select ? cover_ramq_push_req : step_ramq_push_req[r];
    assign ramq_push_data[r]  = ramq_push_req[r][REQ_W-1:0];
  end

  chn_merge_ramq u_ramq (
      .clk            (clk),
      .rst_n          (rst_n),
      .ramq_push_valid(ramq_push_valid),
      .ramq_push_ready(ramq_push_ready),
      .ramq_push_data (ramq_push_data),
      .merge_ram_req  (merge_ram_req),
      .ram_merge_pop  (ram_merge_pop),
      .ramq_count     (ramq_count),
      .ramq_empty     (ramq_empty)
  );

  assign merge_fe_want = !(&ramq_empty);

  // Commits wait for every queue except the one the cover engine is filling
  always_comb begin
    logic [NUM_RAMS-1:0] cover_mask;
    cover_mask                = '0;
    cover_mask[seq_cover_ram] = cover_seq_busy;
    ramq_barrier              = &(ramq_empty | cover_mask);
  end

  assign ramq_idle = (&ramq_empty) && !cover_seq_busy;

endmodule
