// =============================================================================
// tb_merge_ref.svh : route table, trie walk and node structure checks
// =============================================================================

  // ===========================================================================
  // Reference route table
  // ===========================================================================

  typedef struct {
    bit [31:0] prefix;
    int        len;
    int        nh;
  } route_entry_t;

  route_entry_t table_q [NUM_VRF][$];
  route_entry_t table_next [$];
  int unsigned  mid_checks;

  function automatic bit [31:0] mask_of(input int len);
    return (len == 0) ? 32'h0 : (32'hFFFF_FFFF << (32 - len));
  endfunction

  function automatic int find_route(input int vrf, input bit [31:0] prefix, input int len);
    for (int i = 0; i < table_q[vrf].size(); i++) begin
      if ((table_q[vrf][i].len == len) && (table_q[vrf][i].prefix == prefix)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Longest route no longer than max_len covering addr, -1 if none
  function automatic int lpm(input int vrf, input bit [31:0] addr, input int min_len, input int max_len);
    int best;
    best = -1;
    for (int i = 0; i < table_q[vrf].size(); i++) begin
      if ((table_q[vrf][i].len >= min_len) && (table_q[vrf][i].len <= max_len) &&
          (((addr ^ table_q[vrf][i].prefix) & mask_of(table_q[vrf][i].len)) == 0)) begin
        if ((best < 0) || (table_q[vrf][i].len > table_q[vrf][best].len)) begin
          best = i;
        end
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Independent trie lookup, written from the table format
  // ===========================================================================

  function automatic int popcount_upto(input bit [15:0] bits, input int upto);
    int total;
    total = 0;
    for (int b = 0; b <= upto; b++) begin
      total += bits[b];
    end
    return total;
  endfunction

  function automatic leaf_t leaf_at(input int ram, input int index);
    leaf_word_t word;
    word = leaf_word_t'(peek(ram, index >> 2));
    return word[index & 3];
  endfunction

  function automatic route_t trie_lookup(input int vrf, input bit [31:0] addr);
    code_word_t   group;
    code_word_t   dense;
    sparse_word_t sparse;
    route_t       best;
    route_t       cover_route;
    leaf_t        leaf;
    leaf_t        next;
    int           index;
    int           key;
    int           ptr;
    int           count;

    best  = '0;
    group = code_word_t'(peek(RAM_G1, vrf * 1024 + addr[31:22]));
    index = group.base * 4 + group.offset[addr[21:20]] + popcount_upto(group.codeword[addr[21:20]], addr[19:16]) - 1;
    leaf  = leaf_at(RAM_LF1, index);
    if (leaf.kind == LEAF_ROUTE) begin
      best = '{valid: 1'b1, len: leaf.data[19:14], nh: leaf.data[13:0]};
    end
    next = leaf;

    for (int level = 2; level <= 3; level++) begin
      if ((next.kind != LEAF_SPARSE_PTR) && (next.kind != LEAF_DENSE_PTR)) begin
        break;
      end
      key   = (level == 2) ? addr[15:8] : addr[7:0];
      ptr   = next.data;
      cover_route = route_t'(peek((level == 2) ? RAM_COV2 : RAM_COV3, ptr));
      if (next.kind == LEAF_SPARSE_PTR) begin
        sparse = sparse_word_t'(peek((level == 2) ? RAM_C2 : RAM_C3, ptr));
        count  = 0;
        for (int k = 1; k < sparse.count; k++) begin
          if (sparse.head[k] <= key) begin
            count++;
          end
        end
        index = sparse.base * 4 + count;
      end else begin
        dense = code_word_t'(peek((level == 2) ? RAM_C2 : RAM_C3, ptr + key / 64));
        index = dense.base * 4 + dense.offset[(key / 16) % 4] +
                popcount_upto(dense.codeword[(key / 16) % 4], key % 16) - 1;
      end
      leaf = leaf_at((level == 2) ? RAM_LF2 : RAM_LF3, index);
      if (cover_route.valid) begin
        best = cover_route;
      end
      if (leaf.kind == LEAF_ROUTE) begin
        best = '{valid: 1'b1, len: leaf.data[19:14], nh: leaf.data[13:0]};
      end
      next = (level == 2) ? leaf : '0;
      if ((level == 3) && (leaf.kind != LEAF_EMPTY) && (leaf.kind != LEAF_ROUTE)) begin
        fail($sformatf("pointer leaf at level 3 for %h", addr));
      end
    end
    return best;
  endfunction

  // ===========================================================================
  // Node structure, written from the table format
  // ===========================================================================

  function automatic bit is_pointer(input leaf_t leaf);
    return (leaf.kind == LEAF_SPARSE_PTR) || (leaf.kind == LEAF_DENSE_PTR);
  endfunction

  function automatic leaf_t expected_leaf(input int vrf, input bit [31:0] block, input int block_len,
                                          input int level_low, input int level_high);
    leaf_t leaf;
    int    best;
    leaf = '0;
    best = lpm(vrf, block, level_low, level_high);
    if (best >= 0) begin
      leaf.kind = LEAF_ROUTE;
      leaf.data = {LEN_W'(table_q[vrf][best].len), NH_W'(table_q[vrf][best].nh)};
    end
    // Longer routes inside the block need a chunk below it
    if (block_len < 32) begin
      for (int i = 0; i < table_q[vrf].size(); i++) begin
        if ((table_q[vrf][i].len > block_len) && (((table_q[vrf][i].prefix ^ block) & mask_of(block_len)) == 0)) begin
          leaf.kind = LEAF_SPARSE_PTR;
        end
      end
    end
    return leaf;
  endfunction

  function automatic bit leaf_matches(input leaf_t got, input leaf_t want);
    return is_pointer(want) ? is_pointer(got) : (got == want);
  endfunction

  // Expected interval heads under the join rule
  function automatic bit join_head(input int position, input leaf_t leaf, input leaf_t previous, input int top);
    if ((position == 0) || is_pointer(leaf) || (leaf != previous)) begin
      return 1'b1;
    end
    return (leaf.kind == LEAF_ROUTE) && ((position % (1 << (top - leaf.data[19:14]))) == 0);
  endfunction

  function automatic bit check_chunk(input int vrf, input int level, input leaf_t pointer, input bit [31:0] block);
    code_word_t   dense;
    sparse_word_t sparse;
    route_t       cover_got;
    leaf_t        leaf;
    leaf_t        previous;
    leaf_t        want;
    bit [255:0]   heads;
    int           index;
    int           count;
    int           ptr;
    int           best;
    bit           occupied;
    bit           ok;
    int           shift;

    ok    = 1'b1;
    ptr   = pointer.data;
    shift = (level == 2) ? 8 : 0;
    heads = '0;
    count = 0;

    // Cover is the longest route of the level above
    cover_got = route_t'(peek((level == 2) ? RAM_COV2 : RAM_COV3, ptr));
    best      = lpm(vrf, block, (level == 2) ? 1 : 17, (level == 2) ? 16 : 24);
    if ((best < 0) ? cover_got.valid :
        (!cover_got.valid || (cover_got.len != table_q[vrf][best].len) || (cover_got.nh != table_q[vrf][best].nh))) begin
      fail($sformatf("level %0d chunk %0d for %h: cover %0d /%0d nh %0d wrong", level, ptr, block,
                     cover_got.valid, cover_got.len, cover_got.nh));
      ok = 1'b0;
    end

    if (pointer.kind == LEAF_SPARSE_PTR) begin
      sparse = sparse_word_t'(peek((level == 2) ? RAM_C2 : RAM_C3, ptr));
      for (int k = 0; k < sparse.count; k++) begin
        heads[sparse.head[k]] = 1'b1;
      end
      count = sparse.count;
    end else begin
      for (int k = 0; k < 4; k++) begin
        dense = code_word_t'(peek((level == 2) ? RAM_C2 : RAM_C3, ptr + k));
        heads[64*k+:64] = dense.codeword;
      end
      count = $countones(heads);
      if (count <= SPARSE_HEADS) begin
        fail($sformatf("level %0d chunk %0d is dense with %0d intervals", level, ptr, count));
        ok = 1'b0;
      end
    end

    occupied = 1'b0;
    previous = '0;
    for (int key = 0; key < 256; key++) begin
      if (pointer.kind == LEAF_SPARSE_PTR) begin
        index = 0;
        for (int k = 1; k < sparse.count; k++) begin
          if (sparse.head[k] <= key) index++;
        end
        index += sparse.base * 4;
      end else begin
        dense = code_word_t'(peek((level == 2) ? RAM_C2 : RAM_C3, ptr + key / 64));
        index = dense.base * 4 + dense.offset[(key / 16) % 4] +
                popcount_upto(dense.codeword[(key / 16) % 4], key % 16) - 1;
      end
      leaf = leaf_at((level == 2) ? RAM_LF2 : RAM_LF3, index);
      want = expected_leaf(vrf, block | (key << shift), (level == 2) ? 24 : 32, (level == 2) ? 17 : 25,
                           (level == 2) ? 24 : 32);
      if (!leaf_matches(leaf, want)) begin
        fail($sformatf("level %0d chunk %0d position %0d: leaf %h, expected %h", level, ptr, key, leaf, want));
        return 1'b0;
      end
      if (heads[key] != join_head(key, leaf, previous, (level == 2) ? 24 : 32)) begin
        fail($sformatf("level %0d chunk %0d position %0d: head %0d against the join rule", level, ptr, key,
                       heads[key]));
        return 1'b0;
      end
      occupied |= leaf.kind != LEAF_EMPTY;
      if (is_pointer(leaf)) begin
        ok &= check_chunk(vrf, 3, leaf, block | (key << shift));
      end
      previous = leaf;
    end
    if (!occupied) begin
      fail($sformatf("level %0d chunk %0d holds no route and no pointer", level, ptr));
      ok = 1'b0;
    end
    return ok;
  endfunction

  function automatic bit check_group(input int vrf, input int group_index);
    code_word_t group;
    leaf_t      leaf;
    leaf_t      previous;
    leaf_t      want;
    bit [31:0]  block;
    int         index;
    bit         ok;
    ok       = 1'b1;
    group    = code_word_t'(peek(RAM_G1, vrf * 1024 + group_index));
    previous = '0;
    for (int position = 0; position < 64; position++) begin
      block = (group_index << 22) | (position << 16);
      index = group.base * 4 + group.offset[position / 16] +
              popcount_upto(group.codeword[position / 16], position % 16) - 1;
      leaf  = leaf_at(RAM_LF1, index);
      want  = expected_leaf(vrf, block, 16, 1, 16);
      if (!leaf_matches(leaf, want)) begin
        fail($sformatf("group %0d position %0d: leaf %h, expected %h", group_index, position, leaf, want));
        return 1'b0;
      end
      if (group.codeword[position / 16][position % 16] != join_head(position, leaf, previous, 16)) begin
        fail($sformatf("group %0d position %0d: head against the join rule", group_index, position));
        return 1'b0;
      end
      if (is_pointer(leaf)) begin
        ok &= check_chunk(vrf, 2, leaf, block);
      end
      previous = leaf;
    end
    if ((group.codeword == 64'h1) && (leaf.kind == LEAF_EMPTY) && (group.base != 0)) begin
      fail($sformatf("empty group %0d not on the shared EMPTY segment", group_index));
      ok = 1'b0;
    end
    return ok;
  endfunction
