// =============================================================================
// tb_lpm6_lookup.sv : IPv6 level-1 and chunk stage unit testbench
// =============================================================================

module tb;

  import chn_pkg::*;
  import chn_lpm6_pkg::*;
  import tb_lpm6_lookup_pkg::*;

  localparam time CLOCK_PERIOD = 1667ps;
  localparam int unsigned WATCHDOG_CYCLES = 60000;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NUM_VRF = 2;
  localparam int unsigned LF1_WORDS = 1024;
  localparam int unsigned CHUNK_WORDS = 256;
  localparam int unsigned LEAF_WORDS = 512;
  localparam int unsigned ROUNDS = 12;
  localparam int unsigned LOOKUP_CYCLES = 1200;

  // Each round builds its tables in one half of every RAM, so the previous
  // round's table stays intact while lookups may still reach it
  localparam int unsigned LF1_HALF = LF1_WORDS / 2;
  localparam int unsigned CHUNK_HALF = CHUNK_WORDS / 2;
  localparam int unsigned LEAF_HALF = LEAF_WORDS / 2;

  // Stage-15 output, counted from the slot's cycle 1
  localparam int unsigned DUE_OFFSET = L6_CYC_RESOLVE - L6_CYC_ISSUE;

  localparam code_word_t G1_INIT_WORD = '{
      base: '0,
      offset: '{6'd1, 6'd1, 6'd1, 6'd0},
      codeword: '{16'h0000, 16'h0000, 16'h0000, 16'h0001}
  };

  // ===========================================================================
  // Clock and reset
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  l6_slot_t                      slot_s1;
  l6_level_t   [    L6_STAGES:1] stage_level;
  l6_ram_req_t [L6_NUM_RAMS-1:0] merge_ram_req;
  logic        [L6_NUM_RAMS-1:0] ram_merge_pop;
  l6_ram_rsp_t [L6_NUM_RAMS-1:0] ram_merge_rsp;
  logic                          init_done;

  chn_l1_stage #(
      .NUM_VRF   (NUM_VRF),
      .LF1_WORDS (LF1_WORDS),
      .ADDR_W    (L6_ADDR_W),
      .LEN_W     (L6_LEN_W),
      .RAM_DATA_W(L6_RAM_DATA_W),
      .slot_t    (l6_slot_t),
      .level_t   (l6_level_t),
      .leaf_t    (l6_leaf_t),
      .ram_req_t (l6_ram_req_t),
      .ram_rsp_t (l6_ram_rsp_t)
  ) u_l1_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .slot_s1      (slot_s1),
      .level_out    (stage_level[1]),
      .merge_g1_req (merge_ram_req[L6_RAM_G1]),
      .g1_merge_pop (ram_merge_pop[L6_RAM_G1]),
      .g1_merge_rsp (ram_merge_rsp[L6_RAM_G1]),
      .merge_lf1_req(merge_ram_req[L6_RAM_LF1]),
      .lf1_merge_pop(ram_merge_pop[L6_RAM_LF1]),
      .lf1_merge_rsp(ram_merge_rsp[L6_RAM_LF1])
  );

  for (genvar k = L6_FIRST_CHUNK; k <= L6_STAGES; k++) begin : g_stage
    chn_chunk_stage #(
        .LEVEL      (k),
        .CHUNK_WORDS(CHUNK_WORDS),
        .LEAF_WORDS (LEAF_WORDS),
        .LAST_LEVEL (L6_STAGES),
        .ADDR_W     (L6_ADDR_W),
        .LEN_W      (L6_LEN_W),
        .RAM_DATA_W (L6_RAM_DATA_W),
        .STAGE_W    (L6_STAGE_W),
        .PATH_W     (L6_PATH_W),
        .level_t    (l6_level_t),
        .route_t    (l6_route_t),
        .cover_t    (l6_cover_t),
        .leaf_t     (l6_leaf_t),
        .ram_req_t  (l6_ram_req_t),
        .ram_rsp_t  (l6_ram_rsp_t)
    ) u_chunk_stage (
        .clk            (clk),
        .rst_n          (rst_n),
        .level_in       (stage_level[k-1]),
        .level_out      (stage_level[k]),
        .merge_chunk_req(merge_ram_req[3*k-4]),
        .chunk_merge_pop(ram_merge_pop[3*k-4]),
        .chunk_merge_rsp(ram_merge_rsp[3*k-4]),
        .merge_cover_req(merge_ram_req[3*k-3]),
        .cover_merge_pop(ram_merge_pop[3*k-3]),
        .cover_merge_rsp(ram_merge_rsp[3*k-3]),
        .merge_leaf_req (merge_ram_req[3*k-2]),
        .leaf_merge_pop (ram_merge_pop[3*k-2]),
        .leaf_merge_rsp (ram_merge_rsp[3*k-2])
    );
  end

  assign ram_merge_pop[L6_RAM_DEF] = 1'b0;
  assign ram_merge_rsp[L6_RAM_DEF] = '0;

  // ===========================================================================
  // Testbench state
  // ===========================================================================

  typedef struct {
    longint    due;
    l6_slot_t  slot;
    l6_route_t best;
  } expect_s;

  typedef struct {
    longint                   due;
    logic [L6_RAM_DATA_W-1:0] data;
  } read_s;

  typedef struct {
    int unsigned ram;
    int unsigned addr;
    logic [L6_RAM_DATA_W-1:0] data;
  } written_s;

  typedef struct {
    int unsigned vrf;
    int unsigned group;
    int          round;
  } commit_s;

  int unsigned                     pass_count;
  int unsigned                     fail_count;
  longint                          cyc;

  l6_ram_req_t                     ram_queue        [L6_NUM_RAMS] [             $];
  read_s                           read_queue       [L6_NUM_RAMS] [             $];
  logic        [L6_RAM_DATA_W-1:0] pending_read_data[L6_NUM_RAMS] [             $];
  commit_s                         commit_queue     [          $];
  expect_s                         expect_queue     [          $];
  written_s                        written          [          $];

  // Tables of every round, and the round each level-1 group was last
  // committed from
  route_s                          round_routes     [     ROUNDS] [       NUM_VRF] [$];
  int                              group_round      [    NUM_VRF] [GROUPS_PER_VRF];
  bit                              group_touched    [    NUM_VRF] [GROUPS_PER_VRF];
  int                              current_round;

  // Allocation inside the current half
  int unsigned                     lf1_next;
  int unsigned                     chunk_next       [L6_STAGES+1];
  int unsigned                     leaf_next        [L6_STAGES+1];

  // Slot mix in percent
  int unsigned                     lookup_share;
  int unsigned                     token_share;
  logic        [        TAG_W-1:0] next_tag;

  task automatic check(bit condition, string message);
    if (condition) begin
      pass_count++;
    end else begin
      fail_count++;
      $error("%s", message);
    end
  endtask

  // ===========================================================================
  // Table writes
  // ===========================================================================

  function automatic void queue_write(int unsigned ram, int unsigned addr, logic [L6_RAM_DATA_W-1:0] data);
    l6_ram_req_t request;
    request.valid = 1'b1;
    request.write = 1'b1;
    request.addr  = POOL_ADDR_W'(addr);
    request.wdata = data;
    ram_queue[ram].push_back(request);
    if (ram != L6_RAM_G1) begin
      written.push_back('{ram: ram, addr: addr, data: data});
    end
  endfunction

  function automatic void queue_read(int unsigned ram, int unsigned addr);
    l6_ram_req_t request;
    request.valid = 1'b1;
    request.write = 1'b0;
    request.addr  = POOL_ADDR_W'(addr);
    request.wdata = '0;
    ram_queue[ram].push_back(request);
  endfunction

  // One code word over 64 leaves, its leaf segment written from the given
  // word of the leaf RAM
  function automatic code_word_t encode_code_word(l6_leaf_t leaves[], int unsigned first, int unsigned ram,
                                                  inout int unsigned next_word);
    code_word_t    word;
    l6_leaf_t      segment   [$];
    int unsigned   seen;
    l6_leaf_word_t leaf_word;

    word = '0;
    seen = 0;
    for (int unsigned code = 0; code < 4; code++) begin
      word.offset[code] = OFFSET_W'(seen);
      for (int unsigned bit_index = 0; bit_index < 16; bit_index++) begin
        int unsigned position;
        position = first + 16 * code + bit_index;
        if (position == first || leaves[position] != leaves[position-1]) begin
          word.codeword[code][bit_index] = 1'b1;
          segment.push_back(leaves[position]);
          seen++;
        end
      end
    end

    word.base = POOL_ADDR_W'(next_word);
    for (int unsigned index = 0; index < segment.size(); index += 4) begin
      leaf_word = '0;
      for (int unsigned lane = 0; lane < 4; lane++) begin
        if (index + lane < segment.size()) begin
          leaf_word[lane] = segment[index+lane];
        end
      end
      queue_write(ram, next_word, L6_RAM_DATA_W'(leaf_word));
      next_word++;
    end
    return word;
  endfunction

  // Builds the node under one parent position and returns the pointer to it.
  // Every route of the set lies under that position and below the parent's
  // stage; parent_route is the parent stage's route at the position.
  function automatic l6_leaf_t build_node(int unsigned parent_stage, route_s set[$], l6_route_t parent_route);
    int unsigned                    stage;
    logic           [L6_ADDR_W-1:0] path_addr;
    l6_leaf_t                       leaves     [];
    int unsigned                    intervals;
    bit                             dense;
    int unsigned                    base;
    l6_cover_word_t                 cover_word;

    // Node stage: the first byte where the routes part, else the shallowest
    // route's stage
    stage = L6_STAGES;
    foreach (set[index]) begin
      if (stage_of(set[index].len) < stage) begin
        stage = stage_of(set[index].len);
      end
    end
    for (int unsigned index = parent_stage + 1; index < stage; index++) begin
      bit parted;
      parted = 1'b0;
      foreach (set[member]) begin
        if (byte_of(set[member].prefix, index) != byte_of(set[0].prefix, index)) begin
          parted = 1'b1;
        end
      end
      if (parted) begin
        stage = index;
        break;
      end
    end
    path_addr = set[0].prefix & l6_prefix_mask(L6_LEN_W'(8 * stage));

    // Leaves of the 256 positions
    leaves = new[256];
    for (int unsigned position = 0; position < 256; position++) begin
      l6_route_t own;
      route_s    below[$];
      own = '0;
      below.delete();
      foreach (set[member]) begin
        int unsigned own_bits;
        if (stage_of(set[member].len) == stage) begin
          own_bits = set[member].len - 8 * stage;
          if ((byte_of(
                  set[member].prefix, stage
              ) >> (8 - own_bits)) == (8'(position) >> (8 - own_bits)) &&
                  (!own.valid || set[member].len > int'(own.len))) begin
            own = '{valid: 1'b1, len: L6_LEN_W'(set[member].len), nh: NH_W'(set[member].nh)};
          end
        end else if (stage_of(set[member].len) > stage && byte_of(set[member].prefix, stage) == 8'(position)) begin
          below.push_back(set[member]);
        end
      end
      leaves[position] = (below.size() != 0) ? build_node(stage, below, own) : route_leaf(own);
    end

    // Sparse up to 8 intervals, else dense
    intervals = interval_count(leaves, 0, 256);
    dense     = intervals > SPARSE_HEADS;
    if (dense) begin
      base = (chunk_next[stage] + 3) & ~32'd3;
      chunk_next[stage] = base + 4;
      for (int unsigned word = 0; word < 4; word++) begin
        code_word_t code;
        code = encode_code_word(leaves, 64 * word, l6_ram_leaf(stage), leaf_next[stage]);
        queue_write(l6_ram_chunk(stage), base + word, L6_RAM_DATA_W'(code));
      end
    end else begin
      sparse_word_t  sparse;
      int unsigned   head;
      l6_leaf_word_t leaf_word;
      base = chunk_next[stage];
      chunk_next[stage] = base + 1;
      sparse = '0;
      sparse.base = POOL_ADDR_W'(leaf_next[stage]);
      sparse.count = 4'(intervals);
      head = 0;
      leaf_word = '0;
      for (int unsigned position = 0; position < 256; position++) begin
        if (position == 0 || leaves[position] != leaves[position-1]) begin
          sparse.head[head] = 8'(position);
          leaf_word[head%4] = leaves[position];
          head++;
          if (head % 4 == 0) begin
            queue_write(l6_ram_leaf(stage), leaf_next[stage], L6_RAM_DATA_W'(leaf_word));
            leaf_next[stage]++;
            leaf_word = '0;
          end
        end
      end
      if (head % 4 != 0) begin
        queue_write(l6_ram_leaf(stage), leaf_next[stage], L6_RAM_DATA_W'(leaf_word));
        leaf_next[stage]++;
      end
      queue_write(l6_ram_chunk(stage), base, L6_RAM_DATA_W'(sparse));
    end

    cover_word.path        = path_addr[L6_ADDR_W-1-:L6_PATH_W];
    cover_word.cover_mark  = '0;
    cover_word.cover_route = parent_route;
    queue_write(l6_ram_cover(stage), base, L6_RAM_DATA_W'(cover_word));
    return pointer_leaf(dense, stage, base);
  endfunction

  // Level-1 groups of one VRF; every group touched now or by the last round
  // is committed, the others back to the empty group word
  function automatic void build_vrf(int unsigned vrf, route_s routes[$], int round);
    bit touched_now[GROUPS_PER_VRF];

    foreach (routes[index]) begin
      int unsigned group;
      int unsigned span;
      group = routes[index].prefix[L6_ADDR_W-1-:10];
      span  = (routes[index].len < 10) ? (1 << (10 - routes[index].len)) : 1;
      for (int unsigned offset = 0; offset < span; offset++) begin
        touched_now[group+offset] = 1'b1;
      end
    end

    for (int unsigned group = 0; group < GROUPS_PER_VRF; group++) begin
      if (touched_now[group]) begin
        l6_leaf_t   leaves[];
        code_word_t word;
        leaves = new[64];
        for (int unsigned position = 0; position < 64; position++) begin
          logic      [15:0] top;
          l6_route_t        own;
          route_s           below[$];
          top = {10'(group), 6'(position)};
          own = '0;
          below.delete();
          foreach (routes[member]) begin
            if (routes[member].len <= 16) begin
              if ((top & (16'hFFFF << (16 - routes[member].len))) == routes[member].prefix[L6_ADDR_W-1-:16] &&
                  (!own.valid || routes[member].len > int'(own.len))) begin
                own = '{valid: 1'b1, len: L6_LEN_W'(routes[member].len), nh: NH_W'(routes[member].nh)};
              end
            end else if (routes[member].prefix[L6_ADDR_W-1-:16] == top) begin
              below.push_back(routes[member]);
            end
          end
          leaves[position] = (below.size() != 0) ? build_node(1, below, own) : route_leaf(own);
        end
        word = encode_code_word(leaves, 0, L6_RAM_LF1, lf1_next);
        ram_queue[L6_RAM_G1].push_back('{valid: 1'b1, write: 1'b1, addr: POOL_ADDR_W'({vrf[0], 10'(group)}),
                                       wdata: L6_RAM_DATA_W'(word)});
        commit_queue.push_back('{vrf: vrf, group: group, round: round});
      end else if (group_touched[vrf][group]) begin
        ram_queue[L6_RAM_G1].push_back('{valid: 1'b1, write: 1'b1, addr: POOL_ADDR_W'({vrf[0], 10'(group)}),
                                       wdata: L6_RAM_DATA_W'(G1_INIT_WORD)});
        commit_queue.push_back('{vrf: vrf, group: group, round: round});
      end
    end
    group_touched[vrf] = touched_now;
  endfunction

  // ===========================================================================
  // Route sets
  // ===========================================================================

  function automatic logic [L6_ADDR_W-1:0] ip6(input logic [15:0] h0, h1, h2, h3, h4, h5, h6, h7);
    return {h0, h1, h2, h3, h4, h5, h6, h7};
  endfunction

  // Skipped bytes, a branch node, a /128 under a /64 under a /48, covers
  function automatic route_list_t directed_sparse();
    route_list_t routes;
    routes.push_back(make_route(ip6(16'h2000, 0, 0, 0, 0, 0, 0, 0), 12, 11));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 0, 0, 0, 0, 0, 0), 32, 12));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h0001, 0, 0, 0, 0, 0), 48, 13));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h0001, 16'h0100, 0, 0, 0, 0), 64, 14));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h0001, 16'h0100, 0, 0, 0, 1), 128, 15));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h0001, 16'h0200, 0, 0, 0, 0), 64, 16));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h8000, 0, 0, 0, 0, 0), 33, 17));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'hff00, 0, 0, 0, 0, 0), 40, 18));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db9, 0, 0, 0, 0, 0, 0), 20, 19));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db9, 16'h1234, 16'h5600, 0, 0, 0, 0), 56, 20));
    routes.push_back(make_route(ip6(16'hfc00, 0, 0, 0, 0, 0, 0, 0), 8, 21));
    routes.push_back(make_route(ip6(16'hfd12, 16'h3456, 16'h789a, 0, 0, 0, 0, 0), 48, 22));
    routes.push_back(make_route(ip6(16'hfd12, 16'h3456, 16'h789a, 16'h0001, 16'hcafe, 0, 0, 16'h0001), 127, 23));
    return routes;
  endfunction

  // A /56 over two /64s that part in the route node's own byte, and nodes
  // with more than eight intervals
  function automatic route_list_t directed_dense();
    route_list_t routes;
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h0001, 16'h0100, 0, 0, 0, 0), 56, 31));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h0001, 16'h0110, 0, 0, 0, 0), 64, 32));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h0001, 16'h01f0, 0, 0, 0, 0), 64, 33));
    routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 0, 0, 0, 0, 0, 0), 16, 34));
    for (int unsigned index = 0; index < 24; index++) begin
      routes.push_back(make_route(ip6(16'h2001, 16'h0db8, 16'h0002, 16'(5 * index + 1), 0, 0, 0, 0), 64, 40 + index));
      routes.push_back(make_route(ip6(16'h3001, 16'(index * 9 + 2) << 8, 0, 0, 0, 0, 0, 0), 24, 70 + index));
    end
    routes.push_back(make_route(ip6(16'h3001, 0, 0, 0, 0, 0, 0, 0), 16, 99));
    return routes;
  endfunction

  // Random routes under a few bases, new ones often copying an older route's
  // leading bytes so that paths are shared and part at random bytes
  function automatic route_list_t random_routes(int unsigned count);
    route_list_t routes;
    logic [L6_ADDR_W-1:0] bases[4];
    for (int unsigned base = 0; base < 4; base++) begin
      bases[base] = random_addr();
    end
    while (routes.size() < count) begin
      logic        [L6_ADDR_W-1:0] prefix;
      int unsigned                 len;
      int unsigned                 shared;
      bit                          duplicate;
      route_s                      route;
      prefix = random_addr();
      if (routes.size() != 0 && $urandom_range(0, 3) != 0) begin
        shared = 8 * $urandom_range(2, 15);
        prefix = (routes[$urandom_range(0, routes.size()-1)].prefix & l6_prefix_mask(L6_LEN_W'(shared))) |
            (prefix & ~l6_prefix_mask(L6_LEN_W'(shared)));
      end else begin
        prefix = (bases[$urandom_range(0, 3)] & l6_prefix_mask(L6_LEN_W'(20))) | (prefix & ~l6_prefix_mask(20));
      end
      case ($urandom_range(
          0, 9
      ))
        0:       len = $urandom_range(10, 16);
        1, 2:    len = $urandom_range(17, 48);
        3, 4, 5: len = 8 * $urandom_range(6, 8);
        6:       len = 128;
        default: len = $urandom_range(49, 128);
      endcase
      route = make_route(prefix, len, $urandom_range(1, 16383));
      duplicate = 1'b0;
      foreach (routes[index]) begin
        if (routes[index].len == route.len && routes[index].prefix == route.prefix) begin
          duplicate = 1'b1;
        end
      end
      if (!duplicate) begin
        routes.push_back(route);
      end
    end
    return routes;
  endfunction

  // ===========================================================================
  // Lookup addresses
  // ===========================================================================

  // Near a route of this round or the last: its prefix with random low bits,
  // sometimes one bit above the length flipped so that a path or a skipped
  // byte misses
  function automatic logic [L6_ADDR_W-1:0] pick_addr(int unsigned vrf);
    route_s                 pool  [$];
    route_s                 route;
    logic   [L6_ADDR_W-1:0] addr;
    pool = round_routes[current_round][vrf];
    if (current_round > 0) begin
      pool = {pool, round_routes[current_round-1][vrf]};
    end
    if (pool.size() == 0 || $urandom_range(0, 19) == 0) begin
      return random_addr();
    end
    route = pool[$urandom_range(0, pool.size()-1)];
    addr  = route.prefix | (random_addr() & ~l6_prefix_mask(L6_LEN_W'(route.len)));
    if ($urandom_range(0, 2) == 0) begin
      addr[L6_ADDR_W-1-$urandom_range(16, route.len-1)] ^= 1'b1;
    end
    return addr;
  endfunction

  // ===========================================================================
  // Slot driver and monitors
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cyc           <= 0;
      slot_s1       <= '0;
      merge_ram_req <= '0;
    end else begin
      longint now;
      longint next;
      l6_slot_t slot;
      l6_level_t out;
      now  = cyc;
      next = cyc + 1;
      out  = stage_level[L6_STAGES];

      // Stage-15 output of cycle now
      if (expect_queue.size() > 0 && expect_queue[0].due == now) begin
        expect_s expected;
        expected = expect_queue.pop_front();
        check(
            out.slot.valid && out.slot.tag == expected.slot.tag && out.slot.addr == expected.slot.addr &&
                out.slot.vrf == expected.slot.vrf,
            $sformatf("tag %0d: no lookup out at cycle %0d", expected.slot.tag, now));
        check(out.best == expected.best && out.next.kind == LEAF_EMPTY, $sformatf(
              "vrf %0d addr %h: best valid %0b len %0d nh %0d next %0d, expected valid %0b len %0d nh %0d",
              expected.slot.vrf,
              expected.slot.addr,
              out.best.valid,
              out.best.len,
              out.best.nh,
              out.next.kind,
              expected.best.valid,
              expected.best.len,
              expected.best.nh
              ));
      end else if (out.slot.valid) begin
        check(1'b0, $sformatf("lookup out without a request at cycle %0d", now));
      end

      // Merge queue pops and read responses
      for (int unsigned ram = 0; ram < L6_RAM_DEF; ram++) begin
        if (ram_merge_pop[ram]) begin
          if (ram_queue[ram].size() == 0) begin
            check(1'b0, $sformatf("pop of the empty queue of RAM %0d", ram));
          end else begin
            l6_ram_req_t request;
            request = ram_queue[ram].pop_front();
            if (!request.write) begin
              read_queue[ram].push_back('{due: now + RAM_LATENCY, data: pending_read_data[ram].pop_front()});
            end
            if (ram == L6_RAM_G1 && request.write) begin
              commit_s commit;
              commit = commit_queue.pop_front();
              group_round[commit.vrf][commit.group] = commit.round;
            end
          end
        end
        if (read_queue[ram].size() > 0 && read_queue[ram][0].due == now) begin
          read_s expected;
          expected = read_queue[ram].pop_front();
          check(ram_merge_rsp[ram].valid && ram_merge_rsp[ram].rdata == expected.data, $sformatf(
                "RAM %0d read: valid %0b data %h, expected %h",
                ram,
                ram_merge_rsp[ram].valid,
                ram_merge_rsp[ram].rdata,
                expected.data
                ));
        end else if (ram_merge_rsp[ram].valid) begin
          check(1'b0, $sformatf("RAM %0d response without a read", ram));
        end
      end

      // Slot of cycle next
      slot = '0;
      if (init_done) begin
        int unsigned draw;
        draw = $urandom_range(0, 99);
        if (draw < lookup_share) begin
          l6_route_t best;
          int        round;
          slot.valid  = 1'b1;
          slot.vrf    = VRF_W'($urandom_range(0, NUM_VRF - 1));
          slot.vrf_en = 1'b1;
          slot.port   = PORT_W'($urandom_range(0, 3));
          slot.addr   = pick_addr(slot.vrf);
          slot.tag    = next_tag;
          next_tag++;
          round = group_round[slot.vrf][slot.addr[L6_ADDR_W-1-:10]];
          best  = (round < 0) ? '0 : reference_match(round_routes[round][slot.vrf], slot.addr);
          expect_queue.push_back('{due: next + DUE_OFFSET, slot: slot, best: best});
        end else if (draw < lookup_share + token_share) begin
          slot.token = 1'b1;
        end
      end
      slot_s1 <= slot;

      for (int unsigned ram = 0; ram < L6_NUM_RAMS; ram++) begin
        merge_ram_req[ram] <= (ram_queue[ram].size() > 0) ? ram_queue[ram][0] : '0;
      end
      cyc <= next;
    end
  end

  // ===========================================================================
  // Rounds
  // ===========================================================================

  function automatic bit queues_empty(bit with_g1);
    for (int unsigned ram = with_g1 ? 0 : 1; ram < L6_NUM_RAMS; ram++) begin
      if (ram_queue[ram].size() != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic start_half(int unsigned half);
    lf1_next = (half == 0) ? 1 : LF1_HALF;
    for (int unsigned stage = L6_FIRST_CHUNK; stage <= L6_STAGES; stage++) begin
      chunk_next[stage] = half * CHUNK_HALF;
      leaf_next[stage]  = half * LEAF_HALF;
    end
  endtask

  task automatic run_round(int round);
    l6_ram_req_t g1_writes[$];
    current_round = round;
    start_half(round % 2);
    written.delete();
    for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
      build_vrf(vrf, round_routes[round][vrf], round);
    end
    check(lf1_next <= ((round % 2 == 0) ? LF1_HALF : LF1_WORDS), "LF1 half overflows");
    for (int unsigned stage = L6_FIRST_CHUNK; stage <= L6_STAGES; stage++) begin
      check(chunk_next[stage] <= (round % 2 + 1) * CHUNK_HALF && leaf_next[stage] <= (round % 2 + 1) * LEAF_HALF,
            $sformatf("stage %0d half overflows", stage));
    end

    // Blocks first, group words once every block write has been taken
    g1_writes = ram_queue[L6_RAM_G1];
    ram_queue[L6_RAM_G1].delete();
    token_share = 20;
    while (!queues_empty(1'b1)) @(posedge clk);
    ram_queue[L6_RAM_G1] = g1_writes;
    while (!queues_empty(1'b1)) @(posedge clk);

    // Read back a sample of the words written
    for (int unsigned index = 0; index < 40 && written.size() != 0; index++) begin
      written_s word;
      word = written[$urandom_range(0, written.size()-1)];
      queue_read(word.ram, word.addr);
      pending_read_data[word.ram].push_back(word.data);
    end
    repeat (LOOKUP_CYCLES) @(posedge clk);
    check(queues_empty(1'b1), $sformatf("round %0d: merge queues not drained", round));
  endtask

  initial begin
    pass_count    = 0;
    fail_count    = 0;
    current_round = 0;
    next_tag      = '0;
    lookup_share  = 0;
    token_share   = 0;
    foreach (group_round[vrf, group]) begin
      group_round[vrf][group] = -1;
    end

    round_routes[0][0] = directed_sparse();
    round_routes[0][1] = directed_dense();
    round_routes[1][0] = directed_dense();
    round_routes[1][1] = directed_sparse();
    for (int unsigned round = 2; round < ROUNDS; round++) begin
      for (int unsigned vrf = 0; vrf < NUM_VRF; vrf++) begin
        round_routes[round][vrf] = random_routes(40);
      end
    end

    wait (rst_n === 1'b1 && init_done === 1'b1);
    repeat (4) @(posedge clk);
    lookup_share = 70;
    token_share  = 10;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      run_round(round);
    end
    lookup_share = 0;
    repeat (L6_LATENCY + 8) @(posedge clk);
    check(expect_queue.size() == 0, "lookups still expected at the end");
    finish_run();
  end

  // ===========================================================================
  // Completion and watchdog
  // ===========================================================================

  // Checker assertion failures count as failed checks
  task automatic finish_run();
    int unsigned failed;
    failed = fail_count + chn_lookup_chk_pkg::failures;
    $display("%0d passed, %0d failed", pass_count, failed);
    if (failed != 0) begin
      $error("lpm6 lookup unit test failed");
    end
    $finish;
  endtask

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
    fail_count++;
    finish_run();
  end

endmodule
