// =============================================================================
// chn_lpm6_merge_cover.sv : cover rewrite of the nodes below a route
// =============================================================================

module chn_lpm6_merge_cover
  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import chn_merge_pkg::*;
  import chn_lpm6_merge_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rule of the running entry
    input m6_build_cfg_t seq_cover_cfg,
    input logic          seq_cover_start,
    input logic          seq_cover_drop,
    input logic          token_cover_commit_ok,

    // Pointers in range from the builder
    input logic     build_cover_push_valid,
    input l6_leaf_t build_cover_push_leaf,

    // Request queues and read data
    output logic                                                cover_ramq_push_valid,
    output m6_access_t                                          cover_ramq_push,
    input  logic        [L6_NUM_RAMS-1:0][M6_QUEUE_COUNT_W-1:0] ramq_cover_count,
    input  l6_ram_rsp_t [L6_NUM_RAMS-1:0]                       ram_merge_rsp,

    output logic cover_seq_busy,
    output logic cover_seq_present
);

  localparam int unsigned ITEM_W = L6_STAGE_W + POOL_ADDR_W;

  // ===========================================================================
  // Pointer queue
  // ===========================================================================

  // Two banks of half the depth, filled and drained in turn, keep each array
  // under the synthesis memory limit while a whole chunk's pointers fit
  localparam int unsigned BANK_DEPTH = M6_COVER_DEPTH / 2;
  localparam int unsigned BANK_COUNT_W = $clog2(BANK_DEPTH + 1);

  logic                                       item_valid;
  logic                                       item_pop;
  logic        [ITEM_W-1:0]                   item_data;
  logic                                       push_bank_q;
  logic                                       pop_bank_q;
  logic        [       1:0]                   bank_valid;
  logic        [       1:0][      ITEM_W-1:0] bank_data;
  // verilator lint_off UNUSEDSIGNAL
  l6_pointer_t                                push_pointer;
  logic        [       1:0]                   bank_ready;
  logic        [       1:0][BANK_COUNT_W-1:0] bank_count;
  // verilator lint_on UNUSEDSIGNAL

  assign push_pointer = m6_leaf_pointer(build_cover_push_leaf);

  for (genvar bank = 0; bank < 2; bank++) begin : g_items
    chn_fifo #(
        .WIDTH(ITEM_W),
        .DEPTH(BANK_DEPTH)
    ) u_items (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(build_cover_push_valid && (push_bank_q == 1'(bank))),
        .push_ready(bank_ready[bank]),
        .push_data ({push_pointer.stage, push_pointer.addr}),
        .pop_valid (bank_valid[bank]),
        .pop_ready (item_pop && (pop_bank_q == 1'(bank))),
        .pop_data  (bank_data[bank]),
        .count     (bank_count[bank])
    );
  end

  assign item_valid = bank_valid[pop_bank_q];
  assign item_data  = bank_data[pop_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_bank_q <= 1'b0;
      pop_bank_q  <= 1'b0;
    end else begin
      if (build_cover_push_valid) begin
        push_bank_q <= !push_bank_q;
      end
      if (item_pop) begin
        pop_bank_q <= !pop_bank_q;
      end
    end
  end

  // ===========================================================================
  // Read, rule and write of one cover at a time
  // ===========================================================================

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_READ,
    ST_WAIT,
    ST_WRITE
  } state_e;

  state_e                           state_q;
  logic                             running_q;
  logic                             drop_q;
  l6_ram_t                          ram_q;
  logic           [POOL_ADDR_W-1:0] addr_q;
  l6_cover_word_t                   word_q;
  l6_ram_t                          ram;
  logic                             room;
  l6_cover_word_t                   read_word;
  l6_cover_word_t                   rule_word;
  l6_leaf_t                         read_leaf;
  l6_leaf_t                         rule_leaf;
  logic                             rule_present;

  assign ram          = ram_q;
  assign room         = ramq_cover_count[ram] < M6_QUEUE_COUNT_W'(M6_QUEUE_DEPTH);
  assign read_word    = l6_cover_word_t'(ram_merge_rsp[ram].rdata[L6_COVER_W-1:0]);
  assign item_pop     = (state_q == ST_IDLE) && running_q && item_valid;

  // The builder's leaf rule, on the cover as a leaf
  assign read_leaf    = m6_cover_leaf(m6_word_cover(read_word));
  assign rule_present = m6_mark_rule::present(seq_cover_cfg, read_leaf);
  assign rule_leaf    = m6_mark_rule::apply(seq_cover_cfg, read_leaf);
  assign rule_word    = m6_cover_word(read_word.path, m6_leaf_cover(rule_leaf));

  always_comb begin
    cover_ramq_push_valid = 1'b0;
    cover_ramq_push       = '0;
    if ((state_q == ST_READ) && room) begin
      cover_ramq_push_valid = 1'b1;
      cover_ramq_push       = '{write: 1'b0, ram: ram, addr: addr_q, data: '0};
    end else if ((state_q == ST_WRITE) && room && token_cover_commit_ok) begin
      cover_ramq_push_valid = 1'b1;
      cover_ramq_push       = '{write: 1'b1, ram: ram, addr: addr_q, data: L6_RAM_DATA_W'(word_q)};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_IDLE;
      running_q         <= 1'b0;
      drop_q            <= 1'b0;
      ram_q             <= '0;
      addr_q            <= '0;
      word_q            <= '0;
      cover_seq_present <= 1'b0;
    end else begin
      if (seq_cover_start) begin
        running_q         <= 1'b1;
        drop_q            <= seq_cover_drop;
        cover_seq_present <= 1'b0;
      end
      case (state_q)
        ST_IDLE: begin
          if (item_pop) begin
            ram_q   <= m6_ram_cover(item_data[ITEM_W-1-:L6_STAGE_W]);
            addr_q  <= item_data[POOL_ADDR_W-1:0];
            state_q <= drop_q ? ST_IDLE : ST_READ;
          end else if (running_q && !seq_cover_start) begin
            running_q <= 1'b0;
          end
        end
        ST_READ: begin
          if (room) begin
            state_q <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (ram_merge_rsp[ram].valid) begin
            word_q <= rule_word;
            if (rule_present) begin
              cover_seq_present <= 1'b1;
            end
            state_q <= (rule_word != read_word) ? ST_WRITE : ST_IDLE;
          end
        end
        ST_WRITE: begin
          if (room && token_cover_commit_ok) begin
            state_q <= ST_IDLE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign cover_seq_busy = running_q || (state_q != ST_IDLE);

endmodule
