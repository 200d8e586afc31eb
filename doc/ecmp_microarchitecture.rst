=======================================
Chinle ECMP Resolver Microarchitecture
=======================================

1. Design
=========

The core (``chn_ecmp_core``) is a pipeline that takes one slot per clock from
the front end and returns every lookup's result 12 cycles after its accept
cycle. A slot holds a lookup, one table access of the maintenance engine, or
nothing. A lookup reads its group word and then one bucket word, both from
single-port RAMs, so the engine reaches the same RAMs only through slots of its
own. Commands enter through the command unit and are executed one at a time by
the maintenance engine, which takes bucket regions from the region allocator.
The top (``chn_ecmp_top``) holds only the reset synchronizer and the core.

The units and the modules that implement them are listed below.

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Owns
   * - Front end
     - ``chn_ecmp_fe``, ``chn_fe_port``, ``chn_fe_share``, ``chn_fe_arb``
     - port queues, result credits, arbiter, maintenance slot counter
   * - Resolve pipeline
     - ``chn_ecmp_pipe``
     - group table (1,024 × 21), bucket table (65,536 × 15), result ports
   * - Command unit
     - ``chn_ecmp_cmd``
     - command parsing and checks, command queue, status stream
   * - Maintenance engine
     - ``chn_ecmp_maint`` and the modules below it
     - count pass, targets, rewrite pass, group word commit, initialization
   * - Region allocator
     - ``chn_ecmp_region``
     - free units of the bucket table
   * - Registers
     - ``chn_ecmp_regs``, ``chn_regs_counter``
     - APB4 register file and counters
   * - Wrappers
     - ``chn_ram_sp``, ``chn_fifo``, ``chn_reset_sync``, ``chn_delay``
     - none

The front end units ``chn_fe_port``, ``chn_fe_share`` and ``chn_fe_arb`` are
the ones the LPM engine's front end is built from.

2. Resolve Pipeline
===================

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
     - Maintenance access
   * - 0
     - arbiter grant, queue pop, credit taken
     - grant, request captured
   * - 1
     - slot register, group range check
     - slot register
   * - 2
     - group table address
     - group read or write
   * - 3 to 4
     - group word read
     - group word read
   * - 4
     - bucket index from the group word and the hash
     -
   * - 5
     - bucket table address
     - bucket read or write
   * - 6 to 7
     - bucket word read
     - bucket word read
   * - 7
     - result select
     - read data select
   * - 8
     - result register
     - read data to the engine
   * - 9 to 11
     - delay
     -
   * - 12
     - result on the port
     -

The bucket index is base × 64 + (hash mod B). A region of B buckets starts at a
multiple of B, so the index is the base shifted left by six bits ORed with the
low log2(B) bits of the hash, and no adder is needed. The bucket table is only
read for a group that is active.

2.2 Maintenance accesses
------------------------

A slot granted to the maintenance engine carries one access (``maint_req_t``)
down the pipeline. A group access reaches the group table in cycle 2 and a
bucket access reaches the bucket table in cycle 5, the cycles in which a lookup
of the same slot would read them. A write in slot s is therefore seen by every
lookup accepted after s and by none accepted before it, and the two RAMs never
see a lookup and an access in one cycle.

Read data returns to the engine on ``pipe_maint_rsp_valid`` and
``pipe_maint_rsp_data`` exactly ``MAINT_RSP_DELAY`` (8) cycles after the grant,
in grant order. A group read returns the 21-bit group word. A bucket read
returns the bucket word in the low 15 bits, with the upper bits 0. A write
returns nothing.

2.3 Results
-----------

The result is selected in cycle 7 from the range check, the group word and the
bucket word, as the table below gives. It then passes a delay line and leaves
through the output register of its port in cycle 12. Every port has its own
output register, and only the valid bit is reset.

.. list-table::
   :header-rows: 1

   * - Next hop
     - Group word
     - Bucket word
     - resolved
     - group
     - nh
   * - outside the group range
     - not read
     - not read
     - 1
     - 0
     - next hop
   * - in the group range
     - absent
     - not read
     - 0
     - 1
     - 0
   * - in the group range
     - active
     - empty
     - 0
     - 1
     - 0
   * - in the group range
     - active
     - member m
     - 1
     - 1
     - m

The counter events for RESOLVED and UNRESOLVED are taken from the output
registers in the cycle in which the result is on its port.

3. Table Format
===============

