// =============================================================================
// chn_lpm6_merge.sv : IPv6 merge engine folding delta entries into the trie
// =============================================================================

module chn_lpm6_merge
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_lpm6_merge_pkg::*;
#(
    // Pool sizes are fixed by the allocator, the engine only carries addresses
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned NUM_VRF    = 16,
    parameter int unsigned POOL_SHIFT = 0
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Merge tokens
    output logic merge_fe_want,
    input  logic fe_merge_grant,

    // Delta buffer hand-off
    input  logic                              delta_merge_valid,
    input  logic            [DELTA_IDX_W-1:0] delta_merge_idx,
    input  l6_delta_route_t                   delta_merge_route,
    input  logic                              delta_merge_charged,
    output logic                              merge_delta_take,
    output logic                              merge_delta_retire,
    output logic            [DELTA_IDX_W-1:0] merge_delta_retire_idx,
    output logic                              merge_delta_round_start,
    output logic                              merge_delta_long_held,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                              delta_merge_round_done,
    // verilator lint_on UNUSEDSIGNAL

    // Trie RAM request queues
    output l6_ram_req_t [L6_NUM_RAMS-1:0] merge_ram_req,
    input  logic        [L6_NUM_RAMS-1:0] ram_merge_pop,
    input  l6_ram_rsp_t [L6_NUM_RAMS-1:0] ram_merge_rsp,

    // Allocator
    output logic                              merge_alloc_req_valid,
    input  logic                              alloc_merge_req_ready,
    output l6_alloc_req_t                     merge_alloc_req,
    input  logic                              alloc_merge_rsp_valid,
    input  logic           [ POOL_ADDR_W-1:0] alloc_merge_rsp_addr,
    input  logic                              alloc_merge_rsp_page,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                              alloc_merge_rsp_lent,
    input  logic           [L6_NUM_POOLS-1:0] alloc_merge_lent,
    input  logic                              alloc_merge_quiet,
    input  logic           [L6_NUM_POOLS-1:0] alloc_merge_credit,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              merge_alloc_free_valid,
    input  logic                              alloc_merge_free_ready,
    output l6_free_req_t                      merge_alloc_free,
    output logic                              merge_alloc_release_valid,
    output logic           [       VRF_W-1:0] merge_alloc_release_vrf,
    output l6_pool_pages_t                    merge_alloc_release_pages,
    output logic           [L6_NUM_POOLS-1:0] merge_alloc_credit_valid,
    output logic           [       VRF_W-1:0] merge_alloc_credit_vrf,

    // Registers
    output logic             merge_regs_done,
    output logic             merge_regs_route_valid,
    output logic [VRF_W-1:0] merge_regs_route_vrf,
    output logic             merge_regs_route_add
);

  localparam int unsigned REQ_W = $bits(l6_ram_req_t) - 1;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  logic                                                         seq_ramq_push_valid;
  m6_access_t                                                   seq_ramq_push;
  logic                                                         cover_ramq_push_valid;
  m6_access_t                                                   cover_ramq_push;
  logic             [                1:0]                       store_ramq_push_valid;
  m6_access_t       [                1:0]                       store_ramq_push;
  logic             [    L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_count;
  logic             [    L6_NUM_RAMS-1:0]                       ramq_empty;
  logic                                                         ramq_idle;
  logic                                                         token_quiet;

  logic                                                         intake_seq_start;
  l6_delta_route_t                                              entry_q;
  logic                                                         seq_intake_done;
  logic                                                         seq_intake_present;

  logic                                                         seq_build_load_valid;
  logic             [  M6_BUF_ADDR_W-1:0]                       seq_build_load_addr;
  logic             [ M6_LEAF_WORD_W-1:0]                       seq_build_load_data;
  logic                                                         seq_build_start;
  m6_build_cfg_t                                                seq_build_cfg;
  logic             [   M6_POSITIONS-1:0]                       seq_build_heads_old;
  logic                                                         build_seq_done;
  m6_build_result_t                                             build_result;
  logic             [   M6_POSITIONS-1:0]                       build_heads_new;
  logic             [M6_COUNT_GROUPS-1:0][      M6_COUNT_W-1:0] build_count_before;
  logic             [   SPARSE_HEADS-1:0][          HEAD_W-1:0] build_sparse_head;
  logic                                                         store_build_read_valid;
  logic             [  M6_BUF_ADDR_W-1:0]                       store_build_read_addr;
  logic                                                         build_store_read_valid;
  logic             [ M6_LEAF_WORD_W-1:0]                       build_store_read_data;
  logic                                                         build_cover_push_valid;
  l6_leaf_t                                                     build_cover_push_leaf;

  logic                                                         seq_store_start;
  m6_store_cmd_t                                                seq_store_cmd;
  logic             [                1:0]                       seq_store_free_push;
  l6_free_req_t     [                1:0]                       seq_store_free;
  logic                                                         store_seq_done;
  l6_leaf_t                                                     store_seq_pointer;
  code_word_t                                                   store_seq_group_word;
  l6_pool_t                                                     store_alloc_pool;
  logic             [        CLASS_W-1:0]                       store_alloc_class;

  logic                                                         seq_cover_start;
  logic                                                         seq_cover_delete;
  l6_route_t                                                    seq_cover_route;
  logic                                                         cover_seq_busy;
  logic                                                         cover_seq_present;

  // ===========================================================================
  // Intake and retirement
  // ===========================================================================

  logic                                                         busy_q;
  logic             [    DELTA_IDX_W-1:0]                       entry_idx_q;
  logic                                                         entry_charged_q;
  l6_pool_pages_t                                               hold_left_q;

  assign merge_delta_take = init_done && !busy_q && delta_merge_valid;
  assign merge_delta_retire = seq_intake_done;
  assign merge_delta_retire_idx = entry_idx_q;
  assign merge_delta_round_start = 1'b0;
  assign merge_delta_long_held = busy_q && l6_long_entry(entry_q.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q           <= 1'b0;
      intake_seq_start <= 1'b0;
      entry_q          <= '0;
      entry_idx_q      <= '0;
      entry_charged_q  <= 1'b0;
      hold_left_q      <= '0;
    end else begin
      intake_seq_start <= merge_delta_take;
      if (merge_delta_take) begin
        busy_q          <= 1'b1;
        entry_q         <= delta_merge_route;
        entry_idx_q     <= delta_merge_idx;
        entry_charged_q <= delta_merge_charged;
        hold_left_q     <= delta_merge_charged ? l6_hold_pages(delta_merge_route.len) : '0;
      end else if (seq_intake_done) begin
        busy_q <= 1'b0;
      end
      if (alloc_merge_rsp_valid && alloc_merge_rsp_page && (hold_left_q[store_alloc_pool] != '0)) begin
        hold_left_q[store_alloc_pool] <= hold_left_q[store_alloc_pool] - 1'b1;
      end
    end
  end

  // Unused hold pages go back when the entry retires
  assign merge_alloc_release_valid = seq_intake_done && entry_charged_q;
  assign merge_alloc_release_vrf = entry_q.vrf;
  assign merge_alloc_release_pages = hold_left_q;
  assign merge_alloc_credit_valid = '0;
  assign merge_alloc_credit_vrf = entry_q.vrf;

  // Route counts
  assign merge_regs_done = seq_intake_done;
  assign merge_regs_route_valid = seq_intake_done && (entry_q.del ? seq_intake_present : !seq_intake_present);
  assign merge_regs_route_vrf = entry_q.vrf;
  assign merge_regs_route_add = !entry_q.del;

  assign merge_alloc_req.vrf = entry_q.vrf;
  assign merge_alloc_req.pool = store_alloc_pool;
  assign merge_alloc_req.size_class = store_alloc_class;
  assign merge_alloc_req.mode = (hold_left_q[store_alloc_pool] != '0) ? ALLOC_HOLD : ALLOC_RESERVE;

  // ===========================================================================
  // Tokens in flight
  // ===========================================================================

  logic [M6_FLIGHT_W-1:0] flight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (fe_merge_grant) begin
      flight_q <= M6_FLIGHT_W'(M6_TOKEN_FLIGHT);
    end else if (flight_q != '0) begin
      flight_q <= flight_q - 1'b1;
    end
  end

  assign token_quiet = (flight_q == '0) && !fe_merge_grant;

  // ===========================================================================
  // Sequencer, builder, store and cover rewrite
  // ===========================================================================

  chn_lpm6_merge_seq u_seq (
      .clk                 (clk),
      .rst_n               (rst_n),
      .intake_seq_start    (intake_seq_start),
      .intake_seq_entry    (entry_q),
      .seq_intake_done     (seq_intake_done),
      .seq_intake_present  (seq_intake_present),
      .seq_ramq_push_valid (seq_ramq_push_valid),
      .seq_ramq_push       (seq_ramq_push),
      .ramq_seq_count      (ramq_count),
      .ram_merge_rsp       (ram_merge_rsp),
      .ramq_seq_idle       (ramq_idle),
      .seq_build_load_valid(seq_build_load_valid),
      .seq_build_load_addr (seq_build_load_addr),
      .seq_build_load_data (seq_build_load_data),
      .seq_build_start     (seq_build_start),
      .seq_build_cfg       (seq_build_cfg),
      .seq_build_heads_old (seq_build_heads_old),
      .build_seq_done      (build_seq_done),
      .build_seq_result    (build_result),
      .seq_store_start     (seq_store_start),
      .seq_store_cmd       (seq_store_cmd),
      .seq_store_free_push (seq_store_free_push),
      .seq_store_free      (seq_store_free),
      .store_seq_done      (store_seq_done),
      .store_seq_pointer   (store_seq_pointer),
      .store_seq_group_word(store_seq_group_word),
      .seq_cover_start     (seq_cover_start),
      .seq_cover_delete    (seq_cover_delete),
      .seq_cover_route     (seq_cover_route),
      .cover_seq_busy      (cover_seq_busy),
      .cover_seq_present   (cover_seq_present)
  );

  chn_lpm6_merge_build u_build (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_build_load_valid  (seq_build_load_valid),
      .seq_build_load_addr   (seq_build_load_addr),
      .seq_build_load_data   (seq_build_load_data),
      .seq_build_start       (seq_build_start),
      .seq_build_cfg         (seq_build_cfg),
      .seq_build_heads_old   (seq_build_heads_old),
      .build_seq_done        (build_seq_done),
      .build_seq_result      (build_result),
      .build_seq_heads_new   (build_heads_new),
      .build_seq_count_before(build_count_before),
      .build_seq_sparse_head (build_sparse_head),
      .seq_build_read_valid  (store_build_read_valid),
      .seq_build_read_addr   (store_build_read_addr),
      .build_seq_read_valid  (build_store_read_valid),
      .build_seq_read_data   (build_store_read_data),
      .build_cover_push_valid(build_cover_push_valid),
      .build_cover_push_leaf (build_cover_push_leaf)
  );

  chn_lpm6_merge_store u_store (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_store_start         (seq_store_start),
      .seq_store_cmd           (seq_store_cmd),
      .seq_store_free_push     (seq_store_free_push),
      .seq_store_free          (seq_store_free),
      .store_seq_done          (store_seq_done),
      .store_seq_pointer       (store_seq_pointer),
      .store_seq_group_word    (store_seq_group_word),
      .build_store_result      (build_result),
      .build_store_heads_new   (build_heads_new),
      .build_store_count_before(build_count_before),
      .build_store_sparse_head (build_sparse_head),
      .store_build_read_valid  (store_build_read_valid),
      .store_build_read_addr   (store_build_read_addr),
      .build_store_read_valid  (build_store_read_valid),
      .build_store_read_data   (build_store_read_data),
      .store_ramq_push_valid   (store_ramq_push_valid),
      .store_ramq_push         (store_ramq_push),
      .ramq_store_count        (ramq_count),
      .ramq_store_idle         (ramq_idle),
      .token_store_quiet       (token_quiet),
      .merge_alloc_req_valid   (merge_alloc_req_valid),
      .alloc_merge_req_ready   (alloc_merge_req_ready),
      .store_alloc_pool        (store_alloc_pool),
      .store_alloc_class       (store_alloc_class),
      .alloc_merge_rsp_valid   (alloc_merge_rsp_valid),
      .alloc_merge_rsp_addr    (alloc_merge_rsp_addr),
      .merge_alloc_free_valid  (merge_alloc_free_valid),
      .alloc_merge_free_ready  (alloc_merge_free_ready),
      .merge_alloc_free        (merge_alloc_free)
  );

  chn_lpm6_merge_cover u_cover (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_cover_delete      (seq_cover_delete),
      .seq_cover_len         (entry_q.len),
      .seq_cover_route       (seq_cover_route),
      .seq_cover_start       (seq_cover_start),
      .build_cover_push_valid(build_cover_push_valid),
      .build_cover_push_leaf (build_cover_push_leaf),
      .cover_ramq_push_valid (cover_ramq_push_valid),
      .cover_ramq_push       (cover_ramq_push),
      .ramq_cover_count      (ramq_count),
      .ram_merge_rsp         (ram_merge_rsp),
      .cover_seq_busy        (cover_seq_busy),
      .cover_seq_present     (cover_seq_present)
  );

  // ===========================================================================
  // Per-RAM request queues
  // ===========================================================================

  for (genvar r = 0; r < L6_NUM_RAMS; r++) begin : g_ramq
    logic                   push_valid;
    // The RAM number only selects the queue
    // verilator lint_off UNUSEDSIGNAL
    m6_access_t             push;
    // verilator lint_on UNUSEDSIGNAL
    logic                   head_valid;
    logic       [REQ_W-1:0] head_data;
    logic       [REQ_W-1:0] push_data;
    // Watched by the checker only
    // verilator lint_off UNUSEDSIGNAL
    logic                   push_ready;
    // verilator lint_on UNUSEDSIGNAL

    // The sources take turns, so no two of them target one RAM in a cycle
    always_comb begin
      push_valid = 1'b0;
      push       = '0;
      if (seq_ramq_push_valid && (seq_ramq_push.ram == l6_ram_t'(r))) begin
        push_valid = 1'b1;
        push       = seq_ramq_push;
      end
      if (cover_ramq_push_valid && (cover_ramq_push.ram == l6_ram_t'(r))) begin
        push_valid = 1'b1;
        push       = cover_ramq_push;
      end
      for (int unsigned port = 0; port < 2; port++) begin
        if (store_ramq_push_valid[port] && (store_ramq_push[port].ram == l6_ram_t'(r))) begin
          push_valid = 1'b1;
          push       = store_ramq_push[port];
        end
      end
    end

    assign push_data = {push.write, push.addr, push.data};

    chn_fifo #(
        .WIDTH(REQ_W),
        .DEPTH(M6_QUEUE_DEPTH)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(push_valid),
        .push_ready(push_ready),
        .push_data (push_data),
        .pop_valid (head_valid),
        .pop_ready (ram_merge_pop[r]),
        .pop_data  (head_data),
        .count     (ramq_count[r])
    );

    assign ramq_empty[r]    = !head_valid;
    assign merge_ram_req[r] = {head_valid, head_data};
  end

  assign ramq_idle     = &ramq_empty;
  assign merge_fe_want = !ramq_idle;

endmodule
