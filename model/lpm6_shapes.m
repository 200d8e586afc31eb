-- =============================================================================
-- lpm6_shapes.m : IPv6 commit shapes against in-flight lookups
-- =============================================================================

-- A 3-bit address with one bit a stage: stage 1 (level 1) takes bit 2, stage 2
-- takes bit 1 and stage 3 takes bit 0, and a route of length k sits in stage
-- k. Nodes below level 1 exist only where a route ends or two paths part, and
-- a pointer may skip stage 2. Each node has two physical blocks, so a rebuild
-- writes the spare block and a commit switches one pointer.

-- =============================================================================
-- Sizes and protocol options
-- =============================================================================

const
  -- Three keys of the catalogue below
  KEY_A               : 0;
  KEY_B               : 1;
  KEY_C               : 2;
  RECLAIM_DELAY       : 3;

  -- Protocol rules, each set to false reproduces its counterexample
  COVER_ON_COMMIT     : true;
  BUILD_BEFORE_COMMIT : true;
  COVERS_BEFORE_RETIRE : true;

  LAST_STAGE          : 4;
  NUM_KEYS            : 3;
  NUM_CATALOGUE       : 6;
  NUM_NODES           : 7;
  NUM_BLOCKS          : 14;

type
  addr_t     : 0..7;
  len_t      : 0..3;
  stage_t    : 1..LAST_STAGE;
  key_t      : 0..NUM_KEYS-1;
  catalog_t  : 0..NUM_CATALOGUE-1;
  node_t     : 0..NUM_NODES-1;
  block_t    : 0..NUM_BLOCKS-1;
  position_t : 0..1;
  timer_t    : 0..RECLAIM_DELAY;

  route_set_t : array [key_t] of boolean;

  leaf_kind_t : enum { EMPTY, ROUTE, POINTER };

  -- Logical leaf: a pointer names a node
  logical_leaf_t : record
    kind   : leaf_kind_t;
    target : node_t;
  end;

  -- Physical leaf: a pointer names a block
  leaf_t : record
    kind   : leaf_kind_t;
    target : block_t;
  end;

  block_state_t : enum { FREE, BUILT, LIVE, RECLAIM };

  block_info_t : record
    state : block_state_t;
    timer : timer_t;
    leaf  : array [position_t] of leaf_t;
    cover_route : len_t;
  end;

  slot_kind_t : enum { IDLE, LOOKUP, TOKEN };

  -- A token writes at the stage of each of its targets
  token_t : record
    root_valid  : boolean;
    root_block  : block_t;
    ptr_valid   : boolean;
    ptr_block   : block_t;
    ptr_pos     : position_t;
    ptr_target  : block_t;
    cover_valid : boolean;
    cover_block : block_t;
    cover_len   : len_t;
  end;

  slot_t : record
    kind        : slot_kind_t;
    addr        : addr_t;
    expected    : len_t;
    delta_match : boolean;
    delta_len   : len_t;
    delta_value : len_t;
    best        : len_t;
    next_valid  : boolean;
    next        : block_t;
    token       : token_t;
  end;

  entry_state_t : enum { NONE, PENDING, MERGING };

  entry_t : record
    state    : entry_state_t;
    del      : boolean;
    fallback : len_t;
  end;

  merge_state_t : enum { M_IDLE, M_BUILD, M_COMMIT, M_COVERS };

  merge_t : record
    state       : merge_state_t;
    key         : key_t;
    target      : boolean;
    before      : route_set_t;
    build       : array [node_t] of boolean;
    old_block   : array [node_t] of block_t;
    retire_old  : array [node_t] of boolean;
    commit      : token_t;
    cover_later : array [node_t] of boolean;
  end;

var
  committed : route_set_t;
  merged    : route_set_t;
  delta     : array [key_t] of entry_t;
  root_ptr  : block_t;
  block     : array [block_t] of block_info_t;
  slot      : array [stage_t] of slot_t;
  merge     : merge_t;

-- =============================================================================
-- Catalogue of keys
-- =============================================================================

--   Id  Key     Place in the trie
--   0   0/1     level 1, position 0 (S of the review case)
--   1   000/3   stage-3 node under path 00
--   2   010/3   stage-3 node under path 01, parts from 1 at stage 2
--   3   100/3   stage-3 node under path 10, parts from 1 at level 1
--   4   00/2    stage-2 route above key 1
--   5   001/3   sibling of key 1 in the same node