The two table words are listed below. Both are packed structs of the package
``chn_ecmp_pkg``.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - group word (21 bits)
     - 20
     - ``active``
     - the group exists
   * -
     - 19:10
     - ``base``
     - first unit of the region, in 64-bucket units
   * -
     - 9:7
     - ``size_class``
     - k, for B = 64 × 2\ :sup:`k`
   * -
     - 6:0
     - ``members``
     - member count M, 0 to 64
   * - bucket word (15 bits)
     - 14
     - ``valid``
     - the bucket holds a member
   * -
     - 13:0
     - ``member``
     - member next hop

The group table is 1,024 words deep and fits one SRAM macro. The bucket table is
65,536 words deep and is built from 32 macros of 2,048 words by the RAM
wrapper, which selects the macro row in the read cycle after the macro.

4. Front End
============

The front end is built from the units of the LPM engine's front end. Each port
has a ``chn_fe_port``: an input register at the block boundary, an 8-deep
queue and a result credit counter. Ready comes from a flop and falls when 8
requests wait in the port, counting the input register, so a request is
accepted two cycles after its transfer at the earliest. ``chn_fe_arb`` runs the
deficit-weighted round robin with the weights of PORT_WEIGHT and grants a port
at most once per visit. A port is eligible while its queue holds a request, it
holds a credit and initialization has finished.

``chn_fe_share`` counts the cycles in which the maintenance engine wants a
slot, and every MAINT_SHARE of them it earns one slot, of which at most one is
held. An earned slot is granted in the next cycle, ahead of the lookups, and a
cycle in which no port is eligible goes to the engine while it wants one. Every
cycle is a slot boundary, because an ECMP lookup takes one slot.

5. Command Unit
===============

The command unit (``chn_ecmp_cmd``) checks each command beat in the cycle in
which it transfers, holds up to 8 commands in arrival order and returns one
status beat for each.

5.1 Intake and checks
---------------------

``cmd_tready`` is a register of ``maint_init_done`` ANDed with room in the
command queue, so it rises one cycle after initialization and falls while 8
commands are queued. The first beat of a frame is checked and pushed into the
queue in its transfer cycle. The malformed rules use ``cfg_group_base`` of that
cycle, so a later write of GROUP_BASE does not change the verdict. A first beat
with ``cmd_tlast`` low is pushed as malformed, and the beats that follow it are
accepted and dropped up to the one with ``cmd_tlast`` high. No beat after the
first can change the verdict, so a frame takes one queue entry.

A queue entry (``ecmp_cmd_t``) holds the malformed flag, the opcode, seq and
group, the size class k of a CREATE (B = 64 × 2\ :sup:`k`) and both member
fields. The bucket count is decoded to its class in the transfer cycle.

5.2 Queue and status
--------------------

The queue is a ``chn_fifo`` of 8 entries. Its head is offered to the engine
while no status is pending, and it stays in the queue until its status beat has
transferred. The engine therefore sees the next command in the cycle after the
transfer at the earliest, and a status is never overtaken.

The engine ends a command with a one-cycle done strobe and its code. The unit
then loads the status register with the seq of the queue head and the code, and
holds ``sts_tvalid`` until ``sts_tready``. ``sts_tlast`` is tied high. The
transfer drives ``maint_regs_sts_valid`` and ``maint_regs_sts_code`` for the
STS_COUNT counters. ``maint_regs_busy`` is high from the start of a command
until its status has transferred.

6. Maintenance Engine
=====================

The maintenance engine executes one command at a time and reaches the tables
only through pipeline slots of its own. It is split into the modules listed
below.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``chn_ecmp_engine``
     - command sequencer, access queue and tokens, initialization, group word
       commit, region drain
   * - ``chn_ecmp_engine_set``
     - working set of 64 entries, count pass, targets, rewrite decisions
   * - ``chn_ecmp_engine_div``
     - restoring divider for q and r
   * - ``chn_ecmp_engine_rank``
     - rank walk that chooses the members with target q + 1

6.1 Access queue
----------------

Every access enters a 16-entry queue (``chn_fifo``, MAINT_QUEUE_DEPTH). Its
head is ``maint_fe_req`` and a non-empty queue raises ``maint_fe_want``, so
the request is stable until its grant, and a new access can follow in the next
cycle. Read data returns in grant order, and the engine counts the data of each
pass to know which bucket it belongs to. No tag is carried.

