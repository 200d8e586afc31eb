-- =============================================================================
-- pipeline.m : lookup pipeline, merge tokens and reclaim, cycle by cycle
-- =============================================================================

-- One route key. A lookup reads the commit word R1 in stage 1 (with the delta
-- compare), the chunk pool C in stage 2 and one word of a two-word leaf block
-- in stage 3, where it also resolves. A merge copies the chunk and the leaf
-- block, then commits R1.

-- =============================================================================
-- Sizes and protocol options
-- =============================================================================

const
  NUM_VALUES       : 3;
  NUM_BLOCKS       : 3;
  NUM_ENTRIES      : 2;
  LAST_STAGE       : 3;
  STAGE_R1         : 1;
  STAGE_C          : 2;
  STAGE_L          : 3;
  RECLAIM_DELAY    : 3;

  -- Protocol rules, each set to false reproduces its counterexample
  COMMIT_AFTER_POP : true;
  FREE_AT_GRANT    : true;
  RETIRE_AT_GRANT  : true;

  -- Report a block that returns to its free list while a lookup can reach it
  CHECK_FREE       : true;

type
  -- Route value 0 means no route
  value_t    : 0..NUM_VALUES-1;
  block_t    : 0..NUM_BLOCKS-1;
  word_t     : 0..1;
  stage_t    : 1..LAST_STAGE;
  timer_t    : 0..RECLAIM_DELAY;
  entry_id_t : scalarset(NUM_ENTRIES);

  slot_kind_t : enum { IDLE, LOOKUP, TOKEN };

  -- expected is left undefined once a delta hit has decided the lookup
  slot_t : record
    kind       : slot_kind_t;
    word       : word_t;
    expected   : value_t;
    chunk      : block_t;
    leaf_block : block_t;
  end;

  block_state_t : enum { FREE, BUILDING, LIVE, RECLAIM };

  block_info_t : record
    state : block_state_t;
    timer : timer_t;
  end;

  leaf_block_t : array [word_t] of value_t;

  entry_state_t : enum { EMPTY, RESERVED, PENDING, FROZEN };

  entry_t : record
    state    : entry_state_t;
    locked   : boolean;
    shadowed : boolean;
    value    : value_t;
  end;

  decision_t : record
    waiting : boolean;
    target  : entry_id_t;
    value   : value_t;
  end;

  write_t : record
    valid  : boolean;
    target : entry_id_t;
    value  : value_t;
  end;

  request_t : record
    valid : boolean;
    block : block_t;
    data  : block_t;
  end;

  leaf_request_t : record
    count : 0..2;
    block : block_t;
    value : value_t;
  end;

  merge_state_t : enum { M_IDLE, M_ALLOC, M_WRITES, M_COMMIT };

  merge_t : record
    state     : merge_state_t;
    entry     : entry_id_t;
    value     : value_t;
    new_chunk : block_t;
    new_leaf  : block_t;
    old_chunk : block_t;
    old_leaf  : block_t;
  end;

var
  slot          : array [stage_t] of slot_t;
  r1            : block_t;
  chunk_ram     : array [block_t] of block_t;
  leaf_ram      : array [block_t] of leaf_block_t;
  chunk_info    : array [block_t] of block_info_t;
  leaf_info     : array [block_t] of block_info_t;
  delta         : array [entry_id_t] of entry_t;
  decision      : decision_t;
  pending       : write_t;
  committed     : value_t;
  merge         : merge_t;
  r1_request    : request_t;
  chunk_request : request_t;
  leaf_request  : leaf_request_t;

-- =============================================================================
-- Helpers
-- =============================================================================

procedure clear_slot(var s : slot_t);
begin
  s.kind := IDLE;
  undefine s.word;
  undefine s.expected;
  undefine s.chunk;
  undefine s.leaf_block;
end;

procedure clear_entry(e : entry_id_t);
begin
  delta[e].state    := EMPTY;
  delta[e].locked   := false;
  delta[e].shadowed := false;
  undefine delta[e].value;
end;