function catalog_of(k : key_t) : catalog_t;
begin
  switch k
    case 0: return KEY_A;
    case 1: return KEY_B;
  else
    return KEY_C;
  endswitch;
end;

function key_prefix(k : key_t) : addr_t;
begin
  switch catalog_of(k)
    case 0: return 0;
    case 1: return 0;
    case 2: return 2;
    case 3: return 4;
    case 4: return 0;
  else
    return 1;
  endswitch;
end;

function key_len(k : key_t) : len_t;
begin
  switch catalog_of(k)
    case 0: return 1;
    case 4: return 2;
  else
    return 3;
  endswitch;
end;

function key_matches(k : key_t; a : addr_t) : boolean;
begin
  switch key_len(k)
    case 1: return (a / 4) = (key_prefix(k) / 4);
    case 2: return (a / 2) = (key_prefix(k) / 2);
  else
    return a = key_prefix(k);
  endswitch;
end;

-- Key k lies strictly inside key p
function key_inside(k : key_t; p : key_t) : boolean;
begin
  return key_len(k) > key_len(p) & key_matches(p, key_prefix(k));
end;

function longest(s : route_set_t; a : addr_t) : len_t;
var best : len_t;
begin
  best := 0;
  for k : key_t do
    if s[k] & key_matches(k, a) & key_len(k) > best then
      best := key_len(k);
    endif;
  endfor;
  return best;
end;

-- Longest route of s that strictly contains key k
function fallback_of(s : route_set_t; k : key_t) : len_t;
var best : len_t;
begin
  best := 0;
  for p : key_t do
    if s[p] & key_inside(k, p) & key_len(p) > best then
      best := key_len(p);
    endif;
  endfor;
  return best;
end;

-- =============================================================================
-- Canonical trie of a route set
-- =============================================================================

-- Nodes: 0 level 1, 1 + q the stage-2 node of path q, 3 + p the stage-3 node
-- of path p (p = bits 2 and 1)

function route_at(s : route_set_t; a : addr_t; l : len_t) : boolean;
begin
  return exists k : key_t do s[k] & key_len(k) = l & key_matches(k, a) & key_prefix(k) = a endexists;
end;

function stage3_exists(s : route_set_t; p : 0..3) : boolean;
begin
  return route_at(s, p * 2, 3) | route_at(s, p * 2 + 1, 3);
end;

function stage2_exists(s : route_set_t; q : 0..1) : boolean;
begin
  return route_at(s, q * 4, 2) | route_at(s, q * 4 + 2, 2)
         | (stage3_exists(s, q * 2) & stage3_exists(s, q * 2 + 1));
end;

function node_exists(s : route_set_t; n : node_t) : boolean;
begin
  if n = 0 then
    return true;
  elsif n <= 2 then
    return stage2_exists(s, n - 1);
  else
    return stage3_exists(s, n - 3);
  endif;
end;

function node_stage(n : node_t) : stage_t;
begin
  if n = 0 then
    return 1;
  elsif n <= 2 then
    return 2;
  else
    return 3;
  endif;
end;

-- Path compare of node n against an address
function path_matches(n : node_t; a : addr_t) : boolean;
begin
  if n = 0 then
    return true;
  elsif n <= 2 then
    return (a / 4) = n - 1;
  else
    return (a / 2) = n - 3;
  endif;
end;

function logical_leaf(s : route_set_t; n : node_t; b : position_t) : logical_leaf_t;
var leaf : logical_leaf_t;
var q : 0..1;
var p : 0..3;
begin
  leaf.kind := EMPTY;
  undefine leaf.target;
  if n = 0 then
    q := b;
    if stage2_exists(s, q) then
      leaf.kind := POINTER;
      leaf.target := 1 + q;
    elsif stage3_exists(s, q * 2) then
      leaf.kind := POINTER;
      leaf.target := 3 + q * 2;
    elsif stage3_exists(s, q * 2 + 1) then
      leaf.kind := POINTER;
      leaf.target := 3 + q * 2 + 1;
    elsif route_at(s, q * 4, 1) then
      leaf.kind := ROUTE;
    endif;
  elsif n <= 2 then
    p := (n - 1) * 2 + b;
    if stage3_exists(s, p) then
      leaf.kind := POINTER;
      leaf.target := 3 + p;
    elsif route_at(s, p * 2, 2) then
      leaf.kind := ROUTE;
    endif;
  else
    if route_at(s, (n - 3) * 2 + b, 3) then
      leaf.kind := ROUTE;
    endif;
  endif;
  return leaf;
