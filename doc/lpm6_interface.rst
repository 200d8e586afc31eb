===============================================
Chinle-LPM IPv6 Engine Interface Specification
===============================================

1. Design
=========

The IPv6 engine is a longest-prefix-match block for 16 VRFs and prefixes of
length 0 to 128. It accepts one lookup per clock, summed over four ports, and
returns every result a fixed number of cycles later. Routes are added, modified
and deleted through a command stream from the control CPU. A command is
committed into a 256-entry delta buffer, which every lookup searches alongside
a path-compressed trie, and a merge engine later folds it into the trie without
disturbing lookups.

The trie has a level-1 stage with a 16-bit stride on ``addr[127:112]`` and one
chunk stage for each further byte of the address, bytes 2 to 15, with an 8-bit
stride each. A pointer can skip stages, and every chunk stores the address bits
above its own byte, which the lookup compares with its own address. Each stage
holds only the routes of its own lengths, and the default route (length 0) sits
in a register of its VRF.

The block is built as ``chn_lpm6_top``. The full build holds 16 VRFs and the
pool sizes of section 7.1. The reduced build used for tests and layout has 2
VRFs and pools at 1/16 of the full size. Both are set by the top-level
parameters of section 3.3.

2. Clock and Reset
==================

The block has one clock (``clk``, 600 MHz, 1,667 ps) and one active-low
asynchronous reset (``rst_n``). The release of ``rst_n`` is synchronized inside
the block, and the core leaves reset two rising edges of ``clk`` after
``rst_n`` rises. Cycle numbers in this document count rising edges of ``clk``.

3. Ports and Parameters
=======================

3.1 Port list
-------------

The ports are listed below. Per-port signals are packed arrays indexed by port
number ``p`` (0 to 3), so port ``p`` of ``lookup_req_addr`` is
``lookup_req_addr[p]``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width per port
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``lookup_req_valid``
     - in
     - 1
     - request valid
   * - ``lookup_req_ready``
     - out
     - 1
     - request accepted into the port queue when valid and ready are high
   * - ``lookup_req_vrf``
     - in
     - 4
     - VRF number
   * - ``lookup_req_addr``
     - in
     - 128
     - destination address
   * - ``lookup_req_tag``
     - in
     - 8
     - returned unchanged with the result
   * - ``lookup_rsp_valid``
     - out
     - 1
     - result valid, one cycle per result
   * - ``lookup_rsp_hit``
     - out
     - 1
     - a route matched
   * - ``lookup_rsp_nh``
     - out
     - 14
     - next hop of the matching route, 0 on a miss
   * - ``lookup_rsp_len``
     - out
     - 8
     - length of the matching route, 0 on a miss
   * - ``lookup_rsp_tag``
     - out
     - 8
     - tag of the request
   * - ``lookup_credit_return``
     - in
     - 1
     - returns one result credit per cycle in which it is high
   * - ``cmd_tvalid``, ``cmd_tready``, ``cmd_tdata[127:0]``, ``cmd_tlast``
     - in, out, in, in
     - 1, 1, 128, 1
     - route command stream (AXI4-Stream)
   * - ``sts_tvalid``, ``sts_tready``, ``sts_tdata[31:0]``, ``sts_tlast``
     - out, in, out, out
     - 1, 1, 32, 1
     - command status stream (AXI4-Stream), ``sts_tlast`` is high on every beat
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr[15:0]``,
       ``apb_pwdata[31:0]``, ``apb_pstrb[3:0]``, ``apb_pprot[2:0]``
     - in
     - as named
     - APB4 requester signals
   * - ``apb_prdata[31:0]``, ``apb_pready``, ``apb_pslverr``
     - out
     - as named
     - APB4 completer signals

3.2 Handshakes
--------------

Every valid/ready interface follows the AXI4-Stream rules. A transfer happens in
a cycle in which valid and ready are both high. Once valid is high it must stay
high, with its data unchanged, until the transfer. Ready may change at any
time. ``apb_pprot`` is ignored.

3.3 Parameters
--------------

The top-level parameters are listed below with the values of the two sizes.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full
     - Reduced
     - Meaning
   * - ``NUM_VRF``
     - 16
     - 2
     - VRFs present. VRF numbers from ``NUM_VRF`` to 15 are absent.
   * - ``CREDITS``
     - 128
     - 128
     - result credits of each port after reset
   * - ``POOL_SHIFT``
     - 0
     - 4
     - every pool holds 1/2^POOL_SHIFT of its full size, and at least 16
       pages (section 7.1)

4. Lookups
==========

