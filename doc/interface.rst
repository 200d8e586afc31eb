=====================================
Chinle-LPM Interface Specification
=====================================

1. Design
=========

Chinle-LPM is an IPv4 longest-prefix-match engine for 16 VRFs. It accepts one
lookup per clock, summed over its ports, and returns every result a fixed
number of cycles later. Routes are added, modified and deleted through a command
stream from the control CPU. A command is committed into a 256-entry delta
buffer, which every lookup searches alongside a three-level compressed trie, and
a merge engine later folds it into the trie without disturbing lookups.

Two builds are made from one core. They differ only in their lookup ports, as
the table below shows.

.. list-table::
   :header-rows: 1

   * - Build
     - Top module
     - Lookup ports
     - Request content
     - Result content
   * - lpm4
     - ``chn_lpm4_top``
     - 4
     - VRF, destination address, tag
     - hit, next hop, length, tag
   * - rpf2
     - ``chn_rpf2_top``
     - 2
     - VRF, destination and source address, ingress port, tag
     - hit, next hop, length, tag, RPF verdict

The full build holds 16 VRFs. The reduced build used for layout has 2 VRFs and
pools at 1/16 of the full size. Both are set by the top-level parameters listed
in section 3.3.

2. Clock and Reset
==================

The block has one clock (``clk``, 600 MHz) and one active-low asynchronous
reset (``rst_n``). The release of ``rst_n`` is synchronized inside the block,
and the core leaves reset two rising edges of ``clk`` after ``rst_n`` rises.
Cycle numbers in this document count rising edges of ``clk``.

3. Ports and Parameters
=======================

3.1 Port list
-------------

The ports of both builds are listed below. Ports marked rpf2 exist only in
``chn_rpf2_top``. Per-port signals are packed arrays indexed by port number
``p`` (0 to 3 in lpm4, 0 to 1 in rpf2), so port ``p`` of
``lookup_req_addr`` is ``lookup_req_addr[p]``.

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
     - 32
     - destination address
   * - ``lookup_req_src``
     - in
     - 32
     - source address (rpf2)
   * - ``lookup_req_in_port``
     - in
     - 8
     - ingress port number compared in strict RPF (rpf2)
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
     - 6
     - length of the matching route, 0 on a miss
   * - ``lookup_rsp_tag``
     - out
     - 8
     - tag of the request
   * - ``lookup_rsp_rpf_pass``
     - out
     - 1
     - unicast-RPF verdict (rpf2)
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
     - 32
     - 32
     - result credits of each port after reset
   * - ``LF1_WORDS``
     - 16,384
     - 1,024
     - level-1 leaf pool, 88-bit words
   * - ``C2_WORDS``
     - 16,384
     - 1,024
     - level-2 chunk pool, 104-bit words
   * - ``LF2_WORDS``
     - 32,768
     - 2,048
     - level-2 leaf pool
   * - ``C3_WORDS``
     - 16,384
     - 1,024
     - level-3 chunk pool
   * - ``LF3_WORDS``
     - 16,384
     - 1,024
     - level-3 leaf pool

4. Lookups
==========

4.1 Acceptance and latency
--------------------------

A request enters an 8-deep queue of its port when it transfers. It is
*accepted* in the cycle in which the arbiter issues it from the queue into the
pipeline, at the earliest two cycles after its transfer. Its result is on the port's result signals, with
``lookup_rsp_valid`` high, exactly L = 26 cycles after the accept cycle, in
both builds. Results on a port therefore return in request order, all at the
same latency. The result interface has no backpressure.

Each port holds a result credit counter, set to ``CREDITS`` by reset. Accepting
a request takes one credit and every cycle with ``lookup_credit_return`` high
returns one. A port without credits is not served, so its queue fills and its
ready falls. The client must never return more credits than it has taken.

4.2 Result rule
---------------

A lookup of address A in VRF v, accepted in cycle a, returns the longest
prefix, over the routes of VRF v committed as of cycle a (section 5.5), that
contains A. The default route (length 0) contains every address. A hit returns
that route's next hop and length. Without a matching route the result is a
miss, with ``lookup_rsp_nh`` and ``lookup_rsp_len`` at 0. A lookup on a VRF
that is absent, or disabled in VRF_ENABLE in its accept cycle, is a miss.