end;

-- Parent node and position of an existing node below level 1
function parent_of(s : route_set_t; n : node_t) : node_t;
begin
  if n >= 3 & stage2_exists(s, (n - 3) / 2) then
    return 1 + (n - 3) / 2;
  endif;
  return 0;
end;

function parent_position(s : route_set_t; n : node_t) : position_t;
begin
  if n <= 2 then
    return n - 1;
  elsif stage2_exists(s, (n - 3) / 2) then
    return (n - 3) % 2;
  endif;
  return (n - 3) / 2;
end;

-- Cover: the route of the parent's own stage over the parent position
function cover_of(s : route_set_t; n : node_t) : len_t;
var parent : node_t;
var b : position_t;
begin
  if n = 0 then
    return 0;
  endif;
  parent := parent_of(s, n);
  b := parent_position(s, n);
  if parent = 0 then
    if route_at(s, b * 4, 1) then
      return 1;
    endif;
  else
    if route_at(s, ((parent - 1) * 2 + b) * 2, 2) then
      return 2;
    endif;
  endif;
  return 0;
end;

-- A node is rebuilt when a position changes kind or route: a leaf serves a
-- whole interval, so only a pointer may be rewritten in place
function needs_build(old : route_set_t; new : route_set_t; n : node_t) : boolean;
var before : logical_leaf_t;
var after : logical_leaf_t;
begin
  if !node_exists(new, n) then
    return false;
  endif;
  if !node_exists(old, n) then
    return true;
  endif;
  for b : position_t do
    before := logical_leaf(old, n, b);
    after := logical_leaf(new, n, b);
    if before.kind != after.kind then
      return true;
    endif;
  endfor;
  return false;
end;

function spare_of(n : node_t; live : block_t) : block_t;
begin
  if live = n * 2 then
    return n * 2 + 1;
  endif;
  return n * 2;
end;

function block_stage(b : block_t) : stage_t;
begin
  return node_stage(b / 2);
end;

-- Live block of a node in the current trie, found by walking it
function live_block(n : node_t) : block_t;
var b : position_t;
var upper : block_t;
begin
  if n = 0 then
    return root_ptr;
  endif;
  b := parent_position(merged, n);
  if parent_of(merged, n) = 0 then
    return block[root_ptr].leaf[b].target;
  endif;
  upper := block[root_ptr].leaf[parent_of(merged, n) - 1].target;
  return block[upper].leaf[b].target;
end;

-- Result of the trie alone, walked at once
function trie_lookup(a : addr_t) : len_t;
var best : len_t;
var leaf : leaf_t;
var current : block_t;
var done : boolean;
begin
  best := 0;
  done := false;
  leaf := block[root_ptr].leaf[a / 4];
  if leaf.kind = ROUTE then
    best := 1;
  endif;
  if leaf.kind != POINTER then
    return best;
  endif;
  current := leaf.target;
  for k := 2 to 3 do
    if !done & block_stage(current) = k then
      if block[current].cover_route > best then
        best := block[current].cover_route;
      endif;
      if !path_matches(current / 2, a) then
        done := true;
      else
        if k = 2 then
          leaf := block[current].leaf[(a / 2) % 2];
        else
          leaf := block[current].leaf[a % 2];
        endif;
        if leaf.kind = ROUTE then
          best := k;
        endif;
        if leaf.kind = POINTER then
          current := leaf.target;
        else
          done := true;
        endif;
      endif;
    endif;
  endfor;
  return best;
end;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure clear_token(var t : token_t);
begin
  t.root_valid := false;
  undefine t.root_block;
  t.ptr_valid := false;
  undefine t.ptr_block;
  undefine t.ptr_pos;
  undefine t.ptr_target;
  t.cover_valid := false;
  undefine t.cover_block;
  undefine t.cover_len;
end;

procedure clear_slot(var s : slot_t);
begin
  s.kind := IDLE;
  undefine s.addr;
  undefine s.expected;
  undefine s.delta_match;
  undefine s.delta_len;
  undefine s.delta_value;
  undefine s.best;
  undefine s.next_valid;
  undefine s.next;
  clear_token(s.token);
end;