4.1 Acceptance and latency
--------------------------

A request enters an 8-deep queue of its port when it transfers. It is
*accepted* in the cycle in which the arbiter issues it from the queue into the
pipeline, at the earliest two cycles after its transfer. Its result is on the
port's result signals, with ``lookup_rsp_valid`` high, exactly L = 110 cycles
after the accept cycle. Results on a port therefore return in request order,
all at the same latency. The result interface has no backpressure.

Each port holds a result credit counter, set to ``CREDITS`` by reset. Accepting
a request takes one credit and every cycle with ``lookup_credit_return`` high
returns one. A port without credits is not served, so its queue fills and its
ready falls. The client must never return more credits than it has taken.
Because ``CREDITS`` is above L + 1, a port whose client returns each credit
with its result is never held back by credits, and the shares of section 4.3
follow the weights.

4.2 Result rule
---------------

A lookup of address A in VRF v, accepted in cycle a, returns the longest
prefix, over the routes of VRF v committed as of cycle a (section 5.5), that
contains A. A prefix of length n contains A when their top n bits are equal,
and the default route contains every address. A hit returns that route's next
hop and length. Without a matching route the result is a miss, with
``lookup_rsp_nh`` and ``lookup_rsp_len`` at 0. A lookup on a VRF that is
absent, or disabled in VRF_ENABLE in its accept cycle, is a miss.

The block obtains this result from three sources, each as it stood in cycle
a: the longest delta entry of VRF v whose prefix contains A (section 5.6), the
longest route in the trie that contains A, and the VRF's default route. The
delta entry decides when it matched and the trie match is none or no longer
than the entry. A matching delete (a *tombstone*) then returns its fallback
(section 5.2), a miss when the fallback is none, and an add or modify returns
its own route. Otherwise the trie match is returned, else the default route,
else a miss. The two rules agree whenever every delete carries the correct
fallback.

4.3 Arbitration
---------------

Each port's queue head competes in a deficit-weighted round robin with the
weights in PORT_WEIGHT, counted in requests. A request is eligible only if its
port has a credit. Arbitration runs in rounds. A round is a series of passes
numbered from 1 to the largest weight among the eligible ports, and a port of
weight w takes part in passes 1 to w. A pass grants every port that takes part
at most once, in port order starting after the port granted last. A saturated
port of weight w therefore gets w grants in a round, ports of equal weight are
interleaved whatever the weight value, and saturated ports share the lookup
slots in proportion to their weights.

The merge engine earns one pipeline slot every N cycles while it has work,
where N is MERGE_SHARE. It has work while an access to a trie RAM waits in one
of its request queues, not while it waits for its own read data, the allocator
or the reclaim delay, so with an entry in merge it can take fewer than one slot
in N. An earned slot is taken at the next lookup boundary, and a slot that no
lookup can use goes to the merge engine when it has work. With every port
saturated, lookups therefore keep at least (N−1)/N of the slots, which is 7/8
at the reset value. The order in which ports are served within these rules is
free, and a testbench checks only the shares, the waits and the per-port order.

5. Route Commands
=================

5.1 Command format
------------------

Each command is a frame of two 128-bit beats, with ``cmd_tlast`` high on the
second. The fields of the first beat are listed below. Reserved bits are
ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - opcode
     - 1 add, 2 modify, 3 delete
   * - 7:4
     - vrf
     - VRF number
   * - 15:8
     - len
     - prefix length, 0 to 128
   * - 31:16
     - seq
     - sequence number, returned in the status
   * - 45:32
     - nh
     - next hop of an add or modify
   * - 47:46
     - reserved
     -
   * - 55:48
     - fb_len
     - delete: length of the fallback route
   * - 56
     - fb_valid
     - delete: a fallback route exists
   * - 57
     - reserved
     -
   * - 71:58
     - fb_nh
     - delete: next hop of the fallback route
   * - 127:72
     - reserved
     -

The second beat carries the prefix address in bits 127:0, with bit 127 the
most significant bit of the address. Bits below len must be 0.

Add and modify are the same operation. Each sets the route (vrf, prefix, len)
to next hop nh, whether it exists or not. A delete removes the route, and
deleting an absent route changes nothing. The default route is the route of
length 0 and is added, modified and deleted like any other.

5.2 Fallback of a delete
------------------------

A delete carries its *fallback*: the route that a lookup in the deleted prefix
would return once the prefix is gone. It is the longest committed route of the
same VRF that contains the prefix and is shorter than it, the default route
included (fb_valid 1, fb_len and fb_nh of that route), or none (fb_valid 0).

