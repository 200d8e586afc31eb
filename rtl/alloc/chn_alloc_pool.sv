// =============================================================================
// chn_alloc_pool.sv : buddy allocator of one pool with VRF pages
// =============================================================================

module chn_alloc_pool
  import chn_pkg::*;
#(
    parameter int unsigned WORDS          = 1024,
    parameter int unsigned TOP_CLASS      = 6,
    parameter int unsigned NUM_VRF        = 16,
    parameter int unsigned RESERVED_PAGES = 0,
    parameter int unsigned BLOCK_ADDR_W   = $clog2(WORDS),
    parameter int unsigned PAGE_COUNT_W   = $clog2((WORDS >> TOP_CLASS) + 1),
    parameter int unsigned VRF_IDX_W      = (NUM_VRF > 1) ? $clog2(NUM_VRF) : 1
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Operation start, one at a time while idle
    output logic                           idle,
    output logic                           can_alloc,
    input  logic                           alloc_start,
    input  logic        [   VRF_IDX_W-1:0] alloc_vrf,
    input  logic        [     CLASS_W-1:0] alloc_class,
    input  alloc_mode_e                    alloc_mode,
    input  logic                           free_start,
    input  logic        [   VRF_IDX_W-1:0] free_vrf,
    input  logic        [     CLASS_W-1:0] free_class,
    input  logic        [BLOCK_ADDR_W-1:0] free_addr,

    // Hold refill by a whole page of this VRF coming back
    input  logic                 credit_valid,
    input  logic [VRF_IDX_W-1:0] credit_vrf,
    output logic                 credit,

    // Allocation result
    output logic                    rsp_valid,
    output logic [BLOCK_ADDR_W-1:0] rsp_addr,
    output logic                    rsp_page,
    output logic                    rsp_lent,

    // Merge reserve, and no count left to settle
    output logic lent,
    output logic settled,

    // Accounting
    output logic [     NUM_VRF-1:0]                   hold_take,
    output logic [     NUM_VRF-1:0]                   hold_give,
    output logic [     NUM_VRF-1:0][PAGE_COUNT_W-1:0] owned_pages,
    output logic [PAGE_COUNT_W-1:0]                   free_pages,
    output logic [     WORDS_W-1:0]                   live_words
);

  // ===========================================================================
  // Geometry
  // ===========================================================================

  localparam int unsigned PAGE_WORDS = 1 << TOP_CLASS;
  localparam int unsigned PAGES = WORDS / PAGE_WORDS;
  localparam int unsigned USABLE_PAGES = PAGES - RESERVED_PAGES;
  localparam int unsigned RESERVE_BASE = RESERVED_PAGES * PAGE_WORDS;
  localparam int unsigned SHARED_BASE = RESERVE_BASE + PAGE_WORDS;
  localparam int unsigned LIST_CLASSES = TOP_CLASS;
  localparam int unsigned LIST_IDX_W = (LIST_CLASSES > 1) ? $clog2(LIST_CLASSES) : 1;

  if (WORDS % PAGE_WORDS != 0 || PAGES < RESERVED_PAGES + 2 || (1 << BLOCK_ADDR_W) != WORDS) begin : g_bad_geometry
    $error("chn_alloc_pool: WORDS must be a power of two holding the reserve and one shared page");
  end

  // Block state at each block start, the free-list successor included
  typedef struct packed {
    logic                    free;
    logic [CLASS_W-1:0]      size_class;
    logic                    next_valid;
    logic [BLOCK_ADDR_W-1:0] next;
  } node_t;

  localparam int unsigned NODE_W = $bits(node_t);

  typedef enum logic [3:0] {
    ST_INIT,
    ST_IDLE,
    ST_POP_WAIT,
    ST_POP_DATA,
    ST_SPLIT,
    ST_MARK,
    ST_FREE_LOOK,
    ST_FREE_WAIT,
    ST_FREE_DATA,
    ST_FREE_PAGE
  } state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  state_e                                                        state_q;
  logic                                                          wait_q;
  logic                                                          buddy_is_head_q;
  logic   [BLOCK_ADDR_W-1:0]                                     init_addr_q;

  logic   [     NUM_VRF-1:0][LIST_CLASSES-1:0][BLOCK_ADDR_W-1:0] head_q;
  logic   [     NUM_VRF-1:0][LIST_CLASSES-1:0]                   head_valid_q;
  logic   [BLOCK_ADDR_W-1:0]                                     page_head_q;
  logic                                                          page_head_valid_q;

  // The reserve page is home or lent to one VRF for a block of one class
  logic   [BLOCK_ADDR_W-1:0]                                     reserve_addr_q;
  logic                                                          reserve_home_q;
  logic   [   VRF_IDX_W-1:0]                                     lent_vrf_q;
  logic   [     CLASS_W-1:0]                                     lent_class_q;

  logic   [   VRF_IDX_W-1:0]                                     op_vrf_q;
  logic   [     CLASS_W-1:0]                                     want_class_q;
  logic   [     CLASS_W-1:0]                                     cur_class_q;
  logic   [BLOCK_ADDR_W-1:0]                                     block_q;
  logic                                                          op_page_q;
  logic                                                          op_lent_q;
  logic                                                          adopt_q;

  logic   [     NUM_VRF-1:0][PAGE_COUNT_W-1:0]                   owned_q;
  logic   [PAGE_COUNT_W-1:0]                                     free_pages_q;
  logic   [     WORDS_W-1:0]                                     live_q;
  logic                                                          rsp_valid_q;

  // RAM requests, registered as the wrapper requires
  logic                                                          node_req_en_q;
  logic                                                          node_req_write_q;
  logic   [BLOCK_ADDR_W-1:0]                                     node_req_addr_q;
  node_t                                                         node_req_wdata_q;
  node_t                                                         node_rdata;
  logic                                                          prev_req_en_q;
  logic                                                          prev_req_write_q;
  logic   [BLOCK_ADDR_W-1:0]                                     prev_req_addr_q;
  logic   [BLOCK_ADDR_W-1:0]                                     prev_req_wdata_q;
  logic   [BLOCK_ADDR_W-1:0]                                     prev_rdata;

  // ===========================================================================
  // Source class of an allocation
  // ===========================================================================

  logic   [     CLASS_W-1:0]                                     alloc_want;
  logic   [     CLASS_W-1:0]                                     alloc_source;
  logic                                                          alloc_from_list;
  logic                                                          alloc_take;
  logic                                                          alloc_lend;

  assign alloc_want = (alloc_class > CLASS_W'(TOP_CLASS)) ? CLASS_W'(TOP_CLASS) : alloc_class;

  // Smallest listed class that fits, else a whole page
  always_comb begin
    alloc_source    = CLASS_W'(TOP_CLASS);
    alloc_from_list = 1'b0;
    for (int size = LIST_CLASSES - 1; size >= 0; size--) begin
      if (CLASS_W'(size) >= alloc_want && head_valid_q[alloc_vrf][size]) begin
        alloc_source    = CLASS_W'(size);
        alloc_from_list = 1'b1;
      end
    end
  end

  // Past the VRF's own lists, a held page or the reserve, by mode
  assign alloc_take = !alloc_from_list && (alloc_mode == ALLOC_HOLD) && page_head_valid_q;
  assign alloc_lend = !alloc_from_list && (alloc_mode == ALLOC_RESERVE) && reserve_home_q;
  assign can_alloc  = alloc_from_list || alloc_take || alloc_lend;

  // A free inside the lent page can only be the lent block
  logic [BLOCK_ADDR_W-TOP_CLASS-1:0] free_page;
  logic [BLOCK_ADDR_W-TOP_CLASS-1:0] reserve_page;
  logic                              free_in_lent;
  logic                              swap_reserve;

  assign free_page    = free_addr[BLOCK_ADDR_W-1:TOP_CLASS];
  assign reserve_page = reserve_addr_q[BLOCK_ADDR_W-1:TOP_CLASS];
  assign free_in_lent = !reserve_home_q && (free_page == reserve_page);
  assign swap_reserve = !reserve_home_q && (op_vrf_q == lent_vrf_q);

  // ===========================================================================
  // Operation sequencer
  // ===========================================================================

  logic [     CLASS_W-1:0] split_class;
  logic [BLOCK_ADDR_W-1:0] split_buddy;
  logic [BLOCK_ADDR_W-1:0] free_buddy;
  logic [BLOCK_ADDR_W-1:0] free_class_words;
  logic                    buddy_joins;
  logic [     CLASS_W-1:0] free_want;

  logic [  LIST_IDX_W-1:0] cur_list;
  logic [  LIST_IDX_W-1:0] split_list;
  logic [  LIST_IDX_W-1:0] source_list;

  assign cur_list         = cur_class_q[LIST_IDX_W-1:0];
  assign split_list       = split_class[LIST_IDX_W-1:0];
  assign source_list      = alloc_source[LIST_IDX_W-1:0];
  assign split_class      = cur_class_q - 1'b1;
  assign split_buddy      = block_q | (BLOCK_ADDR_W'(1) << split_class);
  assign free_class_words = BLOCK_ADDR_W'(1) << cur_class_q;
  assign free_buddy       = block_q ^ free_class_words;
  assign buddy_joins      = node_rdata.free && (node_rdata.size_class == cur_class_q);
  assign free_want        = (free_class > CLASS_W'(TOP_CLASS)) ? CLASS_W'(TOP_CLASS) : free_class;

  // Heads are read through a guard, because a list index can name a class
  // at or above the top one
  logic [BLOCK_ADDR_W-1:0] source_head;
  logic [BLOCK_ADDR_W-1:0] cur_head;
  logic                    cur_head_valid;
  logic [BLOCK_ADDR_W-1:0] split_head;
  logic                    split_head_valid;

  always_comb begin
    source_head      = '0;
    cur_head         = '0;
    cur_head_valid   = 1'b0;
    split_head       = '0;
    split_head_valid = 1'b0;
    for (int size = 0; size < LIST_CLASSES; size++) begin
      if (source_list == LIST_IDX_W'(size)) begin
        source_head = head_q[alloc_vrf][size];
      end
      if (cur_list == LIST_IDX_W'(size)) begin
        cur_head       = head_q[op_vrf_q][size];
        cur_head_valid = head_valid_q[op_vrf_q][size];
      end
      if (split_list == LIST_IDX_W'(size)) begin
        split_head       = head_q[op_vrf_q][size];
        split_head_valid = head_valid_q[op_vrf_q][size];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q           <= ST_INIT;
      wait_q            <= 1'b0;
      buddy_is_head_q   <= 1'b0;
      init_addr_q       <= BLOCK_ADDR_W'(SHARED_BASE);
      head_q            <= '0;
      head_valid_q      <= '0;
      page_head_q       <= BLOCK_ADDR_W'(SHARED_BASE);
      page_head_valid_q <= 1'b1;
      reserve_addr_q    <= BLOCK_ADDR_W'(RESERVE_BASE);
      reserve_home_q    <= 1'b1;
      lent_vrf_q        <= '0;
      lent_class_q      <= '0;
      op_vrf_q          <= '0;
      want_class_q      <= '0;
      cur_class_q       <= '0;
      block_q           <= '0;
      op_page_q         <= 1'b0;
      op_lent_q         <= 1'b0;
      adopt_q           <= 1'b0;
      rsp_valid_q       <= 1'b0;
      node_req_en_q     <= 1'b0;
      node_req_write_q  <= 1'b0;
      node_req_addr_q   <= '0;
      node_req_wdata_q  <= '0;
      prev_req_en_q     <= 1'b0;
      prev_req_write_q  <= 1'b0;
      prev_req_addr_q   <= '0;
      prev_req_wdata_q  <= '0;
    end else begin
      node_req_en_q <= 1'b0;
      prev_req_en_q <= 1'b0;
      rsp_valid_q   <= 1'b0;

      case (state_q)

        // Chain every usable page but the reserve into the shared page list
        ST_INIT: begin
          node_req_en_q               <= 1'b1;
          node_req_write_q            <= 1'b1;
          node_req_addr_q             <= init_addr_q;
          node_req_wdata_q.free       <= 1'b1;
          node_req_wdata_q.size_class <= CLASS_W'(TOP_CLASS);
          node_req_wdata_q.next       <= init_addr_q + BLOCK_ADDR_W'(PAGE_WORDS);
          node_req_wdata_q.next_valid <= (init_addr_q != BLOCK_ADDR_W'(WORDS - PAGE_WORDS));
          init_addr_q                 <= init_addr_q + BLOCK_ADDR_W'(PAGE_WORDS);
          if (init_addr_q == BLOCK_ADDR_W'(WORDS - PAGE_WORDS)) begin
            state_q <= ST_IDLE;
          end
        end

        ST_IDLE: begin
          adopt_q <= 1'b0;
          if (alloc_start && alloc_lend) begin
            // The halves of the reserve page stay off every list
            op_vrf_q       <= alloc_vrf;
            want_class_q   <= alloc_want;
            block_q        <= reserve_addr_q;
            op_page_q      <= 1'b0;
            op_lent_q      <= 1'b1;
            reserve_home_q <= 1'b0;
            lent_vrf_q     <= alloc_vrf;
            lent_class_q   <= alloc_want;
            state_q        <= ST_MARK;
          end else if (alloc_start) begin
            op_vrf_q         <= alloc_vrf;
            want_class_q     <= alloc_want;
            cur_class_q      <= alloc_source;
            block_q          <= alloc_from_list ? source_head : page_head_q;
            op_page_q        <= alloc_take;
            op_lent_q        <= 1'b0;
            node_req_en_q    <= 1'b1;
            node_req_write_q <= 1'b0;
            node_req_addr_q  <= alloc_from_list ? source_head : page_head_q;
            wait_q           <= 1'b0;
            state_q          <= ST_POP_WAIT;
          end else if (free_start && free_in_lent) begin
            // The lent block comes back, so the reserve is whole again
            want_class_q   <= free_want;
            reserve_home_q <= 1'b1;
          end else if (free_start) begin
            op_vrf_q     <= free_vrf;
            want_class_q <= free_want;
            cur_class_q  <= free_want;
            block_q      <= free_addr;
            state_q      <= (free_want == CLASS_W'(TOP_CLASS)) ? ST_FREE_PAGE : ST_FREE_LOOK;
          end
        end

        // Pop the head of the source list
        ST_POP_WAIT: begin
          wait_q <= !wait_q;
          if (wait_q) begin
            state_q <= ST_POP_DATA;
          end
        end

        ST_POP_DATA: begin
          if (cur_class_q == CLASS_W'(TOP_CLASS)) begin
            page_head_q       <= node_rdata.next;
            page_head_valid_q <= node_rdata.next_valid;
          end else begin
            head_q[op_vrf_q][cur_list]       <= node_rdata.next;
            head_valid_q[op_vrf_q][cur_list] <= node_rdata.next_valid;
          end
          state_q <= (cur_class_q == want_class_q) ? ST_MARK : ST_SPLIT;
        end

        // Upper half of each split goes on its class list
        ST_SPLIT: begin
          node_req_en_q                      <= 1'b1;
          node_req_write_q                   <= 1'b1;
          node_req_addr_q                    <= split_buddy;
          node_req_wdata_q.free              <= 1'b1;
          node_req_wdata_q.size_class        <= split_class;
          node_req_wdata_q.next_valid        <= split_head_valid;
          node_req_wdata_q.next              <= split_head;
          prev_req_en_q                      <= split_head_valid;
          prev_req_write_q                   <= 1'b1;
          prev_req_addr_q                    <= split_head;
          prev_req_wdata_q                   <= split_buddy;
          head_q[op_vrf_q][split_list]       <= split_buddy;
          head_valid_q[op_vrf_q][split_list] <= 1'b1;
          cur_class_q                        <= split_class;
          if (split_class == want_class_q) begin
            state_q <= adopt_q ? ST_IDLE : ST_MARK;
          end
        end

        ST_MARK: begin
          node_req_en_q               <= 1'b1;
          node_req_write_q            <= 1'b1;
          node_req_addr_q             <= block_q;
          node_req_wdata_q.free       <= 1'b0;
          node_req_wdata_q.size_class <= want_class_q;
          node_req_wdata_q.next_valid <= 1'b0;
          node_req_wdata_q.next       <= '0;
          rsp_valid_q                 <= 1'b1;
          state_q                     <= ST_IDLE;
        end

        // Read the buddy's state and list predecessor
        ST_FREE_LOOK: begin
          node_req_en_q    <= 1'b1;
          node_req_write_q <= 1'b0;
          node_req_addr_q  <= free_buddy;
          prev_req_en_q    <= 1'b1;
          prev_req_write_q <= 1'b0;
          prev_req_addr_q  <= free_buddy;
          buddy_is_head_q  <= cur_head_valid && (cur_head == free_buddy);
          wait_q           <= 1'b0;
          state_q          <= ST_FREE_WAIT;
        end

        ST_FREE_WAIT: begin
          wait_q <= !wait_q;
          if (wait_q) begin
            state_q <= ST_FREE_DATA;
          end
        end

        ST_FREE_DATA: begin
          if (buddy_joins) begin
            // Unlink the buddy, then retry one class up
            if (buddy_is_head_q) begin
              head_q[op_vrf_q][cur_list]       <= node_rdata.next;
              head_valid_q[op_vrf_q][cur_list] <= node_rdata.next_valid;
            end else begin
              node_req_en_q               <= 1'b1;
              node_req_write_q            <= 1'b1;
              node_req_addr_q             <= prev_rdata;
              node_req_wdata_q.free       <= 1'b1;
              node_req_wdata_q.size_class <= cur_class_q;
              node_req_wdata_q.next_valid <= node_rdata.next_valid;
              node_req_wdata_q.next       <= node_rdata.next;
              prev_req_en_q               <= node_rdata.next_valid;
              prev_req_write_q            <= 1'b1;
              prev_req_addr_q             <= node_rdata.next;
              prev_req_wdata_q            <= prev_rdata;
            end
            block_q     <= block_q & ~free_class_words;
            cur_class_q <= cur_class_q + 1'b1;
            state_q     <= (cur_class_q == CLASS_W'(TOP_CLASS - 1)) ? ST_FREE_PAGE : ST_FREE_LOOK;
          end else begin
            node_req_en_q                    <= 1'b1;
            node_req_write_q                 <= 1'b1;
            node_req_addr_q                  <= block_q;
            node_req_wdata_q.free            <= 1'b1;
            node_req_wdata_q.size_class      <= cur_class_q;
            node_req_wdata_q.next_valid      <= cur_head_valid;
            node_req_wdata_q.next            <= cur_head;
            prev_req_en_q                    <= cur_head_valid;
            prev_req_write_q                 <= 1'b1;
            prev_req_addr_q                  <= cur_head;
            prev_req_wdata_q                 <= block_q;
            head_q[op_vrf_q][cur_list]       <= block_q;
            head_valid_q[op_vrf_q][cur_list] <= 1'b1;
            state_q                          <= ST_IDLE;
          end
        end

        // A whole page goes back to the shared list, or becomes the reserve
        // when the reserve is lent to its VRF. The lent page then joins
        // the VRF, and its split halves go on the VRF's lists.
        ST_FREE_PAGE: begin
          if (swap_reserve) begin
            reserve_addr_q <= block_q;
            reserve_home_q <= 1'b1;
            block_q        <= reserve_addr_q;
            cur_class_q    <= CLASS_W'(TOP_CLASS);
            want_class_q   <= lent_class_q;
            adopt_q        <= 1'b1;
            state_q        <= (lent_class_q == CLASS_W'(TOP_CLASS)) ? ST_IDLE : ST_SPLIT;
          end else begin
            node_req_en_q               <= 1'b1;
            node_req_write_q            <= 1'b1;
            node_req_addr_q             <= block_q;
            node_req_wdata_q.free       <= 1'b1;
            node_req_wdata_q.size_class <= CLASS_W'(TOP_CLASS);
            node_req_wdata_q.next_valid <= page_head_valid_q;
            node_req_wdata_q.next       <= page_head_q;
            page_head_q                 <= block_q;
            page_head_valid_q           <= 1'b1;
            state_q                     <= ST_IDLE;
          end
        end

        default: state_q <= ST_IDLE;

      endcase
    end
  end

  // ===========================================================================
  // Live words
  // ===========================================================================

  // A block counts from the cycle after its answer and stops counting a cycle
  // after its free starts, which keeps state decode and the reclaim queue out
  // of this adder's path. The class is still the operation's in that cycle.
  logic live_add_q;
  logic live_release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_add_q     <= 1'b0;
      live_release_q <= 1'b0;
      live_q         <= '0;
    end else begin
      live_add_q     <= (state_q == ST_MARK);
      live_release_q <= idle && !alloc_start && free_start;
      if (live_add_q) begin
        live_q <= live_q + (WORDS_W'(1) << want_class_q);
      end else if (live_release_q) begin
        live_q <= live_q - (WORDS_W'(1) << want_class_q);
      end
    end
  end

  // ===========================================================================
  // Page counts
  // ===========================================================================

  // Counts follow the list change by one cycle, so decode stays off the adders.
  // Free pages count the reserve while it is home, and the lent flag moves
  // with them.
  logic               page_taken_q;
  logic               page_returned_q;
  logic               page_credit_q;
  logic               reserve_lent_q;
  logic               reserve_back_q;
  logic [NUM_VRF-1:0] page_vrf_q;
  logic               lent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_taken_q    <= 1'b0;
      page_returned_q <= 1'b0;
      page_credit_q   <= 1'b0;
      reserve_lent_q  <= 1'b0;
      reserve_back_q  <= 1'b0;
      page_vrf_q      <= '0;
    end else begin
      page_taken_q <= (state_q == ST_POP_DATA) && (cur_class_q == CLASS_W'(TOP_CLASS));
      page_returned_q <= (state_q == ST_FREE_PAGE) && !swap_reserve;
      page_credit_q <= (state_q == ST_FREE_PAGE) && !swap_reserve && credit_valid && (op_vrf_q == credit_vrf);
      reserve_lent_q <= idle && alloc_start && alloc_lend;
      reserve_back_q  <= (idle && !alloc_start && free_start && free_in_lent)
                         || ((state_q == ST_FREE_PAGE) && swap_reserve);
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        page_vrf_q[vrf] <= (op_vrf_q == VRF_IDX_W'(vrf));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_pages_q <= PAGE_COUNT_W'(USABLE_PAGES);
      owned_q      <= '0;
      lent_q       <= 1'b0;
    end else begin
      if (page_taken_q || reserve_lent_q) begin
        free_pages_q <= free_pages_q - 1'b1;
      end else if (page_returned_q || reserve_back_q) begin
        free_pages_q <= free_pages_q + 1'b1;
      end
      if (reserve_lent_q) begin
        lent_q <= 1'b1;
      end else if (reserve_back_q) begin
        lent_q <= 1'b0;
      end
      for (int vrf = 0; vrf < NUM_VRF; vrf++) begin
        if (page_vrf_q[vrf] && page_taken_q) begin
          owned_q[vrf] <= owned_q[vrf] + 1'b1;
        end else if (page_vrf_q[vrf] && page_returned_q) begin
          owned_q[vrf] <= owned_q[vrf] - 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Block state and list predecessor RAMs
  // ===========================================================================

  chn_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(NODE_W)
  ) u_node_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_en   (node_req_en_q),
      .req_write(node_req_write_q),
      .req_addr (node_req_addr_q),
      .req_wdata(node_req_wdata_q),
      .rsp_rdata(node_rdata)
  );

  chn_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(BLOCK_ADDR_W)
  ) u_prev_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_en   (prev_req_en_q),
      .req_write(prev_req_write_q),
      .req_addr (prev_req_addr_q),
      .req_wdata(prev_req_wdata_q),
      .rsp_rdata(prev_rdata)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign init_done   = (state_q != ST_INIT);
  assign idle        = (state_q == ST_IDLE);
  assign rsp_valid   = rsp_valid_q;
  assign rsp_addr    = block_q;
  assign rsp_page    = op_page_q;
  assign rsp_lent    = op_lent_q;
  assign lent        = lent_q;
  assign settled     = idle && !page_taken_q && !page_returned_q && !reserve_lent_q && !reserve_back_q;
  assign hold_take   = page_taken_q ? page_vrf_q : '0;
  assign hold_give   = page_credit_q ? page_vrf_q : '0;
  assign credit      = page_credit_q;
  assign owned_pages = owned_q;
  assign free_pages  = free_pages_q;
  assign live_words  = live_q;

endmodule
