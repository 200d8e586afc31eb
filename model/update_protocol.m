-- =============================================================================
-- update_protocol.m : commit, merge and retirement protocol of the delta buffer
-- =============================================================================

-- =============================================================================
-- Sizes and protocol options
-- =============================================================================

-- Every prefix is 0...0/len on a 3-bit address, so each route covers every
-- longer one. Lengths 1 and 2 live at level 1 (groups are addr[2:1], so the /1
-- spans a run of two groups), length 3 lives in a level-2 chunk below group 0
-- and /0 is the default register.

const
  NUM_ENTRIES        : 3;
  NUM_NH             : 2;
  MAX_LEN            : 3;

  -- Protocol rules, each set to false reproduces its counterexample
  LOCK_TARGET        : true;
  WITHDRAW_OFFER     : true;
  SEARCH_AFTER_WRITE : true;
  REWRITE_FROZEN_FB  : true;
  FALLBACK_DEFAULT   : true;

  -- One key is left out of each run to keep it under five minutes
  OMITTED_KEY        : 2;

type
  len_t      : 0..MAX_LEN;
  nh_t       : 1..NUM_NH;
  addr_t     : 0..7;
  group_t    : 0..1;
  position_t : 0..1;
  entry_id_t : scalarset(NUM_ENTRIES);

  route_t : record
    valid : boolean;
    len   : len_t;
    nh    : nh_t;
  end;

  leaf_kind_t : enum { EMPTY, ROUTE, PTR };

  leaf_t : record
    kind : leaf_kind_t;
    len  : len_t;
    nh   : nh_t;
  end;

  chunk_t : record
    cover_route : route_t;
    leaf        : array [position_t] of leaf_t;
  end;

  trie_t : record
    default_route : route_t;
    group         : array [group_t] of leaf_t;
    chunk         : chunk_t;
  end;

  entry_state_t : enum { FREE, RESERVED, PENDING, FROZEN };

  entry_t : record
    state    : entry_state_t;
    locked   : boolean;
    shadowed : boolean;
    key      : len_t;
    del      : boolean;
    nh       : nh_t;
    fallback : route_t;
  end;

  command_t : record
    del      : boolean;
    key      : len_t;
    nh       : nh_t;
    fallback : route_t;
  end;

  decision_t : record
    waiting   : boolean;
    target    : entry_id_t;
    overwrite : boolean;
    command   : command_t;
  end;

  write_t : record
    valid     : boolean;
    target    : entry_id_t;
    overwrite : boolean;
    command   : command_t;
  end;

  offer_t : record
    valid : boolean;
    entry : entry_id_t;
  end;

  merge_t : record
    busy  : boolean;
    entry : entry_id_t;
    route : command_t;
    step  : 0..3;
    done  : boolean;
  end;

var
  committed : array [len_t] of route_t;
  delta     : array [entry_id_t] of entry_t;
  trie      : trie_t;
  decision  : decision_t;
  pending   : write_t;
  offer     : offer_t;
  merge     : merge_t;

-- =============================================================================
-- Address and route helpers
-- =============================================================================

function covers(len : len_t; addr : addr_t) : boolean;
var span : 1..8;
begin
  span := 8;
  for i : len_t do
    if i < len then
      span := span / 2;
    endif;
  endfor;
  return addr < span;
end;

function level(len : len_t) : 0..2;
begin
  if len = 0 then
    return 0;
  elsif len <= 2 then
    return 1;
  else
    return 2;
  endif;
end;

procedure clear_route(var r : route_t);
begin
  r.valid := false;
  undefine r.len;
  undefine r.nh;
end;

procedure set_route(var r : route_t; len : len_t; nh : nh_t);
begin
  r.valid := true;
  r.len   := len;
  r.nh    := nh;
end;

procedure clear_leaf(var l : leaf_t);
begin
  l.kind := EMPTY;
  undefine l.len;
  undefine l.nh;
end;

procedure route_leaf(var l : leaf_t; len : len_t; nh : nh_t);
begin
  l.kind := ROUTE;
  l.len  := len;
  l.nh   := nh;
end;

