===================================
Chinle-LPM Microarchitecture
===================================

1. Design
=========

The core (``chn_lpm_core``) is a single pipeline that takes one slot per clock
from the front end and returns every lookup's result a fixed 26 cycles after
its accept cycle. A slot holds a lookup, a merge token, or nothing. Lookups
walk a three-level trie with strides of 16, 8 and 8 bits while the delta
buffer compares them against its pending route commands. The resolve stage
combines the two with the VRF's default route. Route commands reach the delta
buffer through the update processor, and the merge engine folds each entry
into the trie by copy-on-write, using the merge tokens to reach the trie RAMs.
The allocator hands out the trie's blocks and takes them back once no lookup
can reach them.

The units and the modules that implement them are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Owns
   * - Front end
     - ``chn_fe``
     - port queues, arbiter, result credits, merge slot counter
   * - Level-1 stage
     - ``chn_l1_stage``, ``chn_trie_ram``
     - G1 (``NUM_VRF`` × 1,024 × 104) and LF1 RAMs, table initialization
   * - Chunk stage (levels 2 and 3)
     - ``chn_chunk_stage``, ``chn_trie_ram``
     - chunk, cover and leaf RAMs of its level
   * - Resolve stage
     - ``chn_resolve``
     - default routes, next-hop-to-port table, result ports
   * - Delta buffer
     - ``chn_delta_buf``
     - 256 entries, lookup match, decisions, hand-off
   * - Update processor
     - ``chn_upd_proc``
     - command parsing, per-VRF queues, status stream
   * - Merge engine
     - ``chn_merge``
     - merge sequencer, build buffer, per-RAM request queues
   * - Allocator
     - ``chn_alloc``
     - buddy pools, pages, holds, merge reserve, reclaim queue
   * - Registers
     - ``chn_regs``, ``chn_regs_core``, ``chn_regs_access``
     - APB4 access phase, register file and counters
   * - Wrappers
     - ``chn_ram_sp``, ``chn_fifo``, ``chn_reset_sync``, ``chn_delay``
     - none

2. Pipeline
===========

2.1 Stage table
---------------

The stage table below gives the cycle, counted from the accept cycle 0, in
which each step of a lookup takes place. Every RAM read takes two cycles: the
address is presented from a register, the macro latches it, and the wrapper
registers the data.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Lookup
     - Delta match
   * - 0
     - arbiter grant, queue pop
     -
   * - 1
     - issue register, G1 address
     - compare against every entry
   * - 2
     - G1 read
     - reduce 256 to 64
   * - 3
     - codeword select, popcount
     - reduce 64 to 16
   * - 4
     - leaf index add
     - reduce 16 to 4
   * - 5 to 6
     - LF1 read
     - reduce 4 to 1, register
   * - 7
     - leaf decode, next chunk address
     -
   * - 8 to 14
     - level 2: chunk and cover read, head search or popcount, index add,
       leaf read, decode
     -
   * - 15 to 21
     - level 3, as level 2
     -
   * - 22
     - resolve trie, delta and default route
     -
   * - 23 to 25
     - rpf2 next-hop-to-port read and verdict, output register
     -
   * - 26
     - result on the port
     -

2.2 Merge tokens
----------------

A merge token travels down the pipeline in a slot of its own. When it reaches a
RAM's address cycle (G1 1, LF1 5, C2 and COV2 8, LF2 12, C3 and COV3 15, LF3
19, default route 22), that RAM serves the head of the merge engine's queue for
it, a read or a write, in place of a lookup access. Read data returns two
cycles later. A lookup accepted after a token therefore sees every access of
that token at every stage, and a lookup accepted before it sees none.

2.3 Resolve and results
-----------------------

The resolve stage combines, in cycle 22, the best trie match carried down the
levels, the delta match delayed from cycle 6, and the VRF's default route, and
applies the VRF enable and strict RPF mode that were sampled at acceptance and
travel with the slot. In lpm4 the result then passes three registers to reach
its port in cycle 26. In rpf2 the source lookup's next hop addresses the
next-hop-to-port RAM in cycle 23, and the verdict joins the destination
result, issued one cycle later, in the destination's cycle 24, so the result
leaves in cycle 26 of the request. A register access to that
RAM is served in a cycle in which no source lookup needs it.