Every access holds a token from the cycle in which it is queued. A write gives
its token back when it is granted. A group read or count pass read gives it back
when its data returns. A rewrite pass read keeps it until its bucket has been
decided, and passes it to the write that the decision may cause. A new access is
queued only while fewer than 16 tokens are held, so a decided write always finds
room in the queue. Decided writes are queued ahead of new reads in the same
cycle, because the data that causes them cannot wait. At one grant per cycle, 16
tokens cover the read latency and the three cycles of the decision, so the
engine keeps its slots busy while the lookup ports are idle.

6.2 Command sequence
--------------------

The sequencer steps through the states listed below (``engine_state_e``).

.. list-table::
   :header-rows: 1

   * - State
     - Action
   * - INIT, INIT_WAIT
     - write every group word absent, wait for the last grant
   * - IDLE
     - take the queue head, answer a malformed command at once
   * - GROUP_READ, GROUP_WAIT
     - read the group word
   * - DISPATCH
     - refuse exists or absent, start the region search of a CREATE
   * - ALLOC
     - refuse full, or take the region
   * - CLEAR
     - write every bucket of the new region empty
   * - COUNT, COUNT_END
     - count pass, then the member-dependent refusals
   * - DIVIDE, RANK, PREPARE
     - targets
   * - REWRITE
     - rewrite pass
   * - COMMIT
     - write the group word
   * - FINISH
     - wait until every access has been granted and every read has returned
   * - DRAIN, FREE
     - wait out the lookups that read a destroyed group, free its region
   * - DONE
     - strobe the code to the command unit

A refusal goes from DISPATCH, ALLOC or COUNT_END straight to DONE, before any
write. CREATE writes its buckets before the active group word, so the new word
points only at empty buckets. DESTROY writes the group word all zero. REPLACE
leaves the group word unchanged, and ADD and REMOVE write it with the new
member count M'.

6.3 Count pass
--------------

The count pass reads the B buckets of the group in ascending order. Its read
data is registered, and in the next cycle the bucket member is compared with
all 64 entries of the working set at once. A match raises that entry's count. A
valid bucket without a match takes the next free entry with count 1, so entries
stay in the order of first sight. The same cycle compares the bucket with m and
m' and records the entry index of m. An entry beyond 64 would set an overflow
flag, which the checker rules out and which refuses an ADD as limit.

At the end of the pass the refusals are decided from the entry count n and the
two flags, in the order of the specification. An ADD then appends m with count
0 as entry n.

6.4 Targets
-----------

``chn_ecmp_engine_div`` divides B by M' in 13 cycles, one quotient bit per
cycle. ``chn_ecmp_engine_rank`` then walks the 64 entries in four pipeline
stages: it selects the count of entry i, compares it with every entry in
parallel, counts the entries that stay and rank ahead of i (larger count, or
equal count and lower index), and sets the plus flag of i when that rank is
below r. The walk takes 68 cycles. A removed or new entry never stays, so the
targets are q + 1 for the r staying entries of highest rank, q for the other
staying entries and the new entry, and 0 for a removed entry.

PREPARE loads two flags per entry from the counts and targets: below (count
under target) and above (count over target). The flags then follow every step
of the rewrite pass without another compare against a full target.

6.5 Rewrite pass
----------------

The rewrite pass reads the B buckets again, issuing reads as long as tokens are
free, never waiting for data. Each bucket takes three registered steps after its
data returns: the data register, the match against the working set, and the
decision below. A decided write is queued with the bucket's address.

.. list-table::
   :header-rows: 1

   * - Command
     - Bucket is written when
     - Data
     - Counts
   * - REMOVE, M' ≥ 1
     - it holds m
     - member of the receiver
     - receiver up, m down
   * - REMOVE, M' = 0
     - it holds m
     - empty
     - m down
   * - ADD
     - the new count is under q, and the bucket is empty or its member is
       above target
     - m
     - new entry up, donor down
   * - REPLACE
     - it holds m
     - m'
     - unchanged

The receiver is the entry of lowest index whose below flag is set. It is kept
in a register that is found from the next value of the below flags in every
cycle, so the 64-entry search does not lie on the path of the decision. The
first rewrite data returns at least nine cycles after PREPARE, long after the
register has settled. The new entry's count is held in a counter of its own, so
the ADD decision needs only a flag.

6.6 Completion and drain
------------------------

