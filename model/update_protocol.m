-- =============================================================================
-- update_protocol.m : commit, merge and retirement protocol of the delta buffer
-- =============================================================================

-- =============================================================================
-- Sizes and protocol options
-- =============================================================================

-- Addresses have 3 bits and groups are addr[2:1]. Each run uses three keys of
-- the catalogue below. A /1 spans two groups and is a long entry, merged one
-- group per step. A /2 fills one group, a /3 lives in the chunk below its
-- group and /0 is the default register.
--
--   id  key     place
--   0   000/0   default register
--   1   000/1   groups 0 and 1, long
--   2   000/2   group 0
--   3   000/3   chunk below group 0
--   4   010/3   chunk below group 1
--   5   010/2   group 1
--   6   100/1   groups 2 and 3, long

const
  NUM_ENTRIES        : 3;
  NUM_NH             : 2;
  NUM_KEYS           : 3;

  KEY_A              : 0;
  KEY_B              : 1;
  KEY_C              : 3;

  -- Protocol rules, each set to false reproduces its counterexample
  LOCK_TARGET        : true;
  WITHDRAW_OFFER     : true;
  SEARCH_AFTER_WRITE : true;
  REWRITE_FROZEN_FB  : true;
  FALLBACK_DEFAULT   : true;
  STEP_ATOMIC        : true;
  REREAD_ON_RESUME   : true;
  ONE_LONG_ENTRY     : true;
  SNAPSHOT_FIRST     : true;
  SNAPSHOT_ROUND     : true;
  ROUND_AFTER_RETIRE : true;

  -- Registered hand-off offer and status transfer ahead of the delta write
  OFFER_STAGE        : true;
  TRANSFER_STAGE     : true;

  -- Long entries in group steps, walked up or down, or merged whole
  LONG_STEPS         : true;
  WALK_DOWN          : false;

type
  key_t      : 0..NUM_KEYS-1;
  key_id_t   : 0..6;
  len_t      : 0..3;
  nh_t       : 1..NUM_NH;
  addr_t     : 0..7;
  group_t    : 0..3;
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
    chunk         : array [group_t] of chunk_t;
  end;

  entry_state_t : enum { FREE, RESERVED, PENDING, FROZEN };

  entry_t : record
    state    : entry_state_t;
    locked   : boolean;
    shadowed : boolean;
    key      : key_t;
    del      : boolean;
    nh       : nh_t;
    fallback : route_t;
  end;

  command_t : record
    del      : boolean;
    key      : key_t;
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

  -- Short entry merged whole, from take to retirement
  whole_t : record
    busy  : boolean;
    entry : entry_id_t;
    route : command_t;
    step  : 0..3;
    done  : boolean;
  end;

  long_phase_t : enum { GROUP_WORD, CHUNK_COVER, STEP_DONE };

  -- Held long entry, running a step or suspended between steps
  long_t : record
    held        : boolean;
    running     : boolean;
    entry       : entry_id_t;
    route       : command_t;
    group       : group_t;
    last        : group_t;
    phase       : long_phase_t;
    stale       : boolean;
    copy_leaf   : leaf_t;
    copy_cover  : route_t;
  end;

var
  committed         : array [key_t] of route_t;
  delta             : array [entry_id_t] of entry_t;
  trie              : trie_t;
  decision          : decision_t;
  pending           : write_t;
  offer             : offer_t;
  whole             : whole_t;
  long              : long_t;
  snapshot          : array [entry_id_t] of boolean;
  shorts_since_step : 0..NUM_ENTRIES-1;
  steps_waited      : array [entry_id_t] of 0..1;

-- =============================================================================
-- Key catalogue
-- =============================================================================

function key_id(k : key_t) : key_id_t;
begin
  switch k
  case 0:
    return KEY_A;
  case 1:
    return KEY_B;
  else
    return KEY_C;
  endswitch;
end;

function key_len(k : key_t) : len_t;
begin
  switch key_id(k)
  case 0:
    return 0;
  case 1, 6:
    return 1;
  case 2, 5:
    return 2;
  else
    return 3;
  endswitch;