function same_route(a : route_t; b : route_t) : boolean;
begin
  if a.valid != b.valid then
    return false;
  elsif !a.valid then
    return true;
  else
    return a.len = b.len & a.nh = b.nh;
  endif;
end;

function same_leaf(a : leaf_t; b : leaf_t) : boolean;
begin
  if a.kind != b.kind then
    return false;
  elsif a.kind = ROUTE then
    return a.len = b.len & a.nh = b.nh;
  else
    return true;
  endif;
end;

-- =============================================================================
-- Reference: longest match over the committed routes
-- =============================================================================

function reference(addr : addr_t) : route_t;
var r : route_t;
begin
  clear_route(r);
  for len : len_t do
    if committed[len].valid & covers(len, addr) then
      set_route(r, len, committed[len].nh);
    endif;
  endfor;
  return r;
end;

-- Routes the CPU knows as ok'd, which includes a write still in flight
function known(len : len_t) : route_t;
var r : route_t;
begin
  if pending.valid & pending.command.key = len then
    if pending.command.del then
      clear_route(r);
    else
      set_route(r, len, pending.command.nh);
    endif;
    return r;
  else
    return committed[len];
  endif;
end;

function known_fallback(len : len_t) : route_t;
var r : route_t;
var k : route_t;
begin
  clear_route(r);
  for shorter : len_t do
    k := known(shorter);
    if shorter < len & k.valid & (FALLBACK_DEFAULT | shorter > 0) then
      set_route(r, shorter, k.nh);
    endif;
  endfor;
  return r;
end;

-- =============================================================================
-- Lookup: trie walk, delta match and resolve
-- =============================================================================

function trie_best(addr : addr_t) : route_t;
var best : route_t;
var g : 0..3;
begin
  clear_route(best);
  g := addr / 2;
  if g <= 1 then
    if trie.group[g].kind = ROUTE then
      set_route(best, trie.group[g].len, trie.group[g].nh);
    elsif trie.group[g].kind = PTR then
      if trie.chunk.cover_route.valid then
        best := trie.chunk.cover_route;
      endif;
      if trie.chunk.leaf[addr % 2].kind = ROUTE then
        set_route(best, trie.chunk.leaf[addr % 2].len, trie.chunk.leaf[addr % 2].nh);
      endif;
    endif;
  endif;
  return best;
end;

function visible(e : entry_id_t) : boolean;
begin
  return (delta[e].state = PENDING | delta[e].state = FROZEN) & !delta[e].shadowed;
end;

function lookup(addr : addr_t) : route_t;
var best : route_t;
var result : route_t;
var hit : boolean;
var hit_len : len_t;
var hit_entry : entry_id_t;
begin
  best := trie_best(addr);

  hit := false;
  for e : entry_id_t do
    if visible(e) & covers(delta[e].key, addr) then
      if !hit | delta[e].key > hit_len then
        hit := true;
        hit_len := delta[e].key;
        hit_entry := e;
      endif;
    endif;
  endfor;

  if hit & (!best.valid | best.len <= hit_len) then
    if delta[hit_entry].del then
      return delta[hit_entry].fallback;
    endif;
    set_route(result, hit_len, delta[hit_entry].nh);
    return result;
  elsif best.valid then
    return best;
  elsif trie.default_route.valid then
    set_route(result, 0, trie.default_route.nh);
    return result;
  endif;
  clear_route(result);
  return result;
end;

-- =============================================================================
-- Delta buffer
-- =============================================================================

procedure free_entry(e : entry_id_t);
begin
  delta[e].state    := FREE;
  delta[e].locked   := false;
  delta[e].shadowed := false;
  undefine delta[e].key;
  undefine delta[e].del;
  undefine delta[e].nh;
  undefine delta[e].fallback;
end;

function free_count() : 0..NUM_ENTRIES;
var n : 0..NUM_ENTRIES;
begin
  n := 0;
  for e : entry_id_t do
    if delta[e].state = FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function frozen_twin(e : entry_id_t) : boolean;
begin
  return exists other : entry_id_t do
    other != e & delta[other].state = FROZEN & delta[other].key = delta[e].key
  endexists;
end;

