// =============================================================================
// chn_lpm6_merge_node.sv : node reads, position and path compare
// =============================================================================

module chn_lpm6_merge_node
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Node on the walk and the entry's prefix
    input logic           [ L6_STAGE_W-1:0] seq_node_stage,
    // verilator lint_off UNUSEDSIGNAL
    input l6_cover_word_t                   seq_node_cover,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [  L6_ADDR_W-1:0] seq_node_prefix,
    input logic           [ L6_STAGE_W-1:0] seq_node_route_stage,
    input m6_seq_state_e                    seq_node_state,
    input logic                             seq_node_dense,
    input logic           [POOL_ADDR_W-1:0] seq_node_addr,
    input logic           [POOL_ADDR_W-1:0] seq_node_group_addr,
    input logic           [POOL_ADDR_W-1:0] seq_node_base,
    input logic           [POOL_ADDR_W-1:0] seq_node_leaf_addr,
    input logic           [      VRF_W-1:0] seq_node_vrf,
    input logic           [POS_COUNT_W-1:0] seq_node_push_count,
    input logic                             seq_node_cover_sent,
    input logic           [POS_COUNT_W-1:0] seq_node_old_words,

    // Reads of the walk and of the child cover
    input  logic                                               commit_node_read_valid,
    input  m6_access_t                                         commit_node_read,
    input  logic       [L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_node_count,
    output logic                                               node_ramq_push_valid,
    output m6_access_t                                         node_ramq_push,
    output logic                                               node_seq_header_issue,
    output logic                                               node_seq_cover_issue,

    // RAMs of the node's stage
    output l6_ram_t node_seq_header_ram,
    output l6_ram_t node_seq_cover_ram,
    output l6_ram_t node_seq_leaf_ram,
    output logic    node_seq_rams_ready,

    // Position in the node and the first byte where the paths part
    output logic [    HEAD_W-1:0] node_seq_position,
    output logic                  node_seq_path_differs,
    output logic [L6_STAGE_W-1:0] node_seq_differ_byte
);

  // ===========================================================================
  // RAM numbers
  // ===========================================================================

  // RAM numbers follow the node's stage a cycle later, off the queue push
  // path, and requests wait for them
  logic                  node_group;
  logic [L6_STAGE_W-1:0] ram_stage_q;
  logic                  rams_ready;

  assign node_group = seq_node_stage == L6_STAGE_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_stage_q         <= '0;
      node_seq_header_ram <= '0;
      node_seq_cover_ram  <= '0;
      node_seq_leaf_ram   <= '0;
    end else begin
      ram_stage_q         <= seq_node_stage;
      node_seq_header_ram <= m6_ram_header(seq_node_stage);
      node_seq_cover_ram  <= m6_ram_cover(seq_node_stage);
      node_seq_leaf_ram   <= m6_ram_leaf(seq_node_stage);
    end
  end

  assign rams_ready = ram_stage_q == seq_node_stage;
  assign node_seq_rams_ready = rams_ready;

  // The position is registered while the header words arrive, off the decode path
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_seq_position <= '0;
    end else if (seq_node_state == SEQ_HEADER_WAIT) begin
      node_seq_position <= m6_position(seq_node_prefix, seq_node_stage);
    end
  end

  // ===========================================================================
  // Path compare against the prefix
  // ===========================================================================

  // First byte above min(node stage, route stage) where the node's path and
  // the prefix differ
  logic [L6_STAGE_W-1:0] limit;
  logic                  path_differs_now;
  logic [L6_STAGE_W-1:0] differ_byte_now;

  assign limit = (seq_node_stage < seq_node_route_stage) ? seq_node_stage : seq_node_route_stage;

  always_comb begin
    path_differs_now = 1'b0;
    differ_byte_now  = '0;
    for (int b = L6_STAGES - 1; b >= 0; b--) begin
      if ((L6_STAGE_W'(b) < limit) &&
          (seq_node_cover.path[L6_PATH_W-1-8*b-:8] != seq_node_prefix[L6_ADDR_W-1-8*b-:8])) begin
        path_differs_now = 1'b1;
        differ_byte_now  = L6_STAGE_W'(b);
      end
    end
  end

  // The compare is registered. The cover word lands at least a cycle before
  // the node is decoded, so the decode sees the compare of its own path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_seq_path_differs <= 1'b0;
      node_seq_differ_byte  <= '0;
    end else begin
      node_seq_path_differs <= path_differs_now;
      node_seq_differ_byte  <= differ_byte_now;
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  logic header_room;
  logic cover_room;
  logic [2:0] header_words;
  logic [POOL_ADDR_W-1:0] header_addr;

  assign header_words = (!node_group && seq_node_dense) ? 3'd4 : 3'd1;

  // Blocks are aligned to their size, so a word offset is ORed in
  assign header_addr = node_group ? seq_node_group_addr : (seq_node_addr | POOL_ADDR_W'(seq_node_push_count[1:0]));

  assign header_room = ramq_node_count[node_seq_header_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH);
  assign cover_room = ramq_node_count[node_seq_cover_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH);
  assign node_seq_header_issue = (seq_node_state == SEQ_HEADER_READ) && rams_ready &&
                                 (seq_node_push_count != POS_COUNT_W'(header_words)) && header_room;
  assign node_seq_cover_issue = (seq_node_state == SEQ_HEADER_READ) && rams_ready && !node_group &&
                                !seq_node_cover_sent && !node_seq_header_issue && cover_room;

  always_comb begin
    node_ramq_push_valid = 1'b0;
    node_ramq_push       = '0;
    case (seq_node_state)
      SEQ_DEF_READ: begin
        node_ramq_push_valid = ramq_node_count[L6_RAM_DEF] == '0;
        node_ramq_push.ram   = l6_ram_t'(L6_RAM_DEF);
        node_ramq_push.addr  = POOL_ADDR_W'(seq_node_vrf);
      end
      SEQ_HEADER_READ: begin
        node_ramq_push_valid = node_seq_header_issue || node_seq_cover_issue;
        node_ramq_push.ram   = node_seq_header_issue ? node_seq_header_ram : node_seq_cover_ram;
        node_ramq_push.addr  = node_seq_header_issue ? header_addr : seq_node_addr;
      end
      SEQ_LEAF_READ: begin
        node_ramq_push_valid = rams_ready && (ramq_node_count[node_seq_leaf_ram] == '0);
        node_ramq_push.ram   = node_seq_leaf_ram;
        node_ramq_push.addr  = seq_node_leaf_addr;
      end
      SEQ_SEGMENT: begin
        node_ramq_push_valid = rams_ready && (seq_node_push_count != seq_node_old_words) &&
                              (ramq_node_count[node_seq_leaf_ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH));
        node_ramq_push.ram = node_seq_leaf_ram;
        node_ramq_push.addr = seq_node_base | POOL_ADDR_W'(seq_node_push_count);
      end
      SEQ_CHILD_READ: begin
        node_ramq_push_valid = commit_node_read_valid;
        node_ramq_push       = commit_node_read;
      end
      default: ;
    endcase
  end

endmodule