end;

function key_prefix(k : key_t) : addr_t;
begin
  switch key_id(k)
  case 4, 5:
    return 2;
  case 6:
    return 4;
  else
    return 0;
  endswitch;
end;

function span(len : len_t) : 1..8;
begin
  switch len
  case 0:
    return 8;
  case 1:
    return 4;
  case 2:
    return 2;
  else
    return 1;
  endswitch;
end;

function covers(k : key_t; addr : addr_t) : boolean;
begin
  return addr / span(key_len(k)) = key_prefix(k) / span(key_len(k));
end;

-- Key a strictly covers key b
function key_covers(a : key_t; b : key_t) : boolean;
begin
  return key_len(a) < key_len(b) & covers(a, key_prefix(b));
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

function is_long(k : key_t) : boolean;
begin
  return LONG_STEPS & key_len(k) = 1;
end;

function low_group(k : key_t) : group_t;
begin
  return key_prefix(k) / 2;
end;

function high_group(k : key_t) : group_t;
begin
  return (key_prefix(k) + span(key_len(k)) - 1) / 2;
end;

function first_group(k : key_t) : group_t;
begin
  return WALK_DOWN ? high_group(k) : low_group(k);
end;

function last_group(k : key_t) : group_t;
begin
  return WALK_DOWN ? low_group(k) : high_group(k);
end;

function next_group(g : group_t) : group_t;
begin
  return WALK_DOWN ? g - 1 : g + 1;
end;

-- =============================================================================
-- Route helpers
-- =============================================================================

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

procedure pointer_leaf(var l : leaf_t);
begin
  l.kind := PTR;
  undefine l.len;
  undefine l.nh;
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
var best : len_t;
begin
  clear_route(r);
  best := 0;
  for k : key_t do
    if committed[k].valid & covers(k, addr) & (!r.valid | key_len(k) > best) then
      set_route(r, key_len(k), committed[k].nh);
      best := key_len(k);
    endif;
  endfor;
  return r;
end;

-- Routes the CPU knows as ok'd, which includes a write still in flight
function known(k : key_t) : route_t;
var r : route_t;
begin
  if pending.valid & pending.command.key = k then
    if pending.command.del then
      clear_route(r);
    else
      set_route(r, key_len(k), pending.command.nh);
    endif;
    return r;
  else
    return committed[k];
  endif;
end;

function known_fallback(k : key_t) : route_t;
var r : route_t;
var other : route_t;
begin
  clear_route(r);
  for shorter : key_t do
    other := known(shorter);
    if key_covers(shorter, k) & other.valid & (FALLBACK_DEFAULT | key_len(shorter) > 0)
       & (!r.valid | key_len(shorter) > r.len) then
      set_route(r, key_len(shorter), other.nh);
    endif;
  endfor;
  return r;
end;

-- =============================================================================
-- Lookup: trie walk, delta match and resolve
-- =============================================================================

function trie_best(addr : addr_t) : route_t;
var best : route_t;
var g : group_t;
begin
  clear_route(best);
  g := addr / 2;
  if trie.group[g].kind = ROUTE then
    set_route(best, trie.group[g].len, trie.group[g].nh);
  elsif trie.group[g].kind = PTR then
    if trie.chunk[g].cover_route.valid then
      best := trie.chunk[g].cover_route;
    endif;
    if trie.chunk[g].leaf[addr % 2].kind = ROUTE then
      set_route(best, trie.chunk[g].leaf[addr % 2].len, trie.chunk[g].leaf[addr % 2].nh);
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
      if !hit | key_len(delta[e].key) > hit_len then
        hit := true;
        hit_len := key_len(delta[e].key);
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
  snapshot[e]       := false;
  steps_waited[e]   := 0;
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

function short_entry(e : entry_id_t) : boolean;
begin
  return !is_long(delta[e].key);
end;