procedure clear_merge();
begin
  merge.state := M_IDLE;
  undefine merge.key;
  undefine merge.target;
  undefine merge.before;
  for n : node_t do
    merge.build[n] := false;
    undefine merge.old_block[n];
    merge.retire_old[n] := false;
    merge.cover_later[n] := false;
  endfor;
  clear_token(merge.commit);
end;

function reachable(b : block_t) : boolean;
begin
  return exists k : stage_t do
    slot[k].kind = LOOKUP & k > 1 & slot[k].next_valid & slot[k].next = b
  endexists;
end;

function builds_left() : boolean;
begin
  return exists n : node_t do merge.build[n] endexists;
end;

function covers_left() : boolean;
begin
  return exists n : node_t do merge.cover_later[n] endexists;
end;

function merge_wants_token() : boolean;
begin
  return merge.state = M_COMMIT & (!BUILD_BEFORE_COMMIT | !builds_left())
         | merge.state = M_COVERS & covers_left();
end;

-- Write the new block of node n into its spare
procedure build_node(n : node_t);
var spare : block_t;
var leaf : logical_leaf_t;
var new : route_set_t;
begin
  new := merge.before;
  new[merge.key] := merge.target;
  spare := spare_of(n, merge.old_block[n]);
  block[spare].state := BUILT;
  undefine block[spare].timer;
  block[spare].cover_route := cover_of(new, n);
  for b : position_t do
    leaf := logical_leaf(new, n, b);
    block[spare].leaf[b].kind := leaf.kind;
    undefine block[spare].leaf[b].target;
    if leaf.kind = POINTER then
      if needs_build(merge.before, new, leaf.target) then
        block[spare].leaf[b].target := spare_of(leaf.target, merge.old_block[leaf.target]);
      else
        block[spare].leaf[b].target := merge.old_block[leaf.target];
      endif;
    endif;
  endfor;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate "reset"
begin
  for k : key_t do
    committed[k] := false;
    merged[k] := false;
    delta[k].state := NONE;
    undefine delta[k].del;
    undefine delta[k].fallback;
  endfor;
  for b : block_t do
    block[b].state := FREE;
    undefine block[b].timer;
    undefine block[b].leaf;
    undefine block[b].cover_route;
  endfor;
  root_ptr := 0;
  block[0].state := LIVE;
  block[0].cover_route := 0;
  for b : position_t do
    block[0].leaf[b].kind := EMPTY;
  endfor;
  for k : stage_t do
    clear_slot(slot[k]);
  endfor;
  clear_merge();
end;

-- =============================================================================
-- Commit of a command, between clock edges
-- =============================================================================

-- Each command adds an absent key or deletes a present one. A key under merge
-- takes no command, because shadowing is the update protocol model's part.
ruleset k : key_t do
  rule "commit"
    delta[k].state != MERGING
  ==>
  var adding : boolean;
  var own_fallback : len_t;
  begin
    adding := !committed[k];
    own_fallback := fallback_of(committed, k);
    committed[k] := adding;
    delta[k].state := PENDING;
    delta[k].del := !adding;
    if adding then
      undefine delta[k].fallback;
    else
      delta[k].fallback := own_fallback;
    endif;

    -- Fallback rewrite of pending and merging deletes inside the key
    for d : key_t do
      if d != k & delta[d].state != NONE & delta[d].del & key_inside(d, k) then
        if adding & key_len(k) >= delta[d].fallback then
          delta[d].fallback := key_len(k);
        elsif !adding & delta[d].fallback = key_len(k) then
          delta[d].fallback := own_fallback;
        endif;
      endif;
    endfor;
  end;
endruleset;

-- =============================================================================
-- Merge engine
-- =============================================================================