After the last access of a command is queued, FINISH waits until no token is
held, which is the cycle after the last grant and after the last read data. The
status is then offered. For a DESTROY, DRAIN counts REGION_DRAIN_CYCLES (16)
further cycles before FREE returns the region, which is at least
ECMP_LATENCY + 4 cycles after the grant of the group-absent write. No lookup
that read the old group word is then in the pipeline. The status follows one
cycle after the release.

6.7 Table accesses
------------------

The table below gives the accesses of each command on a group of B buckets.
The engine wants a slot only while an access is queued.

.. list-table::
   :header-rows: 1

   * - Command
     - Group reads
     - Bucket reads
     - Bucket writes
     - Group writes
   * - CREATE
     - 1
     - 0
     - B
     - 1
   * - DESTROY
     - 1
     - 0
     - 0
     - 1
   * - ADD
     - 1
     - 2B
     - q (B for the first member)
     - 1
   * - REMOVE
     - 1
     - 2B
     - count of m
     - 1
   * - REPLACE
     - 1
     - 2B
     - count of m
     - 0
   * - refused after the count pass
     - 1
     - B
     - 0
     - 0

Outside the slot waits, a member change spends its time in the read latency
of the group read and of the two passes, the three decision steps, the
division and the rank walk, about 120 cycles in all. This is the part of the
specification's bound T that lies beyond N cycles per access.

6.8 Initialization
------------------

After reset the engine queues the 1,024 group writes, one per cycle while
tokens are free, and raises ``maint_init_done`` when the last has been granted.
With every slot given to the engine this takes about 1,030 cycles.

7. Region Allocator
===================

The region allocator (``chn_ecmp_region``) keeps one flop per 64-bucket unit,
set while the unit is owned. The 1,024 flops are held as 16 blocks of 64 units.
A region of the largest class (4,096 buckets) fills one block, and a region
starts at a multiple of its size, so no region spans two blocks.

7.1 Search
----------

A CREATE starts a walk over the 16 blocks in ascending order, one block per
cycle, in three pipeline stages. The first registers the block's 64 flags. The
second reduces them with an AND tree to the free runs of every size (level j of
the tree holds 64 / 2\ :sup:`j` flags) and keeps, at each level, the runs whose
buddy at the same level is not free. These are the free blocks of a buddy
allocator, so no free list is stored. The third takes, among the levels from the
requested class up, the smallest level that holds a free block and the lowest
block at that level, and keeps it when it is smaller than the best of the
blocks walked before. The result is ready 19 cycles after the request. It is
the lowest part of the smallest free block that holds the class, lowest start
first, or full when no block holds one.

7.2 Take and release
--------------------

A region found is taken in the cycle in which the result is reported, by setting
its flags. A DESTROY releases its region in the FREE state by clearing them.
Only one command runs at a time, so a take and a release never meet, and the
search sees no change while it walks. The free unit count starts at 1,024, and
``maint_regs_free_buckets`` is that count times 64.

8. Reset and Initialization
===========================

The top synchronizes the release of ``rst_n`` with ``chn_reset_sync``, and
every flop of the core that holds control state is reset by the synchronized
reset. The RAMs and the data registers of the pipeline are not reset.

After reset no port is eligible and the lookup ports are not ready, so the front
end gives the maintenance engine every slot in which it wants one. The engine
uses them to write every group word absent, one write per cycle, and then raises
``maint_init_done``. The front end starts to serve the ports one cycle later,
and ready rises in the same cycle. The bucket table is not initialized, because
no lookup reads a bucket of an absent group and CREATE writes every bucket of
its region.

9. Registers
============

``chn_ecmp_regs`` decodes the address in the setup phase of an APB4 transfer
and registers the read data, the target and the error. The access phase always
completes in one cycle, with ``apb_pslverr`` from a register of its own that
the setup phase loads, so no input reaches an output in the same cycle, and a
write lands at its end. A write to GROUP_BASE, MAINT_SHARE or PORT_WEIGHT therefore
takes effect from the next cycle. Reserved bits are dropped by a write, so a
value above the field (GROUP_BASE 0x7C00, say) is judged on the field alone.
The offsets 0x0078 and 0x007C past the last status code are unmapped.
Counters are ``chn_regs_counter`` instances, in which a clear wins over an
event of the same cycle. The counter events are listed below.

.. list-table::
   :header-rows: 1

   * - Counter
     - Event
     - Cycle
   * - LOOKUPS[p]
     - arbiter grant of port p
     - accept cycle
   * - RESOLVED, UNRESOLVED
     - result with group set
     - result cycle
   * - STS_COUNT[c]
     - status transfer with code c
     - transfer cycle
   * - REWRITES
     - grant of a rewrite-pass bucket write
     - grant cycle