2.4 Initialization
------------------

After reset the level-1 stage writes every group word to one EMPTY interval
at LF1 word 0 and clears that word, one word per cycle. The allocator puts
every page on its free list, one page per cycle, and in rpf2 the resolve stage
writes every next-hop-to-port entry invalid, which takes 16,384 cycles. The
ports become ready once all three have finished.

3. Table Format
===============

A leaf is 22 bits, {type[1:0], data[19:0]}. Its type is EMPTY, ROUTE (data
holds len[5:0] and nh[13:0]), SPARSE_PTR or DENSE_PTR (data holds a chunk word
address). Leaf pools hold four leaves per 88-bit word, leaf i in bits
[22i+21:22i], and every segment starts on a word boundary.

A group word of G1 and each word of a dense chunk hold four 16-bit codewords,
four 6-bit offsets and a 16-bit base. A set bit marks the first position of an
interval and bit 0 of codeword 0 is always set. The leaf index is
base × 4 + offset + popcount(codeword bits 0 to the addressed bit) − 1. The
four words of a dense chunk share one leaf segment, so the base and offsets of
each word point into it. A sparse chunk word holds up to eight head positions
in ascending order (the first is 0), the count and the base.

Each level holds only routes of its own lengths (1 to 16, 17 to 24, 25 to 32)
and each chunk has a cover, the longest route of the level above whose block
contains the chunk, held in a cover RAM addressed by the chunk's first word.
Neighbouring positions are one interval only when their leaves are equal and
belong to the same route. The default route lives in a per-VRF register of the
resolve stage.

4. Front End
============

Each port has an 8-deep request queue and a result credit counter. A request
first lands in an input register at the block boundary and joins its queue in
the next cycle, so it is accepted two cycles after its transfer at the
earliest. Ready comes from a flop and falls when 8 requests wait in the port,
counting the input register. The arbiter
runs rounds of passes numbered from 1 to the largest weight, and in each pass it
grants once every port whose weight is at least the pass number and whose queue
head is eligible, visiting the ports in round-robin order. Weights therefore
count requests, and a port is granted at most once per visit. An rpf2 request
costs two slots, issued in consecutive cycles as a source and a destination
lookup.

The merge slot counter advances only while the merge engine has work, and at
most one earned slot is held. An earned slot is granted at the next slot
boundary, ahead of the lookups, and every slot that no lookup can use goes to
the merge engine while it wants one. The VRF enable and the strict RPF mode are
sampled when a request is granted and travel with its slots.

5. Update Path
==============

The update processor checks each command in the cycle after it transfers, with
VRF_ENABLE as it stands in that cycle, and one cycle later places it in its
VRF's 4-deep queue or answers it at once. A round robin over the VRFs selects
one command at a time for a decision by the delta buffer. The decision takes 5
cycles: the buffer searches for an entry with the same key, samples the free
entries available to the VRF, and either locks the pending twin for an
overwrite or sets a free entry aside. An add that needs a new hold then asks
the allocator. The status goes out, and in the cycle after it transfers the
delta buffer writes the entry, marks a frozen twin shadowed and rewrites the
fallbacks of the deletes that the command covers. A decision and its status
take about 12 cycles plus the allocator's answer.

The delta buffer compares every lookup against its 256 entries in cycle 1 and
reduces the matches 4 to 1 per cycle, keeping the longest. It offers pending
entries to the merge engine round robin over the VRFs, and within a VRF it
continues after the last entry offered. An entry whose key has a frozen twin is
not offered until the twin retires.

6. Merge Engine
===============

6.1 Structure
-------------