ruleset k : key_t do
  rule "take"
    merge.state = M_IDLE & delta[k].state = PENDING
    & !exists s : stage_t do slot[s].kind = TOKEN endexists
  ==>
  var new : route_set_t;
  var parent : node_t;
  var commits : 0..3;
  begin
    delta[k].state := MERGING;
    merge.key := k;
    new := merged;
    new[k] := !delta[k].del;
    merge.target := new[k];
    merge.before := merged;
    commits := 0;
    clear_token(merge.commit);

    for n : node_t do
      if node_exists(merged, n) then
        merge.old_block[n] := live_block(n);
      else
        merge.old_block[n] := n * 2 + 1;
      endif;
      merge.build[n] := needs_build(merged, new, n);
      merge.retire_old[n] := node_exists(merged, n) & (merge.build[n] | !node_exists(new, n));
    endfor;

    for n : node_t do
      -- Level 1 rebuilt: the group word moves to its new block
      if n = 0 & merge.build[n] then
        commits := commits + 1;
        merge.commit.root_valid := true;
        merge.commit.root_block := spare_of(0, merge.old_block[0]);
      endif;

      -- A pointer in a kept node moves to a rebuilt node or past a removed one
      if n != 0 & node_exists(new, n) then
        parent := parent_of(new, n);
        if !merge.build[parent]
           & (merge.build[n] | !node_exists(merged, n) | parent_of(merged, n) != parent
              | parent_position(merged, n) != parent_position(new, n)) then
          commits := commits + 1;
          merge.commit.ptr_valid := true;
          merge.commit.ptr_block := merge.old_block[parent];
          merge.commit.ptr_pos := parent_position(new, n);
          if merge.build[n] then
            merge.commit.ptr_target := spare_of(n, merge.old_block[n]);
          else
            merge.commit.ptr_target := merge.old_block[n];
          endif;
        endif;
      endif;

      -- Covers of kept nodes: with a new parent on the commit, else after it
      if n != 0 & node_exists(new, n) & node_exists(merged, n) & !merge.build[n] then
        if (parent_of(merged, n) != parent_of(new, n) | parent_position(merged, n) != parent_position(new, n))
           & COVER_ON_COMMIT then
          merge.commit.cover_valid := true;
          merge.commit.cover_block := merge.old_block[n];
          merge.commit.cover_len := cover_of(new, n);
        elsif cover_of(merged, n) != cover_of(new, n)
              | parent_of(merged, n) != parent_of(new, n)
              | parent_position(merged, n) != parent_position(new, n) then
          merge.cover_later[n] := true;
        endif;
      endif;
    endfor;

    if commits > 1 then
      error "an entry needs more than one commit";
    endif;
    merge.state := M_BUILD;
  end;
endruleset;

ruleset n : node_t do
  rule "build"
    merge.state != M_IDLE & merge.build[n]
    & block[spare_of(n, merge.old_block[n])].state = FREE
  ==>
  begin
    build_node(n);
    merge.build[n] := false;
  end;
endruleset;

rule "builds queued"
  merge.state = M_BUILD
==>
begin
  merge.state := M_COMMIT;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

-- Lookups never meet each other, only tokens, so one lookup at a time is in
-- flight. That keeps the states within reach and loses no order between a
-- lookup and the writes it can see.