-- Fallback rewrite of every tombstone below the written command
procedure rewrite_fallbacks(c : command_t; target : entry_id_t);
begin
  for e : entry_id_t do
    if e != target & delta[e].state != FREE & delta[e].state != RESERVED
       & (REWRITE_FROZEN_FB | delta[e].state = PENDING)
       & delta[e].del & key_covers(c.key, delta[e].key) then
      if !c.del then
        if !delta[e].fallback.valid | key_len(c.key) >= delta[e].fallback.len then
          set_route(delta[e].fallback, key_len(c.key), c.nh);
        endif;
      else
        if delta[e].fallback.valid & delta[e].fallback.len = key_len(c.key) then
          delta[e].fallback := c.fallback;
        endif;
      endif;
    endif;
  endfor;
end;

-- =============================================================================
-- Rounds between long steps
-- =============================================================================

-- Entries that a round serves before the long entry goes on
function round_member(e : entry_id_t) : boolean;
begin
  return delta[e].state = PENDING & visible(e) & (short_entry(e) | !ONE_LONG_ENTRY);
end;

procedure start_round();
begin
  for e : entry_id_t do
    snapshot[e] := round_member(e);
  endfor;
  shorts_since_step := 0;
end;

function round_open() : boolean;
begin
  return exists e : entry_id_t do snapshot[e] & offerable(e) endexists;
end;

-- A round ends when no entry of its snapshot can be taken, and its marks go
procedure settle_round();
begin
  if !round_open() then
    for e : entry_id_t do
      snapshot[e] := false;
    endfor;
  endif;
  for e : entry_id_t do
    if delta[e].state != PENDING then
      steps_waited[e] := 0;
    endif;
  endfor;
  if !long.held then
    shorts_since_step := 0;
  endif;
end;

-- The hand-off offer of an entry, with the round rules applied
function eligible(e : entry_id_t) : boolean;
begin
  if !offerable(e) then
    return false;
  elsif long.running & !STEP_ATOMIC then
    return short_entry(e);
  elsif long.held then
    if !short_entry(e) & ONE_LONG_ENTRY then
      return false;
    elsif SNAPSHOT_ROUND then
      return snapshot[e];
    else
      return true;
    endif;
  elsif round_open() then
    return snapshot[e];
  endif;
  return true;
end;

-- Every short entry that could be taken now has one more long step ahead of it
procedure count_step();
begin
  for e : entry_id_t do
    if offerable(e) & short_entry(e) then
      if steps_waited[e] = 1 then
        error "a short entry waits for at most one long step";
      endif;
      steps_waited[e] := 1;
    endif;
  endfor;
  shorts_since_step := 0;
end;

-- =============================================================================
-- Merge engine node rules
-- =============================================================================

procedure apply_leaf(var l : leaf_t; r : command_t);
var len : len_t;
begin
  len := key_len(r.key);
  if l.kind = PTR then
    return;
  endif;
  if !r.del then
    if l.kind = EMPTY | l.len <= len then
      route_leaf(l, len, r.nh);
    endif;
  elsif l.kind = ROUTE & l.len = len then
    if r.fallback.valid & level(r.fallback.len) = level(len) then
      route_leaf(l, r.fallback.len, r.fallback.nh);
    else
      clear_leaf(l);
    endif;
  endif;
end;

procedure apply_cover(var c : route_t; r : command_t);
var len : len_t;
begin
  len := key_len(r.key);
  if !r.del then
    if !c.valid | c.len <= len then
      set_route(c, len, r.nh);
    endif;
  elsif c.valid & c.len = len then
    if r.fallback.valid & level(r.fallback.len) = level(len) then
      c := r.fallback;
    else
      clear_route(c);
    endif;
  endif;
end;