The block does not check the fallback against its table, so results are
defined only when every delete carries the correct fallback. The CPU must take
the fallback from the routes committed when it sends the delete. It must not
send a delete while an earlier command of the same VRF on a prefix that
contains the deleted one has not yet returned its status, because that command
may still be refused. Commands that commit later are handled by the block
(section 5.6).

5.3 Status format
-----------------

The block answers every command with exactly one status beat, laid out as
below.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - seq
     - sequence number of the command
   * - 18:16
     - code
     - 0 ok, 1 quota, 2 full, 3 malformed
   * - 31:19
     - reserved
     - 0

5.4 Validation and refusal
--------------------------

A command is checked in the cycle after its frame ends. It is malformed, and
answered at once with code 3, when any of the following holds:

* its opcode is not 1, 2 or 3,
* len is above 128,
* a prefix bit below len is set,
* its VRF is absent or disabled in VRF_ENABLE,
* it is a delete with fb_valid set and fb_len not below len (a delete of the
  default route must have fb_valid clear),
* its frame has other than two beats. A frame of one beat is answered with the
  seq of that beat. A longer frame is consumed up to ``cmd_tlast`` and answered
  once, with the seq of its first beat.

A well-formed command enters its VRF's queue of 4 commands. If that queue is
full it is refused at once with code 2 (full). While statuses wait for
``sts_tready``, ``cmd_tready`` can fall, so an immediate answer is never lost.
Queued commands are decided one at a time, round robin over the VRFs, so one
VRF's backlog never holds the command stream. A command leaves its queue when
it is decided, and the next decision waits until the previous decided status
has been transferred.

A decided command is refused with code 2 (full) when it needs a new delta entry
and none is available to its VRF (section 5.6), and with code 1 (quota) or 2
(full) by the memory check of section 7.3. A delete is never refused for
quota. A refused command changes nothing. Every other decided command is
answered ok. A command that entered its queue while its VRF was enabled is
decided by these rules even if VRF_ENABLE clears the VRF before the decision,
and it commits when it is answered ok.

The moment of a decision depends on the commands ahead of it and on when
earlier statuses transfer. A testbench that does not model this timing must
accept the following codes:

* full for a full queue, only for a command that had at least 4 earlier
  commands of its VRF without a transferred status at the last beat of its
  frame,
* for a decided command, the code that sections 5.6 and 7.3 give for the
  delta entries, limits and page counts of any one cycle from the last beat
  of its frame to its status. Retirements, reclaims and register writes in
  that window can therefore change the expected code.

Statuses of decided commands are sent in decision order. Immediate answers
(malformed, and full for a full queue) are sent when they are made, so their
order relative to decided statuses is free. Each status carries its seq.

5.5 Commit
----------

A command *commits* in the cycle c in which its ok status transfers on the
status stream. It is seen by every lookup accepted in cycle c+1 or later and by
no lookup accepted in cycle c or earlier (commit delay K = 1). The routes of a
VRF committed as of cycle a are therefore obtained by applying, in commit
order, every ok command whose status transferred before cycle a. A lookup
accepted in cycle a uses them for its whole life, whatever the merge engine
does meanwhile. The CPU can hold ``sts_tready`` low for any time, and the
command stays uncommitted until its status transfers.

5.6 Delta entries
-----------------

The delta buffer has 256 entries. An entry is *pending* from the commit of its
command until the merge engine takes it, and *in merge* from then until the
merge engine retires it and it leaves the buffer. Lookups see an entry while it
is pending or in merge, except that an entry in merge is ignored from the
commit of a later entry of its key (vrf, prefix, len) on.

A decided command on a key that has a pending entry overwrites that entry.
Otherwise, also when the key's entry is in merge, it takes a new entry. Each
present VRF has 8 reserved entries, and the rest (256 − 8 × ``NUM_VRF``) are
shared. A new entry counts against the VRF's reserved entries or against the
shared ones from its decision until it retires, or until its command is
refused by the memory check. The rules below give where it counts.

.. list-table::
   :header-rows: 1

   * - Command
     - Counts as reserved while the VRF's reserved entries in use are
     - Otherwise counts as shared while the free shared entries are
     - Otherwise
   * - Delete
     - fewer than 8
     - at least 1
     - refused full
   * - Add or modify
     - fewer than 7
     - at least 2
     - refused full

Adds and modifies therefore never take a VRF's eighth reserved entry or the
last shared entry. All 8 reserved entries of a VRF are in use only after a
delete of that VRF took the eighth, so a delete is refused full only after an
earlier delete of its own VRF, and only while no shared entry is free.

