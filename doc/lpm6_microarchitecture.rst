=========================================
Chinle-LPM IPv6 Engine Microarchitecture
=========================================

1. Design
=========

The IPv6 engine (``chn_lpm6_top``) is the IPv4 engine's compressed trie
carried to 128-bit addresses with path compression. A level-1 stage with a
16-bit stride on ``addr[127:112]`` is followed by one chunk stage for each
further address byte, stages 2 to 15, each with an 8-bit stride. A pointer
leaf names the stage of its target, so a lookup can skip bytes, and every
chunk stores the address bits above its own byte (its path), which the
lookup compares in the stage that reads the chunk. Nodes below level 1 exist
only where a route ends or two paths part.

The block is built from the units listed below. Its ports, commands,
registers and figures are those of the Chinle-LPM IPv6 Engine Interface
Specification.

.. table::

   ============================  ==================================================
   Unit                          Function
   ============================  ==================================================
   ``chn_fe``                    four port queues, DWRR, credits, merge slots
   ``chn_l1_stage``              group words, popcount, LF1 leaves
   ``chn_chunk_stage``           stages 2 to 15, path compare, cover and leaf
   ``chn_resolve``               delta rule, default routes, results in order
   ``chn_lpm6_cmd_parse``        two-beat command frames
   ``chn_upd_proc``              validation, per-VRF queues, decisions, status
   ``chn_delta_buf``             256 entries, commit, fallback rewrite, match
   ``chn_lpm6_merge``            walk, build, commit and covers copy-on-write
   ``chn_alloc``                 29 paged buddy pools, holds, quota, reclaim
   ``chn_lpm6_regs``             IPv6 register map around ``chn_regs_core``
   ============================  ==================================================

The units that the IPv4 engine's types do not tie to 32-bit addresses are
shared with it as they are: the port queue, the deficit share and the arbiter
of the front end, the FIFO, the RAM wrapper, the reset synchronizer, the
delay line, the counter, the popcount, the delta buffer's free-entry search
and the allocator pool. The front end (``chn_fe``), the level-1, chunk and
resolve stages, the update processor with the command check, the delta
buffer, match and offer, the register core (``chn_regs_core`` and
``chn_regs_access``), the merge builder and the merge request queues
(``chn_merge_ramq``) are the IPv4 engine's units, shared through type and
width parameters. The allocator (``chn_alloc`` with its charge and reclaim
units) is shared the same way, and its ``PAGE_QUOTA`` parameter selects the
IPv6 quota rule. The two-beat command parser, the merge engine's walk, node
reads, commit and store, and the register map are written for the IPv6
engine, and take the IPv4 units' protocols unchanged.

2. Lookup Pipeline
==================

The lookup side of the IPv6 engine is one pipeline that takes a slot per clock
from the front end (``chn_fe``) and returns every lookup's result exactly
110 cycles after its accept cycle. A slot holds a lookup, a merge token or
nothing. A lookup passes the level-1 stage (``chn_l1_stage``), fourteen
chunk stages (``chn_chunk_stage``, ``LEVEL`` 2 to 15) and the resolve
stage (``chn_resolve``). The pipeline never stalls, and every lookup
passes every stage, whether or not its path reaches it. The register file
(``chn_lpm6_regs``) and the top (``chn_lpm6_top``) complete the lookup side.

The three stages are the IPv4 engine's units, instanced with the IPv6 types,
the 128-bit address, the 8-bit length and the 151-bit RAM word as parameters.
The chunk stage builds its stage check and path compare only when
``STAGE_W`` and ``PATH_W`` are nonzero, as they are here, and the resolve
stage is built without RPF (``RPF`` 0), so its table ports are tied off.

The modules and the state each one owns are listed below.

.. list-table::
   :header-rows: 1

   * - Module
     - Owns
   * - ``chn_fe``
     - four 8-deep port queues (``chn_fe_port``), result credits, merge slot
       counter (``chn_fe_share``), weighted arbiter (``chn_fe_arb``)
   * - ``chn_l1_stage``
     - G1 (``NUM_VRF`` × 1,024 words of 104 bits), LF1, table initialization
   * - ``chn_chunk_stage``
     - C_k, COV_k and LF_k of its stage
   * - ``chn_resolve``
     - default routes (RAM_DEF), result registers of the four ports
   * - ``chn_lpm6_regs``
     - APB4 registers, event counters, route counts, pool query select
   * - ``chn_lpm6_top``
     - reset synchronizer, initialization done, wiring of every unit

2.1 Stage table
---------------

The stage table below gives the cycle, counted from the accept cycle 0, in
which each step of a lookup takes place. Every RAM read takes two cycles from
its address register to the wrapper's data register. Chunk stage k starts in
cycle c = 8 + 7(k − 2), so stage 2 runs in cycles 8 to 14 and stage 15 in
cycles 99 to 105.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - arbiter grant, queue pop, VRF enable sampled
   * - 1
     - issue register, G1 address ``{vrf, addr[127:118]}``
   * - 2
     - G1 read
   * - 3
     - codeword select (``addr[117:116]``), popcount up to ``addr[115:112]``
   * - 4
     - leaf index add
   * - 5 to 6
     - LF1 read
   * - 7
     - leaf select and decode, output register
   * - c
     - chunk and cover address, for a lookup whose next leaf points at this
       stage
   * - c + 1
     - chunk and cover read
   * - c + 2
     - head search or dense popcount on byte k, cover applied, path compare
   * - c + 3
     - leaf index add
   * - c + 4
     - leaf address, skipped after a path miss
   * - c + 5
     - leaf read
   * - c + 6
     - leaf select and decode, output register
   * - 106
     - resolve rule on the trie match, the delta match and the default route
   * - 107 to 109
     - result registers
   * - 110
     - result on the port

Byte k of the address (``addr[127−8k:120−8k]``) is the key of chunk stage k.
The address bits above it, ``addr[127:128−8k]``, are compared with the path
that the cover RAM holds for the chunk. The compare runs from the cover RAM's
data register in cycle c + 2 and its result is registered, so the 120-bit
compare of stage 15 has a cycle of its own and the decode in cycle c + 6 reads
one flop.

2.2 Walk rule
-------------

A chunk stage walks a lookup whose next leaf is a SPARSE_PTR or DENSE_PTR with
``stage`` equal to its own ``LEVEL``, and passes every other slot through
unchanged. A walked lookup takes the chunk's cover as its best match when the
cover is valid, whether or not the path matches. On a path match it then takes
the chunk's leaf: a ROUTE replaces the best match, and a pointer becomes the
next leaf, so that a later stage walks it. On a path miss the lookup keeps the
best match after the cover and leaves with an EMPTY next leaf, so it descends
no further. A pointer read at stage 15 is a table error and is taken as EMPTY.
Lookups that left the trie above a stage, or whose pointer skips it, cost that
stage nothing but seven registers.

2.3 Merge tokens
----------------

