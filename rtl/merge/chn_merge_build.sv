// =============================================================================
// chn_merge_build.sv : streaming node builder with leaf buffers
// =============================================================================

module chn_merge_build
  import chn_pkg::*;
  import chn_merge_pkg::*;
#(
    parameter type         LEAF_T      = leaf_t,
    parameter type         CFG_T       = build_cfg_t,
    parameter type         RESULT_T    = build_result_t,
    parameter type         PUSH_T      = logic          [POOL_ADDR_W-1:0],
    parameter int unsigned ROUTE_LEN_W = LEN_W,
    parameter int unsigned WORD_W      = LEAF_WORD_W,
    // Leaf rule, present test and held routes, a leaf_rule of the engine's own types
    parameter type         RULE_T      = leaf_rule#(),
    // Path-compressed trie: two set positions, pointer results and a
    // registered join stage
    parameter bit          COMPRESSED  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Old segment load
    input logic                  seq_build_load_valid,
    input logic [BUF_ADDR_W-1:0] seq_build_load_addr,
    input logic [    WORD_W-1:0] seq_build_load_data,

    // Stream control, held stable by the sequencer while busy
    input  logic                       seq_build_start,
    input  CFG_T                       seq_build_cfg,
    input  logic [CHUNK_POSITIONS-1:0] seq_build_heads_old,
    output logic                       build_seq_done,

    // Stream results
    output RESULT_T                                        build_seq_result,
    output logic    [CHUNK_POSITIONS-1:0]                  build_seq_heads_new,
    output logic    [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] build_seq_count_before,
    output logic    [   SPARSE_HEADS-1:0][     HEAD_W-1:0] build_seq_sparse_head,

    // New segment read-back
    input  logic                  seq_build_read_valid,
    input  logic [BUF_ADDR_W-1:0] seq_build_read_addr,
    output logic                  build_seq_read_valid,
    output logic [    WORD_W-1:0] build_seq_read_data,

    // Pointers in range for the cover engine
    output logic  build_cover_push_valid,
    output PUSH_T build_cover_push_ptr
);

  typedef LEAF_T [LEAVES_PER_WORD-1:0] word_t;

  // ===========================================================================
  // Position counter and old buffer request
  // ===========================================================================

  logic                  stream_valid_a;
  logic [    HEAD_W-1:0] stream_position_a;
  logic [    HEAD_W-1:0] stream_index_a;
  logic                  stream_valid_b;
  logic [    HEAD_W-1:0] stream_position_b;
  logic [           1:0] stream_lane_b;
  logic                  stream_valid_c;
  logic [    HEAD_W-1:0] stream_position_c;
  logic [           1:0] stream_lane_c;
  logic                  stream_more;
  logic [    HEAD_W-1:0] stream_position_next;
  logic [    HEAD_W-1:0] stream_index_next;

  logic                  old_req_en_q;
  logic                  old_req_write_q;
  logic [BUF_ADDR_W-1:0] old_req_addr_q;
  logic [    WORD_W-1:0] old_req_wdata_q;
  logic [    WORD_W-1:0] old_rdata;

  assign stream_more          = stream_valid_a && (stream_position_a != seq_build_cfg.last_position);
  assign stream_position_next = stream_position_a + 1'b1;
  assign stream_index_next    = stream_index_a + HEAD_W'(seq_build_heads_old[stream_position_next]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_a <= 1'b0;
      stream_valid_b <= 1'b0;
      stream_valid_c <= 1'b0;
    end else begin
      stream_valid_a <= seq_build_start || stream_more;
      stream_valid_b <= stream_valid_a;
      stream_valid_c <= stream_valid_b;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_build_start) begin
      stream_position_a <= '0;
      stream_index_a    <= '0;
    end else if (stream_more) begin
      stream_position_a <= stream_position_next;
      stream_index_a    <= stream_index_next;
    end
    stream_position_b <= stream_position_a;
    stream_lane_b     <= stream_index_a[1:0];
    stream_position_c <= stream_position_b;
    stream_lane_c     <= stream_lane_b;
  end

  // Old buffer request register, loads and stream reads never overlap. The
  // stream of an empty node skips the buffer, because it loaded no segment
  // and its old leaves read as empty.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_req_en_q    <= 1'b0;
      old_req_write_q <= 1'b0;
    end else begin
      old_req_en_q    <= seq_build_load_valid || ((seq_build_start || stream_more) && !seq_build_cfg.empty_node);
      old_req_write_q <= seq_build_load_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_build_load_valid) begin
      old_req_addr_q  <= seq_build_load_addr;
      old_req_wdata_q <= seq_build_load_data;
    end else if (seq_build_start) begin
      old_req_addr_q <= '0;
    end else if (stream_more) begin
      old_req_addr_q <= BUF_ADDR_W'(stream_index_next >> 2);
    end
  end

  // Two half-width banks keep each buffer in flops
  for (genvar bank = 0; bank < 2; bank++) begin : g_old_bank
    chn_ram_sp #(
        .DEPTH(BUF_WORDS),
        .WIDTH(WORD_W / 2)
    ) u_old_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_en   (old_req_en_q),
        .req_write(old_req_write_q),
        .req_addr (old_req_addr_q),
        .req_wdata(old_req_wdata_q[bank*WORD_W/2+:WORD_W/2]),
        .rsp_rdata(old_rdata[bank*WORD_W/2+:WORD_W/2])
    );
  end

  // ===========================================================================
  // Rule, stage c
  // ===========================================================================

  word_t        old_word_c;
  LEAF_T        old_leaf_c;
  LEAF_T        rule_leaf_c;
  LEAF_T        new_leaf_c;
  logic         in_range_c;
  logic         rule_c;
  logic         old_pointer_c;
  logic         last_c;
  logic         block_start_c;
  logic  [15:0] block_mask_c;

  assign old_word_c = word_t'(old_rdata);
  assign old_leaf_c = seq_build_cfg.empty_node ? '0 : old_word_c[stream_lane_c];
  assign in_range_c = (stream_position_c >= seq_build_cfg.range_low) && (stream_position_c <= seq_build_cfg.range_high);
  assign rule_c = (seq_build_cfg.op == BUILD_ADD) || (seq_build_cfg.op == BUILD_DELETE);
  assign old_pointer_c = old_leaf_c.kind[1];
  assign last_c = stream_position_c == seq_build_cfg.last_position;
  assign rule_leaf_c = in_range_c ? RULE_T::apply(seq_build_cfg, old_leaf_c) : old_leaf_c;

  // Equal neighbours join only inside one block of their own route
  assign block_mask_c = (16'd1 << (seq_build_cfg.level_top - new_leaf_c.data[NH_W+:ROUTE_LEN_W])) - 16'd1;
  assign block_start_c = (new_leaf_c.kind == LEAF_ROUTE) && ((16'(stream_position_c) & block_mask_c) == '0);

  // ===========================================================================
  // Pointer set and join stage
  // ===========================================================================

  logic                 stream_valid_j;
  logic    [HEAD_W-1:0] stream_position_j;
  LEAF_T                new_leaf_j;
  logic                 changed_j;
  logic                 last_j;
  logic                 block_start_j;
  logic                 new_pointer_j;
  logic                 head_j;
  RESULT_T              result_q;
  RESULT_T              result_join;
  RESULT_T              result_next;

  if (COMPRESSED) begin : g_compressed
    logic in_range_j;
    logic present_j;

    // Positions the sequencer sets whatever the rule gives
    always_comb begin
      new_leaf_c = rule_leaf_c;
      for (int unsigned k = 0; k < 2; k++) begin
        if (seq_build_cfg.set_valid[k] && (stream_position_c == seq_build_cfg.set_position[k])) begin
          new_leaf_c = seq_build_cfg.set_leaf[k];
        end
      end
    end

    // The rule and the set are registered, so the join and the leaf count
    // start a cycle of their own
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_valid_j <= 1'b0;
      end else begin
        stream_valid_j <= stream_valid_c;
      end
    end

    always_ff @(posedge clk) begin
      stream_position_j <= stream_position_c;
      new_leaf_j        <= new_leaf_c;
      in_range_j        <= rule_c && in_range_c;
      changed_j         <= new_leaf_c != old_leaf_c;
      present_j         <= in_range_c && RULE_T::present(seq_build_cfg, old_leaf_c);
      last_j            <= last_c;
      block_start_j     <= block_start_c;
    end

    // Route and pointer summary of the node
    always_comb begin
      result_next = result_join;
      if (RULE_T::holds(new_leaf_j)) begin
        result_next.routes = 1'b1;
      end
      if (new_pointer_j) begin
        result_next.pointer_leaf     = new_leaf_j;
        result_next.pointer_in_range = in_range_j;
        if (result_q.pointers != 2'd2) begin
          result_next.pointers = result_q.pointers + 1'b1;
        end
      end
      if (present_j) begin
        result_next.present = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      build_cover_push_ptr <= PUSH_T'(old_leaf_c);
    end
  end else begin : g_plain
    assign new_leaf_c        = rule_leaf_c;
    assign stream_valid_j    = stream_valid_c;
    assign stream_position_j = stream_position_c;
    assign new_leaf_j        = new_leaf_c;
    assign changed_j         = new_leaf_c != old_leaf_c;
    assign last_j            = last_c;
    assign block_start_j     = block_start_c;
    assign result_next       = result_join;

    always_ff @(posedge clk) begin
      build_cover_push_ptr <= PUSH_T'(old_leaf_c.data);
    end
  end

  // ===========================================================================
  // Join and packing
  // ===========================================================================

  logic  [POS_COUNT_W-1:0] count_q;
  logic  [POS_COUNT_W-1:0] count_next;
  LEAF_T                   previous_leaf_q;
  word_t                   pack_q;
  word_t                   pack_next;

  // Every pointer is an interval of its own
  assign new_pointer_j = new_leaf_j.kind[1];
  assign head_j = (stream_position_j == '0) || new_pointer_j || (new_leaf_j != previous_leaf_q) || block_start_j;
  assign count_next = count_q + POS_COUNT_W'(head_j);

  always_comb begin
    pack_next = pack_q;
    if (head_j) begin
      if (count_q[1:0] == 2'd0) begin
        pack_next = '0;
      end
      pack_next[count_q[1:0]] = new_leaf_j;
    end
  end

  always_comb begin
    result_join = result_q;
    if (changed_j) begin
      result_join.changed = 1'b1;
    end
    if (RULE_T::holds(new_leaf_j) || new_pointer_j) begin
      result_join.occupied = 1'b1;
    end
    result_join.count = count_next;
  end

  // ===========================================================================
  // Result registers
  // ===========================================================================

  logic [CHUNK_POSITIONS-1:0]                  heads_new_q;
  logic [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] count_before_q;
  logic [   SPARSE_HEADS-1:0][     HEAD_W-1:0] sparse_head_q;
  logic                                        done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q                 <= 1'b0;
      build_cover_push_valid <= 1'b0;
    end else begin
      done_q                 <= stream_valid_j && last_j;
      build_cover_push_valid <= stream_valid_c && in_range_c && old_pointer_c && rule_c;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_build_start) begin
      heads_new_q    <= '0;
      count_before_q <= '0;
      sparse_head_q  <= '0;
      count_q        <= '0;
      pack_q         <= '0;
      result_q       <= '0;
    end else if (stream_valid_j) begin
      heads_new_q[stream_position_j] <= head_j;
      count_q                        <= count_next;
      pack_q                         <= pack_next;
      previous_leaf_q                <= new_leaf_j;
      result_q                       <= result_next;
      if (stream_position_j[3:0] == 4'd0) begin
        count_before_q[stream_position_j[7:4]] <= count_q;
      end
      if (head_j && (count_q < POS_COUNT_W'(SPARSE_HEADS))) begin
        sparse_head_q[count_q[2:0]] <= stream_position_j;
      end
    end
  end

  assign build_seq_done         = done_q;
  assign build_seq_result       = result_q;
  assign build_seq_heads_new    = heads_new_q;
  assign build_seq_count_before = count_before_q;
  assign build_seq_sparse_head  = sparse_head_q;

  // ===========================================================================
  // New buffer
  // ===========================================================================

  logic                  new_req_en_q;
  logic                  new_req_write_q;
  logic [BUF_ADDR_W-1:0] new_req_addr_q;
  logic [    WORD_W-1:0] new_req_wdata_q;
  logic                  pack_write;
  logic [           2:0] read_valid_q;

  // Write each packed word when full and the partial word at the end
  assign pack_write = stream_valid_j && ((head_j && (count_q[1:0] == 2'd3)) || last_j);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      new_req_en_q    <= 1'b0;
      new_req_write_q <= 1'b0;
      read_valid_q    <= '0;
    end else begin
      new_req_en_q    <= pack_write || seq_build_read_valid;
      new_req_write_q <= pack_write;
      read_valid_q    <= {read_valid_q[1:0], seq_build_read_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (pack_write) begin
      new_req_addr_q  <= BUF_ADDR_W'((count_next - 1'b1) >> 2);
      new_req_wdata_q <= pack_next;
    end else if (seq_build_read_valid) begin
      new_req_addr_q <= seq_build_read_addr;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_new_bank
    chn_ram_sp #(
        .DEPTH(BUF_WORDS),
        .WIDTH(WORD_W / 2)
    ) u_new_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_en   (new_req_en_q),
        .req_write(new_req_write_q),
        .req_addr (new_req_addr_q),
        .req_wdata(new_req_wdata_q[bank*WORD_W/2+:WORD_W/2]),
        .rsp_rdata(build_seq_read_data[bank*WORD_W/2+:WORD_W/2])
    );
  end

  assign build_seq_read_valid = read_valid_q[2];

endmodule