-- Level-2 route: rebuild, create or remove the chunk below its group
procedure merge_chunk(r : command_t);
var g : group_t;
var p : position_t;
var parent : leaf_t;
begin
  g := key_prefix(r.key) / 2;
  p := key_prefix(r.key) % 2;
  parent := trie.group[g];
  if parent.kind = PTR then
    apply_leaf(trie.chunk[g].leaf[p], r);
    if trie.chunk[g].leaf[0].kind != ROUTE & trie.chunk[g].leaf[1].kind != ROUTE then
      if trie.chunk[g].cover_route.valid then
        route_leaf(trie.group[g], trie.chunk[g].cover_route.len, trie.chunk[g].cover_route.nh);
      else
        clear_leaf(trie.group[g]);
      endif;
      undefine trie.chunk[g];
    endif;
  elsif !r.del then
    if parent.kind = ROUTE then
      set_route(trie.chunk[g].cover_route, parent.len, parent.nh);
    else
      clear_route(trie.chunk[g].cover_route);
    endif;
    clear_leaf(trie.chunk[g].leaf[0]);
    clear_leaf(trie.chunk[g].leaf[1]);
    apply_leaf(trie.chunk[g].leaf[p], r);
    pointer_leaf(trie.group[g]);
  endif;
end;

-- =============================================================================
-- Start state
-- =============================================================================

procedure clear_long();
begin
  long.held    := false;
  long.running := false;
  long.stale   := false;
  undefine long.entry;
  undefine long.route;
  undefine long.group;
  undefine long.last;
  undefine long.phase;
  undefine long.copy_leaf;
  undefine long.copy_cover;
end;

procedure clear_whole();
begin
  whole.busy := false;
  whole.done := false;
  undefine whole.entry;
  undefine whole.route;
  undefine whole.step;
end;

startstate "reset"
begin
  for k : key_t do
    clear_route(committed[k]);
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
  clear_whole();
  clear_long();
  shorts_since_step := 0;
end;

-- =============================================================================
-- Update processor: decision, status transfer, delta write
-- =============================================================================

function has_pending(k : key_t) : boolean;
begin
  return exists e : entry_id_t do
    visible(e) & delta[e].key = k & delta[e].state = PENDING
  endexists;
end;

function make_command(k : key_t; del : boolean; nh : nh_t) : command_t;
var c : command_t;
begin
  c.del := del;
  c.key := k;
  if del then
    undefine c.nh;
    c.fallback := known_fallback(k);
  else
    c.nh := nh;
    clear_route(c.fallback);
  endif;
  return c;
end;

-- The CPU deletes only routes it has
function command_allowed(k : key_t; del : boolean; nh : nh_t) : boolean;
var route : route_t;
begin
  route := known(k);
  return !decision.waiting & (!SEARCH_AFTER_WRITE | !pending.valid)
         & (!del | (nh = 1 & route.valid));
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
  settle_round();
end;

ruleset k : key_t; del : boolean; nh : nh_t; target : entry_id_t do
  rule "decide overwrite"
    command_allowed(k, del, nh)
    & delta[target].state = PENDING & delta[target].key = k
  ==>
  var c : command_t;
  begin
    c := make_command(k, del, nh);
    lock_target(target, true, c);
  end;

  -- Adds keep the last free entry for deletes, and a refusal changes nothing
  rule "decide new entry"
    command_allowed(k, del, nh) & !has_pending(k)
    & delta[target].state = FREE & free_count() >= (del ? 1 : 2)
  ==>
  var c : command_t;
  begin
    c := make_command(k, del, nh);
    delta[target].state := RESERVED;
    lock_target(target, false, c);
  end;
endruleset;

procedure write_delta();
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
  steps_waited[t]   := 0;

  if c.del then
    clear_route(committed[c.key]);
  else
    set_route(committed[c.key], key_len(c.key), c.nh);
  endif;

  pending.valid := false;
  undefine pending.target;
  undefine pending.overwrite;
  undefine pending.command;
  settle_round();
end;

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
  if !TRANSFER_STAGE then
    write_delta();
  endif;
end;

rule "delta write"
  pending.valid
==>
begin
  write_delta();
end;

-- =============================================================================
-- Hand-off
-- =============================================================================

-- No take while a step is in progress, unless the rule is off
function engine_free() : boolean;
begin
  return !whole.busy & (!long.running | (!STEP_ATOMIC & long.phase = CHUNK_COVER));
end;