The merge engine takes one delta entry at a time and rewrites the trie
copy-on-write. An entry of length 1 to 9 is a long entry and is merged one
level-1 group per step, with other entries merged whole between its steps.
Every other entry is merged in a single step. Every access goes through a
4-deep request queue per trie RAM, and the engine asks for merge slots while
any queue holds a request. Its modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``chn_merge``
     - request queue pushes, slot request, commit barrier, cover queue
       sharing, copy-back path selection
   * - ``chn_merge_ramq``
     - one request queue per trie RAM, shared with the IPv6 engine
   * - ``chn_merge_step``
     - running entry, long-entry context, take, resume, suspend and retire,
       hold accounting, allocation requests, relocation records
   * - ``chn_merge_seq``
     - walk, load, rebuild, link into the parent, step end
   * - ``chn_merge_commit``
     - allocate, write, commit barrier and commit, free of replaced blocks
   * - ``chn_merge_access``
     - request queue pushes, builder streams and new node words of the
       sequencer
   * - ``chn_merge_entry``
     - target level, position range and rule of the entry
   * - ``chn_merge_decode``
     - interval heads, leaf count and segment base from header words
   * - ``chn_merge_build``
     - position stream, add and delete rule, join rule, leaf packing, shared
       with the IPv6 engine through its type and width parameters
   * - ``chn_merge_format``
     - group, sparse and dense words from the new heads
   * - ``chn_merge_cover``
     - read-modify-write of the chunk covers in range
   * - ``chn_merge_reloc``
     - copy-back of blocks lent from the merge reserve

6.2 Walk, load and build
------------------------

For a level-2 or level-3 entry the engine reads the group word and the one leaf
word on the path, as a lookup does, and descends through pointer leaves. If the
path ends on a route or an empty leaf, a delete has nothing to change and an
add builds a new chunk whose cover is that leaf's route.

The node to rebuild is loaded in three steps. Its header words are read, its
interval heads and leaf count are decoded, and its leaf segment is streamed
into the old leaf buffer with its read queue kept full. Positions then stream
through the builder at one per cycle (64 for a group, 256 for a chunk). The
builder applies the add or delete rule, applies the join rule, and packs the new
leaves four to a word. It records the leaf count before every 16 positions,
which gives the codeword offsets directly. Pointer positions in range go to the
cover engine.

6.3 Write and commit
--------------------

A node that the rule leaves unchanged is not written. A group is written to a
new LF1 block of class log2(⌈n/4⌉) words, or to word 0 when it is all EMPTY,
and committed with its group word. A chunk that keeps a route or a pointer is
written to a new leaf segment and a new chunk block (one word sparse, four
words dense) together with a copy of its cover. It is committed by rewriting
the parent's pointer leaf word in place, or, when the parent leaf was not yet a
pointer, by rebuilding the parent with that position set. A chunk left with no
route and no pointer is removed, and its parent position takes the cover as a
route leaf or EMPTY, which can cascade up to level 1. Chunk creation can make a
level-2 and a level-3 chunk reachable with one group-word commit.

A commit is queued only after every write it exposes has been popped by a
token. The blocks it replaces (at most five) are sent to the allocator once the
commit itself has been popped.

Each allocation carries a mode. It is ``ALLOC_HOLD`` while the entry still has
hold pages left in the pool, and ``ALLOC_RESERVE`` otherwise. An
answer with ``alloc_merge_rsp_page`` set used one of the entry's hold pages, and
the engine counts it off. The hold pages left when an entry that holds pages retires are
sent to the allocator as ``merge_alloc_release_pages`` in the retirement cycle.

While an entry is merged, the engine asks the allocator to refill its hold
(``merge_alloc_credit_valid``, one bit per pool, raised while the hold is below
its first size). A page of the entry's VRF that then returns whole to the
shared list goes back into the hold, and the allocator answers with
``alloc_merge_credit``. Without the refill, a long add that keeps replacing
page-sized segments would use up its hold while its usage stays flat, and then
borrow a reserve page for a grown node that no copy-back could place. When the
running entry is a delete and a long add of the same VRF is held, the refill
goes to the long add. A short add that retires while a long add of its VRF is
held passes its unused hold on to the long add, up to that add's first hold,
and releases only the rest.

6.4 Covers
----------

Each cover in range is read, the rule applied, and written back, when it
changed, as a commit of its own. Every outstanding read keeps one queue slot
free for its write, so a chunk cover costs two tokens.

6.5 Steps and rounds
--------------------

A step is the rebuild and commit of one node, the frees of the blocks it
replaced, every chunk cover below it, and the return of any block the step
borrowed from the merge reserve (section 6.6). A step ends when every request
queue is empty, the cover engine is idle, every reserve page is home and the
allocator is quiet, so every page that the step's frees return is counted
while the step is still the refill target. It is
never interrupted, so no entry is taken while a step is in progress.