4.3 Arbitration
---------------

Each port's queue head competes in a deficit-weighted round robin with the
weights in PORT_WEIGHT, counted in requests. Arbitration runs in rounds. A
round is a series of passes numbered from 1 to the largest weight among the
eligible ports, and a port of weight w takes part in passes 1 to w. A pass
grants every port that takes part at most once, in port order starting after
the port granted last. A saturated port of weight w therefore gets w grants
in a round, ports of equal weight are interleaved whatever the weight value,
and saturated ports share the lookup slots in proportion to their weights. A
request is eligible only if its port has a credit.

The merge engine earns one pipeline slot every N cycles while it has work,
where N is MERGE_SHARE. It has work while an access to a trie RAM waits in one
of its request queues, not while it waits for its own read data, the allocator
or the reclaim delay, so with an entry pending it can take fewer than one slot
in N. An earned slot is taken at the next lookup boundary, and a slot that no
lookup can use goes to the merge engine when it has work.
With every port saturated, lookups therefore keep at least (N−1)/N of the
slots, which is 7/8 at the reset value. The order in which ports are served
within these rules is free, and the testbench checks only the shares, the
waits and the per-port order.

4.4 Unicast RPF (rpf2)
----------------------

An rpf2 request carries a destination and a source. It costs two slots, issued
in consecutive cycles: the source lookup in the accept cycle a and the
destination lookup in cycle a+1. Each is resolved by the rule of section 4.2 as
of its own cycle, except that VRF_ENABLE is sampled in cycle a for both. One result is returned per request in cycle a+26. It carries
the destination lookup's hit, next hop and length, the request's tag, and
``lookup_rsp_rpf_pass``.

The verdict depends on the VRF's mode in RPF_STRICT, sampled in cycle a. In
loose mode the source passes when its lookup hits a route of length 1 or more
(a hit on the default route alone fails). Strict mode also requires that the
next-hop-to-port entry of the source's next hop is valid and that its port
equals ``lookup_req_in_port``. The next-hop-to-port table has 16,384 entries of
{valid, port[7:0]}, written through NH_PORT_ADDR and NH_PORT_DATA. Every entry
is invalid after initialization. The table is read 23 cycles after a request's
accept cycle, so a request accepted more than 26 cycles before the access phase
of a table write sees the old entry, one accepted after the access phase sees
the new entry, and for requests in between the outcome is free. Software is
expected to change an entry while no traffic depends on it.

5. Route Commands
=================

5.1 Command format
------------------

Each command is one 128-bit beat with ``cmd_tlast`` high. Its fields are
listed below. Reserved bits are ignored.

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
   * - 13:8
     - len
     - prefix length, 0 to 32
   * - 15:14
     - reserved
     -
   * - 31:16
     - seq
     - sequence number, returned in the status
   * - 63:32
     - prefix
     - prefix address, bits below the length must be 0
   * - 77:64
     - nh
     - next hop of an add or modify
   * - 79:78
     - reserved
     -
   * - 85:80
     - fb_len
     - delete: length of the fallback route
   * - 86
     - reserved
     -
   * - 87
     - fb_valid
     - delete: a fallback route exists
   * - 101:88
     - fb_nh
     - delete: next hop of the fallback route
   * - 127:102
     - reserved
     -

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
send a delete while an earlier command of the same VRF on a prefix that contains
the deleted one has not yet returned its status, because that command may still
be refused. Commands that commit later are handled by the block (section 5.6).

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

A command is checked in the cycle after it arrives. It is malformed, and
answered at once with code 3, when any of the following holds:

* its opcode is not 1, 2 or 3,
* len is above 32,
* a prefix bit below len is set,
* its VRF is absent or disabled in VRF_ENABLE,
* it is a delete with fb_valid set and fb_len not below len (a delete of the
  default route must have fb_valid clear),