10. Checkers
============

Every unit has a checker module in ``rtl/chk``, bound to it by a bind file and
listed in ``rtl/ecmp_sim.f``. The checkers hold the concurrent assertions on the
unit's handshakes, queues and invariants. Those of the front end, the pipeline
and the registers are listed below.

.. list-table::
   :header-rows: 1

   * - Checker
     - Properties
   * - ``chn_ecmp_fe_chk``
     - request held while not ready, held count equal to queue fill plus input
       register, ready exactly while the running port has room, no grant from
       an empty queue or without a credit, credits never above ``CREDITS``, one
       slot per cycle, engine slots only when wanted, every idle slot to a
       waiting engine, an engine slot within 32 cycles, no lookup before
       initialization, a port granted within 8 cycles at equal weights
   * - ``chn_ecmp_pipe_chk``
     - one lookup or one access per slot, group accesses inside the group
       table, no group read for a next hop outside the range, no bucket access
       without a group read or an access, engine read data exactly
       ``MAINT_RSP_DELAY`` cycles after its grant and never without a read,
       every result on its own port exactly 12 cycles after the accept with its
       tag and group flag, pass-through results unchanged, unresolved results
       with next hop 0, counter events equal to the results
   * - ``chn_ecmp_regs_chk``
     - APB4 sequencing, one-cycle access phase, ``apb_pslverr`` only in an
       access phase, configuration changed only by a write without error and
       always legal, counters cleared by a write and otherwise counting their
       events

11. Formal Proofs
=================

Two bounded proofs run under ``make formal``. The package fixes the table
sizes, so both proofs run their units at full size and bound the number of
cycles instead.

The command order proof runs ``chn_ecmp_maint`` with its command unit and
engine. Initialization takes more than 1,024 cycles, so the proof script first
simulates reset and initialization with every slot granted and no command
offered, and the solver starts from the state reached, with every group absent
and no command queued. From there the command stream, the status ready and the
slot grants are free inputs, and the command beats follow the stream rules.
Read data returns exactly MAINT_RSP_DELAY cycles after its grant with a free
value, so a group read can find any group word and a DESTROY reaches its
group-absent write without an earlier CREATE. The region allocator is replaced
by a model that answers an allocation at any cycle after its request with any
result and moves the free count by one on every take and release. Reset is
held high during the proof.

The allocator proof runs ``chn_ecmp_region`` from reset. The solver picks one
watched unit and drives requests and releases as the engine does: one
allocation at a time, and a release only of an aligned region, never during an
allocation, and of the watched unit only while it is owned.

The proofs, their properties and depths are listed below. The run times were
measured with ``make formal`` on this machine, which other jobs shared.

.. list-table::
   :header-rows: 1

   * - Proof
     - Properties
     - Depth
     - Run time
   * - Command order
     - no status offered, no region freed or taken and no bucket written within
       ECMP_LATENCY + 4 cycles of a group-absent write; no region freed without
       a group-absent write; no slot granted while a status waits; a waiting
       status unchanged until it transfers; no status without an unanswered
       command
     - 35 cycles after initialization
     - 4.5 to 5.5 minutes
   * - Allocator
     - an answer only to a request; every region handed out aligned to its
       size; no unit handed out while it is owned
     - 48 cycles from reset
     - 3.5 to 4 minutes

At its depth the command order proof reaches one DESTROY from its transfer to
the release of its region. The group-absent write is granted 15 cycles after
the start at the earliest, and the release shows in the free count 19 cycles
later, in the last cycle of the bound. The status of that DESTROY lies beyond
the bound, as do all but the first bucket writes of a CREATE and all of an
ADD, REMOVE or REPLACE after its first count-pass reads. The
allocator proof reaches two allocations with a release between them, because
an allocation is answered 19 cycles after its request.

The command order proof was also run on a copy with the drain cut to
ECMP_LATENCY + 1 cycles, and fails there. Two faults planted in copies of the
allocator (the alignment shift dropped from the base, and a search that takes
a block one size too small) had not failed by 33 cycles when their runs were
stopped after six minutes, so the allocator proof has not been shown to catch
a fault.

The same properties run in simulation as concurrent assertions in the engine's
unit testbench, observed at the unit's ports. A region made active by a group
word must there be aligned and must not overlap the region of another active
group, which is the port-level form of the allocator proof.
