// =============================================================================
// chn_lpm6_merge_build.sv : streaming node builder with leaf buffers
// =============================================================================

module chn_lpm6_merge_build
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Old segment load
    input logic                      seq_build_load_valid,
    input logic [ M6_BUF_ADDR_W-1:0] seq_build_load_addr,
    input logic [M6_LEAF_WORD_W-1:0] seq_build_load_data,

    // Stream control, held stable by the sequencer while busy
    input  logic                             seq_build_start,
    input  m6_build_cfg_t                    seq_build_cfg,
    input  logic          [M6_POSITIONS-1:0] seq_build_heads_old,
    output logic                             build_seq_done,

    // Stream results
    output m6_build_result_t                                       build_seq_result,
    output logic             [   M6_POSITIONS-1:0]                 build_seq_heads_new,
    output logic             [M6_COUNT_GROUPS-1:0][M6_COUNT_W-1:0] build_seq_count_before,
    output logic             [   SPARSE_HEADS-1:0][    HEAD_W-1:0] build_seq_sparse_head,

    // New segment read-back
    input  logic                      seq_build_read_valid,
    input  logic [ M6_BUF_ADDR_W-1:0] seq_build_read_addr,
    output logic                      build_seq_read_valid,
    output logic [M6_LEAF_WORD_W-1:0] build_seq_read_data,

    // Old pointers in range, for the cover rewrite
    output logic     build_cover_push_valid,
    output l6_leaf_t build_cover_push_leaf
);

  // ===========================================================================
  // Position counter and old buffer request
  // ===========================================================================

  logic                      stream_valid_a;
  logic [        HEAD_W-1:0] stream_position_a;
  logic [        HEAD_W-1:0] stream_index_a;
  logic                      stream_valid_b;
  logic [        HEAD_W-1:0] stream_position_b;
  logic [               1:0] stream_lane_b;
  logic                      stream_valid_c;
  logic [        HEAD_W-1:0] stream_position_c;
  logic [               1:0] stream_lane_c;
  logic                      stream_more;
  logic [        HEAD_W-1:0] stream_position_next;
  logic [        HEAD_W-1:0] stream_index_next;

  logic                      old_req_en_q;
  logic                      old_req_write_q;
  logic [ M6_BUF_ADDR_W-1:0] old_req_addr_q;
  logic [M6_LEAF_WORD_W-1:0] old_req_wdata_q;
  logic [M6_LEAF_WORD_W-1:0] old_rdata;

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

  // Loads and stream reads never overlap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      old_req_en_q    <= 1'b0;
      old_req_write_q <= 1'b0;
    end else begin
      old_req_en_q    <= seq_build_load_valid || seq_build_start || stream_more;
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
      old_req_addr_q <= M6_BUF_ADDR_W'(stream_index_next >> 2);
    end
  end

  // Two half-width banks keep each buffer in flops
  for (genvar bank = 0; bank < 2; bank++) begin : g_old_bank
    chn_ram_sp #(
        .DEPTH(M6_BUF_WORDS),
        .WIDTH(M6_LEAF_WORD_W / 2)
    ) u_old_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_en   (old_req_en_q),
        .req_write(old_req_write_q),
        .req_addr (old_req_addr_q),
        .req_wdata(old_req_wdata_q[bank*M6_LEAF_WORD_W/2+:M6_LEAF_WORD_W/2]),
        .rsp_rdata(old_rdata[bank*M6_LEAF_WORD_W/2+:M6_LEAF_WORD_W/2])
    );
  end

  // ===========================================================================
  // Rule, pointer set and join, stage c
  // ===========================================================================

  l6_leaf_word_t                  old_word_c;
  l6_leaf_t                       old_leaf_c;
  l6_leaf_t                       rule_leaf_c;
  l6_leaf_t                       new_leaf_c;
  logic                           in_range_c;
  logic                           old_pointer_c;
  logic                           old_len_match_c;
  logic                           last_c;
  logic          [M6_COUNT_W-1:0] count_q;
  logic          [M6_COUNT_W-1:0] count_next;
  l6_leaf_t                       previous_leaf_q;
  l6_leaf_word_t                  pack_q;
  l6_leaf_word_t                  pack_next;

  assign old_word_c = l6_leaf_word_t'(old_rdata);
  assign old_leaf_c = seq_build_cfg.empty_node ? '0 : old_word_c[stream_lane_c];
  assign in_range_c = (seq_build_cfg.rule != M6_RULE_NONE) && (stream_position_c >= seq_build_cfg.range_low) &&
                      (stream_position_c <= seq_build_cfg.range_high);
  assign old_pointer_c = old_leaf_c.kind[1];
  assign old_len_match_c = (old_leaf_c.kind == LEAF_ROUTE) &&
                           (old_leaf_c.data[NH_W+:L6_LEN_W] == seq_build_cfg.route_len);
  assign last_c = stream_position_c == seq_build_cfg.last_position;

  always_comb begin
    rule_leaf_c = old_leaf_c;
    if (in_range_c) begin
      case (seq_build_cfg.rule)
        M6_RULE_ADD: begin
          if ((old_leaf_c.kind == LEAF_EMPTY) || ((old_leaf_c.kind == LEAF_ROUTE) &&
                                                  (old_leaf_c.data[NH_W+:L6_LEN_W] <= seq_build_cfg.route_len))) begin
            rule_leaf_c = seq_build_cfg.new_leaf;
          end
        end
        M6_RULE_DELETE: begin
          if (old_len_match_c) begin
            rule_leaf_c = seq_build_cfg.new_leaf;
          end
        end
        default: rule_leaf_c = old_leaf_c;
      endcase
    end
  end

  always_comb begin
    new_leaf_c = rule_leaf_c;
    for (int unsigned k = 0; k < 2; k++) begin
      if (seq_build_cfg.set_valid[k] && (stream_position_c == seq_build_cfg.set_position[k])) begin
        new_leaf_c = seq_build_cfg.set_leaf[k];
      end
    end
  end

  // ===========================================================================
  // Join and packing, stage d
  // ===========================================================================

  // The rule and the pointer set are registered, so the join and the leaf
  // count start a cycle of their own
  logic                  stream_valid_d;
  logic     [HEAD_W-1:0] stream_position_d;
  l6_leaf_t              new_leaf_d;
  logic                  in_range_d;
  logic                  changed_d;
  logic                  present_d;
  logic                  last_d;
  logic                  new_pointer_d;
  logic                  head_d;
  logic                  block_start_d;
  logic     [      15:0] block_mask_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_valid_d <= 1'b0;
    end else begin
      stream_valid_d <= stream_valid_c;
    end
  end

  always_ff @(posedge clk) begin
    stream_position_d <= stream_position_c;
    new_leaf_d        <= new_leaf_c;
    in_range_d        <= in_range_c;
    changed_d         <= new_leaf_c != old_leaf_c;
    present_d         <= in_range_c && old_len_match_c;
    last_d            <= last_c;
    block_start_d     <= (new_leaf_c.kind == LEAF_ROUTE) && ((16'(stream_position_c) & block_mask_c) == '0);
  end

  // Equal neighbours join only inside one block of their own route, and every
  // pointer is an interval of its own
  assign new_pointer_d = new_leaf_d.kind[1];
  assign block_mask_c = (16'd1 << (seq_build_cfg.level_top - new_leaf_c.data[NH_W+:L6_LEN_W])) - 16'd1;
  assign head_d = (stream_position_d == '0) || new_pointer_d || previous_leaf_q.kind[1] ||
                  (new_leaf_d != previous_leaf_q) ||
                  block_start_d;
  assign count_next = count_q + M6_COUNT_W'(head_d);

  always_comb begin
    pack_next = pack_q;
    if (head_d) begin
      if (count_q[1:0] == 2'd0) begin
        pack_next = '0;
      end
      pack_next[count_q[1:0]] = new_leaf_d;
    end
  end

  // ===========================================================================
  // Result registers
  // ===========================================================================

  logic             [   M6_POSITIONS-1:0]                 heads_new_q;
  logic             [M6_COUNT_GROUPS-1:0][M6_COUNT_W-1:0] count_before_q;
  logic             [   SPARSE_HEADS-1:0][    HEAD_W-1:0] sparse_head_q;
  m6_build_result_t                                       result_q;
  logic                                                   done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q                 <= 1'b0;
      build_cover_push_valid <= 1'b0;
    end else begin
      done_q                 <= stream_valid_d && last_d;
      build_cover_push_valid <= stream_valid_c && in_range_c && old_pointer_c;
    end
  end

  always_ff @(posedge clk) begin
    build_cover_push_leaf <= old_leaf_c;
    if (seq_build_start) begin
      heads_new_q     <= '0;
      count_before_q  <= '0;
      sparse_head_q   <= '0;
      count_q         <= '0;
      pack_q          <= '0;
      result_q        <= '0;
      previous_leaf_q <= '0;
    end else if (stream_valid_d) begin
      heads_new_q[stream_position_d] <= head_d;
      count_q                        <= count_next;
      pack_q                         <= pack_next;
      previous_leaf_q                <= new_leaf_d;
      if (stream_position_d[3:0] == 4'd0) begin
        count_before_q[stream_position_d[7:4]] <= count_q;
      end
      if (head_d && (count_q < M6_COUNT_W'(SPARSE_HEADS))) begin
        sparse_head_q[count_q[2:0]] <= stream_position_d;
      end
      if (changed_d) begin
        result_q.changed <= 1'b1;
      end
      if (new_leaf_d.kind != LEAF_EMPTY) begin
        result_q.occupied <= 1'b1;
      end
      if (new_leaf_d.kind == LEAF_ROUTE) begin
        result_q.routes <= 1'b1;
      end
      if (new_pointer_d) begin
        result_q.pointer_leaf     <= new_leaf_d;
        result_q.pointer_in_range <= in_range_d;
        if (result_q.pointers != 2'd2) begin
          result_q.pointers <= result_q.pointers + 1'b1;
        end
      end
      if (present_d) begin
        result_q.present <= 1'b1;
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

  logic                      new_req_en_q;
  logic                      new_req_write_q;
  logic [ M6_BUF_ADDR_W-1:0] new_req_addr_q;
  logic [M6_LEAF_WORD_W-1:0] new_req_wdata_q;
  logic                      pack_write;
  logic [               2:0] read_valid_q;

  // Each packed word is written when full, and the partial word at the end
  assign pack_write = stream_valid_d && ((head_d && (count_q[1:0] == 2'd3)) || last_d);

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
      new_req_addr_q  <= M6_BUF_ADDR_W'((count_next - 1'b1) >> 2);
      new_req_wdata_q <= pack_next;
    end else if (seq_build_read_valid) begin
      new_req_addr_q <= seq_build_read_addr;
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_new_bank
    chn_ram_sp #(
        .DEPTH(M6_BUF_WORDS),
        .WIDTH(M6_LEAF_WORD_W / 2)
    ) u_new_ram (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_en   (new_req_en_q),
        .req_write(new_req_write_q),
        .req_addr (new_req_addr_q),
        .req_wdata(new_req_wdata_q[bank*M6_LEAF_WORD_W/2+:M6_LEAF_WORD_W/2]),
        .rsp_rdata(build_seq_read_data[bank*M6_LEAF_WORD_W/2+:M6_LEAF_WORD_W/2])
    );
  end

  assign build_seq_read_valid = read_valid_q[2];

endmodule