A merge token travels in a slot of its own. When it reaches a RAM's address
cycle, that RAM serves the head of the merge engine's queue for it, a read or
a write, in place of a lookup access, and pops it. The address cycles are
listed below. Read data returns two cycles after the pop, on ``ram_merge_rsp``.

.. list-table::
   :header-rows: 1

   * - RAM
     - Address cycle
   * - G1
     - 1
   * - LF1
     - 5
   * - C_k, COV_k
     - 8 + 7(k − 2)
   * - LF_k
     - 12 + 7(k − 2)
   * - DEF
     - 106

A lookup accepted after a token therefore sees every access of that token, and
a lookup accepted before it sees none. A token that writes a pointer and the
cover of the node it points at acts as one commit, even though the two writes
land in different stages.

A request is served by the first token that reaches its RAM after it was
queued, and that token may have been issued up to 106 cycles earlier (DEF) or
99 cycles earlier (C_15). A write becomes visible to the lookups accepted from
that token's issue cycle on. The merge engine must therefore queue a commit
write, the default route's included, only once every token issued before the
entry committed has passed that RAM.

2.4 RAM words
-------------

The word of each trie RAM, as the merge engine reads and writes it in the low
bits of the 151-bit request data, is given below.

.. list-table::
   :header-rows: 1

   * - RAM
     - Width
     - Word
   * - G1, C_k
     - 104
     - ``chn_pkg::code_word_t`` (group word, dense chunk word) or
       ``chn_pkg::sparse_word_t``
   * - LF1, LF_k
     - 128
     - four ``l6_leaf_t``, leaf i in bits [32i+31:32i]
   * - COV_k
     - 31 + 8k (``l6_cover_width``)
     - ``{path[119:120−8k], cover_mark, cover_route}``
   * - DEF
     - 23
     - ``l6_route_t``, request address [3:0] is the VRF

The merge engine writes a cover as ``l6_cover_word_t``. The stage keeps only
the 8k path bits it compares, and a read returns the full word with the path
bits below them zero. The chunk stage takes ``l6_cover_t`` (mark and route)
as its ``cover_t`` parameter, stores the mark with the route and takes its
best match from the route bits alone. The cover RAM is addressed by the
chunk's first word, like C_k. Dense chunks are 4-word aligned, so the word of
a dense chunk is ``{pointer[15:2], key[7:6]}`` without an adder. Sparse and
dense indexing, offsets and the sparse heads are the IPv4 engine's.

2.5 Resolve and results
-----------------------

In cycle 106 the resolve stage applies the rule of the interface
specification, section 4.2: the delta match decides when it matched and the
trie match is none or no longer, otherwise the trie match, otherwise the VRF's
default route with length 0, otherwise a miss. A lookup whose VRF was absent
or disabled in its accept cycle is a miss. The delta buffer delivers its match
for the slot in cycle 106 through its own delay. The result then passes three
registers and the output register, and reaches its port in cycle 110 with
``nh`` and ``len`` at 0 on a miss. Results are demultiplexed by the port
number that travels with the slot, so each port's results leave in acceptance
order. The hit counter event of a port is its result valid and hit.

The default routes are a flop array of ``NUM_VRF`` routes, since 16 × 23 bits
is far below a macro. A token at cycle 106 writes or reads the route of the
VRF in the request address, and a read answers two cycles later, as the trie
RAMs do.

2.6 Front end
-------------

The front end is the IPv4 engine's, built from the same ``chn_fe_port``,
``chn_fe_share`` and ``chn_fe_arb`` instances as ``chn_ecmp_fe``, with a
request of ``{vrf, addr[127:0], tag}``. Every cycle is a slot boundary, since
the IPv6 engine has no paired slots. The merge engine earns one slot every
MERGE_SHARE cycles while ``merge_fe_want`` is high and takes every slot that
no lookup can use. A grant issues the slot register in the next cycle
(cycle 1), and the registered grant is the LOOKUPS counter event. Each port
starts with ``CREDITS`` result credits, 128 by default, which is more than a
port can have in flight over the 110-cycle latency, so a port running alone is
never held back by its credits.

2.7 Registers
-------------

``chn_lpm6_regs`` implements the register map of the interface
specification, section 9. A write takes effect at the end of its access phase.
An access is decoded in its setup phase, and a refused access (unmapped
offset, write to a read-only register, illegal value after the byte strobes)
completes with ``apb_pslverr`` and changes nothing. ``apb_pready`` is low while
the core is in reset.

POOL_PAGES is a constant table of ``l6_pool_words(pool, POOL_SHIFT)`` divided
by the pool's page size. POOL_FREE, POOL_OWNED and POOL_HELD come from the
allocator for the select in POOL_SELECT. A write of POOL_SELECT starts a
two-cycle settle count, and a read of these three registers waits with
``apb_pready`` low until it expires, then returns the allocator's value at the
end of the access phase. VRF_MIN and VRF_MAX are stored as written and reach
the allocator clamped to 256. VRF_ROUTES[v] counts up on
``merge_regs_route_valid`` with ``merge_regs_route_add`` set and down with it
clear.

2.8 Reset and initialization
----------------------------

``rst_n`` is synchronized by ``chn_reset_sync`` and the synchronized reset
clears every unit. The level-1 stage then writes every G1 word to one EMPTY
interval at LF1 word 0, one word per cycle, and clears LF1 word 0, which takes
``NUM_VRF`` × 1,024 cycles (16,384 full, 2,048 reduced). The chunk, cover and
leaf RAMs are not cleared, because no pointer reaches them until the merge
engine writes them. Initialization is done when the level-1 stage, the
allocator and the resolve stage have all finished, and the ports and the
command stream become ready after that.

2.9 Checkers
------------

The bound checkers of the lookup side are listed below. The stage checkers
are the IPv4 engine's, bound with the IPv6 types, and count their failures in
``chn_lookup_chk_pkg::failures``. The front end and top checkers count theirs
in ``chn_lpm6_lookup_chk_pkg::failures``. Every failure also raises an error,
which fails the run.

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``chn_fe_chk``
     - a refused request is held, no queue overflow, credits within
       ``CREDITS`` and a grant only with a credit, one grant a slot, the slot
       follows the grant, merge token only when wanted and within
       MERGE_SHARE + 1 cycles of waiting, ready low before initialization,
       arbiter progress at equal weights. It is the IPv4 engine's checker and
       reports a failure by ``$error`` alone, not in the failure count.
   * - ``chn_l1_chk``
     - G1 and LF1 pops exactly on a token with a request, read responses two
       cycles after a read pop, output slot 7 cycles after the input slot,
       no slot before initialization, initialization done held, no route or
       pointer on a token slot, pointers only to stages 2 to 15
   * - ``chn_chunk_chk``
     - pops and responses of C_k, COV_k and LF_k, 7-cycle slot latency for
       lookups and tokens, pass-through of every lookup not walked, pointers
       only to deeper stages, no pointer after a path miss, no pointer out of
       stage 15
   * - ``chn_resolve_chk``
     - no slot before initialization, DEF pop and response, one result port
       at a time, result exactly 4 cycles after the resolve cycle with that
       slot's tag, hit event, no table response and no RPF verdict
   * - ``chn_lpm6_top_chk``
     - result exactly 110 cycles after acceptance with the accepted slot's
       tag (so in order on each port), lookups in flight within the port's
       credits, ready low before initialization

