==============================================
Chinle ECMP Resolver Interface Specification
==============================================

1. Design
=========

The ECMP resolver turns a next hop that names an equal-cost multipath group
into one member next hop, chosen by a flow hash. It sits behind the LPM engine
in the same switch and resolves one lookup per clock, summed over its four
ports, at a fixed latency. Groups and their members are created and changed by
commands from the control CPU.

Each group owns a fixed table of B buckets, where B is a power of two from 64
to 4,096 set when the group is created. A lookup picks bucket hash mod B, and
the bucket holds a member. Hashing is resilient: a member change rewrites as
few buckets as possible and every other flow keeps its member. Members have
equal weight. A group holds at most 64 members.

The top module is ``chn_ecmp_top``. It holds 1,024 groups and 65,536 buckets,
so every group can be live at 64 buckets at once.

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

The ports are listed below. Per-port signals are packed arrays indexed by port
number ``p`` (0 to 3), so port ``p`` of ``lookup_req_hash`` is
``lookup_req_hash[p]``. The lookup ports follow the conventions of the LPM
engine, so one client can drive either block.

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
     - request taken into the port queue when valid and ready are high
   * - ``lookup_req_nh``
     - in
     - 14
     - next hop to resolve
   * - ``lookup_req_hash``
     - in
     - 16
     - flow hash
   * - ``lookup_req_tag``
     - in
     - 8
     - returned unchanged with the result
   * - ``lookup_rsp_valid``
     - out
     - 1
     - result valid, one cycle per result
   * - ``lookup_rsp_resolved``
     - out
     - 1
     - the result carries a next hop
   * - ``lookup_rsp_group``
     - out
     - 1
     - the request named a group
   * - ``lookup_rsp_nh``
     - out
     - 14
     - resolved next hop, 0 when not resolved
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
     - group command stream (AXI4-Stream)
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

The top-level parameter is listed below.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Meaning
   * - ``CREDITS``
     - 32
     - result credits of each port after reset

4. Lookups
==========

4.1 Acceptance and latency
--------------------------

A request enters an 8-deep queue of its port when it transfers. It is
*accepted* in the cycle in which the arbiter issues it from the queue into the
pipeline, at the earliest two cycles after its transfer. Its result is on the
port's result signals, with ``lookup_rsp_valid`` high, exactly L = 12 cycles
after the accept cycle. Results on a port therefore return in request order,
all at the same latency. The result interface has no backpressure.

Each port holds a result credit counter, set to ``CREDITS`` by reset. Accepting
a request takes one credit and every cycle with ``lookup_credit_return`` high
returns one. A port without credits is not served, so its queue fills and its
ready falls. The client must never return more credits than it has taken.

4.2 Result rule
---------------

Next hops from GROUP_BASE to GROUP_BASE + 1,023 name groups 0 to 1,023. Because
GROUP_BASE is a multiple of 1,024, a next hop names a group exactly when its
bits [13:10] equal GROUP_BASE[13:10], and the group number is then bits [9:0].
The result of a lookup of next hop n with hash h is given below.

.. list-table::
   :header-rows: 1

   * - Case
     - resolved
     - group
     - nh
   * - n names no group (pass-through)
     - 1
     - 0
     - n
   * - n names group g, g is active and bucket h mod B of g holds member m
     - 1
     - 1
     - m
   * - n names group g, g is absent, or its bucket h mod B is empty
     - 0
     - 1
     - 0

Bucket h mod B is the bucket whose index equals the low log2(B) bits of h.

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

The maintenance engine earns one pipeline slot every N cycles while it has
work, where N is MAINT_SHARE. It has work while a table access waits in its
request queue, not while it waits for read data, a divide or the drain of a
freed region. An earned slot is taken at the next slot boundary, and a slot
that no lookup can use goes to the engine when it has work. With every port
saturated, lookups therefore keep at least (N−1)/N of the slots, which is 7/8
at the reset value. The order in which ports are served within these rules is
free.

5. Group Commands
=================

5.1 Command format
------------------