DELTA_OCC counts every entry from the decision that takes it until it retires
or its command is refused, so an entry whose status waits for ``sts_tready``
is counted.

When a command on a prefix P commits, each delete of the same VRF that is
pending or in merge and whose prefix lies strictly inside P has its fallback
updated. An add or modify of P becomes the fallback when the delete has none
or P is at least as long as the current fallback. A delete of P passes on its
own fallback when P is the current fallback. This keeps every delete's result
equal to the rule of section 4.2 while later commands commit.

6. Update Time
==============

The merge engine takes one entry at a time, round robin over the VRFs. An
entry of length 1 to 9 (a *long entry*) spans several level-1 groups and is
merged one group at a time in *steps*. Between two steps, and after the last
step before any other long entry is taken, every entry of length 0 or 10 to
128 (a *short entry*) that is then pending is merged whole. Every write that a
merge makes travels on a merge slot, one access per trie RAM per slot, so the
update time scales with MERGE_SHARE.

A short entry rebuilds at most three nodes (its route node, a branch node and
the parent it commits at) and then rewrites the cover of every node directly
below its route. The engine computes each new cover while it builds the route
node, so a cover rewrite is a single write. A short add never borrows a merge
reserve page, because its three nodes lie in three different stages and each
fits the page that its hold gives it in that stage's pools. A delete copies at
most one node (its route node, or the parent rebuilt without a pointer), and a
step copies at most one segment, so each borrows at most one page.

At full lookup load, the time from the commit of a short entry to its
retirement is at most

   T = S + M\ :sub:`rest` + ΣM + M\ :sub:`own` + ΣR

where the terms are the following:

* S is one whole step of a long entry, when a long entry is in merge. An entry
  that commits during a round of short entries waits for the next round,
  behind a whole step.
* M\ :sub:`rest` is the rest of the short entry that is in merge at the
  commit.
* ΣM runs over the short entries taken after the commit and before the entry
  itself, and M\ :sub:`own` is the entry's own merge.
* ΣR adds R\ :sub:`d` for every delete among these entries that borrows a
  reserve page, and R\ :sub:`s` when the step borrows one.

The figures at MERGE_SHARE 8 are listed below.

.. list-table::
   :header-rows: 1

   * - Term
     - Accesses
     - Cycles
   * - S, one step of a long entry (one group rebuild and the covers of up to
       64 nodes below it)
     - 162
     - at most 1,300
   * - M, a short entry with its route node, a branch node and a rebuilt
       parent, two of them dense, walked through fifteen stages, and one
       cover write for each of up to 128 nodes below its route
     - 300 + 128
     - at most 3,550
   * - R\ :sub:`d`, return of a reserve page borrowed by a delete (one dense
       node copied back, then up to two reclaim delays)
     - 136
     - at most 1,330
   * - R\ :sub:`s`, return of a reserve page borrowed by a step (one segment
       copied back, then the reclaim delays)
     - 16
     - at most 490

The engine keeps up with one command every 4,000 cycles as long as, over every
run of consecutive commands, the merge times of their entries and of the steps
taken between them add up to no more than 4,000 cycles a command. Short
entries that borrow nothing (at most 3,550 cycles each) meet this condition.
While it holds, at most the rest of one earlier entry and one step are ahead
of an entry at its commit, so T ≤ 3,550 + 1,300 + 3,550 = 8,400 cycles. When
the earlier entry and the entry itself are deletes that borrow and the step
borrows as well, T ≤ 8,400 + 2 × 1,330 + 490 = 11,550 cycles. Both bounds are
within the 16,000-cycle figure of section 11.

A delete that borrows takes up to 4,880 cycles, so a run of such deletes does
not keep up, and its entries queue like a burst. For a burst of commands in
many VRFs the formula gives the bound. For example, 15 short entries that
borrow nothing ahead of the entry give T ≤ 1,300 + 16 × 3,550 = 58,100 cycles.
Such a burst exceeds the 16,000-cycle figure, which the block meets only at
the sustained rate.

7. Memory Quota
===============

7.1 Pools and pages
-------------------

The trie is stored in 29 pools: LF1 (the level-1 leaf segments), and C\
:sub:`k` (chunks, with their covers and paths) and LF\ :sub:`k` (leaf
segments) for every chunk stage k = 2 to 15. Each pool is divided into pages
of its largest block, and a page belongs to one VRF at a time. The pool
numbers and sizes are listed below.