2.10 Unit testbench
-------------------

``dv/unit/lpm6_lookup`` drives the level-1 stage and the fourteen chunk stages
directly with slots and merge queues. It builds tries from route lists in its
own table builder, written from the table format above, and predicts every
lookup with a longest-prefix match over the route list. Each round writes a
new table for two VRFs into the unused half of every RAM through merge tokens,
commits each level-1 group with one G1 write once every block write has been
taken, and checks lookups at full rate throughout, so lookups in flight see
the old or the new table of their group according to their accept cycle. The
route lists cover skipped bytes with path matches and misses, a branch node,
a /128 under a /64 under a /48, a /127, covers from level 1 and from chunk
stages, nodes that part in the route node's own byte, dense chunks at stages 2
and 7, and random lists that share paths and part at random bytes. Reads of a
sample of the words written check the merge read path, the cover word
included. ``dv/unit/lpm6_top`` is a smoke run of the reduced top:
initialization, one add answered ok, a hit and two misses at exactly 110
cycles, refused register values and the counters, then, once the merge engine
has retired the entries, the route and a /64 under it found in the trie and
the VRF's route count.

3. Update Path, Delta Buffer and Allocator
==========================================

3.1 Units
---------

The update path takes two-beat command frames, decides them one at a time
against the delta buffer and the allocator, and returns one status per frame.
The delta buffer holds the committed entries, matches every lookup against
them and hands them to the merge engine. The allocator owns the 29 pools, the
page holds and the fraction quota. The units are listed below and named in
``rtl/lpm6/files_update.f``.

The update processor, the command check and the delta buffer with its match,
offer and search units are the IPv4 engine's units in ``rtl/update``. The top
sets their types and widths to the IPv6 ones, the update processor's
``CMD_BEATS`` to 2, which selects the two-beat parser, and the delta buffer's
``HIT_CYCLES`` to the resolve cycle.

.. list-table::
   :header-rows: 1

   * - Module
     - Contains
   * - ``chn_lpm6_cmd_parse``
     - frame collection, frame register one cycle after the last beat
   * - ``chn_cmd_check``
     - validation, checked command one cycle after the frame register
   * - ``chn_upd_proc``
     - per-VRF queues of 4 (``chn_fifo``), immediate answers, decision
       sequencer, status output, status counter strobes
   * - ``chn_delta_buf``
     - 256 entries with state, charge, twin and shared flags, decision
       pipeline, lock, retirement, fallback rewrite, reservation counters,
       delay to the resolve stage
   * - ``chn_delta_match``
     - masked compare in 32-bit words and the longest-match reduction
   * - ``chn_delta_offer``
     - round robin offer to the merge engine, rounds between long-entry steps
   * - ``chn_alloc``
     - 29 ``chn_alloc_pool`` instances, request and free routing, reclaim
       queue, page counts of every pool and VRF
   * - ``chn_alloc_charge``
     - 7-stage hold check with the fraction quota and the full rule, held
       page counts
   * - ``chn_alloc_reclaim``
     - 8-deep queue that holds each free for L + 8 = 118 cycles
   * - ``chn_alloc_query``
     - pool and VRF select of the page counts for the registers

``chn_delta_find``, ``chn_delta_pkg`` and ``chn_alloc_pool`` are
instantiated unchanged. The other units of the table above are the IPv4
engine's units, instanced with the IPv6 parameters listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - What the IPv6 parameters set
   * - ``chn_upd_proc``
     - command type, and ``CMD_BEATS`` = 2, which selects the two-beat parser
   * - ``chn_delta_buf``
     - entry type, mask function, resolve delay
   * - ``chn_delta_offer``
     - entry type and the long-entry test
   * - ``chn_alloc``
     - pool count, pool sizes and page classes, ``PAGE_QUOTA`` = 1
   * - ``chn_alloc_charge``
     - pool count, hold table, limits as fractions in pages
   * - ``chn_alloc_reclaim``
     - free request type (5-bit pool number)

3.2 Command Intake
------------------

The parser counts the beats of a frame in a two-bit state (first, second,
extra). The first beat and the prefix are kept in their own registers, and the
beat that carries ``cmd_tlast`` is taken straight from the stream, so a frame
of one beat needs no extra cycle. The frame register holds the head, the prefix
and whether the frame had exactly two beats. Validation runs on it in the cycle
after the last beat, with VRF_ENABLE as it stands in that cycle, and the
checked command leaves one cycle later. Every frame yields one checked command,
whatever its length, so the room rule of the IPv4 engine holds unchanged:
``cmd_tready`` is high only while the immediate-answer FIFO has room for every
frame in the parser and one more.

The prefix check uses a thermometer mask built from comparisons of the length
with each bit position, which is cheaper than a 128-bit shifter.

3.3 Decisions
-------------

Decisions follow the IPv4 protocol. The sequencer picks the next non-empty
VRF queue after the last one served, loads its head, and asks the delta buffer
for a decision. The decision pipeline compares the 140-bit key with every
entry, finds a pending twin and a free entry with two 16-way searches, and
answers five cycles after the request. An add or modify that needs a charge
then asks the allocator, which answers seven cycles later. The decided status
waits for the status register, and the commit is written one cycle after the
status transfers. The next decision starts only after that, so one decision is
in flight at a time. The latencies are listed below.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Last beat to checked command
     - 2
   * - Queue head to decision request
     - 2
   * - Decision request to done
     - 5
   * - Charge request to done
     - 8
   * - Status transfer to entry write
     - 1

A decision therefore takes about 20 cycles when the status is taken at once,
which bounds the command rate at about 30 M commands/s. Commands are not on
the lookup path, so this is far above the update figures.

3.4 Delta Buffer
----------------

3.4.1 Entries
~~~~~~~~~~~~~

Each entry is an ``l6_delta_route_t`` of 178 bits in flip-flops (45,568 bits
for 256 entries) with a 3-bit state (free, reserved, pending, frozen,
shadowed), a charge flag, a twin flag and a shared flag. The state machine, the
lock from decision to write, the overwrite of a pending twin and the shadowing
of a frozen twin are those of the IPv4 buffer.

A reserved count per VRF
and one shared count follow the shared flag of every entry, which is set when
the entry is taken and read back when it retires or is cancelled, so an entry
returns to the part it was counted in. The decision samples the requester's
reserved count and the shared count in the cycle of the free-entry search.
A delete counts as reserved below 8 and otherwise needs one free shared entry,
while an add or modify counts as reserved below 7 and otherwise needs two.
Retirements between that cycle and the write only free entries, so the
sampled answer is safe.