* its frame has more than one beat. The frame is consumed up to ``cmd_tlast``
  and answered once, with the seq of its first beat.

A well-formed command enters its VRF's queue of 4 commands. If that queue is
full it is refused at once with code 2 (full). While statuses wait for
``sts_tready``, ``cmd_tready`` can fall, so an immediate answer never gets lost. Queued commands are decided one
at a time, round robin over the VRFs, so one VRF's backlog never holds the
command stream. A command leaves its queue when it is decided, and the next
decision waits until the previous decided status has been transferred.

A decided command is refused with code 2 (full) when it needs a new delta entry
and the rules of section 5.6 give it none, and with code 1 (quota) or 2
(full) by the memory check of section 5.7. A delete is never refused for
quota. A refused command changes nothing. Every other decided command is
answered ok.

Statuses of decided commands are sent in decision order. Immediate answers
(malformed, and full for a full queue) are sent when they are made, so their
order relative to decided statuses is free. Each status carries its seq.

5.5 Commit
----------

A command *commits* in the cycle c in which its ok status transfers on the
status stream. It is seen by every lookup accepted in cycle c+1 or later and by
no lookup accepted in cycle c or earlier (commit delay K = 1). The routes of a
VRF committed as of cycle a are therefore obtained by applying, in commit order,
every ok command whose status transferred before cycle a. A lookup accepted in
cycle a uses them for its whole life, whatever the merge engine does meanwhile.
The CPU can hold ``sts_tready`` low for any time, and the command stays
uncommitted until its status transfers.

5.6 Delta entries
-----------------

The delta buffer has 256 entries. Each present VRF has 8 reserved entries and
the rest (256 − 8 × ``NUM_VRF``) are shared. A decided command on a key (vrf,
prefix, len) that has a pending entry overwrites that entry. Otherwise it takes
a new entry. A new entry counts against the VRF's reserved entries or against
the shared ones from its decision until the merge engine retires it, or until
its command is refused by the memory check of section 5.7. The rules below give
where it counts.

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

When a command on a prefix P commits, each pending delete of the same VRF whose
prefix lies strictly inside P has its fallback updated: an add or modify of P
becomes the fallback when the delete has none or P is at least as long as the
current fallback, and a delete of P passes on its own fallback when P is the
current fallback. This applies to deletes that the merge engine is working on
as well as to waiting ones. This
keeps every delete's result equal to the rule of section 4.2 while later
commands commit.

5.7 Memory quota
----------------

Each pool is divided into pages of its largest block size (16 words in LF1, 4
in C2 and C3, 64 in LF2 and LF3), and a page belongs to one VRF at a time. A
VRF's usage in a pool is the number of words in the pages it owns. Each VRF has
a minimum and a maximum in each of the five pools, set in POOL_LIMIT in words,
and both are compared with its usage. Pages that no VRF owns are free. The
first LF1 page holds the empty segment that every group shares at reset and
belongs to no VRF, so it is neither free nor used.

An add or modify that needs a new delta entry, or that overwrites a pending
delete, holds whole pages in every pool that its merge can grow, from its
commit until its delta entry retires. An add or modify that overwrites a
pending entry which already holds pages holds nothing new. Deletes and
commands on the default route take no hold of their own, and a delete that
overwrites a pending add keeps that add's hold until the entry retires. The
hold depends on the prefix length as listed below, in pages.

.. list-table::
   :header-rows: 1

   * - Length
     - LF1
     - C2
     - LF2
     - C3
     - LF3
   * - 0
     - 0
     - 0
     - 0
     - 0
     - 0
   * - 1 to 5
     - 2^(6−len)
     - 0
     - 0
     - 0
     - 0
   * - 6 to 16
     - 1
     - 0
     - 0
     - 0
     - 0
   * - 17 to 24
     - 1
     - 1
     - 1
     - 0
     - 0
   * - 25 to 32
     - 1
     - 1
     - 1
     - 1
     - 1

