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

The command unit parses and checks each command beat, holds up to 8 commands
in arrival order and returns one status beat for each.

6. Maintenance Engine
=====================

The maintenance engine executes one command at a time through its own pipeline
slots and writes every group word absent after reset.

7. Region Allocator
===================

The region allocator hands out aligned regions of 64-bucket units and takes
them back after a DESTROY.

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
completes in one cycle, with ``apb_pslverr`` from that register, and a write
lands at its end. A write to GROUP_BASE, MAINT_SHARE or PORT_WEIGHT therefore
takes effect from the next cycle. Counters are ``chn_regs_counter`` instances,
in which a clear wins over an event of the same cycle. The counter events are
listed below.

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
unit's handshakes, queues and invariants.