function visible(e : entry_id_t) : boolean;
begin
  return (delta[e].state = PENDING | delta[e].state = FROZEN) & !delta[e].shadowed;
end;

function merge_wants_token() : boolean;
begin
  return r1_request.valid | chunk_request.valid | leaf_request.count > 0;
end;

-- Chunk and leaf block a lookup at stage k still has to read
function path_chunk(k : stage_t) : block_t;
begin
  if k <= STAGE_R1 then
    return r1;
  endif;
  return slot[k].chunk;
end;

function path_leaf(k : stage_t) : block_t;
var c : block_t;
begin
  if k <= STAGE_C then
    c := path_chunk(k);
    return chunk_ram[c];
  endif;
  return slot[k].leaf_block;
end;

function chunk_still_read(b : block_t) : boolean;
begin
  return exists k : stage_t do
    slot[k].kind = LOOKUP & k <= STAGE_C & path_chunk(k) = b
  endexists;
end;

function leaf_still_read(b : block_t) : boolean;
begin
  return exists k : stage_t do
    slot[k].kind = LOOKUP & k <= STAGE_L & path_leaf(k) = b
  endexists;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate "reset"
begin
  for k : stage_t do
    clear_slot(slot[k]);
  endfor;
  r1 := 0;
  undefine chunk_ram;
  undefine leaf_ram;
  chunk_ram[0] := 0;
  leaf_ram[0][0] := 0;
  leaf_ram[0][1] := 0;
  for b : block_t do
    chunk_info[b].state := FREE;
    leaf_info[b].state := FREE;
    undefine chunk_info[b].timer;
    undefine leaf_info[b].timer;
  endfor;
  chunk_info[0].state := LIVE;
  leaf_info[0].state := LIVE;
  for e : entry_id_t do
    clear_entry(e);
  endfor;
  decision.waiting := false;
  undefine decision.target;
  undefine decision.value;
  pending.valid := false;
  undefine pending.target;
  undefine pending.value;
  committed := 0;
  merge.state := M_IDLE;
  undefine merge.entry;
  undefine merge.value;
  undefine merge.new_chunk;
  undefine merge.new_leaf;
  undefine merge.old_chunk;
  undefine merge.old_leaf;
  r1_request.valid := false;
  undefine r1_request.block;
  undefine r1_request.data;
  chunk_request.valid := false;
  undefine chunk_request.block;
  undefine chunk_request.data;
  leaf_request.count := 0;
  undefine leaf_request.block;
  undefine leaf_request.value;
end;

-- =============================================================================
-- Commit decision, between clock edges
-- =============================================================================

ruleset value : value_t; target : entry_id_t do
  rule "decide"
    !decision.waiting & !pending.valid
    & ((delta[target].state = PENDING)
       | (delta[target].state = EMPTY
          & !exists e : entry_id_t do delta[e].state = PENDING endexists))
  ==>
  begin
    if delta[target].state = EMPTY then
      delta[target].state := RESERVED;
    endif;
    delta[target].locked := true;
    decision.waiting := true;
    decision.target := target;
    decision.value := value;
  end;
endruleset;

-- =============================================================================
-- One clock cycle
-- =============================================================================