The memory check of an add or modify of VRF v with hold h uses, for every
pool k in which h[k] is not zero, the pages that each VRF u owns (owned[u][k])
and holds (held[u][k]), the page size P[k] in words, and the free pages F[k]
of the pool (POOL_FREE[k] divided by P[k]). A VRF's unmet minimum is
unmet[u][k] = max(0, ⌈min[u][k] / P[k]⌉ − owned[u][k]), and held′ is held
with h[k] added for v. The command is

* refused with quota when, in some such pool,
  (owned[v][k] + held[v][k] + h[k]) × P[k] > max[v][k],
* otherwise refused with full when, in some such pool,
  F[k] < 1 + Σ over VRFs u of max(held′[u][k], unmet[u][k]),
* otherwise answered ok, and held[v][k] grows by h[k].

The one page in the full rule is the pool's merge reserve. While the merge
engine works on an entry, every fresh page that it takes for the entry comes
out of that entry's hold, so owned plus held pages never grow through a merge.
A page of the VRF that comes back whole while the entry is merged returns to
the entry's hold, up to the hold's first size. An add that retires while an
add of length 1 to 9 of its VRF is being merged passes its unused hold on to
that add, up to the same limit. The rest of the hold is released when the
entry retires. A merge step of a delete, or of an entry whose hold in a pool is used
up, borrows the reserve page when its copy does not fit in the VRF's own
pages, and gives it back before the step ends. The reserve page counts as free
while it is not lent, so POOL_FREE is one page lower during such a step.

A VRF's usage therefore never exceeds the maximum that was in effect when its
holds were granted. Lowering a maximum below a VRF's usage removes nothing and
refuses that VRF's adds in that pool with quota until usage falls. A VRF can
fall below its own minimum through its own churn, but never loses it to another
VRF. Holds are pessimistic while many adds of one VRF are pending, so a client
must treat full as a legal answer and send the command again later. A delete
is never refused for memory, and every entry that was answered ok retires.

Once every delta entry has retired and the reclaim delay has passed, the usage
of all VRFs plus the free words equals the pool size (less 16 words in LF1),
the held pages are zero, and the live words (words in blocks that hold table
nodes) are at most the usage. Usage, holds and free space are reported in
POOL_USAGE, POOL_FREE, POOL_LIVE and POOL_CHARGED.

6. Requests That Meet
=====================

The outcomes where requests meet on one key, entry or resource are listed
below.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two commands on one key, both ok
     - The later commit wins for every lookup accepted after it.
   * - A command on a key whose earlier entry is being merged
     - A new entry is taken. The old entry is ignored by lookups from the new
       commit on, finishes its merge and retires before the new one is merged.
   * - A command commits while a delete inside its prefix is pending
     - The delete's fallback follows section 5.6.
   * - A command while an entry of length 1 to 9 is being merged
     - The long entry is merged one group at a time. Between two groups, and
       after the last group before any other entry of length 1 to 9 is
       taken, every entry of length 0 or 10 to 32 that is then pending is
       merged whole. An entry committed, or locked by a decision, at that
       moment waits for the next such round. A second entry of length 1 to 9
       waits until the first retires. Results follow section 4.2 throughout.
   * - A command on the key of an entry of length 1 to 9 that is being merged
     - As for any entry being merged: a new entry is taken, and the long entry
       finishes every group and retires before the new one is merged.
   * - Lookup in the commit cycle
     - A lookup accepted in cycle c does not see a command committed in cycle c.
       A lookup accepted in cycle c+1 does.
   * - Lookup while an entry is merged or retired
     - No effect on results. Merging and retirement never change the result of
       any lookup.
   * - Commands of several VRFs
     - Decided round robin over VRFs. Their relative commit order is the order
       of their statuses.
   * - Immediate answer and decided status ready together
     - The order is free.
   * - Register write while lookups or commands flow
     - Takes effect for lookups accepted, and commands checked or decided, in
       the cycles after the write's access phase.
   * - Ports competing for a slot
     - Section 4.3. The order between ports is free within its rules.
   * - NH_PORT_DATA access while rpf2 lookups flow
     - The access waits (``apb_pready`` low) for a cycle in which the table is
       free. Lookups are never delayed.

7. Registers
============

7.1 Access
----------

