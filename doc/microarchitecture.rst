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
     - ``chn_l1_stage``
     - G1 (``NUM_VRF`` × 1,024 × 104) and LF1 RAMs, table initialization
   * - Chunk stage (levels 2 and 3)
     - ``chn_chunk_stage``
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
     - buddy pools, pages, charges, reclaim queue
   * - Registers
     - ``chn_regs``
     - APB4 register file and counters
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

The update processor checks each command two cycles after it transfers and
places it in its VRF's 4-deep queue, or answers it at once. A round robin over
the VRFs selects one command at a time for a decision by the delta buffer.
The decision takes 5 cycles: the buffer searches for an entry with the same
key, samples the free entries available to the VRF, and either locks the
pending twin for an overwrite or sets a free entry aside. An add that needs a
new charge then asks the allocator. The status goes out, and in the cycle
after it transfers the delta buffer writes the entry, marks a frozen twin
shadowed and rewrites the fallbacks of the deletes that the command covers. A
decision and its status take about 12 cycles plus the allocator's answer.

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
copy-on-write. Every access goes through a 4-deep request queue per trie RAM,
and the engine asks for merge slots while any queue holds a request. Its
modules are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``chn_merge``
     - request queues, slot request, commit barrier, cover queue sharing
   * - ``chn_merge_seq``
     - take, walk, load, rebuild, allocate, write, commit, free, retire
   * - ``chn_merge_entry``
     - target level, position range and rule of the entry
   * - ``chn_merge_decode``
     - interval heads, leaf count and segment base from header words
   * - ``chn_merge_build``
     - position stream, add and delete rule, join rule, leaf packing
   * - ``chn_merge_format``
     - group, sparse and dense words from the new heads
   * - ``chn_merge_cover``
     - read-modify-write of the chunk covers in range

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
commit itself has been popped, and the entry retires once every queue is empty
and the cover engine is idle.

6.4 Covers
----------

Each cover in range is read, the rule applied, and written back, when it
changed, as a commit of its own. Every outstanding read keeps one queue slot
free for its write, so a chunk cover costs two tokens.

6.5 Merge time
--------------

The merge times below were measured by the merge engine's unit testbench,
which ``make test`` runs, with one token every 8 cycles.

.. list-table::
   :header-rows: 1

   * - Entry
     - Cycles
   * - /16 add or delete over 256 /24s that hold host routes
     - 94 to 95
   * - /24 add that creates a chunk
     - 414
   * - /24 modify or delete in a dense chunk
     - 846 to 847
   * - /17 over 128 chunk covers
     - 1,756
   * - /10 to /16, mean (maximum)
     - 118 (144)
   * - /17 to /24, mean (maximum)
     - 417 (1,756)
   * - /25 to /32, mean (maximum)
     - 580 (793)
   * - /8 over 256 chunk covers
     - 4,248
   * - /1 over 512 groups
     - 58,197

7. Allocator
============

7.1 Pools and pages
-------------------

Each of the five pools is a binary buddy allocator whose largest class is a
page (16 words in LF1, 4 in the chunk pools, 64 in LF2 and LF3). A page belongs
to one VRF at a time, so one VRF's small blocks never split another VRF's pages
and a VRF's freed words always rejoin into its own pages. A page whose blocks
are all free again returns to the shared free-page list. The first LF1 page
holds the shared empty segment and is kept out of the free pool.

The free lists and the block state live in the allocator's own RAMs, two per
pool of the pool's depth: one holds the block state and the next link, the
other the previous link, so a buddy is unlinked from the middle of its list in
a fixed number of accesses. Allocator operations therefore never use merge
tokens. Each pool runs one operation at a time. An allocation is answered 7
cycles after it is accepted plus one cycle per split, and waits rather than
fails while the pool has no fitting block and no free page.

7.2 Charges and guarantees
--------------------------

A charge request is answered 8 cycles after it is taken. It is refused with
quota when, in some pool, the VRF's owned words plus its pending charges plus
the new charge exceed its maximum. It is refused with full when, in some pool
that the charge grows, the free pages are fewer than one reserve page plus, for
every VRF, the larger of its unmet minimum and its pending charges, each in
whole pages. Taking the larger of the two lets a VRF's own adds draw on its
minimum. A release at retirement is taken in any cycle.

7.3 Reclaim
-----------

A freed block enters an 8-entry reclaim queue and reaches the free lists 34
cycles (L plus a margin of 8) after its free request, then joins its buddies at
about 4 cycles per class. The merge engine sends a free only after the token
carrying the commit that unlinks the block has been granted, so every lookup
that could read the block has left the pipeline by then.