function offerable(e : entry_id_t) : boolean;
begin
  return delta[e].state = PENDING & !delta[e].locked & !frozen_twin(e);
end;

-- Fallback rewrite of every tombstone below the written command
procedure rewrite_fallbacks(c : command_t; target : entry_id_t);
begin
  for e : entry_id_t do
    if e != target & delta[e].state != FREE & delta[e].state != RESERVED
       & (REWRITE_FROZEN_FB | delta[e].state = PENDING)
       & delta[e].del & c.key < delta[e].key then
      if !c.del then
        if !delta[e].fallback.valid | c.key >= delta[e].fallback.len then
          set_route(delta[e].fallback, c.key, c.nh);
        endif;
      else
        if delta[e].fallback.valid & delta[e].fallback.len = c.key then
          delta[e].fallback := c.fallback;
        endif;
      endif;
    endif;
  endfor;
end;

-- =============================================================================
-- Merge engine node rules
-- =============================================================================

procedure apply_leaf(var l : leaf_t; r : command_t);
begin
  if l.kind = PTR then
    return;
  endif;
  if !r.del then
    if l.kind = EMPTY | l.len <= r.key then
      route_leaf(l, r.key, r.nh);
    endif;
  elsif l.kind = ROUTE & l.len = r.key then
    if r.fallback.valid & level(r.fallback.len) = level(r.key) then
      route_leaf(l, r.fallback.len, r.fallback.nh);
    else
      clear_leaf(l);
    endif;
  endif;
end;

procedure apply_cover(var c : route_t; r : command_t);
begin
  if !r.del then
    if !c.valid | c.len <= r.key then
      set_route(c, r.key, r.nh);
    endif;
  elsif c.valid & c.len = r.key then
    if r.fallback.valid & level(r.fallback.len) = level(r.key) then
      c := r.fallback;
    else
      clear_route(c);
    endif;
  endif;
end;

-- Level-2 route under group 0: rebuild, create or remove the chunk
procedure merge_chunk(r : command_t);
var parent : leaf_t;
begin
  parent := trie.group[0];
  if parent.kind = PTR then
    apply_leaf(trie.chunk.leaf[0], r);
    if trie.chunk.leaf[0].kind != ROUTE & trie.chunk.leaf[1].kind != ROUTE then
      if trie.chunk.cover_route.valid then
        route_leaf(trie.group[0], trie.chunk.cover_route.len, trie.chunk.cover_route.nh);
      else
        clear_leaf(trie.group[0]);
      endif;
      undefine trie.chunk;
    endif;
  elsif !r.del then
    if parent.kind = ROUTE then
      set_route(trie.chunk.cover_route, parent.len, parent.nh);
    else
      clear_route(trie.chunk.cover_route);
    endif;
    clear_leaf(trie.chunk.leaf[0]);
    clear_leaf(trie.chunk.leaf[1]);
    apply_leaf(trie.chunk.leaf[0], r);
    trie.group[0].kind := PTR;
    undefine trie.group[0].len;
    undefine trie.group[0].nh;
  endif;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate "reset"
begin
  for len : len_t do
    clear_route(committed[len]);
  endfor;
  for e : entry_id_t do
    free_entry(e);
  endfor;
  clear_route(trie.default_route);
  for g : group_t do
    clear_leaf(trie.group[g]);
  endfor;
  undefine trie.chunk;
  decision.waiting := false;
  undefine decision.target;
  undefine decision.overwrite;
  undefine decision.command;
  pending.valid := false;
  undefine pending.target;
  undefine pending.overwrite;
  undefine pending.command;
  offer.valid := false;
  undefine offer.entry;
  merge.busy := false;
  merge.done := false;
  undefine merge.entry;
  undefine merge.route;
  undefine merge.step;
end;

-- =============================================================================
-- Update processor: decision, status transfer, delta write
-- =============================================================================

function has_pending(key : len_t) : boolean;
begin
  return exists e : entry_id_t do
    visible(e) & delta[e].key = key & delta[e].state = PENDING
  endexists;
end;