3.4.2 Lookup match
~~~~~~~~~~~~~~~~~~

The match reads the entries once, in the cycle of ``slot_s1``, so a lookup
sees the buffer exactly as it stood one cycle after its acceptance, which is
the commit rule with K = 1. In that cycle each visible entry of the slot's VRF
compares the masked address in four 32-bit words, and an entry whose lowest
word matches captures its length and result (its own route, or the fallback
of a tombstone). The next cycle joins the four word results into the entry
match and takes the first 4:1 step of the longest-match reduction, and three
more 4:1 steps follow, so the hit is ready five cycles after the slot. A reset
delay line of 100 stages in the delta buffer then presents it at cycle
``L6_CYC_RESOLVE`` (106), and the top wires it to the resolve stage
unchanged. The IPv4 engine uses the same match with one 32-bit word. On equal lengths the lower entry wins, but two visible entries
never share a key, so the choice never decides a result. The match stages
are listed below.

.. list-table::
   :header-rows: 1

   * - Cycle after acceptance
     - Step
   * - 1
     - VRF and visibility, four 32-bit word compares, length and result capture
   * - 2
     - entry match, 256 to 64
   * - 3 to 5
     - 64 to 16, 16 to 4, 4 to 1
   * - 6 to 106
     - delay line

3.4.3 Offer to the merge engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The offer unit serves VRFs round
robin, searches inside the picked VRF from the entry after its last offer, and
runs the rounds of short entries between the group steps of a long entry
(length 1 to 9) with a snapshot taken at each round start.

3.5 Allocator
-------------

3.5.1 Pools and routing
~~~~~~~~~~~~~~~~~~~~~~~

The top level instances ``chn_alloc`` with ``PAGE_QUOTA`` set, the IPv6
request and free types, and the pool sizes and page classes of
``l6_pool_words`` and ``l6_pool_top`` at the build's ``POOL_SHIFT``. Each pool
is a ``chn_alloc_pool`` with that geometry. LF1 keeps its first page out
for the shared empty segment. One allocation is in flight at a time, routed by
its pool number, and the frees leave the reclaim queue in order, each to its
own pool when that pool is idle. A free naming a pool above 28 is dropped so
that it cannot block the queue. Initialization of every pool runs in parallel
and takes one cycle per page of the largest pool. The allocator unit testbench
measured 129 cycles in the reduced build, and the same count gives about 2,050
in the full one, which was not simulated.

3.5.2 Fraction quota
~~~~~~~~~~~~~~~~~~~~

Every pool holds a power of two of pages, so the maximum in pages is a shift
of the 9-bit fraction, and the minimum, taken over the pool less one page (two
in LF1), is a shift less one or two times the fraction, with no multiplier.
The charge pipeline is the seven stages of the IPv4 check, with the page
quota selected by ``PAGE_QUOTA``. The hold table of both engines has the same
form over the pool layout (LF1 first, then the chunk and leaf pools of each
stage), so it is written once over the pool count. Stage 1 registers the hold
and the requester's maximum fraction. Stage 2 takes one snapshot of owned, free and held pages, adds a lent
reserve page back to the free count, and turns every VRF's minimum and the
requester's maximum into pages, both rounded down. Stage 3 forms the unmet
minimums and the requester's owned pages with and without its held pages,
stage 4 the claims, the quota test on owned pages and the full test on pending
holds, stages 5 to 7 sum the claims over the VRFs, and the decision compares
the sum with the free pages, leaving one page for the merge reserve. A grant
and a release reach the held counts two cycles after they are known, before
the next request reads them.

3.5.3 Pool query
~~~~~~~~~~~~~~~~

With the page quota, ``chn_alloc`` reports every VRF's owned and held pages
and every pool's free pages, and ``chn_alloc_query`` answers the register
file. The register file selects a pool and a VRF. The first register stage selects
the pool for the free count and every VRF's owned and held counts, and the
second selects the VRF, so the read data is valid two cycles after the select
changes.

3.6 Checkers
------------

The checkers are bound modules in ``rtl/chk``, listed in
``rtl/chk/lpm6_update_chk.f`` and, for the allocator, ``rtl/chk/alloc_chk.f``.
``chn_update_chk`` and ``chn_delta_chk`` are the IPv4 engine's checkers,
bound to the update processor and the delta buffer of either engine with the
widths of the bound instance. ``chn_update_chk`` covers the status stream,
queue room, the single open decision and charge, and commits only after an ok
status. ``chn_delta_chk`` covers one visible entry per key,
the reservation counters against the entry states, entries owned by present
VRFs only, the lock target, the offer (pending, unlocked, stable, no frozen
twin), retirement of taken entries only, the decision latency and the round
rules. The allocator checker ``chn_alloc_chk`` is the IPv4 engine's, bound
to every ``chn_alloc`` with that instance's parameters. It covers the request
and free handshakes, legal pools and classes, one allocation in flight and its
wait, the ownership of every handed-out block, the reclaim queue, the charge
answer and its bound, no grant above the VRF's maximum sampled with the
request, no release above the hold, no count below zero, and the page balance
of every pool. ``chn_alloc_pool_chk`` is bound to every pool.

The delta buffer checker counts the reserved and shared entries from the
entries' flags and asserts that no add or modify takes a VRF's eighth
reserved entry or the last shared one. The allocator checker computes the
code of every charge from the counts of the cycle in which the charge reads
them (owned, held, free and the lent flags, with the minimums and the
maximum in effect) and asserts that the answer matches.

3.7 Verification
----------------

Two unit testbenches run in the test target, both at ``NUM_VRF`` = 2 with
their checkers bound. Their results are listed below.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Content
     - Result
   * - ``dv/unit/lpm6_update``
     - parser, update processor and delta buffer with an allocator stub and a
       merge stub, 2,625 frames (malformed, queue and buffer full, quota from
       the stub), a lookup slot in nine cycles of ten, a reset with the buffer
       full, long entries in steps. Its reference keeps the committed routes,
       the entries with the commit, overwrite, shadow and fallback rules, and
       the trie as the stub merges it. Every delta hit is compared with the
       reference, and every resolved result with the longest committed match.
     - passes, about 13 s of CPU
   * - ``dv/unit/lpm6_alloc``
     - allocator at ``POOL_SHIFT`` = 4, 1,500 random charges, whole-page takes
       under holds, frees after reclaim, releases, reserve loans and pool
       queries, with limits changed every 60 operations. Its reference counts
       pages and applies the quota and full formulas.
     - passes, about 5 s of CPU

3.8 Known Limits
----------------

The update-time bound of the interface specification (section 6) is a budget
for the merge engine. For a burst of 15 short entries of other VRFs behind one
long step it gives 58,100 cycles, over the 16,000-cycle figure.

4. Merge Engine
===============

4.1 Units
---------