.. list-table::
   :header-rows: 1

   * - Pool
     - Number
     - Words per page
     - Pages, full
     - Pages, reduced
   * - LF1
     - 0
     - 16
     - 1,024
     - 64
   * - C\ :sub:`k`, k = 2 to 4 and 9 to 14
     - 2k − 3
     - 4
     - 256
     - 16
   * - C\ :sub:`8`
     - 13
     - 4
     - 512
     - 32
   * - C\ :sub:`5`, C\ :sub:`6`, C\ :sub:`15`
     - 2k − 3
     - 4
     - 1,024
     - 64
   * - C\ :sub:`7`
     - 11
     - 4
     - 4,096
     - 256
   * - LF\ :sub:`k`, k = 2 to 4 and 9 to 14
     - 2k − 2
     - 64
     - 32
     - 16
   * - LF\ :sub:`8`
     - 14
     - 64
     - 64
     - 16
   * - LF\ :sub:`5`, LF\ :sub:`6`, LF\ :sub:`15`
     - 2k − 2
     - 64
     - 128
     - 16
   * - LF\ :sub:`7`
     - 12
     - 64
     - 256
     - 16

The first LF1 page holds the empty segment that every level-1 group shares
after initialization. It belongs to no VRF, so it is neither free nor owned.
Pages that no VRF owns are otherwise free. The pages that a VRF owns in a pool
are its *usage* there.

7.2 Limits and holds
--------------------

Each VRF v has a minimum VRF_MIN[v] and a maximum VRF_MAX[v], each a fraction
of every pool in steps of 1/256, where 256 is the whole pool and larger values
act as 256. In pool k with N[k] pages they give

   max[v][k] = ⌊VRF_MAX[v] × N[k] / 256⌋ and min[v][k] = ⌊VRF_MIN[v] × (N[k] − r[k]) / 256⌋

pages, where r[k] is 2 in LF1 (the merge reserve and the shared empty page)
and 1 in every other pool (the merge reserve). The minimum is thus a fraction
of the pages that VRFs can own. A VRF's unmet minimum is unmet[v][k] = max(0,
min[v][k] − owned[v][k]), where owned[v][k] is its usage in pool k.

An add or modify holds whole pages in every pool that its merge can grow, from
its commit until its delta entry retires, unless it overwrites a pending entry
which already holds pages. A command on a key whose entry is in merge takes a
new entry and its own hold. A delete that overwrites a pending add keeps that
add's hold until the entry retires. Deletes and commands on the default route
take no hold of their own. The hold h[k] depends on the
prefix length and the stage s = ⌈len/8⌉ − 1 of a length above 16, as listed
below in pages.

.. list-table::
   :header-rows: 1

   * - Length
     - LF1
     - C\ :sub:`k` and LF\ :sub:`k`, k ≤ s
     - C\ :sub:`k` and LF\ :sub:`k`, k > s
   * - 0
     - 0
     - 0
     - 0
   * - 1 to 5
     - 2^(6 − len)
     - 0
     - 0
   * - 6 to 16
     - 1
     - 0
     - 0
   * - 17 to 128
     - 1
     - 1
     - 0

For example, a /64 (s = 7) holds one page in LF1 and one in each of C\
:sub:`2` to C\ :sub:`7` and LF\ :sub:`2` to LF\ :sub:`7`, and a /128 (s =
15) holds one page in every pool.

7.3 Memory check
----------------

The memory check of an add or modify of VRF v with hold h uses every pool k in
which h[k] is not zero. There it uses the pages that each VRF u owns
(owned[u][k]) and holds (held[u][k]), and the free pages F[k] of the pool.
F[k] is POOL_FREE with the merge reserve page counted as free while it is
lent. held′ is held with h[k] added for v. The command is

* refused with quota when, in some such pool, owned[v][k] + h[k] > max[v][k],
* otherwise refused with full when, in some such pool,
  owned[v][k] + held[v][k] + h[k] > max[v][k],
* otherwise refused with full when, in some such pool,
  F[k] < 1 + Σ over present VRFs u of max(held′[u][k], unmet[u][k]),
* otherwise answered ok, and held[v][k] grows by h[k] in every pool.

Quota tells the client that the VRF's own pages leave no room. The second rule
answers full instead when the excess comes from the holds of the VRF's pending
entries and entries in merge, which are released when they retire. The one
page in the last rule is the pool's merge reserve. The limits are sampled when
the command is decided.

A route longer than /16 holds a page in LF\ :sub:`2`, which has 32 pages in
the full build and 16 in the reduced one. A VRF can therefore hold such a
route only with VRF_MAX of at least 8 in the full build and 16 in the reduced
build.

