// =============================================================================
// chn_reloc_chk.sv : reserve copy-back protocol assertions
// =============================================================================

module chn_reloc_chk
  import chn_pkg::*;
  import chn_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       reloc_start,
    input reloc_rec_t [NUM_POOLS-1:0] reloc_rec,
    input logic       [    VRF_W-1:0] reloc_vrf,
    input logic       [NUM_POOLS-1:0] alloc_merge_lent,
    input logic                       reloc_done,
    input logic                       reloc_busy,

    input logic     [NUM_RAMS-1:0]                    reloc_ramq_push_valid,
    input ram_req_t [NUM_RAMS-1:0]                    reloc_ramq_push_req,
    input logic     [NUM_RAMS-1:0][QUEUE_COUNT_W-1:0] ramq_seq_count,
    input logic                                       ramq_seq_barrier,
    input logic                                       reloc_commit_push,

    input logic       reloc_alloc_req_valid,
    input logic       alloc_merge_req_ready,
    input alloc_req_t reloc_alloc_req,
    input logic       alloc_merge_rsp_valid,
    input logic       reloc_alloc_free_valid,
    input logic       alloc_merge_free_ready,
    input free_req_t  reloc_alloc_free
);

  // Assertions are disabled by the unit's asynchronous reset
  /* verilator lint_off SYNCASYNCNET */

  // ===========================================================================
  // Model state
  // ===========================================================================

  logic alloc_open_q;
  logic commit_open_q;
  ram_e commit_ram_q;
  logic commit_popped;

  logic [NUM_RAMS-1:0] write_push;

  assign commit_popped = ramq_seq_count[commit_ram_q] == '0;

  always_comb begin
    for (int unsigned r = 0; r < NUM_RAMS; r++) begin
      write_push[r] = reloc_ramq_push_req[r].write;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_open_q  <= 1'b0;
      commit_open_q <= 1'b0;
      commit_ram_q  <= RAM_G1;
    end else begin
      if (reloc_alloc_req_valid && alloc_merge_req_ready && !alloc_merge_rsp_valid) begin
        alloc_open_q <= 1'b1;
      end else if (alloc_merge_rsp_valid) begin
        alloc_open_q <= 1'b0;
      end
      if (reloc_commit_push) begin
        commit_open_q <= 1'b1;
        for (int unsigned r = 0; r < NUM_RAMS; r++) begin
          if (reloc_ramq_push_valid[r]) begin
            commit_ram_q <= ram_e'(r);
          end
        end
      end else if (commit_open_q && commit_popped) begin
        commit_open_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Start and finish
  // ===========================================================================

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reloc_start |-> !reloc_busy);

  a_done_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) reloc_done |-> reloc_busy);

  a_records_stable :
  assert property (@(posedge clk) disable iff (!rst_n) reloc_busy |-> $stable(reloc_rec) && $stable(reloc_vrf));

  // A record to copy names at least one word
  for (genvar p = 0; p < NUM_POOLS; p++) begin : g_pool
    a_record_words :
    assert property (@(posedge clk) disable iff (!rst_n)
      reloc_start && reloc_rec[p].valid && alloc_merge_lent[p] |-> reloc_rec[p].words != '0);
  end

  // ===========================================================================
  // Request queues and commits
  // ===========================================================================

  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram
    a_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
      reloc_ramq_push_valid[r] |-> ramq_seq_count[r] != QUEUE_COUNT_W'(QUEUE_DEPTH));
  end

  a_push_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (reloc_ramq_push_valid != '0) |-> reloc_busy);

  a_commit_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) reloc_commit_push |-> ramq_seq_barrier);

  a_commit_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) reloc_commit_push |-> $onehot(
      reloc_ramq_push_valid
  ) && ((reloc_ramq_push_valid & ~write_push) == '0));

  // ===========================================================================
  // Allocator handshakes
  // ===========================================================================

  a_alloc_own :
  assert property (@(posedge clk) disable iff (!rst_n) reloc_alloc_req_valid |-> reloc_alloc_req.mode == ALLOC_OWN);

  a_alloc_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) reloc_alloc_req_valid |-> !alloc_open_q);

  a_alloc_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    reloc_alloc_req_valid && !alloc_merge_req_ready |=> reloc_alloc_req_valid && $stable(
      reloc_alloc_req
  ));

  a_free_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    reloc_alloc_free_valid && !alloc_merge_free_ready |=> reloc_alloc_free_valid && $stable(
      reloc_alloc_free
  ));

  a_free_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) reloc_alloc_free_valid |-> !commit_open_q && !reloc_commit_push);

  // ===========================================================================
  // Cover points
  // ===========================================================================

  c_copy_back_start :
  cover property (@(posedge clk) disable iff (!rst_n) reloc_start);

  c_copy_back_done :
  cover property (@(posedge clk) disable iff (!rst_n) reloc_done);

  /* verilator lint_on SYNCASYNCNET */

endmodule
