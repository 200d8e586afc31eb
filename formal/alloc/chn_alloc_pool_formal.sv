// =============================================================================
// chn_alloc_pool_formal.sv : buddy pool proof harness, 16 words
// =============================================================================

module chn_alloc_pool_formal
  import chn_pkg::*;
(
    input logic       clk,
    input logic       env_alloc,
    input logic       env_vrf,
    input logic [1:0] env_class,
    input logic [1:0] env_mode,
    input logic       env_free,
    input logic [3:0] env_free_addr,
    input logic       env_credit,
    input logic       env_credit_vrf
);

  localparam int unsigned WORDS = 16;
  localparam int unsigned PAGES = 4;
  localparam int unsigned ALLOC_WAIT = 12;

  // ===========================================================================
  // Reset in the first cycle only
  // ===========================================================================

  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // ===========================================================================
  // Pool, started the way the allocator starts it
  // ===========================================================================

  logic                           init_done;
  logic                           idle;
  logic                           can_alloc;
  logic                           alloc_start;
  logic                           free_start;
  logic                           rsp_valid;
  logic        [        3:0]      rsp_addr;
  logic                           rsp_page;
  logic                           rsp_lent;
  logic                           lent;
  logic                           settled;
  logic        [        1:0]      hold_take;
  logic        [        1:0]      hold_give;
  logic                           credit;
  logic        [        1:0][2:0] owned_pages;
  logic        [        2:0]      free_pages;
  logic        [WORDS_W-1:0]      live_words;
  alloc_mode_e                    mode;

  logic        [  WORDS-1:0]      held;
  logic        [  WORDS-1:0]      held_vrf;
  logic        [  WORDS-1:0]      block_start;
  logic        [  WORDS-1:0][1:0] block_class;

  assign mode        = alloc_mode_e'(env_mode);
  assign alloc_start = idle && env_alloc && can_alloc;
  assign free_start  = idle && !alloc_start && env_free && block_start[env_free_addr];

  chn_alloc_pool #(
      .WORDS         (WORDS),
      .TOP_CLASS     (2),
      .NUM_VRF       (2),
      .RESERVED_PAGES(0)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .idle        (idle),
      .can_alloc   (can_alloc),
      .alloc_start (alloc_start),
      .alloc_vrf   (env_vrf),
      .alloc_class ({1'b0, env_class}),
      .alloc_mode  (mode),
      .free_start  (free_start),
      .free_vrf    (held_vrf[env_free_addr]),
      .free_class  ({1'b0, block_class[env_free_addr]}),
      .free_addr   (env_free_addr),
      .rsp_valid   (rsp_valid),
      .rsp_addr    (rsp_addr),
      .rsp_page    (rsp_page),
      .rsp_lent    (rsp_lent),
      .lent        (lent),
      .settled     (settled),
      .credit_valid(env_credit),
      .credit_vrf  (env_credit_vrf),
      .credit      (credit),
      .hold_take   (hold_take),
      .hold_give   (hold_give),
      .owned_pages (owned_pages),
      .free_pages  (free_pages),
      .live_words  (live_words)
  );

  // ===========================================================================
  // Model of the blocks handed out and of the page owners
  // ===========================================================================

  function automatic logic [WORDS-1:0] block_mask(input logic [3:0] addr, input logic [1:0] size_class);
    logic [WORDS-1:0] mask;
    mask = '0;
    for (int word = 0; word < WORDS; word++) begin
      if ((word >> size_class) == (int'(addr) >> size_class)) begin
        mask[word] = 1'b1;
      end
    end
    return mask;
  endfunction

  logic                    open_valid;
  logic                    open_vrf;
  logic        [      1:0] open_class;
  alloc_mode_e             open_mode;
  logic        [      3:0] open_wait;
  logic        [WORDS-1:0] rsp_mask;
  logic        [WORDS-1:0] free_mask;

  // A page is owned by a VRF or not; the reserve page is owned by none, and
  // while it is lent the model holds the borrower
  logic        [PAGES-1:0] page_owned;
  logic        [PAGES-1:0] page_vrf;
  logic        [      1:0] reserve;
  logic                    model_lent;
  logic                    borrower;
  logic                    settled_q;

  assign rsp_mask  = block_mask(rsp_addr, open_class);
  assign free_mask = block_mask(env_free_addr, block_class[env_free_addr]);

  // The page of a free is whole once the free lands
  logic [WORDS-1:0] held_after_free;
  logic [      1:0] free_page;
  logic             free_leaves_whole;

  // A lend answered in the cycle of a free counts for it
  logic             lent_now;
  logic             borrower_now;

  assign lent_now          = model_lent || (rsp_valid && rsp_lent);
  assign borrower_now      = model_lent ? borrower : open_vrf;
  assign held_after_free   = (held | (rsp_valid ? rsp_mask : '0)) & ~free_mask;
  assign free_page         = env_free_addr[3:2];
  assign free_leaves_whole = held_after_free[free_page*4+:4] == 4'h0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      held_vrf    <= '0;
      block_start <= '0;
      block_class <= '0;
      open_valid  <= 1'b0;
      open_vrf    <= 1'b0;
      open_class  <= '0;
      open_mode   <= ALLOC_OWN;
      open_wait   <= '0;
      page_owned  <= '0;
      page_vrf    <= '0;
      reserve     <= '0;
      model_lent  <= 1'b0;
      borrower    <= 1'b0;
      settled_q   <= 1'b0;
    end else begin
      settled_q <= settled && !alloc_start && !free_start;
      held      <= (held | (rsp_valid ? rsp_mask : '0)) & ~(free_start ? free_mask : '0);
      if (open_valid && open_wait != 4'hf) begin
        open_wait <= open_wait + 1'b1;
      end
      if (rsp_valid) begin
        open_valid            <= 1'b0;
        block_start[rsp_addr] <= 1'b1;
        block_class[rsp_addr] <= open_class;
        for (int word = 0; word < WORDS; word++) begin
          if (rsp_mask[word]) begin
            held_vrf[word] <= open_vrf;
          end
        end
        if (rsp_page) begin
          page_owned[rsp_addr[3:2]] <= 1'b1;
          page_vrf[rsp_addr[3:2]]   <= open_vrf;
        end
        if (rsp_lent) begin
          model_lent <= 1'b1;
          borrower   <= open_vrf;
        end
      end
      if (alloc_start) begin
        open_valid <= 1'b1;
        open_vrf   <= env_vrf;
        open_class <= env_class;
        open_mode  <= mode;
        open_wait  <= '0;
      end

      // The lent block returns the reserve. A whole page of the borrower
      // becomes the reserve and the lent page joins the borrower.
      if (free_start) begin
        block_start[env_free_addr] <= 1'b0;
        if (lent_now && free_page == reserve) begin
          model_lent <= 1'b0;
        end else if (free_leaves_whole && lent_now && page_vrf[free_page] == borrower_now) begin
          model_lent            <= 1'b0;
          reserve               <= free_page;
          page_owned[free_page] <= 1'b0;
          page_owned[reserve]   <= 1'b1;
          page_vrf[reserve]     <= borrower_now;
        end else if (free_leaves_whole) begin
          page_owned[free_page] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    assume (env_class <= 2'd2);
    assume (env_mode <= 2'd2);

    // One lent block at a time, as the merge engine borrows
    if (env_alloc && mode == ALLOC_RESERVE) begin
      assume (!model_lent && !(open_valid && open_mode == ALLOC_RESERVE));
    end
  end

  // Pages by owner, and whether the request fits the model
  logic [1:0][2:0] model_owned;
  logic [2:0]      model_free;
  logic            own_fit;
  logic            fresh_page;
  logic            foreign_page;
  logic            in_lent_page;
  logic            owner_wrong;
  logic [4:0]      held_words;

  always_comb begin
    model_owned  = '0;
    model_free   = '0;
    own_fit      = 1'b0;
    fresh_page   = 1'b0;
    foreign_page = 1'b0;
    in_lent_page = 1'b0;
    owner_wrong  = 1'b0;
    held_words   = '0;
    for (int word = 0; word < WORDS; word++) begin
      held_words = held_words + 5'(held[word]);
    end
    for (int page = 0; page < PAGES; page++) begin
      logic [3:0] used;
      logic       lent_here;
      used      = held[page*4+:4];
      lent_here = model_lent && reserve == 2'(page);
      if (!page_owned[page] && !lent_here) begin
        model_free = model_free + 1'b1;
        if (reserve != 2'(page)) begin
          fresh_page = 1'b1;
        end
      end
      if (page_owned[page] && !lent_here) begin
        model_owned[page_vrf[page]] = model_owned[page_vrf[page]] + 1'b1;
        if (page_vrf[page] == env_vrf) begin
          if (env_class == 2'd0 && used != 4'hf) begin
            own_fit = 1'b1;
          end
          if (env_class == 2'd1 && (used[1:0] == 2'b00 || used[3:2] == 2'b00)) begin
            own_fit = 1'b1;
          end
        end
      end
      if (rsp_valid && rsp_addr[3:2] == 2'(page)) begin
        for (int word = 0; word < 4; word++) begin
          if (used[word] && held_vrf[page*4+word] != open_vrf) begin
            foreign_page = 1'b1;
          end
        end
        in_lent_page = lent_here;
        owner_wrong  = rsp_page || rsp_lent ? page_owned[page] : !page_owned[page] || page_vrf[page] != open_vrf;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Answers come to a request, aligned, from no held word or foreign page
      if (rsp_valid) begin
        assert (open_valid);
        assert ((rsp_addr & ((4'd1 << open_class) - 1'b1)) == '0);
        assert ((rsp_mask & held) == '0);
        assert (!foreign_page);
      end

      // Own blocks come from the VRF's pages, fresh pages and the reserve
      // from pages that no VRF owns, and nothing from a lent page
      if (rsp_valid) begin
        assert (!owner_wrong);
        assert (!in_lent_page);
      end

      // A fresh page only under a hold, the reserve only in reserve mode, at
      // its base, and the reserve page is never handed out as a fresh page
      if (rsp_valid && rsp_page) begin
        assert (open_mode == ALLOC_HOLD && !rsp_lent);
        assert (rsp_addr[3:2] != reserve);
      end
      if (rsp_valid && rsp_lent) begin
        assert (open_mode == ALLOC_RESERVE);
        assert (rsp_addr == {reserve, 2'b00});
      end

      // An allocation finishes within a fixed number of cycles
      if (open_valid) begin
        assert (open_wait < 4'(ALLOC_WAIT));
      end

      // Every fitting request can be served once the pool is idle
      if (init_done && settled && !open_valid
          && (own_fit || (mode == ALLOC_HOLD && fresh_page) || (mode == ALLOC_RESERVE && !model_lent))) begin
        assert (can_alloc);
      end

      // Counts agree with the model once the pool has settled
      if (init_done && settled && settled_q && !open_valid) begin
        assert (owned_pages[0] == model_owned[0]);
        assert (owned_pages[1] == model_owned[1]);
        assert (free_pages == model_free);
        assert (lent == model_lent);
        assert (live_words == WORDS_W'(held_words));
      end
    end
  end

endmodule