function make_command(key : len_t; del : boolean; nh : nh_t) : command_t;
var c : command_t;
begin
  c.del := del;
  c.key := key;
  if del then
    undefine c.nh;
    c.fallback := known_fallback(key);
  else
    c.nh := nh;
    clear_route(c.fallback);
  endif;
  return c;
end;

-- The CPU deletes only routes it has
function command_allowed(key : len_t; del : boolean; nh : nh_t) : boolean;
var k : route_t;
begin
  k := known(key);
  return !decision.waiting & (!SEARCH_AFTER_WRITE | !pending.valid)
         & key != OMITTED_KEY & (!del | (nh = 1 & k.valid));
end;

procedure lock_target(target : entry_id_t; overwrite : boolean; c : command_t);
begin
  if LOCK_TARGET then
    delta[target].locked := true;
  endif;
  if WITHDRAW_OFFER & offer.valid then
    if offer.entry = target then
      offer.valid := false;
      undefine offer.entry;
    endif;
  endif;
  decision.waiting   := true;
  decision.target    := target;
  decision.overwrite := overwrite;
  decision.command   := c;
end;

ruleset key : len_t; del : boolean; nh : nh_t; target : entry_id_t do
  rule "decide overwrite"
    command_allowed(key, del, nh)
    & delta[target].state = PENDING & delta[target].key = key
  ==>
  var c : command_t;
  begin
    c := make_command(key, del, nh);
    lock_target(target, true, c);
  end;

  -- Adds keep the last free entry for deletes, and a refusal changes nothing
  rule "decide new entry"
    command_allowed(key, del, nh) & !has_pending(key)
    & delta[target].state = FREE & free_count() >= (del ? 1 : 2)
  ==>
  var c : command_t;
  begin
    c := make_command(key, del, nh);
    delta[target].state := RESERVED;
    lock_target(target, false, c);
  end;
endruleset;

rule "status transfer"
  decision.waiting & !pending.valid
==>
begin
  pending.valid     := true;
  pending.target    := decision.target;
  pending.overwrite := decision.overwrite;
  pending.command   := decision.command;
  decision.waiting  := false;
  undefine decision.target;
  undefine decision.overwrite;
  undefine decision.command;
end;

rule "delta write"
  pending.valid
==>
var t : entry_id_t;
var c : command_t;
begin
  t := pending.target;
  c := pending.command;

  if pending.overwrite then
    if delta[t].state != PENDING then
      error "commit overwrites an entry that is no longer pending";
    endif;
  elsif delta[t].state != RESERVED then
    error "commit writes an entry that was not reserved";
  endif;

  -- Shadow mark and fallback rewrites on the buffer as it is now
  for e : entry_id_t do
    if e != t & delta[e].state = FROZEN & delta[e].key = c.key then
      delta[e].shadowed := true;
    endif;
  endfor;
  rewrite_fallbacks(c, t);

  delta[t].state    := PENDING;
  delta[t].locked   := false;
  delta[t].shadowed := false;
  delta[t].key      := c.key;
  delta[t].del      := c.del;
  if c.del then
    undefine delta[t].nh;
  else
    delta[t].nh := c.nh;
  endif;
  delta[t].fallback := c.fallback;

  if c.del then
    clear_route(committed[c.key]);
  else
    set_route(committed[c.key], c.key, c.nh);
  endif;

  pending.valid := false;
  undefine pending.target;
  undefine pending.overwrite;
  undefine pending.command;
end;

-- =============================================================================
-- Hand-off and merge engine
-- =============================================================================

ruleset e : entry_id_t do
  rule "offer"
    !merge.busy & !offer.valid & offerable(e)
  ==>
  begin
    offer.valid := true;
    offer.entry := e;
  end;
endruleset;

rule "take"
  !merge.busy & offer.valid
==>
var e : entry_id_t;
begin
  e := offer.entry;
  if delta[e].state != PENDING | delta[e].locked then
    error "take of an entry that is locked or not pending";
  endif;
  delta[e].state := FROZEN;
  merge.busy := true;
  merge.done := false;
  merge.entry := e;
  merge.route.del := delta[e].del;
  merge.route.key := delta[e].key;
  if delta[e].del then
    undefine merge.route.nh;
  else
    merge.route.nh := delta[e].nh;
  endif;
  merge.route.fallback := delta[e].fallback;
  merge.step := 0;
  offer.valid := false;
  undefine offer.entry;