7.4 Reserve and release
-----------------------

While the merge engine works on an entry, every fresh page that it takes for
the entry comes out of that entry's hold, so owned plus held pages never grow
through a merge. A page of the VRF that comes back whole while the entry is
merged returns to the entry's hold, up to the hold's first size. An add that
retires while a long add of its VRF is in merge passes its unused hold on
to that add, up to the same limit. The rest of the hold is released when the
entry retires. A merge step of a delete, or of an entry whose hold in a pool is
used up, borrows the pool's reserve page when its copy does not fit in the
VRF's own pages, and gives it back before the step ends. POOL_FREE counts the
reserve page only while it is not lent, so it is one page lower during such a
step. A lent page counts neither in the borrowing VRF's POOL_OWNED nor against
its maximum. If the VRF frees a whole page of its own while the reserve is lent,
that page becomes the reserve and the lent page joins the VRF, so its owned
pages do not change. The memory check counts the lent page as free, because
it is back before any later entry is merged.

A block that a merge frees returns to its pool only after the reclaim delay of
L + 8 = 118 cycles from the slot that made it unreachable. A page that the
block leaves whole leaves its VRF's owned pages at that point, not at the
commit.

7.5 Guarantees
--------------

A VRF's usage never exceeds the maximum that was in effect when its holds were
granted. Lowering a maximum below a VRF's usage removes nothing and refuses
that VRF's adds with quota until usage falls. A VRF can fall below its own
minimum through its own churn, but never loses it to another VRF.

The memory check keeps F[k] ≥ 1 + Σ\ :sub:`u` max(held[u][k], unmet[u][k]) in
every pool from reset on. Every grant is checked against it, and no page taken
under a hold, lent reserve page, freed page or released hold can break it.
Only raising a VRF_MIN can, when the pages it asks for are already owned or
held by other VRFs. While it holds, an add or modify that keeps its VRF within
its minimum and its maximum (owned + held + h at most min and at most max in
every pool where h is not zero) is never refused full. Minimums that sum to
256 or less, written before the adds that use the pools (for example after
reset), therefore never lock out an add within a minimum. If the minimums sum
to more than 256, adds that need a pool can be refused full.

Holds are pessimistic while many adds of one VRF are pending or in merge, so a
client must treat full as a legal answer and send the command again later. A
delete is never refused for memory, an entry that was answered ok never waits
for memory, and every such entry retires.

Once every delta entry has retired and the reclaim delay has passed, in every
pool the owned pages of all VRFs plus POOL_FREE equal the pool's pages (less
one in LF1), and every held count is zero.

8. Requests That Meet
=====================

The outcomes where requests meet on one key, node, entry or pool are listed
below.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two commands on one key, both ok
     - The later commit wins for every lookup accepted after it.
   * - A command on a key whose earlier entry is in merge
     - A new entry is taken. The old entry is ignored by lookups from the new
       commit on, finishes its merge and retires before the new one is merged.
   * - A command commits while a delete inside its prefix is pending or in
       merge
     - The delete's fallback follows section 5.6.
   * - A command while a long entry is in merge
     - The long entry is merged one group at a time (section 6). An entry
       committed, or locked by a decision, at the moment a round of short
       entries starts waits for the next round. A second long entry waits
       until the first retires. Results follow section 4.2 throughout.
   * - A command on the key of a long entry that is in merge
     - As for any entry in merge: a new entry is taken, and the long entry
       finishes every step and retires before the new one is merged.
   * - Lookup in the commit cycle
     - A lookup accepted in cycle c does not see a command committed in cycle
       c. A lookup accepted in cycle c+1 does.
   * - Lookup while an entry is merged or retired
     - No effect on results. Merging and retirement never change the result of
       any lookup.
   * - Lookup while a node is rebuilt and committed at its parent
     - The rebuilt node and every block it makes reachable are written before
       the commit. A lookup accepted before the commit's merge slot reads the
       old node and one accepted after it reads the new one.
   * - Lookup while a branch node is inserted above an existing node, or a
       route node is inserted above one
     - The parent's pointer to the new node and the existing node's cover for
       its new parent are written on one merge slot. A lookup sees both writes
       or neither.
   * - Lookup while a node collapses (no route and one pointer left)
     - The parent's pointer to the remaining child and that child's cover for
       its new parent are written on one merge slot. A lookup sees both writes
       or neither.
   * - Lookup while covers below a route are rewritten after its commit
     - No effect on results. Until its cover is rewritten, a lookup through the
       node meets the route's delta entry, which decides.
   * - Lookup while a block is freed
     - The block is reused only after the reclaim delay, so every lookup that
       could reach it has left the pipeline.
   * - Two entries whose merges meet on one node
     - The merge engine takes one entry at a time. The second sees the node as
       the first left it. Their order is free and results are unchanged.
   * - Adds of several VRFs on one pool
     - Decided one at a time. Each decision sees the holds of every earlier
       ok decision, so committed holds never exceed the free pages.
   * - A delete overwrites a pending add of its key
     - The entry becomes a tombstone and keeps the add's hold until it
       retires. A later add on the key then takes no new hold.
   * - VRF_MIN or VRF_MAX written while adds of the VRF are pending or in
       merge
     - Holds already granted stay. Decisions after the write's access phase
       use the new value.
   * - POOL_FREE, POOL_OWNED or POOL_HELD read while a merge takes or frees
       pages
     - Each value is a count from one of the cycles up to the access phase.
       The three registers are not guaranteed to show one cycle together.
   * - Delete in a VRF whose pools are full
     - Answered ok when a delta entry is available. Its merge borrows the
       reserve page (section 7.4) and retires.
   * - Commands of several VRFs
     - Decided round robin over VRFs. Their relative commit order is the order
       of their statuses.
   * - Immediate answer and decided status ready together
     - The order is free.
   * - Register write while lookups or commands flow
     - Takes effect for lookups accepted, and commands checked or decided, in
       the cycles after the write's access phase. Holds already granted stay.
   * - VRF disabled while its commands are queued or its entries are pending
       or in merge
     - Its lookups miss and its frames that end in the cycle of the write's
       access phase or later are malformed. Commands already queued are
       decided as usual (section 5.4), and its entries are still merged and
       retire.
   * - Ports competing for a slot
     - Section 4.3. The order between ports is free within its rules.