Each command is one 128-bit beat with ``cmd_tlast`` high. Its fields are
listed below. A field that the opcode does not use is reserved for that
opcode. Every reserved bit must be 0.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Used by
     - Meaning
   * - 3:0
     - opcode
     - all
     - 1 CREATE, 2 DESTROY, 3 ADD, 4 REMOVE, 5 REPLACE
   * - 15:4
     - reserved
     -
     -
   * - 31:16
     - seq
     - all
     - sequence number, returned in the status
   * - 47:32
     - group
     - all
     - group number, 0 to 1,023
   * - 63:48
     - buckets
     - CREATE
     - B, a power of two from 64 to 4,096
   * - 77:64
     - member
     - ADD, REMOVE, REPLACE
     - member next hop m
   * - 79:78
     - reserved
     -
     -
   * - 93:80
     - new_member
     - REPLACE
     - next hop m' that takes the place of m
   * - 127:94
     - reserved
     -
     -

The commands act as follows.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - CREATE g, B
     - Allocates a region of B buckets, writes every bucket empty, then makes
       the group active with no members.
   * - DESTROY g
     - Makes the group absent, then frees its region once every lookup that
       read the group as active has left the pipeline.
   * - ADD g, m
     - Adds member m, moving the fewest buckets (section 6).
   * - REMOVE g, m
     - Gives exactly the buckets of m to the members that remain, or empties
       them when m was the last member.
   * - REPLACE g, m, m'
     - Writes m' into every bucket of m. No other bucket changes.

5.2 Status format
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
     - 0 ok, 1 malformed, 2 absent, 3 exists, 4 full, 5 limit
   * - 31:19
     - reserved
     - 0

5.3 Validation and refusal
--------------------------

A command is malformed when any of the following holds:

* its opcode is not 1 to 5,
* a reserved bit is set,
* group is 1,024 or more,
* it is a CREATE whose B is not a power of two from 64 to 4,096,
* it is an ADD whose member names a group, or a REPLACE whose new_member names
  a group, by the GROUP_BASE of the cycle in which the command transfers,
* its frame has more than one beat. The frame is consumed up to ``cmd_tlast``
  and answered once, with the seq of its first beat.

A well-formed command is refused for the reasons below, checked in the order
of the table, so a command that meets two rows gets the code of the first.