The merge engine takes one delta entry at a time and folds it into the trie
copy-on-write. It walks from the level-1 group along the prefix to the stage of
the route, builds at most three nodes, commits them with one merge token, and
then rewrites the covers of the nodes directly below the route. Every access
goes through a 2-deep request queue per trie RAM, and the engine asks for merge
slots while any queue holds a request. The modules are listed below. The IPv6 ones sit in
``rtl/lpm6`` and are named in ``rtl/lpm6/files_merge.f``, which also takes the
IPv4 engine's ``chn_merge_decode``, ``chn_merge_format``, ``chn_merge_build`` and
``chn_merge_ramq``.
The builder is instanced with the IPv6 leaf, configuration and result types and
``COMPRESSED`` set, which adds the two set positions, the pointer results and a
registered join stage, and with ``m6_mark_rule`` as its rule class (section
4.4).

.. list-table::
   :header-rows: 1

   * - Module
     - Contains
   * - ``chn_lpm6_merge``
     - intake, long-entry context and rounds, page holds and credits, route
       counts, tokens in flight, the pushes into the 45 request queues
   * - ``chn_merge_ramq``
     - the 45 request queues, one a RAM
   * - ``chn_lpm6_merge_seq``
     - walk, node decode, case decision and build jobs
   * - ``chn_lpm6_merge_node``
     - RAM numbers of the node's stage, its position, path compare and the
       reads of the walk
   * - ``chn_lpm6_merge_commit``
     - commit words, collapse check, frees, reserve return record and step end
   * - ``chn_lpm6_merge_entry``
     - stage, position range, leaf rule and cover rule of the entry
   * - ``chn_merge_build``
     - position stream, rule and present test of its rule class, up to two
       pointer positions set, join rule, leaf packing, pointers in range for
       the cover rewrite
   * - ``chn_lpm6_merge_store``
     - allocation, segment, chunk and cover writes of a new node, commit
       barrier, paired cover write, frees
   * - ``chn_lpm6_merge_cover``
     - read, rule, present test and write of the covers below the route
   * - ``chn_lpm6_merge_long``
     - presence bits of the routes of length 1 to 9 in every VRF
   * - ``chn_lpm6_merge_reloc``
     - copy-back of the blocks placed in a reserve page
   * - ``chn_lpm6_merge_pkg``
     - build configuration and result, path records, sequencer states and the
       walk record, store command, route mark helpers, the rule classes
       ``m6_route_rule`` and ``m6_mark_rule``, helpers

4.2 Table Format
----------------

The engine writes the words below, which the lookup stages read. A chunk's
cover word sits in COV\ :sub:`k` at the address of the chunk's first word.