end;

-- One commit write per firing, carried by its own token
rule "merge step"
  merge.busy & !merge.done
==>
var r : command_t;
begin
  r := merge.route;
  switch level(r.key)
  case 0:
    if r.del then
      clear_route(trie.default_route);
    else
      set_route(trie.default_route, 0, r.nh);
    endif;
    merge.done := true;
  case 1:
    -- Group words of the run first, then the covers below it
    if merge.step = 0 then
      apply_leaf(trie.group[0], r);
      merge.step := 1;
      if r.key = 2 then
        merge.step := 2;
      endif;
    elsif merge.step = 1 then
      apply_leaf(trie.group[1], r);
      merge.step := 2;
    else
      if trie.group[0].kind = PTR then
        apply_cover(trie.chunk.cover_route, r);
      endif;
      merge.done := true;
    endif;
  case 2:
    merge_chunk(r);
    merge.done := true;
  endswitch;
end;

rule "retire"
  merge.busy & merge.done
==>
var e : entry_id_t;
begin
  e := merge.entry;
  if delta[e].state != FROZEN | delta[e].locked then
    error "retire of an entry that is not frozen";
  endif;
  free_entry(e);
  merge.busy := false;
  merge.done := false;
  undefine merge.entry;
  undefine merge.route;
  undefine merge.step;
end;

-- =============================================================================
-- Properties
-- =============================================================================

function lookup_correct(addr : addr_t) : boolean;
var got : route_t;
var want : route_t;
begin
  got := lookup(addr);
  want := reference(addr);
  return same_route(got, want);
end;

invariant "lookup equals longest committed match"
  forall addr : addr_t do
    lookup_correct(addr)
  endforall;

invariant "at most one visible entry per key"
  forall a : entry_id_t do
    forall b : entry_id_t do
      (a != b & visible(a) & visible(b)) -> delta[a].key != delta[b].key
    endforall
  endforall;

invariant "at most one frozen entry"
  forall a : entry_id_t do
    forall b : entry_id_t do
      (a != b & delta[a].state = FROZEN) -> delta[b].state != FROZEN
    endforall
  endforall;

-- Once the buffer drains the trie holds exactly the committed routes
function quiet() : boolean;
begin
  return !decision.waiting & !pending.valid & !merge.busy
         & forall e : entry_id_t do delta[e].state = FREE endforall;
end;

function canonical_group0() : leaf_t;
var l : leaf_t;
begin
  if committed[3].valid then
    l.kind := PTR;
    undefine l.len;
    undefine l.nh;
  elsif committed[2].valid then
    route_leaf(l, 2, committed[2].nh);
  elsif committed[1].valid then
    route_leaf(l, 1, committed[1].nh);
  else
    clear_leaf(l);
  endif;
  return l;
end;

function canonical_cover() : route_t;
var r : route_t;
begin
  clear_route(r);
  if committed[2].valid then
    set_route(r, 2, committed[2].nh);
  elsif committed[1].valid then
    set_route(r, 1, committed[1].nh);
  endif;
  return r;
end;

function trie_canonical() : boolean;
var g1 : leaf_t;
var g0 : leaf_t;
var cover_route : route_t;
begin
  g0 := canonical_group0();
  cover_route := canonical_cover();
  if committed[1].valid then
    route_leaf(g1, 1, committed[1].nh);
  else
    clear_leaf(g1);
  endif;
  if !same_route(trie.default_route, committed[0]) then
    return false;
  endif;
  if !same_leaf(trie.group[0], g0) | !same_leaf(trie.group[1], g1) then
    return false;
  endif;
  if trie.group[0].kind = PTR then
    return same_route(trie.chunk.cover_route, cover_route)
           & trie.chunk.leaf[0].kind = ROUTE & trie.chunk.leaf[0].nh = committed[3].nh
           & trie.chunk.leaf[1].kind = EMPTY;
  endif;
  return true;
end;

invariant "drained trie holds the committed routes"
  quiet() -> trie_canonical();

liveness "buffer drains"
  quiet();