9. Registers
============

9.1 Access
----------

Registers are reached through APB4 on ``clk``. ``apb_paddr`` is a byte address
and every register is 32 bits wide at a 4-byte aligned offset. Bits [1:0] of
the address are ignored. A write changes only the bytes whose ``apb_pstrb`` bit
is set. ``apb_pready`` is high in the access phase, except in a read of
POOL_PAGES, POOL_FREE, POOL_OWNED or POOL_HELD, which can add up to two wait
states after POOL_SELECT changes, and it is low while the core is in reset, so
no access completes then. ``apb_pslverr`` is set, and the access has no effect,
for an unmapped address, a write to a read-only register, or a write of an
illegal value, judged on the field after the byte strobes are applied. The
illegal values are MERGE_SHARE below 2, a PORT_WEIGHT of 0, and a POOL_SELECT
with a pool above 28 or an absent VRF. A refused access has no wait states, and
``apb_pslverr`` comes from a register that its setup phase loads, so no input
reaches it in the same cycle. Reserved bits read 0. Registers can be
accessed from the first cycle after the core leaves reset, before
initialization has finished. Until STATUS[0] is set, POOL_FREE, POOL_OWNED and
POOL_HELD read their reset values.

Counters are 32 bits wide and wrap. Any write to a counter clears it, whatever
its byte strobes. An event in the cycle of the write's access phase is counted
by LOOKUPS and the status counters, and lost by the other counters. A read
returns the count of events up to three cycles before its access phase in
LOOKUPS and the status counters, and up to two cycles before it in the other
counters.

9.2 Register map
----------------