.. list-table::
   :header-rows: 1

   * - Word
     - RAM and address
     - Content
   * - Group word
     - G1, {VRF, ``addr[127:118]``}
     - ``code_word_t``: four codewords over ``addr[117:112]``, offsets, base in
       LF1
   * - Leaf word
     - LF1 or LF\ :sub:`k`
     - four ``l6_leaf_t`` {kind[31:30], data[29:0]}, leaf i in bits
       [32i+31:32i]
   * - Route leaf
     - in a leaf word
     - kind ROUTE, data ``l6_route_data_t`` {mark[29:22], len[21:14],
       nh[13:0]}
   * - Empty leaf
     - in a leaf word
     - kind EMPTY, data {mark[29:22], 22'b0}
   * - Pointer leaf
     - in a leaf word
     - kind SPARSE_PTR or DENSE_PTR, data ``l6_pointer_t`` {stage[29:26],
       10'b0, addr[15:0]}
   * - Sparse chunk
     - C\ :sub:`k`, one word
     - ``sparse_word_t``: up to 8 heads over byte k, count, base in LF\ :sub:`k`
   * - Dense chunk
     - C\ :sub:`k`, four words
     - ``code_word_t`` per 64 positions, each base rebased to its first leaf
   * - Cover word
     - COV\ :sub:`k`, chunk address
     - ``l6_cover_word_t`` (151 bits): path[150:31] holding
       ``addr[127:128-8k]`` left-aligned with the bits below zero,
       cover_mark[30:23], cover_route[22:0]
   * - Default route
     - DEF, VRF
     - ``l6_route_t``

LF1 word 0 is the shared EMPTY segment of every empty group and is never
allocated or freed. Every pointer is an interval of its own. Equal
neighbouring leaves join, marks included, and route leaves only inside one
block of their route. A chunk with at most 8 intervals is sparse, any other is
dense.

Every route leaf, every empty leaf and every cover, valid or not, carries a
route mark ``l6_mark_t`` {provisional[7], enclosing[6:0]}, which decides route
counts (section 4.8) and which lookups ignore. A route leaf keeps its length
and next hop in the low bits, where the level-1 and chunk stages decode them,
and an invalid cover or an empty leaf has its length and next hop zero. The
fields of the mark are listed below.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - enclosing
     - 7
     - one bit for each tracked length of the stage, set while a route of
       that length that contains the position is merged, unless it is the
       leaf's own route. The route named can be shorter or longer than the
       leaf's own.
   * - provisional
     - 1
     - set only in a route leaf or valid cover written as the fallback of a
       delete while the fallback route itself was not merged. Such a leaf
       answers lookups like any route leaf but does not make its route
       present.

A route is merged when the last of its entries that the engine has merged is
an add or modify. The stage of a leaf is the stage of the node that holds it,
and the stage of a cover is that of the parent node, which is the stage of
the cover's route. Bit j of the enclosing set stands for length base(s) + j of
stage s, as listed below.

.. list-table::
   :header-rows: 1

   * - Stage s
     - Tracked lengths
     - base(s)
   * - 1
     - 10 to 15 (bit 6 unused)
     - 10
   * - k = 2 to 15
     - 8k + 1 to 8k + 7
     - 8k + 1

The longest length of a stage (16 at level 1, 8k + 8 at stage k) is not
tracked, because no longer route of the stage lies inside such a route, so its
own leaf or cover always shows it. Routes of length 1 to 9 are counted through
their presence bits (section 4.8) and are not tracked either. In the rules of
section 4.4, bit(l) is the enclosing bit of a tracked length l and 0 for any
other length.

4.3 Walk and Cases
------------------

An entry of length l belongs to stage s = 1 for l up to 16 and s = ⌈l/8⌉ − 1
above. The walk reads the group word and the path leaf word of each node, and
at each chunk its header words and cover word, which holds its path. The path
is compared with the prefix over the bytes above the smaller of the chunk's
stage and s, and the compare is registered. The path leaf address is found as a
lookup finds it, in two cycles: the codeword is selected, masked and counted in
the first, and the index add follows in the second. The engine keeps the
last three nodes of the walk with the address, lane and content of their path
leaf words. The walk ends in one of the cases below.

.. list-table::
   :header-rows: 1

   * - Walk ends at
     - Built
     - Commit
   * - a node at stage s whose path agrees
     - the route node rebuilt with the leaf rule
     - parent's pointer leaf word, or the group word
   * - a route or empty leaf of a node P above s
     - a new route node at s (cover: that leaf's route), then P rebuilt with a
       pointer at the prefix position
     - P's parent's pointer leaf word, or the group word
   * - a chunk C below s whose path agrees above s
     - a new route node at s with the route applied and a pointer to C at C's
       byte s
     - parent's pointer leaf word, with C's cover (the route if C's byte s is
       in range, else none, with an empty mark)
   * - a chunk C whose path parts from the prefix at byte d
     - a new route node at s (no cover), then a branch node at d with pointers
       to C and the new node (cover: C's old cover)
     - parent's pointer leaf word, with C's cover cleared, mark included

A new node whose path would part from a sibling at the parent's own stage finds
an empty or route leaf at its position, because every pointer is its own
interval, so it takes the second row and the parent gets a second pointer.

A delete ends the walk without a write when it reaches no node at stage s. At
the route node it applies the delete rule of section 4.4, and then the node is
handled as listed below. A leaf keeps its node when it is a route leaf or an
empty leaf with a mark, and a cover keeps it when it is valid or has a mark,
because the mark names a merged route of the stage.

.. list-table::
   :header-rows: 1

   * - Route node after the rule
     - Action
   * - a leaf that keeps the node, or two pointers
     - written and committed at its parent
   * - one pointer and no leaf that keeps the node, child's cover after the
       rule neither valid nor marked
     - collapsed: the parent's pointer leaf word points at the child, and the
       child's cover becomes the node's cover, on one token
   * - one pointer and no leaf that keeps the node, child's cover after the
       rule valid or marked
     - kept, because the child's cover still holds a route of the node's stage
   * - no leaf that keeps the node and no pointer
     - removed: its parent is rebuilt with the position set to the node's
       cover as a leaf (a route leaf, or an empty leaf, with the cover's mark),
       and is itself collapsed if it is then left with one pointer and no leaf
       that keeps it

The collapse check reads the child's cover word and applies the rule to it
before it decides. An add never collapses a node.

A leaf or cover that moves keeps its mark, because it stays in the same stage.
This holds for the parent leaf that becomes a new route node's cover (row 2),
the old cover of C that a route node or branch node inserted above it takes
(rows 3 and 4), a cover that returns to its parent position when its node is
removed, and a collapsed node's cover handed to its child. The new cover of C
in rows 3 and 4 is a new value and starts with an empty mark.

4.4 Build
---------

A node is loaded by reading its header words and streaming its leaf segment
into the old leaf buffer. Positions then stream through the builder at one per
cycle (64 for a group, 256 for a chunk), four cycles deep. The builder applies
the leaf rule below inside the position range, overrides up to two positions
with given leaves (the pointers of a rebuilt parent or a branch node), applies
the join rule one cycle later, and packs the new leaves four to a word into the
new leaf buffer.
It reports whether the node changed, whether it holds a leaf that keeps it
(section 4.3), its pointer count (0, 1 or more) with the last pointer, and
whether the route is present in range (section 4.8). A change of marks alone
counts as a change, so the node is rebuilt. Each old pointer in range is
pushed to the cover queue, two banks of 128 entries filled and drained in
turn, so a whole chunk's pointers fit while each array stays under the
synthesis memory limit.
A new node is built from an empty node of one EMPTY interval with no mark.

The builder takes its leaf rule from its ``RULE_T`` class parameter, whose
static functions are ``apply`` (the new leaf at a position in range),
``present`` (whether the old leaf shows the entry's route) and ``holds``
(whether a new leaf keeps its node). The IPv4 engine uses ``leaf_rule`` of
the merge package, the IPv6 engine ``m6_mark_rule`` of its merge package, which
applies ``m6_route_rule`` (``leaf_rule`` on the IPv6 types) and sets the marks.
The cover engine and the collapse check call the same class on a cover taken
as a leaf, in which an invalid cover is an empty leaf that keeps its mark.

The rule for an add or modify of route P (length L) is listed below. O is the
old leaf at a position in range, with length l and enclosing set E.

.. list-table::
   :header-rows: 1

   * - Old leaf O
     - New leaf
   * - EMPTY, or route with l ≤ L
     - P, not provisional, with enclosing set E, plus bit(l) when O is a
       route with l < L that is not provisional, less bit(L)
   * - route, l > L
     - O, with bit(L) added to E

A delete of route P (length L) has a fallback F (length f), which it writes
only when F lives in stage s. Its rule is listed below.

.. list-table::
   :header-rows: 1

   * - Old leaf O
     - New leaf
   * - route, l = L, F in stage s
     - F, with enclosing set E less bit(f), provisional when f is tracked and
       E lacks bit(f)
   * - route, l = L, no F in stage s
     - EMPTY, with enclosing set E
   * - any other route or EMPTY
     - O, with bit(L) removed from E

A pointer is kept as it is by both rules. A delete keeps every bit of E but
bit(f) in the leaf it writes, so a merged route of the stage that the fallback
passes over stays named. A fallback passes over a merged route when that
route's delete has committed but is not merged yet, and the delta buffer has
passed its fallback on to the deletes inside it (Chinle-LPM IPv6 Engine
Interface Specification, section 5.6).

4.5 Store and Commit
--------------------

A node that changed is written to new blocks: the segment (class
log2(⌈n/4⌉) words) and, for a chunk, the chunk block (class 0 sparse, 2 dense)
and its cover word. A group with no pointer and no leaf that keeps it takes
LF1 word 0 without an allocation.
Segment words are read back from the new buffer and pushed as their queue has
room, with the read latency covered by a count of reads in flight. Every block
is aligned to its size, as the buddy allocator returns it, so the engine ORs a
word offset into a block address instead of adding it. RAM numbers and write
addresses are registered, off the queue push path.

The units take their RAM and pool numbers from a node's stage through the
package functions ``m6_ram_header``, ``m6_ram_cover``, ``m6_ram_leaf``,
``m6_pool_chunk`` and ``m6_pool_leaf``. A stage below 2 gives G1, LF1 or pool
LF1, so no stage value numbers a response, queue count, hold or lent flag past
the end of its array. The copy-back holds the referrer's RAM number that it is
handed inside the 45 RAMs (``m6_ram_bound``), and the engine picks the hold of
the store's pool by comparing the pool with each of the 29. A registered RAM
number follows its stage a cycle later. A unit uses a response or a queue count
only once that number matches the stage of the node or pointer it belongs to,
and a response only for a read that it issued. The commit therefore waits for
the child's cover RAM number before it reads the child's cover or forms the
paired cover write.

A commit is pushed only when every queue is empty, so every write it exposes
has been performed by an earlier token. A commit that also rewrites the cover
of a node that changes parent (rows three and four of the first table, and a
collapse) pushes the pointer leaf word and the cover word in the same cycle,
and only when no merge token is in flight. The next token then reaches the
pointer's RAM first and the cover's RAM later, and performs both. The engine
tracks tokens by a counter loaded with L + 4 = 114 cycles at each grant.

A node leaves the trie when it is rebuilt into new blocks, removed or
collapsed. Its segment and chunk (for a group, its segment unless it is LF1
word 0) are queued for their free in the cycle that decides this, whatever the
build reported, because a node whose only route lives in its child's cover
collapses unchanged. A node under the collapse check is decided when its
child's cover word arrives. Only a route node that the rule leaves unchanged
and that does not collapse keeps its blocks. The queued blocks are freed once
every queue is empty again after the commit, and pass through the allocator's
reclaim delay.

A token granted before the entry was taken can still be on its way to a RAM,
and a lookup accepted behind it, before the entry became visible, would see a
write that the token carries there. Every write that lookups can see (a commit,
a cover rewrite, the default route) therefore waits until the tokens in flight
at the take have passed the default route RAM. The wait is the token counter's
value at the take, and it only delays an entry that follows another at once.

4.6 Covers
----------

After the commit of a route node, each pointer of the old node in range is
taken from the cover queue. Its cover word is read from COV\ :sub:`t` of the
pointer's stage, the rule of section 4.4 is applied to the cover with the
route node's build settings (``seq_cover_cfg``), the cover is checked for the
route's presence (section 4.8), and the word is written back when it changed.
One cover is in flight at a time, which costs about two tokens per cover.

When the route node has just collapsed, the commit asserts ``seq_cover_drop``
and the cover engine takes the child's pointer from the queue without reading
its cover. The child then holds the collapsed node's cover, which belongs to
the stage above and whose mark would be misread in the route's stage, and the
collapse check has already applied the rule to the child's own cover.

4.7 Long Entries
----------------

An entry of length 1 to 9 covers 2\ :sup:`10−l` groups and is merged one group
per step, the group's rebuild, commit and covers. At the end of every step the
engine pulses ``merge_delta_round_start``, saves the entry, its delta index, its
holds and its next group, and returns to idle, so the delta buffer can offer
the short entries of its round. ``merge_delta_long_held`` stays high until the
long entry retires. The engine resumes the entry once it is idle and
``delta_merge_round_done`` is high, reading the done flag only from the third
cycle after the round start, because the buffer judges a round two cycles after
its start. The last step also starts a round.

4.8 Route Counts
----------------

VRF_ROUTES counts the routes of a VRF as their entries retire. In the
retirement cycle the engine asserts ``merge_regs_route_valid`` for an add whose
route was absent and for a delete whose route was present, with
``merge_regs_route_add`` set for the add, so a modify of a present route
changes no count. The merge decides whether the route is present as listed
below.

.. list-table::
   :header-rows: 1

   * - Entry
     - Present when
   * - default route
     - the VRF's DEF word read before the write is valid
   * - route of length 1 to 9
     - its presence bit is set
   * - route of length L = 10 to 128
     - in the route node, a leaf in the entry's range, or the cover of a child
       in that range, holds a route of length L that is not provisional, or
       is a route or EMPTY with bit(L) in its enclosing set

Covers are seen in the cover rewrite and in the collapse check, and only
those of the children of a route node that existed before the entry. An add
that builds its route node anew therefore always counts, and a delete that
finds no route node never does.

The presence bits are kept in ``chn_lpm6_merge_long``, one for each of the
1,022 prefixes of length 1 to 9 in every VRF, at key 2\ :sup:`l` − 2 plus the
prefix's top l bits. The unit reads the bit of the running entry into a
register when the entry is taken and when each of its steps resumes
(``intake_long_start``), and sets or clears it when the entry retires
(``intake_long_retire``). It holds ``NUM_VRF`` × 1,022 flops (16,352 in the
full build, 2,044 in the reduced one), cleared by reset. A long
entry's count therefore depends on no leaf. Level-1 marks track only lengths
10 to 15, so a long entry changes no mark, and a group in which it changes no
leaf is not written.

For the routes of length 10 to 128 the marks keep one invariant. While a
tracked route R of stage s is merged, every leaf in R's range in its stage-s
node that is not a pointer, and every cover in that range, either holds R, not
provisional, or has bit(r) in its enclosing set. R's add writes R or sets the
bit in every position, and a later add inside R takes the bit over from the
leaf it replaces. A delete inside R keeps it, whatever fallback it writes, and
only R's own delete clears it. R is therefore found when longer routes of its
stage hold all its positions, and also when deletes inside R were merged
ahead of R's own delete with the shorter fallback, or none, that R's committed
delete passed on to them.

The delta buffer offers a VRF's entries in index order, so a delete can be
merged before the add of its fallback F, whether the CPU named F or the buffer
rewrote the fallback to F when F committed (Chinle-LPM IPv6 Engine Interface
Specification, section 5.6). When F is a tracked route, the deleted route's
leaves then lack bit(f), so the F leaves that the delete writes are
provisional. F's add finds F absent, counts it, and rewrites those leaves as
its own. If a delete of F overwrites F's pending add first, that delete
replaces the provisional leaves with its own fallback and finds F absent, so
neither entry is counted. A provisional leaf holds a committed route, so
lookups read it as any other route leaf.

A delete of a level-1 route that is merged in a round of a suspended long add,
with that add as its fallback, writes the add's route into its positions
whether or not the add's steps have reached the group, because the add is
committed.

4.9 Holds and the Merge Reserve
-------------------------------

At take the engine loads the entry's hold, ``l6_hold_pages(len)`` when the
entry is charged. An allocation asks with ``ALLOC_HOLD`` while the pool's hold
is not used up and with ``ALLOC_RESERVE`` otherwise, and an answer with
``alloc_merge_rsp_page`` takes one page off the hold. While the hold of a pool
is below its first size, ``merge_alloc_credit_valid`` asks the allocator to
refill it, and each ``alloc_merge_credit`` adds a page back. While a long add is
suspended, a delete of its VRF asks the refill for the long add instead, and a
short add of its VRF that retires passes its unused hold to the long add up to
that add's first hold. The rest is released with ``merge_alloc_release_pages``
in the retirement cycle.

A block answered with ``alloc_merge_rsp_lent`` sits in the pool's reserve page.
Only the last node that a step stores can be lent, which the checker asserts.
After the step's commit, frees and covers the engine waits for
``alloc_merge_quiet``. A pool whose reserve is then no longer lent got it back
from the freed blocks and needs nothing more. For each pool still lent,
segment first, ``chn_lpm6_merge_reloc`` allocates a block of the same class
with ``ALLOC_OWN``, copies the words (and a chunk's cover word), waits until
the copies have been performed, rewrites the referrer as listed below, waits
for that write, and frees the lent block. The step ends when every reserve page
is home and the allocator is quiet.

.. list-table::
   :header-rows: 1

   * - Lent block
     - Referrer
     - Rewrite
   * - LF1 segment
     - group word
     - base set to the new block
   * - LF\ :sub:`k` segment
     - sparse chunk word, or the four dense words
     - base set, or each base moved by the distance, one write per word
   * - C\ :sub:`k` chunk
     - parent's pointer leaf word
     - pointer address set to the new block

Each word costs two tokens, one read and one write.

4.10 Checks
-----------

``chn_lpm6_merge_chk`` is bound to ``chn_lpm6_merge`` and asserts the
properties below.

.. list-table::
   :header-rows: 1

   * - Property
     - Assertion
   * - commit barrier
     - a commit is pushed only with every queue empty
   * - paired cover write
     - a cover write goes with its commit, to a later RAM, with no token in flight
   * - free after commit
     - a free is sent only with every queue empty
   * - node frees
     - a node rebuilt, removed or collapsed has its segment and chunk queued
       for their free once, and a route node kept unchanged has none queued
   * - retirement
     - an entry retires only with every queue empty
   * - queue room
     - no source pushes into a full queue, and one source pushes at a time
   * - long entries
     - no second long entry is taken while one is held, and every step of a
       long entry starts a round
   * - reserve
     - only the last stored node of a step is lent, and every step ends with
       every reserve page home
   * - handshakes
     - allocation and free requests are held stable until accepted
   * - route marks (``g_rule[0].a_rule_mark``, ``g_rule[1].a_rule_mark``)
     - a new leaf from the builder (0) or a new cover from the cover rewrite
       (1) names only lengths tracked in its stage and never its own length,
       and an empty leaf or invalid cover carries nothing but such a mark
   * - provisional routes (``g_rule[0].a_rule_provisional``,
       ``g_rule[1].a_rule_provisional``)
     - a provisional route is kept from the old leaf, or is the fallback of a
       delete at a tracked length
   * - cover stage (``a_cover_stage``)
     - the cover rewrite reads only covers that hold no route or a route of
       the route node's stage
   * - delete count (``a_delete_count_node``)
     - a delete of length 10 to 128 counts down only when its walk reached the
       route node
   * - new node count (``a_new_node_counts``)
     - an add of length 10 to 128 that builds its route node anew counts up

4.11 Unit Testbench
-------------------

``dv/unit/lpm6_merge`` drives the engine with one entry at a time, models the
45 trie RAMs, grants a merge token every 8 cycles while the engine wants one,
and performs each queue head when a token reaches the RAM's cycle in the
pipeline. The allocator model answers in 3 cycles, counts hold pages per entry
(including the hold passed to a suspended long add), grants credits at random,
lends reserve pages to deletes on request, brings a lent
page home at random when the step's frees return, and hands freed blocks out
again after the reclaim delay. The reference is a per-VRF route list. After
every entry the bench looks up each route's first and last address and random
addresses through a software walk of the model RAMs, and checks every reachable
chunk's cover against the longest route of its parent's stage over its path.
Entries follow each other at once. From 108 cycles before each entry is offered
until its retirement, two lookups of every third acceptance cycle are replayed
against the RAM contents they would have read, combined with the visible entry
by the delta rule, and compared with the table before the entry (accepted
before the offer) or after it.

The bench also checks the route count pulse of every entry, retirement order,
rounds, releases, that no freed block is reachable, and that every block
handed out and not freed is reachable from a group of the VRF it was handed
to. Long entries are merged with short adds and deletes in their rounds, and
a delete in a round takes the long add as its fallback where it lies inside
it, as the delta buffer gives it. Level-1 routes inside a /9 and a /6 are
deleted in groups that the adds' steps have and have not reached. The last
cases delete an aggregate above a longer route before and after that route,
then with a branch node between them, and delete routes at six stages of one
path in random order. After each of them the VRF must hold as many blocks in
every pool as before it. The bench fails when one of the walk cases or
copy-back kinds is never reached.

Four groups of cases check the route count pulses of section 4.8. In the first,
a /20 add and a /24 delete inside it, which falls back to the /20, are both
committed before either is offered, and the bench offers them in both orders.
The pending /20 add is then overwritten by a delete of the /20 once the /24
delete has retired, while it is in merge, and before it is offered, with
either entry offered first. Such entries are visible to the bench's lookups
from the cycle after their commit, the fallbacks of deletes inside a committed
prefix are rewritten as the delta buffer rewrites them, and lookups are
compared with the routes committed as of their acceptance. A pulse is expected
for an add whose key is absent from the routes of the entries retired before
it, and for a delete whose key is present there. In the second group a route
whose positions are all held by longer routes of its stage is added, modified
and deleted: a /20 under both /21s (added after them and before them), a /14
under four /16s, a /5 under both /6s and a /127 under both /128s. The third
group splits a level-1 /15 by its two /16s and a /31 by its two /32s, with no
fallback and with an outer route of the same stage (a /14 and a /30). A far
/128 add and the deletes of both halves and of the split route are committed
before any of them is offered, so the split route's delete passes its fallback
on to the pending deletes of the halves. The entries are offered in index
order, with the split route's delete ahead of the halves, and with the split
route added again over its pending delete once the halves have retired. The
split route is then added, modified and deleted once more. In the last group
a /10, a /12 and a /48 are added, then a /29 whose node is inserted above the
/48's node and a /25 beside the /29, and all five are deleted in both orders,
and again with a /26 in place of the /29. The third group holds the cases of
finding MK-1 and the last group the case of MK-2 (Chinle-LPM IPv6 Engine
Design Review Record, section 4).

The merge times below, from offer to retirement at one token in 8 cycles, were
measured by ``make test`` (seed 1, printed in ``build/test/unit/lpm6_merge.log``).

.. list-table::
   :header-rows: 1

   * - Entry
     - Cycles
   * - default route add or delete
     - 114 to 122
   * - level-1 /12 or /16 add, modify or delete
     - 115 to 136
   * - /48 in a new node under the group
     - 420
   * - /64 in a new node, parent rebuilt
     - 694 to 757
   * - /64 that inserts a branch node
     - 770 to 824
   * - /56 above an existing /64 node
     - 544
   * - /128 whose path skips twelve bytes
     - 703
   * - delete that collapses a node
     - 510 to 933
   * - delete that removes a node
     - 408 to 815
   * - /64 delete in a dense node with the reserve lent and copied back
     - 1,378 to 1,414
   * - /128 delete in a sparse node with the reserve lent and copied back
     - 910
   * - /8 over 4 groups, /6 over 16 groups
     - 485 to 503, 1,845 to 1,948
   * - /5 add, modify or delete over 32 groups
     - 3,132
   * - /49 add, modify or delete over 128 nodes
     - 2,715

The whole bench (665 entries, about 278,000 replayed lookups) takes about 12
CPU-seconds.

4.12 Limitations
----------------

A long entry does not move on to its next group while the covers of a step
drain, and one cover is rewritten at a time. The checker cannot read the cover
RAMs, so the value of a cover against its new parent is checked by the unit
testbench, not by an assertion.
