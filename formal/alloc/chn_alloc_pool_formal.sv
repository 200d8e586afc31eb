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
    input logic       env_free,
    input logic [3:0] env_free_addr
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

  logic                    init_done;
  logic                    idle;
  logic                    can_alloc;
  logic                    alloc_start;
  logic                    free_start;
  logic                    rsp_valid;
  logic [        3:0]      rsp_addr;
  logic [        1:0][2:0] owned_pages;
  logic [        2:0]      free_pages;
  logic [WORDS_W-1:0]      live_words;

  logic [  WORDS-1:0]      held;
  logic [  WORDS-1:0]      held_vrf;
  logic [  WORDS-1:0]      block_start;
  logic [  WORDS-1:0][1:0] block_class;

  assign alloc_start = idle && env_alloc && can_alloc;
  assign free_start  = idle && !alloc_start && env_free && block_start[env_free_addr];

  chn_alloc_pool #(
      .WORDS         (WORDS),
      .TOP_CLASS     (2),
      .NUM_VRF       (2),
      .RESERVED_PAGES(0)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init_done),
      .idle       (idle),
      .can_alloc  (can_alloc),
      .alloc_start(alloc_start),
      .alloc_vrf  (env_vrf),
      .alloc_class({1'b0, env_class}),
      .free_start (free_start),
      .free_vrf   (held_vrf[env_free_addr]),
      .free_class ({1'b0, block_class[env_free_addr]}),
      .free_addr  (env_free_addr),
      .rsp_valid  (rsp_valid),
      .rsp_addr   (rsp_addr),
      .owned_pages(owned_pages),
      .free_pages (free_pages),
      .live_words (live_words)
  );

  // ===========================================================================
  // Model of the blocks handed out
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

  logic             open_valid;
  logic             open_vrf;
  logic [      1:0] open_class;
  logic [      3:0] open_wait;
  logic [WORDS-1:0] rsp_mask;
  logic [WORDS-1:0] free_mask;

  assign rsp_mask  = block_mask(rsp_addr, open_class);
  assign free_mask = block_mask(env_free_addr, block_class[env_free_addr]);

  logic idle_q;

  always_ff @(posedge clk) begin
    idle_q <= idle;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held        <= '0;
      held_vrf    <= '0;
      block_start <= '0;
      block_class <= '0;
      open_valid  <= 1'b0;
      open_vrf    <= 1'b0;
      open_class  <= '0;
      open_wait   <= '0;
    end else begin
      held <= (held | (rsp_valid ? rsp_mask : '0)) & ~(free_start ? free_mask : '0);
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
      end
      if (alloc_start) begin
        open_valid <= 1'b1;
        open_vrf   <= env_vrf;
        open_class <= env_class;
        open_wait  <= '0;
      end
      if (free_start) begin
        block_start[env_free_addr] <= 1'b0;
      end
    end
  end

  always_comb begin
    assume (env_class <= 2'd2);
  end

  // Pages by holder, and whether the request fits the model
  logic [1:0][2:0] model_owned;
  logic [2:0]      model_free;
  logic            fits;
  logic            foreign_page;
  logic [4:0]      held_words;

  always_comb begin
    model_owned  = '0;
    model_free   = '0;
    fits         = 1'b0;
    foreign_page = 1'b0;
    held_words   = '0;
    for (int word = 0; word < WORDS; word++) begin
      held_words = held_words + 5'(held[word]);
    end
    for (int page = 0; page < PAGES; page++) begin
      logic [3:0] used;
      logic       mine;
      logic       theirs;
      used   = held[page*4+:4];
      mine   = 1'b0;
      theirs = 1'b0;
      for (int word = 0; word < 4; word++) begin
        if (used[word]) begin
          mine   = mine || (held_vrf[page*4+word] == env_vrf);
          theirs = theirs || (held_vrf[page*4+word] != env_vrf);
        end
      end
      if (used == 4'h0) begin
        model_free = model_free + 1'b1;
        fits       = 1'b1;
      end else begin
        for (int vrf = 0; vrf < 2; vrf++) begin
          if (held_vrf[page*4+$clog2(used&-used)] == 1'(vrf)) begin
            model_owned[vrf] = model_owned[vrf] + 1'b1;
          end
        end
        if (mine && !theirs) begin
          if (env_class == 2'd0 && used != 4'hf) begin
            fits = 1'b1;
          end
          if (env_class == 2'd1 && (used[1:0] == 2'b00 || used[3:2] == 2'b00)) begin
            fits = 1'b1;
          end
        end
      end
      if (rsp_valid && rsp_addr[3:2] == 2'(page)) begin
        for (int word = 0; word < 4; word++) begin
          if (used[word] && held_vrf[page*4+word] != open_vrf) begin
            foreign_page = 1'b1;
          end
        end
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

      // An allocation finishes within a fixed number of cycles
      if (open_valid) begin
        assert (open_wait < 4'(ALLOC_WAIT));
      end

      // Every fitting request can be served once the pool is idle
      if (init_done && idle && !open_valid && fits) begin
        assert (can_alloc);
      end

      // Counts agree with the blocks held, a cycle after the lists
      if (init_done && idle && idle_q && !open_valid) begin
        assert (owned_pages[0] == model_owned[0]);
        assert (owned_pages[1] == model_owned[1]);
        assert (free_pages == model_free);
        assert (live_words == WORDS_W'(held_words));
      end
    end
  end

endmodule