Registers are reached through APB4 on ``clk``. ``apb_paddr`` is a byte address
and every register is 32 bits wide at a 4-byte aligned offset. Bits [1:0] of
the address are ignored. A write changes only the bytes whose ``apb_pstrb`` bit
is set. ``apb_pready`` is high in the access phase, except for NH_PORT_DATA,
which adds wait states until the table access is done, and it is low while the
core is in reset, so no access completes then. ``apb_pslverr`` is set,
and the access has no effect, for an unmapped address, a write to a read-only
register, or a write of an illegal value (MERGE_SHARE below 2, a PORT_WEIGHT
of 0), judged on the field after the byte strobes are applied. Reserved bits
read 0. Registers can be accessed from the first cycle after the core leaves
reset, before initialization has finished.

Counters are 32 bits wide and wrap. Any write to a counter clears it, whatever
its byte strobes. An event in the cycle of the write's access phase is counted
by LOOKUPS and the status counters, and lost by the other counters. A read
returns the count of events up to three cycles before its access phase in
LOOKUPS and the status counters, and up to two cycles before it in the other
counters.

7.2 Register map
----------------

The register map is listed below. ``v`` is a VRF number, ``p`` a port number
and ``k`` a pool number (0 LF1, 1 C2, 2 LF2, 3 C3, 4 LF3). Offsets of absent
VRFs and ports are unmapped.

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
     - 0x43484E4C
     - identifier
   * - 0x0004
     - BUILD
     - RO
     - build
     - [3:0] ports, [8] RPF build, [20:16] ``NUM_VRF``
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
   * - 0x0014
     - RPF_STRICT
     - RW
     - 0
     - [15:0] strict RPF per VRF, sampled at acceptance (rpf2 uses it).
       Bits of absent VRFs read 0 and ignore writes.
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
     - NH_PORT_ADDR
     - RW
     - 0
     - [13:0] next-hop-to-port entry index
   * - 0x0044
     - NH_PORT_DATA
     - RW
     - none
     - [8] valid, [7:0] port, of the entry at NH_PORT_ADDR (rpf2 only,
       unmapped in lpm4, where NH_PORT_ADDR still exists)
   * - 0x0100 + 0x20v + 4k
     - POOL_LIMIT[v][k]
     - RW
     - min 0, max pool size
     - [15:0] minimum words, [31:16] maximum words
   * - 0x0300 + 0x20v + 4k
     - POOL_USAGE[v][k]
     - RO
     - 0
     - [15:0] words in the pages the VRF owns, [31:16] words in the pages it
       holds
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
     - statuses with code quota
   * - 0x0548
     - STS_FULL
     - counter
     - 0
     - statuses with code full
   * - 0x054C
     - STS_MALFORMED
     - counter
     - 0
     - statuses with code malformed
   * - 0x0550
     - MERGES
     - counter
     - 0
     - delta entries retired
   * - 0x0554
     - DELTA_OCC
     - RO
     - 0
     - [8:0] delta entries in use, each counted from its decision (section
       5.6)
   * - 0x0558
     - DELTA_PEAK
     - RW
     - 0
     - [8:0] highest DELTA_OCC, counted as in section 5.6, since reset or the
       last write, which sets it to the current occupancy
   * - 0x055C
     - RPF_FAIL
     - counter
     - 0
     - rpf2 results with ``lookup_rsp_rpf_pass`` clear (stays 0 in lpm4)
   * - 0x0560 + 4k
     - POOL_FREE[k]
     - RO
     - pool size (LF1 less 16)
     - [16:0] words of pool k in free pages, counting the merge reserve page
       while it is not lent
   * - 0x0580 + 4k
     - POOL_LIVE[k]
     - RO
     - 0
     - [16:0] words of pool k in blocks that hold table nodes
   * - 0x05A0 + 4k
     - POOL_CHARGED[k]
     - RO
     - 0
     - [16:0] words in the pages that all VRFs hold in pool k

8. Reset and Initialization
===========================