The register map is listed below. ``v`` is a VRF number and ``p`` a port
number. Offsets of absent VRFs are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x43484E36
     - identifier
   * - 0x0004
     - BUILD
     - RO
     - build
     - [3:0] ports (4), [20:16] ``NUM_VRF``
   * - 0x0008
     - STATUS
     - RO
     - 0
     - [0] initialization done
   * - 0x0010
     - VRF_ENABLE
     - RW
     - present VRFs
     - [15:0] enable per VRF. Bits of absent VRFs read 0 and ignore writes.
   * - 0x0018
     - MERGE_SHARE
     - RW
     - 8
     - [4:0] N, one merge slot earned every N cycles, 2 to 31
   * - 0x0020 + 4p
     - PORT_WEIGHT[p]
     - RW
     - 1
     - [7:0] deficit quantum of port p, 1 to 255
   * - 0x0040
     - POOL_SELECT
     - RW
     - 0
     - [4:0] pool number (section 7.1), [11:8] VRF, for the four registers
       below
   * - 0x0044
     - POOL_PAGES
     - RO
     - pool size
     - [12:0] pages of the selected pool (N[k])
   * - 0x0048
     - POOL_FREE
     - RO
     - pool size (LF1 less 1)
     - [12:0] free pages of the selected pool, counting the merge reserve page
       while it is not lent
   * - 0x004C
     - POOL_OWNED
     - RO
     - 0
     - [12:0] pages the selected VRF owns in the selected pool
   * - 0x0050
     - POOL_HELD
     - RO
     - 0
     - [12:0] pages the selected VRF holds in the selected pool
   * - 0x0100 + 8v
     - VRF_MIN[v]
     - RW
     - 0
     - [8:0] minimum, in 1/256 of every pool
   * - 0x0104 + 8v
     - VRF_MAX[v]
     - RW
     - 256
     - [8:0] maximum, in 1/256 of every pool. Values above 256 act as 256.
   * - 0x0200 + 4v
     - VRF_ROUTES[v]
     - RO
     - 0
     - [17:0] routes of the VRF as of the entries retired, the default route
       included
   * - 0x0500 + 8p
     - LOOKUPS[p]
     - counter
     - 0
     - requests accepted on port p
   * - 0x0504 + 8p
     - HITS[p]
     - counter
     - 0
     - results on port p with hit set
   * - 0x0540
     - STS_OK
     - counter
     - 0
     - statuses transferred with code ok
   * - 0x0544
     - STS_QUOTA
     - counter
     - 0
     - statuses transferred with code quota
   * - 0x0548
     - STS_FULL
     - counter
     - 0
     - statuses transferred with code full
   * - 0x054C
     - STS_MALFORMED
     - counter
     - 0
     - statuses transferred with code malformed
   * - 0x0550
     - MERGES
     - counter
     - 0
     - delta entries retired
   * - 0x0554
     - DELTA_OCC
     - RO
     - 0
     - [8:0] delta entries in use (section 5.6)
   * - 0x0558
     - DELTA_PEAK
     - RW
     - 0
     - [8:0] highest DELTA_OCC since reset or the last write, which sets it to
       the current occupancy

VRF_ROUTES[v] is the number of routes of VRF v, one for each prefix and
length, in the committed table as of the entries retired so far, the default
route included. A route is in that table when the last of its entries to retire
was an add or modify. The count therefore changes only when an entry retires.
It rises by one when an add or modify retires on a route that is not in the
table, and falls by one when a delete retires on a route that is. A command
that overwrites a pending entry (section 5.6) is counted with that entry, once,
when the entry retires. Once every entry has retired, VRF_ROUTES[v] equals the
number of committed routes of the VRF, so deleting every route brings it back
to 0.

10. Reset and Initialization
============================

While ``rst_n`` is low, and until initialization has finished,
``lookup_req_ready`` and ``cmd_tready`` are low and ``sts_tvalid`` and
``lookup_rsp_valid`` are low, so no port accepts a transfer. After reset the
block initializes its tables: every VRF's trie is empty, every default route is
unset and every pool is free. STATUS[0] rises when initialization has finished,
after at most 40,000 cycles in the full build and 20,000 in the reduced one.
The lookup and command ports become ready within two cycles of it.

A reset in mid-traffic drops every lookup, command and status in flight,
returns every port's credits to ``CREDITS``, restores every register to its
reset value and empties the table. The client must be reset with the block. A
request offered in the first cycle in which ready is high is accepted normally.

11. Performance
===============

The block is designed for the figures below. Each is measured by a make target
named in the README.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Clock
     - 1,667 ps (600 MHz) at the ASAP7 slow corner
   * - Throughput
     - one lookup per clock summed over the 4 ports
   * - Result latency L
     - 110 cycles, at most 112
   * - Lookup share with every port saturated and merges pending
     - at least 7/8 of the cycles (525 M lookups/s)
   * - Share of each other port when one port offers three times its share at
       equal weights
     - at least a quarter of the lookup slots, with at most 8 cycles of wait at
       the arbiter
   * - An add or delete of length 33 to 128 at full lookup load
     - leaves the delta buffer within 16,000 cycles of its commit
   * - Sustained updates at full lookup load
     - one every 4,000 cycles without refusal
   * - Capacity of the full build
     - 16K prefixes of the enterprise IPv6 mix in the default pools, with no
       add refused once retried, and the fill reported

12. Errors
==========

The RAMs carry no error-correcting code. A credit returned beyond ``CREDITS``,
a request whose data changes while it waits for ready, or a delete with a wrong
fallback is a client error, and the results and route counts that follow it
are not defined.