ruleset grant : slot_kind_t; a : addr_t do
  rule "clock"
    (grant != TOKEN | merge_wants_token())
    & (grant = LOOKUP | a = 0)
    & (grant != LOOKUP | !exists k : stage_t do slot[k].kind = LOOKUP endexists)
  ==>
  var leaf : leaf_t;
  var stage : stage_t;
  var result : len_t;
  var next_root : block_t;
  var retire : boolean;
  begin
    next_root := root_ptr;

    -- Resolve
    if slot[LAST_STAGE].kind = LOOKUP then
      alias s : slot[LAST_STAGE] do
        if s.delta_match & (s.delta_len >= s.best) then
          result := s.delta_value;
        else
          result := s.best;
        endif;
        if result != s.expected then
          error "lookup equals longest committed match";
        endif;
      endalias;
    endif;

    -- Chunk stages 3 and 2, deepest first
    for k := 3 to 2 by -1 do
      stage := k;
      alias s : slot[stage] do
        if s.kind = LOOKUP & s.next_valid & block_stage(s.next) = stage then
          if block[s.next].state = FREE then
            error "lookup reads a free block";
          endif;
          if block[s.next].cover_route > s.best then
            s.best := block[s.next].cover_route;
          endif;
          if path_matches(s.next / 2, s.addr) then
            if stage = 2 then
              leaf := block[s.next].leaf[(s.addr / 2) % 2];
            else
              leaf := block[s.next].leaf[s.addr % 2];
            endif;
            if leaf.kind = ROUTE then
              s.best := stage;
            endif;
            if leaf.kind = POINTER then
              s.next := leaf.target;
            else
              s.next_valid := false;
              undefine s.next;
            endif;
          else
            s.next_valid := false;
            undefine s.next;
          endif;
        elsif s.kind = TOKEN then
          if s.token.ptr_valid & block_stage(s.token.ptr_block) = stage then
            block[s.token.ptr_block].leaf[s.token.ptr_pos].target := s.token.ptr_target;
          endif;
          if s.token.cover_valid & block_stage(s.token.cover_block) = stage then
            block[s.token.cover_block].cover_route := s.token.cover_len;
          endif;
        endif;
      endalias;
    endfor;

    -- Level 1: group word and its leaf
    alias s : slot[1] do
      if s.kind = LOOKUP then
        if block[root_ptr].state = FREE then
          error "lookup reads a free block";
        endif;
        leaf := block[root_ptr].leaf[s.addr / 4];
        s.best := 0;
        s.next_valid := false;
        if leaf.kind = ROUTE then
          s.best := 1;
        elsif leaf.kind = POINTER then
          s.next_valid := true;
          s.next := leaf.target;
        endif;
      elsif s.kind = TOKEN then
        if s.token.root_valid then
          next_root := s.token.root_block;
        endif;
        if s.token.ptr_valid & block_stage(s.token.ptr_block) = 1 then
          block[s.token.ptr_block].leaf[s.token.ptr_pos].target := s.token.ptr_target;
        endif;
      endif;
    endalias;
    root_ptr := next_root;

    -- Reclaim
    for b : block_t do
      if block[b].state = RECLAIM then
        if block[b].timer = 0 then
          if reachable(b) then
            error "block freed while a lookup can reach it";
          endif;
          block[b].state := FREE;
          undefine block[b].timer;
          undefine block[b].leaf;
          undefine block[b].cover_route;
        else
          block[b].timer := block[b].timer - 1;
        endif;
      endif;
    endfor;

    -- Shift and accept
    for k := LAST_STAGE to 2 by -1 do
      slot[k] := slot[k - 1];
    endfor;
    clear_slot(slot[1]);
    retire := false;
    if grant = LOOKUP then
      slot[1].kind := LOOKUP;
      slot[1].addr := a;
      slot[1].expected := longest(committed, a);
      slot[1].delta_match := false;
      slot[1].delta_len := 0;
      slot[1].delta_value := 0;
      for k : key_t do
        if delta[k].state != NONE & key_matches(k, a) & key_len(k) >= slot[1].delta_len then
          slot[1].delta_match := true;
          slot[1].delta_len := key_len(k);
          if delta[k].del then
            slot[1].delta_value := delta[k].fallback;
          else
            slot[1].delta_value := key_len(k);
          endif;
        endif;
      endfor;
    elsif grant = TOKEN then
      slot[1].kind := TOKEN;
      if merge.state = M_COMMIT then
        slot[1].token := merge.commit;
        for n : node_t do
          if merge.retire_old[n] then
            block[merge.old_block[n]].state := RECLAIM;
            block[merge.old_block[n]].timer := RECLAIM_DELAY;
          endif;
          if !merge.build[n] & block[spare_of(n, merge.old_block[n])].state = BUILT then
            block[spare_of(n, merge.old_block[n])].state := LIVE;
          endif;
        endfor;
        merged[merge.key] := merge.target;
        merge.state := M_COVERS;
        if !COVERS_BEFORE_RETIRE then
          retire := true;
        endif;
      else
        for n : node_t do
          if merge.cover_later[n] & !slot[1].token.cover_valid then
            slot[1].token.cover_valid := true;
            slot[1].token.cover_block := merge.old_block[n];
            slot[1].token.cover_len := cover_of(merged, n);
            merge.cover_later[n] := false;
          endif;
        endfor;
      endif;
    endif;

    -- Retire once every later lookup sees the last write
    if merge.state = M_COVERS & !covers_left() & !builds_left() then
      retire := true;
    endif;
    if retire & merge.state != M_IDLE then
      if delta[merge.key].state = MERGING then
        delta[merge.key].state := NONE;
        undefine delta[merge.key].del;
        undefine delta[merge.key].fallback;
      endif;
      if !covers_left() then
        clear_merge();
      endif;
    endif;
  end;
endruleset;

-- =============================================================================
-- Invariants
-- =============================================================================

invariant "one live block per node"
  forall n : node_t do
    !(block[n * 2].state = LIVE & block[n * 2 + 1].state = LIVE)
  endforall;

invariant "quiet trie holds the merged routes"
  merge.state != M_IDLE
  | (exists k : stage_t do slot[k].kind = TOKEN endexists)
  | forall a : addr_t do trie_lookup(a) = longest(merged, a) endforall;