A short entry retires at the end of its only step. A long entry ends a step at
each group. Once the group is done and the cover engine has issued the read of
every cover of the step, the engine pulses ``merge_delta_round_start`` while the
last covers drain, and it pulses it again at the step end. At each pulse the
delta buffer takes a snapshot of the entries that are pending, eligible and
short, and offers only those, in its usual round robin over VRFs, until none of
them is eligible any more. At the step end, while groups remain, the engine
saves the entry, its delta index, its next and last group and its hold pages
left per pool, and returns to idle. Each entry of the snapshot is merged whole.
When the snapshot is exhausted the buffer raises ``delta_merge_round_done``, and
the engine resumes the long entry at its next group. It reads the group word and the leaf segment again from the
RAMs, because a short entry of the round can have rewritten them. A long entry
therefore takes at least one step after every round, and an entry committed
after a snapshot waits for the next round. The last step of a long entry
starts a round as well, which runs after the entry has retired, so the short
entries then pending are merged before the next long entry is taken.

An empty round needs no return to idle. When the first snapshot is judged
empty before the step ends and the step borrowed no reserve block, the engine
moves to the next group at once and reads its group word and leaf segment while
the covers of the step drain. It holds the build of that group until the step
before it has ended, with every queue empty, the cover engine idle, every
reserve page home and the allocator quiet. That step then ends without a second
snapshot, and an entry committed after the first one waits for the round of the
next group. The reads of the next group overlap only the cover writes of the
step before it, which touch no word that the group reads, and the engine keeps
requests queued across the step boundary, so it keeps asking for merge slots
while the next group loads.

While a long entry is held, running or suspended, the buffer offers no other
long entry. Its own delta entry stays frozen and visible to lookups throughout.
A command on its key shadows it as for any entry being merged, and the new
entry is taken only after the long entry retires.

The snapshot and the check for a remaining snapshot entry are both registered,
so the round is judged two cycles after its start. A resume from idle follows
an empty round within four cycles, and a move to the next group requests its
group word four cycles after the round start. An offer standing at the round
start is dropped. The signals between the engine and the delta buffer are
listed below.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``merge_delta_long_held``
     - engine to buffer
     - A long entry is held, so no other long entry may be offered
   * - ``merge_delta_round_start``
     - engine to buffer
     - One-cycle pulse in every step of a long entry once the group is done
       and every cover read of the step has been issued, and again at the step
       end
   * - ``delta_merge_round_done``
     - buffer to engine
     - No entry of the current snapshot is still eligible
   * - ``delta_merge_charged``
     - buffer to engine
     - The offered entry holds pages, valid with ``delta_merge_valid``

6.6 Return of the merge reserve
-------------------------------

A step whose copy was placed in a pool's reserve page returns the page before
the step ends. After the step's commit, frees and covers, the engine waits for
``alloc_merge_quiet``, so every block the step replaced has reached the VRF's
free lists. Where those blocks left a whole page, the allocator has already
kept it as the new reserve and ``alloc_merge_lent`` of the pool has fallen.
For every pool whose reserve is still lent, ``chn_merge_reloc`` copies the lent
block back into the VRF's own pages. It takes the pools in the order LF1, LF2,
LF3, C2, C3 and handles one pool at a time.

For each pool the module allocates a block of the lent block's class with mode
``ALLOC_OWN``, which fits because the replaced blocks are now free in the VRF's
pages. It copies the block's words, and the cover word of a chunk, through the
request queues. Once every copy write has left its queue, it reads the referrer
and writes it back as a commit. The referrer of each pool and its rewrite are
listed below.

.. list-table::
   :header-rows: 1

   * - Lent block
     - Referrer
     - Rewrite
   * - LF1 segment
     - group word (G1)
     - base set to the new block
   * - LF2 or LF3 segment
     - sparse chunk word, or the four words of a dense chunk (C2, C3)
     - each base moved by the new address minus the old, one commit per word
   * - C2 or C3 chunk
     - parent leaf word (LF1, LF2)
     - pointer data of the lane set to the new block, pointer type kept

After the last commit of the pool has been popped, the old block is freed with
its class. The free passes through the reclaim delay, so lookups in flight can
still read the old block. The allocator then takes the whole lent page back as
the reserve without a buddy walk.