ruleset grant : slot_kind_t; word : word_t; transfer : boolean do
  rule "clock"
    (grant != TOKEN | merge_wants_token())
    & (grant = LOOKUP | word = 0)
    & (!transfer | decision.waiting)
  ==>
  var next_r1 : block_t;
  var r1_pop : boolean;
  var chunk_pop : boolean;
  var leaf_pop : boolean;
  begin
    next_r1 := r1;
    r1_pop := false;
    chunk_pop := false;
    leaf_pop := false;

    -- Stage 3: leaf pool and resolve
    if slot[STAGE_L].kind = LOOKUP then
      alias l : slot[STAGE_L] do
        if isundefined(leaf_ram[l.leaf_block][l.word]) then
          error "lookup reads a leaf word that was never written";
        endif;
        if !isundefined(l.expected) then
          if leaf_ram[l.leaf_block][l.word] != l.expected then
            error "trie result differs from the route committed at acceptance";
          endif;
        endif;
      endalias;
    elsif slot[STAGE_L].kind = TOKEN & leaf_request.count > 0 then
      if leaf_still_read(leaf_request.block) then
        error "leaf block written while a lookup still reads it";
      endif;
      leaf_ram[leaf_request.block][2 - leaf_request.count] := leaf_request.value;
      leaf_pop := true;
    endif;

    -- Stage 2: chunk pool
    if slot[STAGE_C].kind = LOOKUP then
      if isundefined(chunk_ram[slot[STAGE_C].chunk]) then
        error "lookup reads a chunk that was never written";
      endif;
      slot[STAGE_C].leaf_block := chunk_ram[slot[STAGE_C].chunk];
      undefine slot[STAGE_C].chunk;
    elsif slot[STAGE_C].kind = TOKEN & chunk_request.valid then
      if chunk_still_read(chunk_request.block) then
        error "chunk written while a lookup still reads it";
      endif;
      chunk_ram[chunk_request.block] := chunk_request.data;
      chunk_pop := true;
    endif;

    -- Stage 1: commit word and delta compare
    if slot[STAGE_R1].kind = LOOKUP then
      slot[STAGE_R1].chunk := r1;
      for e : entry_id_t do
        if visible(e) then
          if delta[e].value != slot[STAGE_R1].expected then
            error "delta result differs from the route committed at acceptance";
          endif;
          undefine slot[STAGE_R1].expected;
        endif;
      endfor;
    elsif slot[STAGE_R1].kind = TOKEN & r1_request.valid then
      next_r1 := r1_request.data;
      r1_pop := true;
    endif;
    r1 := next_r1;

    -- Shift the pipeline and accept
    for k : stage_t do
      if k < LAST_STAGE then
        slot[LAST_STAGE + 1 - k] := slot[LAST_STAGE - k];
      endif;
    endfor;
    clear_slot(slot[1]);
    if grant = LOOKUP then
      slot[1].kind := LOOKUP;
      slot[1].word := word;
      slot[1].expected := committed;
    elsif grant = TOKEN then
      slot[1].kind := TOKEN;
    endif;

    -- Merge request queues
    if r1_pop then
      r1_request.valid := false;
      undefine r1_request.block;
      undefine r1_request.data;
    endif;
    if chunk_pop then
      chunk_request.valid := false;
      undefine chunk_request.block;
      undefine chunk_request.data;
    endif;
    if leaf_pop then
      leaf_request.count := leaf_request.count - 1;
      if leaf_request.count = 0 then
        undefine leaf_request.block;
        undefine leaf_request.value;
      endif;
    endif;

    -- Reclaim timers, a block returns to its free list when its timer ends
    for b : block_t do
      if chunk_info[b].state = RECLAIM then
        if chunk_info[b].timer = 1 then
          if CHECK_FREE & chunk_still_read(b) then
            error "chunk freed while a lookup still reads it";
          endif;
          chunk_info[b].state := FREE;
          undefine chunk_info[b].timer;
        else
          chunk_info[b].timer := chunk_info[b].timer - 1;
        endif;
      endif;
      if leaf_info[b].state = RECLAIM then
        if leaf_info[b].timer = 1 then
          if CHECK_FREE & leaf_still_read(b) then
            error "leaf block freed while a lookup still reads it";
          endif;
          leaf_info[b].state := FREE;
          undefine leaf_info[b].timer;
        else
          leaf_info[b].timer := leaf_info[b].timer - 1;
        endif;
      endif;
    endfor;

    -- Merge engine
    switch merge.state
    case M_IDLE:
      for e : entry_id_t do
        if merge.state = M_IDLE & delta[e].state = PENDING & !delta[e].locked then
          delta[e].state := FROZEN;
          merge.state := M_ALLOC;
          merge.entry := e;
          merge.value := delta[e].value;
        endif;
      endfor;
    case M_ALLOC:
      -- Stall until reclaim returns a chunk and a leaf block
      for b : block_t do
        if isundefined(merge.new_chunk) & chunk_info[b].state = FREE then
          merge.new_chunk := b;
          chunk_info[b].state := BUILDING;
        endif;
        if isundefined(merge.new_leaf) & leaf_info[b].state = FREE then
          merge.new_leaf := b;
          leaf_info[b].state := BUILDING;
        endif;
        if chunk_info[b].state = LIVE then
          merge.old_chunk := b;
        endif;
        if leaf_info[b].state = LIVE then
          merge.old_leaf := b;
        endif;
      endfor;
      if !isundefined(merge.new_chunk) & !isundefined(merge.new_leaf) then
        leaf_request.count := 2;
        leaf_request.block := merge.new_leaf;
        leaf_request.value := merge.value;
        chunk_request.valid := true;
        chunk_request.block := merge.new_chunk;
        chunk_request.data := merge.new_leaf;
        merge.state := M_WRITES;
      endif;
    else
    endswitch;

    -- Commit only after every write it makes reachable has been popped
    if merge.state = M_WRITES
       & (!COMMIT_AFTER_POP | (!chunk_request.valid & leaf_request.count = 0)) then
      r1_request.valid := true;
      r1_request.block := 0;
      r1_request.data := merge.new_chunk;
      merge.state := M_COMMIT;
      if !FREE_AT_GRANT then
        chunk_info[merge.old_chunk].state := RECLAIM;
        chunk_info[merge.old_chunk].timer := RECLAIM_DELAY;
        leaf_info[merge.old_leaf].state := RECLAIM;
        leaf_info[merge.old_leaf].timer := RECLAIM_DELAY;
      endif;
      if !RETIRE_AT_GRANT then
        clear_entry(merge.entry);
        undefine merge.entry;
      endif;
    endif;

    -- The first token granted once the commit is queued carries it
    if merge.state = M_COMMIT & grant = TOKEN & r1_request.valid then
      if FREE_AT_GRANT then
        chunk_info[merge.old_chunk].state := RECLAIM;
        chunk_info[merge.old_chunk].timer := RECLAIM_DELAY;
        leaf_info[merge.old_leaf].state := RECLAIM;
        leaf_info[merge.old_leaf].timer := RECLAIM_DELAY;
      endif;
      chunk_info[merge.new_chunk].state := LIVE;
      leaf_info[merge.new_leaf].state := LIVE;
      if RETIRE_AT_GRANT then
        clear_entry(merge.entry);
      endif;
      merge.state := M_IDLE;
      undefine merge.entry;
      undefine merge.value;
      undefine merge.new_chunk;
      undefine merge.new_leaf;
      undefine merge.old_chunk;
      undefine merge.old_leaf;
    endif;

    -- Delta write one cycle after the status transfer
    if pending.valid then
      for e : entry_id_t do
        if e != pending.target & delta[e].state = FROZEN then
          delta[e].shadowed := true;
        endif;
      endfor;
      delta[pending.target].state := PENDING;
      delta[pending.target].locked := false;
      delta[pending.target].value := pending.value;
      pending.valid := false;
      undefine pending.target;
      undefine pending.value;
    endif;

    -- Status transfer commits the command
    if transfer then
      pending.valid := true;
      pending.target := decision.target;
      pending.value := decision.value;
      committed := decision.value;
      decision.waiting := false;
      undefine decision.target;
      undefine decision.value;
    endif;
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "at most one visible entry"
  forall a : entry_id_t do
    forall b : entry_id_t do
      (a != b & visible(a)) -> !visible(b)
    endforall
  endforall;

function quiet() : boolean;
begin
  return !decision.waiting & !pending.valid & merge.state = M_IDLE
         & !merge_wants_token()
         & forall e : entry_id_t do delta[e].state = EMPTY endforall;
end;

invariant "drained trie holds the committed route"
  quiet() -> (leaf_ram[chunk_ram[r1]][0] = committed & leaf_ram[chunk_ram[r1]][1] = committed);

liveness "buffer drains"
  quiet();
