// =============================================================================
// chn_merge_build.sv : streaming node builder with leaf buffers
// =============================================================================

module chn_merge_build
  import chn_pkg::*;
  import chn_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Old segment load
    input logic                   seq_build_load_valid,
    input logic [ BUF_ADDR_W-1:0] seq_build_load_addr,
    input logic [LEAF_WORD_W-1:0] seq_build_load_data,

    // Stream control, held stable by the sequencer while busy
    input  logic                             seq_build_start,
    input  build_cfg_t                       seq_build_cfg,
    input  logic       [CHUNK_POSITIONS-1:0] seq_build_heads_old,
    output logic                             build_seq_done,

    // Stream results
    output build_result_t                                        build_seq_result,
    output logic          [CHUNK_POSITIONS-1:0]                  build_seq_heads_new,
    output logic          [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] build_seq_count_before,
    output logic          [   SPARSE_HEADS-1:0][     HEAD_W-1:0] build_seq_sparse_head,

    // New segment read-back
    input  logic                   seq_build_read_valid,
    input  logic [ BUF_ADDR_W-1:0] seq_build_read_addr,
    output logic                   build_seq_read_valid,
    output logic [LEAF_WORD_W-1:0] build_seq_read_data,

    // Pointers in range for the cover engine
    output logic                   build_cover_push_valid,
    output logic [POOL_ADDR_W-1:0] build_cover_push_ptr
);

  // ===========================================================================
  // Position counter and old buffer request
  // ===========================================================================

  logic                   stream_valid_a;
  logic [     HEAD_W-1:0] stream_position_a;
  logic [     HEAD_W-1:0] stream_index_a;
  logic                   stream_valid_b;
  logic [     HEAD_W-1:0] stream_position_b;
  logic [            1:0] stream_lane_b;
  logic                   stream_valid_c;
  logic [     HEAD_W-1:0] stream_position_c;
  logic [            1:0] stream_lane_c;
  logic                   stream_more;
  logic [     HEAD_W-1:0] stream_position_next;
  logic [     HEAD_W-1:0] stream_index_next;

  logic                   old_req_en_q;
  logic                   old_req_write_q;
  logic [ BUF_ADDR_W-1:0] old_req_addr_q;
  logic [LEAF_WORD_W-1:0] old_req_wdata_q;
  logic [LEAF_WORD_W-1:0] old_rdata;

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
        .WIDTH(LEAF_WORD_W / 2)
    ) u_old_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_en   (old_req_en_q),
        .req_write(old_req_write_q),
        .req_addr (old_req_addr_q),
        .req_wdata(old_req_wdata_q[bank*LEAF_WORD_W/2+:LEAF_WORD_W/2]),
        .rsp_rdata(old_rdata[bank*LEAF_WORD_W/2+:LEAF_WORD_W/2])
    );
  end

  // ===========================================================================
  // Rule and join, stage c
  // ===========================================================================

  leaf_word_t                   old_word_c;
  leaf_t                        old_leaf_c;
  leaf_t                        new_leaf_c;
  logic                         in_range_c;
  logic                         old_pointer_c;
  logic                         new_pointer_c;
  logic                         head_c;
  logic                         last_c;
  logic       [           15:0] block_mask_c;
  logic       [POS_COUNT_W-1:0] count_q;
  logic       [POS_COUNT_W-1:0] count_next;
  leaf_t                        previous_leaf_q;
  leaf_word_t                   pack_q;
  leaf_word_t                   pack_next;

  assign old_word_c = leaf_word_t'(old_rdata);
  assign old_leaf_c = seq_build_cfg.empty_node ? '0 : old_word_c[stream_lane_c];
  assign in_range_c = (stream_position_c >= seq_build_cfg.range_low) && (stream_position_c <= seq_build_cfg.range_high);
  assign old_pointer_c = old_leaf_c.kind[1];
  assign last_c = stream_position_c == seq_build_cfg.last_position;

  always_comb begin
    new_leaf_c = old_leaf_c;
    if (in_range_c) begin
      case (seq_build_cfg.op)
        BUILD_ADD: begin
          if ((old_leaf_c.kind == LEAF_EMPTY) ||
              ((old_leaf_c.kind == LEAF_ROUTE) && (old_leaf_c.data[NH_W+:LEN_W] <= seq_build_cfg.route_len))) begin
            new_leaf_c = seq_build_cfg.new_leaf;
          end
        end
        BUILD_DELETE: begin
          if ((old_leaf_c.kind == LEAF_ROUTE) && (old_leaf_c.data[NH_W+:LEN_W] == seq_build_cfg.route_len)) begin
            new_leaf_c = seq_build_cfg.new_leaf;
          end
        end
        BUILD_SET: new_leaf_c = seq_build_cfg.new_leaf;
        default:   new_leaf_c = old_leaf_c;
      endcase
    end
  end

  // Equal neighbours join only inside one block of their own route
  assign new_pointer_c = new_leaf_c.kind[1];
  assign block_mask_c = (16'd1 << (seq_build_cfg.level_top - new_leaf_c.data[NH_W+:LEN_W])) - 16'd1;
  assign head_c        = (stream_position_c == '0) || new_pointer_c || (new_leaf_c != previous_leaf_q) ||
                         ((new_leaf_c.kind == LEAF_ROUTE) && ((16'(stream_position_c) & block_mask_c) == '0));
  assign count_next = count_q + POS_COUNT_W'(head_c);

  always_comb begin
    pack_next = pack_q;
    if (head_c) begin
      if (count_q[1:0] == 2'd0) begin
        pack_next = '0;
      end
      pack_next[count_q[1:0]] = new_leaf_c;
    end
  end

  // ===========================================================================
  // Result registers
  // ===========================================================================

  logic          [CHUNK_POSITIONS-1:0]                  heads_new_q;
  logic          [   COUNT_GROUPS-1:0][POS_COUNT_W-1:0] count_before_q;
  logic          [   SPARSE_HEADS-1:0][     HEAD_W-1:0] sparse_head_q;
  build_result_t                                        result_q;
  logic                                                 done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q                 <= 1'b0;
      build_cover_push_valid <= 1'b0;
    end else begin
      done_q <= stream_valid_c && last_c;
      build_cover_push_valid <= stream_valid_c && in_range_c && old_pointer_c &&
                                ((seq_build_cfg.op == BUILD_ADD) || (seq_build_cfg.op == BUILD_DELETE));
    end
  end

  always_ff @(posedge clk) begin
    build_cover_push_ptr <= POOL_ADDR_W'(old_leaf_c.data);
    if (seq_build_start) begin
      heads_new_q    <= '0;
      count_before_q <= '0;
      sparse_head_q  <= '0;
      count_q        <= '0;
      pack_q         <= '0;
      result_q       <= '0;
    end else if (stream_valid_c) begin
      heads_new_q[stream_position_c] <= head_c;
      count_q                        <= count_next;
      pack_q                         <= pack_next;
      previous_leaf_q                <= new_leaf_c;
      if (stream_position_c[3:0] == 4'd0) begin
        count_before_q[stream_position_c[7:4]] <= count_q;
      end
      if (head_c && (count_q < POS_COUNT_W'(SPARSE_HEADS))) begin
        sparse_head_q[count_q[2:0]] <= stream_position_c;
      end
      if (new_leaf_c != old_leaf_c) begin
        result_q.changed <= 1'b1;
      end
      if (new_leaf_c.kind != LEAF_EMPTY) begin
        result_q.occupied <= 1'b1;
      end
      result_q.count <= count_next;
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

  logic                   new_req_en_q;
  logic                   new_req_write_q;
  logic [ BUF_ADDR_W-1:0] new_req_addr_q;
  logic [LEAF_WORD_W-1:0] new_req_wdata_q;
  logic                   pack_write;
  logic [            2:0] read_valid_q;

  // Write each packed word when full and the partial word at the end
  assign pack_write = stream_valid_c && ((head_c && (count_q[1:0] == 2'd3)) || last_c);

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
        .WIDTH(LEAF_WORD_W / 2)
    ) u_new_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_en   (new_req_en_q),
        .req_write(new_req_write_q),
        .req_addr (new_req_addr_q),
        .req_wdata(new_req_wdata_q[bank*LEAF_WORD_W/2+:LEAF_WORD_W/2]),
        .rsp_rdata(build_seq_read_data[bank*LEAF_WORD_W/2+:LEAF_WORD_W/2])
    );
  end

  assign build_seq_read_valid = read_valid_q[2];

endmodule