procedure take_offer();
var e : entry_id_t;
var r : command_t;
begin
  e := offer.entry;
  if delta[e].state != PENDING | delta[e].locked then
    error "take of an entry that is locked or not pending";
  endif;
  delta[e].state := FROZEN;
  r.del := delta[e].del;
  r.key := delta[e].key;
  if delta[e].del then
    undefine r.nh;
  else
    r.nh := delta[e].nh;
  endif;
  r.fallback := delta[e].fallback;
  offer.valid := false;
  undefine offer.entry;

  if is_long(r.key) then
    -- A single context, so a second long entry replaces the first
    count_step();
    long.held    := true;
    long.running := true;
    long.entry   := e;
    long.route   := r;
    long.group   := first_group(r.key);
    long.last    := last_group(r.key);
    long.phase   := GROUP_WORD;
    long.stale   := false;
    undefine long.copy_leaf;
    undefine long.copy_cover;
  else
    if long.held then
      if shorts_since_step = NUM_ENTRIES - 1 then
        error "a held long entry steps after one round";
      endif;
      shorts_since_step := shorts_since_step + 1;
    endif;
    whole.busy  := true;
    whole.done  := false;
    whole.entry := e;
    whole.route := r;
    whole.step  := 0;
  endif;
  settle_round();
end;

rule "take"
  engine_free() & offer.valid
==>
begin
  take_offer();
end;

ruleset e : entry_id_t do
  rule "offer"
    engine_free() & !offer.valid & eligible(e)
  ==>
  begin
    offer.valid := true;
    offer.entry := e;
    if !OFFER_STAGE then
      take_offer();
    endif;
  end;
endruleset;

-- =============================================================================
-- Merge engine: short entries whole
-- =============================================================================

-- One commit write per firing, carried by its own token
rule "merge commit"
  whole.busy & !whole.done
==>
var r : command_t;
var g : group_t;
var last : 0..1;
begin
  r := whole.route;
  switch level(key_len(r.key))
  case 0:
    if r.del then
      clear_route(trie.default_route);
    else
      set_route(trie.default_route, 0, r.nh);
    endif;
    whole.done := true;
  case 1:
    -- Group words of the run, then the covers of the chunks below them
    last := high_group(r.key) - low_group(r.key);
    if whole.step <= last then
      g := low_group(r.key) + whole.step;
      apply_leaf(trie.group[g], r);
      whole.step := whole.step + 1;
      if whole.step > last then
        whole.step := 2;
      endif;
    else
      g := low_group(r.key) + whole.step - 2;
      if trie.group[g].kind = PTR then
        apply_cover(trie.chunk[g].cover_route, r);
      endif;
      if whole.step - 2 = last then
        whole.done := true;
      else
        whole.step := whole.step + 1;
      endif;
    endif;
  case 2:
    merge_chunk(r);
    whole.done := true;
  endswitch;
end;

procedure retire_entry(e : entry_id_t);
begin
  if delta[e].state != FROZEN | delta[e].locked then
    error "retire of an entry that is not frozen";
  endif;
  free_entry(e);
end;

rule "retire"
  whole.busy & whole.done
==>
begin
  retire_entry(whole.entry);
  clear_whole();
  settle_round();
end;

-- =============================================================================
-- Merge engine: long entry in group steps
-- =============================================================================

-- A step commits the group word and then the cover of the chunk below it
rule "step commit"
  long.running & long.phase != STEP_DONE
==>
var r : command_t;
var g : group_t;
var l : leaf_t;
var c : route_t;
begin
  r := long.route;
  g := long.group;
  if long.phase = GROUP_WORD then
    if long.stale then
      l := long.copy_leaf;
    else
      l := trie.group[g];
    endif;
    apply_leaf(l, r);
    trie.group[g] := l;
    if l.kind = PTR then
      long.phase := CHUNK_COVER;
    endif;
  else
    -- A cover write to a chunk removed since the group word reaches no leaf
    if long.stale then
      c := long.copy_cover;
      apply_cover(c, r);
      trie.chunk[g].cover_route := c;
    elsif trie.group[g].kind = PTR then
      apply_cover(trie.chunk[g].cover_route, r);
    endif;
    long.phase := GROUP_WORD;
  endif;

  -- End of the step: the round start, or the last group done
  if long.phase = GROUP_WORD then
    long.stale := false;
    undefine long.copy_leaf;
    undefine long.copy_cover;
    if g = long.last then
      long.phase := STEP_DONE;
    else
      long.running := false;
      long.group   := next_group(g);
      if !REREAD_ON_RESUME then
        long.copy_leaf := trie.group[long.group];
        if trie.group[long.group].kind = PTR then
          long.copy_cover := trie.chunk[long.group].cover_route;
        endif;
      endif;
      start_round();
    endif;
  endif;
  settle_round();