Leaf pools go first, so a chunk is copied after its words point to the moved
segment. The parent leaf word of a chunk can lie in an LF1 or LF2 segment that
was moved earlier in the same return. Its address is then moved by the same
distance before it is read. Each copy read keeps one queue slot free for its
write, as in the cover engine, and a read response takes the queue's push port
in its cycle. A word therefore costs two tokens.

The return times below were measured by the unit testbench (``unit.reloc`` of
``make test``) with one token in 8 cycles and an allocator model that answers
within 6 cycles, over seeds 1 to 6.

.. list-table::
   :header-rows: 1

   * - Lent blocks
     - Cycles
   * - LF1 segment of 3 words
     - 69 to 81
   * - LF3 segment of 10 words under a dense chunk
     - 230 to 240
   * - C2 chunk of 4 words with its cover
     - 88 to 100
   * - one block in each pool (5, 20, 2 leaf words, 4 and 1 chunk words)
     - 671 to 689
   * - top-class block in each pool (16, 64, 64 leaf words, two dense chunks)
     - 2,626 to 2,656

6.7 Merge time
--------------

The merge times below were measured by the merge engine's unit testbench with
one token every 8 cycles, from take to retirement. ``make test`` runs the
testbench, and the table is printed in ``build/test/unit/merge.log``. No block
was lent from the merge reserve in these runs.

.. list-table::
   :header-rows: 1

   * - Entry
     - Cycles
     - Steps
     - Longest step
   * - /1 add over 512 groups
     - 62,285
     - 512
     - 125
   * - /4 add or delete over 64 groups
     - 8,215
     - 64
     - 149
   * - /8 add or delete over 256 chunk covers
     - 4,608 to 4,611
     - 4
     - 1,289
   * - /16 add or delete over 256 /24s that hold host routes
     - 94 to 95
     - 1
     -
   * - /24 add that creates a chunk
     - 446
     - 1
     -
   * - /24 modify or delete in a dense chunk
     - 846 to 847
     - 1
     -
   * - /17 add or delete over 128 chunk covers
     - 1,751 to 1,756
     - 1
     -
   * - /25 add in a new level-3 chunk
     - 455
     - 1
     -
   * - /10 to /16, mean (maximum)
     - 146 (176)
     - 1
     -
   * - /17 to /24, mean (maximum)
     - 442 (1,756)
     - 1
     -
   * - /25 to /32, mean (maximum)
     - 624 (803)
     - 1
     -

A step of a long entry costs at most 1,300 cycles without a reserve return (one
group rebuild of about 34 accesses and 64 chunk covers of two accesses each),
which the testbench asserts. A step that moves on to the next group at once is
counted until it ends at the build of that group, so it includes the load of
the next group. A step or entry that borrowed the reserve adds the
copy-back, at most 2,626 cycles with the largest block lent in every pool, plus
the reclaim delay of its frees.

A short entry then retires within

   T_step_rest + sum of T_merge of the short entries ahead of it + T_merge(own)

where T_step_rest is at most one step of the long entry in progress and the
entries ahead are those merged between its commit and its own take. The
testbench checks this bound for every short entry committed beside a long one,
and checks that a held long entry ends a step within one step plus the merges
of its round after every round start.

7. Allocator
============

7.1 Pools and pages
-------------------

Each of the five pools is a binary buddy allocator whose largest class is a
page (16 words in LF1, 4 in C2 and C3, 64 in LF2 and LF3). A page belongs to
one VRF at a time, so one VRF's small blocks never split another VRF's pages
and a VRF's freed words always rejoin into its own pages. A page whose blocks
are all free again returns to the shared page list. The first LF1 page holds
the shared empty segment and is kept out of the pool.

Initialization sets one page of every pool aside as the merge reserve (the
first page after the empty segment in LF1, page 0 elsewhere) and chains every
other page into the shared page list. The reserve page belongs to no VRF and
never enters the shared list, although a later return of the reserve can make
another page the reserve (section 7.3).

The free lists and the block state live in the allocator's own RAMs, two per
pool of the pool's depth: one holds the block state and the next link, the
other the previous link, so a buddy is unlinked from the middle of its list in
a fixed number of accesses. Allocator operations therefore never use merge
tokens. Each pool runs one operation at a time, and an allocation starts ahead
of a waiting free.

An allocation first takes the smallest block of the VRF's own free lists that
fits. When none fits, the request's mode decides, as listed below.

