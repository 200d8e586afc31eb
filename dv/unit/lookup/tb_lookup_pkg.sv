// =============================================================================
// tb_lookup_pkg.sv : route model and trie table encoder
// =============================================================================

package tb_lookup_pkg;

  import chn_pkg::*;

  // ===========================================================================
  // Routes and results
  // ===========================================================================

  typedef struct {
    int unsigned vrf;
    bit [31:0]   prefix;
    int unsigned len;
    int unsigned nh;
  } tb_route_t;

  typedef struct {
    bit          valid;
    int unsigned len;
    int unsigned nh;
  } tb_match_t;

  // Delta entry as the resolve stage sees it: a key plus its result
  typedef struct {
    int unsigned vrf;
    bit [31:0]   prefix;
    int unsigned len;
    tb_match_t   result;
  } tb_delta_t;

  function automatic bit [31:0] tb_mask(int unsigned len);
    return (len == 0) ? 32'h0 : ~(32'hFFFF_FFFF >> len);
  endfunction

  function automatic bit tb_covers(bit [31:0] prefix, int unsigned len, bit [31:0] addr);
    return ((prefix ^ addr) & tb_mask(len)) == 32'h0;
  endfunction

  // Leaf encodings, bit positions as in the table format
  localparam int unsigned TB_EMPTY = 0;
  localparam int unsigned TB_ROUTE = 1;
  localparam int unsigned TB_SPARSE = 2;
  localparam int unsigned TB_DENSE = 3;

  function automatic bit [21:0] tb_leaf(int unsigned kind, int unsigned data);
    return {kind[1:0], data[19:0]};
  endfunction

  function automatic bit [21:0] tb_route_leaf(int unsigned len, int unsigned nh);
    return tb_leaf(TB_ROUTE, {len[5:0], nh[13:0]});
  endfunction

  // ===========================================================================
  // Route table with a plain longest-prefix match
  // ===========================================================================

  class tb_route_table;
    tb_route_t routes[$];

    function void add(int unsigned vrf, bit [31:0] prefix, int unsigned len, int unsigned nh);
      tb_route_t route;
      route.vrf    = vrf;
      route.prefix = prefix & tb_mask(len);
      route.len    = len;
      route.nh     = nh;
      foreach (routes[index]) begin
        if (routes[index].vrf == vrf && routes[index].prefix == route.prefix && routes[index].len == len) begin
          routes[index].nh = nh;
          return;
        end
      end
      routes.push_back(route);
    endfunction

    // Longest route of lengths min_len..max_len covering addr; index -1 if none
    function int find(int unsigned vrf, bit [31:0] addr, int unsigned min_len, int unsigned max_len);
      int best;
      best = -1;
      foreach (routes[index]) begin
        if (routes[index].vrf == vrf && routes[index].len >= min_len && routes[index].len <= max_len && tb_covers(
                routes[index].prefix, routes[index].len, addr
            )) begin
          if (best < 0 || routes[index].len > routes[best].len) begin
            best = index;
          end
        end
      end
      return best;
    endfunction

    // Any route of lengths min_len..max_len inside the block addr/block_len
    function bit any_below(int unsigned vrf, bit [31:0] addr, int unsigned block_len, int unsigned min_len,
                           int unsigned max_len);
      foreach (routes[index]) begin
        if (routes[index].vrf == vrf && routes[index].len >= min_len && routes[index].len <= max_len && tb_covers(
                addr, block_len, routes[index].prefix
            )) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function tb_match_t lpm(int unsigned vrf, bit [31:0] addr);
      tb_match_t match;
      int        index;
      index = find(vrf, addr, 1, 32);
      match = '{valid: 1'b0, len: 0, nh: 0};
      if (index >= 0) begin
        match = '{valid: 1'b1, len: routes[index].len, nh: routes[index].nh};
      end
      return match;
    endfunction
  endclass

  // ===========================================================================
  // Trie encoder
  // ===========================================================================

  // One RAM request list per trie RAM, in queue order
  class tb_encoder;
    tb_route_table table_ref;
    int unsigned   num_vrf;
    ram_req_t      requests     [NUM_RAMS] [$];
    int unsigned   next_word    [NUM_RAMS];
    int unsigned   limit_word   [NUM_RAMS];
    int unsigned   sparse_chunks[       2];
    int unsigned   dense_chunks [       2];

    function new(tb_route_table table_ref, int unsigned num_vrf, int unsigned lf1_words, int unsigned c2_words,
                 int unsigned lf2_words, int unsigned c3_words, int unsigned lf3_words);
      this.table_ref = table_ref;
      this.num_vrf   = num_vrf;
      foreach (next_word[ram]) begin
        next_word[ram]  = 0;
        limit_word[ram] = 0;
      end
      // LF1 word 0 is the shared EMPTY segment
      next_word[RAM_LF1]  = 1;
      limit_word[RAM_LF1] = lf1_words;
      limit_word[RAM_C2]  = c2_words;
      limit_word[RAM_LF2] = lf2_words;
      limit_word[RAM_C3]  = c3_words;
      limit_word[RAM_LF3] = lf3_words;
      sparse_chunks       = '{0, 0};
      dense_chunks        = '{0, 0};
    endfunction

    function void push(int unsigned ram, int unsigned addr, bit [103:0] wdata);
      ram_req_t request;
      request.valid = 1'b1;
      request.write = 1'b1;
      request.addr  = addr[15:0];
      request.wdata = wdata;
      requests[ram].push_back(request);
    endfunction

    function int unsigned alloc(int unsigned ram, int unsigned words, int unsigned align);
      int unsigned addr;
      addr = ((next_word[ram] + align - 1) / align) * align;
      if (addr + words > limit_word[ram]) begin
        $fatal(1, "table encoder: pool %0d full", ram);
      end
      next_word[ram] = addr + words;
      return addr;
    endfunction

    // Leaf segment at a word boundary, four leaves a word
    function int unsigned write_segment(int unsigned ram, bit [21:0] leaves[$]);
      int unsigned base;
      int unsigned words;
      bit [103:0] word;
      words = (leaves.size() + 3) / 4;
      base  = alloc(ram, words, 1);
      for (int unsigned w = 0; w < words; w++) begin
        word = '0;
        for (int unsigned slot = 0; slot < 4; slot++) begin
          if (4 * w + slot < leaves.size()) begin
            word[22*slot+:22] = leaves[4*w+slot];
          end
        end
        push(ram, base + w, word);
      end
      return base;
    endfunction

    // Interval starts under the join rule
    function void intervals(bit [21:0] leaves[], int owner[], ref bit starts[], ref bit [21:0] segment[$]);
      starts = new[leaves.size()];
      segment.delete();
      foreach (leaves[pos]) begin
        starts[pos] = (pos == 0) || (leaves[pos] != leaves[pos-1]) || (owner[pos] != owner[pos-1]) ||
                      (leaves[pos][21:20] inside {2'(TB_SPARSE), 2'(TB_DENSE)});
        if (starts[pos]) begin
          segment.push_back(leaves[pos]);
        end
      end
    endfunction

    // Four 16-position codewords, their offsets and a base
    function bit [103:0] code_word(bit starts[], int unsigned first, int unsigned base, int unsigned word_offset);
      bit [103:0] word;
      int unsigned seen;
      word = '0;
      seen = word_offset;
      for (int unsigned j = 0; j < 4; j++) begin
        word[64+6*j+:6] = seen[5:0];
        for (int unsigned b = 0; b < 16; b++) begin
          word[16*j+b] = starts[first+16*j+b];
          seen += starts[first+16*j+b];
        end
      end
      word[88+:16] = base[15:0];
      return word;
    endfunction

    function void build();
      bit groups[int unsigned];
      foreach (table_ref.routes[index]) begin
        tb_route_t route;
        route = table_ref.routes[index];
        if (route.len == 0 || route.vrf >= num_vrf) begin
          continue;
        end
        if (route.len < 10) begin
          for (int unsigned run = 0; run < (1 << (10 - route.len)); run++) begin
            groups[route.vrf*1024+(route.prefix>>22)+run] = 1'b1;
          end
        end else begin
          groups[route.vrf*1024+(route.prefix>>22)] = 1'b1;
        end
      end
      foreach (groups[key]) begin
        build_group(key / 1024, key % 1024);
      end
      // Default routes
      foreach (table_ref.routes[index]) begin
        if (table_ref.routes[index].len == 0 && table_ref.routes[index].vrf < num_vrf) begin
          push(RAM_DEF, table_ref.routes[index].vrf, {83'b0, 1'b1, 6'd0, 14'(table_ref.routes[index].nh)});
        end
      end
    endfunction

    function void build_group(int unsigned vrf, int unsigned group);
      bit          [21:0] leaves [];
      int                 owner  [];
      bit                 starts [];
      bit          [21:0] segment[$ ];
      int unsigned        base;
      leaves = new[64];
      owner  = new[64];
      for (int unsigned pos = 0; pos < 64; pos++) begin
        bit [31:0] addr;
        int        route;
        addr  = {group[9:0], pos[5:0], 16'h0};
        route = table_ref.find(vrf, addr, 1, 16);
        if (table_ref.any_below(vrf, addr, 16, 17, 32)) begin
          leaves[pos] = build_chunk(2, vrf, addr);
          owner[pos]  = -1;
        end else if (route >= 0) begin
          leaves[pos] = tb_route_leaf(table_ref.routes[route].len, table_ref.routes[route].nh);
          owner[pos]  = route;
        end else begin
          leaves[pos] = tb_leaf(TB_EMPTY, 0);
          owner[pos]  = -2;
        end
      end
      intervals(leaves, owner, starts, segment);
      base = write_segment(RAM_LF1, segment);
      push(RAM_G1, vrf * 1024 + group, code_word(starts, 0, base, 0));
    endfunction

    // Chunk at addr (a /16 at level 2, a /24 at level 3); returns its pointer leaf
    function bit [21:0] build_chunk(int unsigned level, int unsigned vrf, bit [31:0] addr);
      bit          [ 21:0] leaves      [];
      int                  owner       [];
      bit                  starts      [];
      bit          [ 21:0] segment     [$ ];
      int unsigned         chunk_ram;
      int unsigned         cover_ram;
      int unsigned         leaf_ram;
      int unsigned         block_len;
      int unsigned         shift;
      int unsigned         chunk;
      int unsigned         base;
      int                  cover_route;
      bit          [103:0] word;
      chunk_ram = (level == 2) ? RAM_C2 : RAM_C3;
      cover_ram = (level == 2) ? RAM_COV2 : RAM_COV3;
      leaf_ram  = (level == 2) ? RAM_LF2 : RAM_LF3;
      block_len = (level == 2) ? 16 : 24;
      shift     = (level == 2) ? 8 : 0;
      leaves    = new[256];
      owner     = new[256];
      for (int unsigned pos = 0; pos < 256; pos++) begin
        bit [31:0] key_addr;
        int        route;
        key_addr = addr | (pos << shift);
        route    = table_ref.find(vrf, key_addr, block_len + 1, block_len + 8);
        if (level == 2 && table_ref.any_below(vrf, key_addr, 24, 25, 32)) begin
          leaves[pos] = build_chunk(3, vrf, key_addr);
          owner[pos]  = -1;
        end else if (route >= 0) begin
          leaves[pos] = tb_route_leaf(table_ref.routes[route].len, table_ref.routes[route].nh);
          owner[pos]  = route;
        end else begin
          leaves[pos] = tb_leaf(TB_EMPTY, 0);
          owner[pos]  = -2;
        end
      end
      intervals(leaves, owner, starts, segment);
      base = write_segment(leaf_ram, segment);
      if (segment.size() <= 8) begin
        chunk = alloc(chunk_ram, 1, 1);
        word  = '0;
        foreach (segment[index]) begin
          int unsigned head;
          head = 0;
          for (int unsigned pos = 0, seen = 0; pos < 256; pos++) begin
            if (starts[pos]) begin
              if (seen == index) begin
                head = pos;
              end
              seen++;
            end
          end
          word[8*index+:8] = head[7:0];
        end
        word[64+:4]  = 4'(segment.size());
        word[68+:16] = base[15:0];
        push(chunk_ram, chunk, word);
        sparse_chunks[level-2]++;
      end else begin
        int unsigned leaves_before;
        chunk = alloc(chunk_ram, 4, 4);
        leaves_before = 0;
        for (int unsigned k = 0; k < 4; k++) begin
          int unsigned first_leaf;
          first_leaf = base * 4 + leaves_before;
          push(chunk_ram, chunk + k, code_word(starts, 64 * k, first_leaf / 4, first_leaf % 4));
          for (int unsigned pos = 64 * k; pos < 64 * k + 64; pos++) begin
            leaves_before += starts[pos];
          end
        end
        dense_chunks[level-2]++;
      end
      // Cover: longest route of the level above containing the whole chunk
      cover_route = table_ref.find(vrf, addr, block_len - (level == 2 ? 15 : 7), block_len);
      if (cover_route >= 0) begin
        push(cover_ram, chunk, {
             83'b0, 1'b1, 6'(table_ref.routes[cover_route].len), 14'(table_ref.routes[cover_route].nh)});
      end else begin
        push(cover_ram, chunk, '0);
      end
      return tb_leaf((segment.size() <= 8) ? TB_SPARSE : TB_DENSE, chunk);
    endfunction
  endclass

endpackage