end;

rule "resume"
  long.held & !long.running & !whole.busy & !offer.valid
  & (!SNAPSHOT_FIRST | !round_open())
==>
begin
  count_step();
  long.running := true;
  long.phase   := GROUP_WORD;
  long.stale   := !REREAD_ON_RESUME;
  settle_round();
end;

rule "retire long"
  long.running & long.phase = STEP_DONE & (STEP_ATOMIC | !whole.busy)
==>
begin
  retire_entry(long.entry);
  clear_long();
  if ROUND_AFTER_RETIRE then
    start_round();
  else
    for other : entry_id_t do
      snapshot[other] := false;
    endfor;
  endif;
  settle_round();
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

-- Ownership: a frozen entry belongs to exactly one merge context
function owners(e : entry_id_t) : 0..2;
var n : 0..2;
begin
  n := 0;
  if whole.busy then
    if whole.entry = e then
      n := n + 1;
    endif;
  endif;
  if long.held then
    if long.entry = e then
      n := n + 1;
    endif;
  endif;
  return n;
end;

invariant "every frozen entry has one merge context"
  forall e : entry_id_t do
    (delta[e].state = FROZEN) = (owners(e) = 1)
  endforall;

-- Once the buffer drains the trie holds exactly the committed routes
function quiet() : boolean;
begin
  return !decision.waiting & !pending.valid & !whole.busy & !long.held
         & forall e : entry_id_t do delta[e].state = FREE endforall;
end;

-- Longest committed level-1 route over group g
function group_route(g : group_t) : route_t;
var r : route_t;
begin
  clear_route(r);
  for k : key_t do
    if level(key_len(k)) = 1 & committed[k].valid & covers(k, 2 * g)
       & (!r.valid | key_len(k) > r.len) then
      set_route(r, key_len(k), committed[k].nh);
    endif;
  endfor;
  return r;
end;

function chunk_leaf(g : group_t; p : position_t) : leaf_t;
var l : leaf_t;
begin
  clear_leaf(l);
  for k : key_t do
    if level(key_len(k)) = 2 & committed[k].valid & key_prefix(k) = 2 * g + p then
      route_leaf(l, key_len(k), committed[k].nh);
    endif;
  endfor;
  return l;
end;

function group_canonical(g : group_t) : boolean;
var r : route_t;
var l : leaf_t;
var has_chunk : boolean;
begin
  r := group_route(g);
  has_chunk := false;
  for p : position_t do
    l := chunk_leaf(g, p);
    if l.kind = ROUTE then
      has_chunk := true;
    endif;
  endfor;
  if has_chunk then
    if trie.group[g].kind != PTR | !same_route(trie.chunk[g].cover_route, r) then
      return false;
    endif;
    for p : position_t do
      if !same_leaf(trie.chunk[g].leaf[p], chunk_leaf(g, p)) then
        return false;
      endif;
    endfor;
    return true;
  elsif r.valid then
    return trie.group[g].kind = ROUTE & trie.group[g].len = r.len & trie.group[g].nh = r.nh;
  endif;
  return trie.group[g].kind = EMPTY;
end;

function default_committed() : route_t;
var r : route_t;
begin
  clear_route(r);
  for k : key_t do
    if key_len(k) = 0 then
      r := committed[k];
    endif;
  endfor;
  return r;
end;

function trie_canonical() : boolean;
begin
  return same_route(trie.default_route, default_committed())
         & forall g : group_t do group_canonical(g) endforall;
end;

invariant "drained trie holds the committed routes"
  quiet() -> trie_canonical();

liveness "buffer drains"
  quiet();