.. list-table::
   :header-rows: 1

   * - Mode
     - Used by the merge engine for
     - Source when the own lists do not fit
     - Answer flags
   * - ``ALLOC_HOLD``
     - an entry that still holds a page in the pool
     - a page from the shared list, which becomes the VRF's
     - ``alloc_merge_rsp_page``
   * - ``ALLOC_RESERVE``
     - a delete, or an entry whose hold in the pool is used up
     - the reserve page, lent (section 7.3)
     - ``alloc_merge_rsp_lent``
   * - ``ALLOC_OWN``
     - the copy-back of a lent block
     - none
     - none

A request whose source is empty waits. Only frees in the reclaim queue can
end such a wait, and section 7.4 bounds it.

7.2 Holds
---------

The allocator keeps, for every VRF and pool, the pages the VRF owns and the
pages it holds. An add or modify asks for its hold through the charge port,
and the hold check applies the quota and full rules of the Chinle-LPM
Interface Specification, section 5.7, in a pipeline of seven stages, listed
below.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - hold of the prefix length (``hold_pages`` of the package), requester
   * - 2
     - every VRF's minimum in pages, every VRF's held pages with the new hold
   * - 3
     - unmet minimums, owned plus held pages of the requester, free pages
   * - 4
     - claim of every VRF (the larger of held pages and unmet minimum),
       quota in the pools that the hold grows
   * - 5
     - claims summed in groups of four VRFs
   * - 6
     - group sums added in pairs
   * - 7
     - total claim per pool, full in the pools that the hold grows

The status is given 8 cycles after the request is taken, and one request is
in the pipeline at a time. Held, owned and free pages are all read in stage 1,
because a page taken under a hold or refilled into one moves between owned and
held at a single clock edge, and only a snapshot of all three from one cycle
is exact. A grant adds
the hold to the requester's held pages 2 cycles after its status, in time for
the next request.

An allocation under ``ALLOC_HOLD`` that takes a page from the shared list
moves one page from held to owned. A page of a VRF that returns whole to the
shared list while the merge engine asks for a refill of that VRF in the pool
(``merge_alloc_credit_valid[k]``) moves one page back from owned to held and
is answered with ``alloc_merge_credit[k]``. In both cases the owned and held
counts change in the same cycle, so their sum never grows through a merge. When an entry retires,
the merge engine releases the hold it did not use
(``merge_alloc_release_pages``), which is subtracted 3 cycles later. A release
is taken in any cycle, also in the cycle of a grant to the same VRF.

The counts are reported in words, as listed below.

.. list-table::
   :header-rows: 1

   * - Output
     - Register
     - Value
   * - ``alloc_regs_vrf_live``
     - POOL_USAGE[v][k] [15:0]
     - pages owned by the VRF × page words
   * - ``alloc_regs_vrf_charged``
     - POOL_USAGE[v][k] [31:16]
     - pages held by the VRF × page words
   * - ``alloc_regs_pool_free``
     - POOL_FREE[k]
     - (pages in the shared list + 1 while the reserve is home) × page words
   * - ``alloc_regs_pool_live``
     - POOL_LIVE[k]
     - words in blocks handed out and not yet reclaimed
   * - ``alloc_regs_pool_charged``
     - POOL_CHARGED[k]
     - pages held by all VRFs × page words

The lent reserve page belongs to no VRF and is not free, so while it is lent
the owned pages of all VRFs plus POOL_FREE are one page short of the pool.

7.3 Reserve lending and return
------------------------------

An ``ALLOC_RESERVE`` request that finds no fitting own block while the reserve
is home places the block at the reserve page's base and answers with
``alloc_merge_rsp_lent``. The page is split for the block's class as usual,
but its split halves are linked into no list, so nothing else is placed in
the page while it is lent. The page belongs to no VRF, the owned pages do not
change, and ``alloc_merge_lent[k]`` rises 3 cycles after the request is taken.
Only one block of a pool can be lent at a time, and a second ``ALLOC_RESERVE``
request of that pool that does not fit the VRF's own lists waits for the
return.

The reserve comes back in one of two ways, as listed below. In both,
``alloc_merge_lent[k]`` falls 2 cycles after the pool takes the reserve back.