.. list-table::
   :header-rows: 1

   * - Command
     - Refusals in order
   * - CREATE g, B
     - exists (g is active), full (no free region of B buckets, section 7)
   * - DESTROY g
     - absent (g is absent)
   * - ADD g, m
     - absent (g is absent), exists (m is a member of g), limit (g has 64
       members)
   * - REMOVE g, m
     - absent (g is absent, or m is not a member of g)
   * - REPLACE g, m, m'
     - absent (g is absent, or m is not a member of g), exists (m' is a member
       of g, m' = m included)

A refused command changes nothing in the tables. Every other command is
answered ok.

5.4 Order and completion
------------------------

Commands, malformed ones included, enter one command queue of 8 entries in
arrival order, at their first beat, and are executed one at a time in that
order. A command is answered when it is done: when its last table write has
been made, and for a DESTROY when its region is free again. It leaves the
queue when its status transfers, so the 8 entries include the command that is
executing or holding its status. The next command starts only after the
previous status has transferred, so statuses return in arrival order.
``cmd_tready`` is low while the queue holds 8 commands. The CPU can hold
``sts_tready`` low for any time. The queue then fills and ``cmd_tready``
falls, and no command or status is lost. The status of a frame of several beats can be offered before
its last beat has transferred.

STATUS[1] is high from the start of a command until its status transfers.
FREE_BUCKETS falls in the cycle in which a CREATE takes its region and rises
in the cycle in which a DESTROY frees it, both before the status is offered.
GROUPS changes in the cycle in which the status of a CREATE or DESTROY is
first offered.

5.5 Commit
----------

A command's effect is complete in the cycle c in which its status transfers.
Every lookup accepted in cycle c + K or later, with K = 1, sees the whole
effect. A lookup of the command's group accepted while the command runs, and
before c + K, sees each bucket either as it was before the command or as it is
after it, never another value and never a torn word. For a CREATE such a lookup
sees the group absent or active with every bucket empty, and for a DESTROY
active with its buckets unchanged, or absent. Lookups of other groups are not
affected.

6. Rebalance Rule
=================

6.1 Member set and working set
------------------------------

Every member of a group holds at least one bucket, because a group holds at
most 64 members and at least 64 buckets. The member set is therefore recovered
from the buckets, and no member table is stored. The group keeps its member
count M.

ADD, REMOVE and REPLACE begin with a *count pass*. It reads every bucket of the
group in ascending index order and builds the working set, a list of the
members in the order in which each is first seen, with the number of buckets
each holds (its count). A member's position in this list is its *index*. An ADD
appends its new member to the list after the count pass, with count 0. The
count pass decides every refusal of section 5.3 that depends on the members,
before any bucket is written.

6.2 Targets
-----------

Let M' be the member count after the command. When M' is at least 1, let q =
B div M' and r = B mod M'. The targets are:

* a removed member has target 0,
* a new member has target q,
* of the other members (those that remain), the r with the largest counts have
  target q + 1 and the rest have target q. Among equal counts the lower index
  wins.

The targets sum to B. REPLACE keeps every count and needs no targets.

6.3 Rewrite pass
----------------

The rewrite pass reads every bucket again in ascending index order and writes
the buckets that change, as below. Counts are updated as the pass goes.

.. list-table::
   :header-rows: 1

   * - Command
     - Bucket holding member x
   * - REMOVE g, m, with M' ≥ 1
     - If x = m, the bucket is given to the member of lowest index whose count
       is below its target at that point. That member's count rises by one and
       the count of m falls by one.
   * - REMOVE g, m, with M' = 0
     - Every bucket is written empty, and the count of m falls to 0.
   * - ADD g, m
     - While the new member's count is below q, the bucket is given to it if
       the bucket is empty or the count of x is above the target of x at that
       point. The count of x falls by one and that of m rises by one.
   * - REPLACE g, m, m'
     - If x = m, m' is written.

When the pass ends every count equals its target. The buckets written are the
minimum, as the table below gives, and every other bucket keeps its member.

.. list-table::
   :header-rows: 1

   * - Command
     - Buckets written
   * - ADD
     - q (B for the first member)
   * - REMOVE, REPLACE
     - the count of m

For example, removing member x from a 64-bucket group whose six members hold
11, 11, 11, 11, 10 and 10 buckets (x at index 0) gives M' = 5, q = 12 and
r = 4. The survivors at indexes 1 to 5 get targets 13, 13, 13, 13 and 12,
because the tie between indexes 4 and 5 goes to index 4. The 11 buckets of x
then go, in ascending bucket order, 2 to index 1, 2 to index 2, 2 to index 3,
3 to index 4 and 2 to index 5.

7. Regions
==========

The bucket table is divided into 1,024 units of 64 buckets. A group of B
buckets owns a region of B/64 units that starts at a multiple of B/64 units.
Free space is kept as free blocks. A free block is an aligned run of 2^j free
units (j from 0 to 6) whose buddy, the other half of the aligned run of
2^(j+1) units that holds it, is not all free. At j = 6 every aligned run of 64
free units is a free block. CREATE takes the smallest free block of at least
B/64 units, the one with the lowest start among blocks of that size, and uses
its lowest B/64 units. It is refused full when no free block is large enough.
A DESTROY returns the region's units. Units are free after reset.
FREE_BUCKETS gives the number of buckets in free units.

8. Registers
============

8.1 Access
----------

Registers are reached through APB4 on ``clk``. ``apb_paddr`` is a byte address
and every register is 32 bits wide at a 4-byte aligned offset. Bits [1:0] of
the address are ignored. A write changes only the bytes whose ``apb_pstrb`` bit
is set. ``apb_pready`` is high in the access phase, and low while the core
is in reset, so no access completes then. ``apb_pslverr`` is set, and
the access has no effect, for an unmapped address, a write to a read-only
register, or a write of an illegal value (GROUP_BASE not a multiple of 1,024,
MAINT_SHARE below 2, a PORT_WEIGHT of 0), judged on the field after the byte
strobes are applied. Reserved bits read 0. Registers can be accessed from the
first cycle after the core leaves reset, before initialization has finished.

Counters are 32 bits wide and wrap. Any write to a counter clears it, whatever
its byte strobes, and an event in the same cycle as the clearing write is lost.
A register write takes effect for lookups accepted, and commands checked, in
the cycles after the write's access phase.

8.2 Register map
----------------

The register map is listed below. ``p`` is a port number and ``c`` a status
code.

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
     - 0x45434D50
     - identifier
   * - 0x0004
     - BUILD
     - RO
     - 0x00000404
     - [3:0] ports, [11:8] log2 of the bucket table size less 12
   * - 0x0008
     - STATUS
     - RO
     - 0
     - [0] initialization done, [1] a command is executing
   * - 0x0010
     - GROUP_BASE
     - RW
     - 0x3C00
     - [13:0] first next hop of the group range, a multiple of 1,024
   * - 0x0014
     - MAINT_SHARE
     - RW
     - 8
     - [4:0] N, one maintenance slot earned every N cycles, 2 to 31
   * - 0x0020 + 4p
     - PORT_WEIGHT[p]
     - RW
     - 1
     - [7:0] deficit quantum of port p, 1 to 255
   * - 0x0040 + 4p
     - LOOKUPS[p]
     - counter
     - 0
     - requests accepted on port p
   * - 0x0050
     - RESOLVED
     - counter
     - 0
     - results with group and resolved set
   * - 0x0054
     - UNRESOLVED
     - counter
     - 0
     - results with group set and resolved clear
   * - 0x0060 + 4c
     - STS_COUNT[c]
     - counter
     - 0
     - statuses transferred with code c, for c from 0 to 5
   * - 0x0080
     - REWRITES
     - counter
     - 0
     - buckets written by the rewrite passes of ADD, REMOVE and REPLACE
   * - 0x0084
     - FREE_BUCKETS
     - RO
     - 65,536
     - [16:0] buckets in free units
   * - 0x0088
     - GROUPS
     - RO
     - 0
     - [10:0] active groups

The offsets are also given to software in ``include/chn_ecmp_regs.h``.

9. Reset and Initialization
===========================

While ``rst_n`` is low, and until initialization has finished,
``lookup_req_ready`` and ``cmd_tready`` are low and ``sts_tvalid`` and
``lookup_rsp_valid`` are low. After reset the block writes every group absent
and frees every unit. STATUS[0] rises when initialization has finished, after
at most 1,200 cycles. The lookup and command ports become ready within two
cycles of it.

A reset in mid-traffic drops every lookup, command and status in flight,
returns every port's credits to ``CREDITS``, restores every register to its
reset value and makes every group absent. A command that was executing leaves
nothing behind. The client must be reset with the block. A request offered in
the first cycle in which ready is high is accepted normally.

The RAMs are not cleared at reset and power up with arbitrary contents. A word
written before a reset counts as unwritten after it. Every RAM read returns a
word written since reset, because initialization writes every group word, a
lookup reads buckets only of an active group, and a CREATE writes every bucket
of its region before the group becomes active. In simulation the RAM model
reports a read of a word not written since reset as an error.

10. Requests That Meet
======================

The outcomes where requests meet on one group, bucket or resource are listed
below.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two commands on one group
     - Executed in arrival order. The second starts after the first's status
       has transferred.
   * - Lookup of a group while a command on it runs
     - Each bucket old or new (section 5.5).
   * - Lookup in the cycle of the status transfer
     - A lookup accepted in cycle c may see the command's effect in part. A
       lookup accepted in cycle c + 1 sees all of it.
   * - DESTROY then CREATE of any group
     - The DESTROY's status is sent only once its region is free, so a CREATE
       after it may take that region. No lookup that read the destroyed group
       as active reads a bucket of the new group.
   * - Register write while lookups or commands flow
     - Section 8.1. GROUP_BASE must not be written while a lookup or command is
       in flight.
   * - Ports competing for a slot
     - Section 4.3. The order between ports is free within its rules.
   * - Lookup and maintenance access in one cycle
     - Never on one RAM. The engine uses its own slots (section 4.3).

11. Performance
===============

The block is designed for the figures below. Each is measured by a make target
named in the README.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Clock
     - 600 MHz
   * - Result latency L
     - 12 cycles, at most 16
   * - Lookup share with every port saturated while a command runs
     - at least 7/8 of the cycles at MAINT_SHARE 8
   * - Share of each other port when one port offers three times its share at
       equal weights
     - at least a quarter of the lookup slots, with at most 8 cycles of wait at
       the arbiter
   * - ADD, REMOVE or REPLACE on a 4,096-bucket group at full lookup load
     - within 110,000 cycles

A command takes at most two bucket reads and one bucket write per bucket and
two group reads or writes. At full lookup load each table access waits at most
N cycles for its slot. From the transfer of a command on ``cmd_tdata``, with
the queue empty and no command executing, to the cycle in which its status is
first offered, an ADD, REMOVE or REPLACE on a group of B buckets takes at most

   T = N · (3 · B + 2) + 400

cycles, a CREATE at most N · (B + 2) + 400 and a DESTROY at most
N · 2 + 400. For B = 4,096 and N = 8 the member change bound is 98,720
cycles.

12. Errors
==========

The RAMs carry no error-correcting code. A credit returned beyond ``CREDITS``,
a request whose data changes while it waits for ready, or a write of
GROUP_BASE while lookups or commands are in flight is a client error, and the
results that follow it are not defined.