While ``rst_n`` is low, and until initialization has finished, ``lookup_req_ready``
and ``cmd_tready`` are low and ``sts_tvalid`` and ``lookup_rsp_valid`` are low.
After reset the block initializes its tables: every VRF's table is empty, every
default route is unset, every next-hop-to-port entry is invalid and every pool is
free. STATUS[0] rises when initialization has finished, after at most 40,000
cycles in the full build and 20,000 in the reduced one. The lookup and command
ports become ready within two cycles of it.

A reset in mid-traffic drops every lookup, command and status in flight, returns
every port's credits to ``CREDITS``, restores every register to its reset value
and empties the table. The client must be reset with the block. A request offered
in the first cycle in which ready is high is accepted normally.

8.1 RAM Contents
----------------

The RAMs are not cleared at reset and power up with arbitrary contents. A word
written before a reset counts as unwritten after it. Every RAM read returns a
word written since reset, except the read listed below, which discards its data
whenever the word may be unwritten.

.. list-table::
   :header-rows: 1

   * - RAM
     - Read
     - Reason the data is discarded
   * - Previous-link RAM of each allocator pool (``u_pool.u_prev_ram``)
     - The buddy's previous link, read with its block state when a block is
       freed
     - The link is used only when the block state shows the buddy free, of the
       freed block's class and behind the head of its list. Such a buddy's link
       was written when the block ahead of it was pushed onto the list.

In simulation the RAM model reports any other read of a word not written since
reset as an error, and the allocator's checker reports a use of a previous link
not written since reset.

9. Performance
==============

The block is designed for the figures below. Each is measured by a make target
named in the README.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Clock
     - 600 MHz
   * - Result latency L
     - 26 cycles, at most 28
   * - Lookup share with every port saturated and merges pending
     - at least 7/8 of the cycles (525 M lookups/s)
   * - Share of each other port when one port offers three times its share at
       equal weights
     - at least a quarter of the lookup slots, with at most 8 cycles of wait at
       the arbiter
   * - A /16 to /24 add or delete at full lookup load
     - leaves the delta buffer within 16,000 cycles of its commit
   * - Sustained updates at full lookup load
     - one every 4,000 cycles without refusal
   * - Capacity of the full build
     - 64K prefixes of an enterprise mix in the default pools

An entry of length 1 to 9 is merged one level-1 group at a time (section 6),
so a /16 to /24 entry never waits for a whole long merge. At full lookup load
and MERGE_SHARE 8, the time from the commit of an entry of length 0 or 10 to 32
(a *short entry*) to its retirement is at most

   T = S + M\ :sub:`rest` + ΣM + M\ :sub:`own`

where the terms are the following:

* S is one whole step of an entry of length 1 to 9, when such an entry is
  being merged. An entry that commits during a round of short entries waits
  for the next round, behind a whole step.
* M\ :sub:`rest` is the rest of the short entry that is being merged at the
  commit.
* ΣM runs over the short entries taken after the commit and before the entry
  itself, and M\ :sub:`own` is the entry's own merge.
* A step or merge that borrows a reserve page adds its return.

The commit is the entry's last one when a later command overwrote it while it
was pending. The figures of the terms are listed below.

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - S, one step of an entry of length 1 to 9
     - at most 1,300
   * - M, an entry of length 10 to 32 (a /17 over 128 chunk covers)
     - at most 1,756
   * - Return of a borrowed reserve page, added to S or M
     - at most 2,700

At the sustained rate of one command every 4,000 cycles the engine keeps up,
so at most the rest of one earlier entry and one step are ahead of an entry at
its commit, and T ≤ 1,756 + 1,300 + 1,756 = 4,812 cycles, or 12,912 cycles
when every term returns a reserve page. Both are within the 16,000-cycle
figure. A burst of commands in many VRFs at once queues, and the formula gives
its bound. For example, 15 /17s over 128 chunk covers ahead of the entry give
T ≤ 1,300 + 16 × 1,756 = 29,396 cycles.

10. Errors
==========

The RAMs carry no error-correcting code. A credit returned beyond ``CREDITS``, a
request whose data changes while it waits for ready, or a delete with a wrong
fallback is a client error, and the results that follow it are not defined.