.. list-table::
   :header-rows: 1

   * - Case
     - Event
     - Action of the allocator
   * - Swap
     - a free makes a page of the borrowing VRF whole
     - That page becomes the new reserve instead of returning to the shared
       list. The lent page becomes the VRF's own page, and its split halves
       are linked into the VRF's lists, one cycle per class. The VRF's owned
       pages do not change.
   * - Copy-back
     - a free of a block inside the lent page
     - The page is the reserve again as a whole, without a buddy walk,
       because its halves are on no list.

The merge engine decides between the two. After the commit and frees of the
step that borrowed, it waits for ``alloc_merge_quiet``, which is high when the
reclaim queue is empty and every pool is idle with its counts updated. If
``alloc_merge_lent[k]`` is then still high, the engine allocates the copy-back
block under ``ALLOC_OWN``, which fits because the block the step replaced is
now on the VRF's lists, moves the node there and frees the lent block.

7.4 Reclaim
-----------

A freed block enters an 8-entry reclaim queue and reaches the free lists 34
cycles (L plus a margin of 8) after its free request. It then joins its buddies
at 4 cycles per class, returns a whole page in one more cycle, and adopts the
halves of a lent page at one cycle per class. The merge engine sends a free
only after the token carrying the commit that unlinks the block has been
granted, so every lookup that could read the block has left the pipeline by
then.

An allocation that waits for memory is answered within 434 cycles of being
taken: the reclaim delay of 34 cycles, then at most 40 cycles for each of the
8 frees queued ahead of the one it needs, for that free, and for itself.

7.5 Timing
----------

The allocator's latencies are listed below, in cycles.

.. list-table::
   :header-rows: 1

   * - Operation
     - Cycles
   * - Allocation from a list or the shared list, request taken to answer
     - 7, plus 1 per split
   * - Allocation of the reserve, request taken to answer
     - 4
   * - Hold request, taken to status
     - 8
   * - Grant, status to the counts
     - 2
   * - Release, taken to the counts
     - 3
   * - Free request to the free lists
     - 34
   * - Join of a freed block, per class
     - 4
   * - Longest wait of an allocation for reclaimed memory
     - 434
   * - Initialization, after reset
     - 1 per shared page of the pool with the most pages (4,095 in C2 and C3
       at the full size)

7.6 Checks
----------

The bound checker of the allocator asserts the properties below in every
simulation.

.. list-table::
   :header-rows: 1

   * - Property
     - Condition
   * - Grant within the maximum
     - at every ok status, the requester's owned plus held pages with the new
       hold, in every pool that the hold grows, are at most the maximum read
       for the request
   * - Reserve home
     - no reserve page is lent while the merge engine has no step in progress
   * - Allocation wait
     - every allocation is answered within 434 cycles
   * - No underflow
     - owned pages move by at most one page a cycle and held pages by at
       most one hold and one refilled page up or one release and one page
       down, and no release exceeds the pages held
   * - Ownership
     - no block is handed out twice, none before its reclaim delay, none into
       a page holding another VRF's blocks, a fresh page or a lent reserve
       only in its own mode, and a lent block only at a page base
   * - Balance
     - owned pages plus free pages plus a lent reserve page equal the usable
       pages of every pool
   * - Charge rule
     - every charge answer equals the code that the memory quota rule of the
       interface specification (section 5.7) gives for the counts of the
       cycle in which the charge reads them

Two bounded proofs cover the same ownership properties on small pools. The
pool proof runs one pool of 16 words in 4-word pages for 2 VRFs, with every
allocation mode and frees that land at once, to a depth of 24 cycles, which
reaches a lend and its return both by a swap and by a free of the lent block.
The allocator proof runs the whole allocator with a C2 pool of 16 words and
the reclaim queue to a depth of 36 cycles, which reaches a lend but no
return, because a return needs the reclaim delay. A cover run of the same
harness (``alloc_cover`` of ``make formal``) reaches a lend in cycle 10 and
its return by a free of the lent block in cycle 47, in about three
CPU-minutes. The properties themselves are checked to cycle 36 only. A
bounded proof to cycle 48 does not fit the few CPU-minutes given to each
proof: it passed cycle 30 after two minutes, and each further cycle took
longer than the one before. A return by a swap was not reached by cycle 51 in
a twelve-minute cover run, so it is shown by the pool proof only.
