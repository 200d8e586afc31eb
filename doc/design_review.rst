===============================
Chinle-LPM Design Review Record
===============================

1. Findings
===========

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second review of the plan followed. Each
finding was shown with a concrete failing case. The table below lists every
finding with its severity, the fix taken, and the test or run that would fail
on the original fault. A finding marked *open* is also listed among the known
issues in the README.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR-1
     - Leaves were pushed down across levels, so a /16 over 256 dense level-3
       chunks made the merge rewrite every level-3 segment, taking 16,000 to
       266,000 cycles while every other VRF waited.
     - critical
     - A level holds only its own lengths and each chunk carries a cover. A
       change rewrites one node of its level and the covers directly below.
     - ``test_update_latency`` (lpm4, a /16 over 24 /24s with host routes at the reduced size) and the merge engine unit testbench (the full 256 /24s)
   * - DR-2
     - Two sibling /17s with one next hop were joined, the chunk collapsed into
       a level-1 leaf of length 17, and deleting one /17 lost the other.
     - critical
     - Equal neighbours join only within one route's block. A chunk collapses
       only when it holds no route and no pointer.
     - ``test_siblings`` (lpm4) and the merge engine unit testbench
   * - DR-3
     - A decision found a pending entry, status was held off, the merge engine
       froze the entry, and the overwrite landed in the frozen entry, which then
       retired. An ok modify was lost.
     - critical
     - The target entry is locked from decision to write. Shadow marks and
       fallback rewrites are evaluated in the write cycle.
     - ``test_modify_pending`` and ``test_mc_lock`` (lpm4), delta buffer unit testbench
   * - DR-4
     - A shadowed add parked for memory, its successor delete merged and
       retired, and the parked add later wrote the deleted route back.
     - critical
     - No parking. Memory is held at commit, the copy comes from a merge
       reserve, and a shadowed entry retires before its successor is taken.
     - ``test_delete_shadow`` and ``test_delete_during_merge`` (lpm4)
   * - DR-5
     - With a pool full, no delete could allocate its copy, nothing was freed
       again, and the VRF was refused until reset.
     - critical
     - Per-pool merge reserve. Deletes hold no pages. Usage counts owned
       pages (RV-4).
     - ``test_pool_limit_full`` and ``test_pool_fill_and_drain`` (lpm4), allocator unit testbench (``test_dr5``)
   * - DR-6
     - The /0 merge wrote the default register directly, so lookups accepted
       before the command became visible read the new default.
     - major
     - The default register is written by a merge token at the resolve stage.
       VRF enable is sampled at acceptance.
     - ``test_default_route_under_load`` (both builds) and ``test_vrf_enable_under_load`` (lpm4)
   * - DR-7
     - Fallbacks were rewritten only in pending tombstones, so a frozen
       tombstone returned a stale fallback after its covering route changed.
     - major
     - Fallback rewrites apply to pending and frozen tombstones.
     - ``test_covering_change`` and ``test_mc_default_fallback_late`` (lpm4), delta buffer unit testbench
   * - DR-8
     - Adds were accepted just under a VRF's limit, then parked for memory
       and held shared delta entries for good.
     - major
     - Each add reserves its worst-case growth at commit. Excess adds are
       refused with quota or full.
     - ``test_quota_while_other_updates`` (lpm4)
   * - DR-9
     - Minimums were counted in free words, so another VRF could leave only
       one-word holes and a VRF with an unmet minimum got no 2-word block.
     - major
     - Guarantees are counted in whole free top-class blocks.
     - allocator unit testbench (``test_dr9``)
   * - DR-10
     - The level-3 chunk pool held at most 2,048 dense chunks, 159 % short for
       13,000 /32s at four per /24.
     - major
     - Pools sized from the enterprise mix, with C3 at 16K words.
     - ``make capacity`` on the full build
   * - DR-11
     - 7/8 of a clock below 600 MHz misses the 525 M lookups/s rate.
     - minor
     - The clock target is 600 MHz (1,667 ps).
     - ``make synth`` timed at 1,667 ps
   * - SR-1
     - A delete's copy split the merge reserve. Its old block could not join
       its live buddy, no top-class block remained, and the next larger
       delete stalled for a reclaim that never came.
     - critical
     - The reserve is a whole page per pool, lent to one step at a time and
       returned before the step ends (RV-2).
     - ``test_pool_reserve_lf1`` and ``test_pool_reserve_lf3`` (lpm4),
       allocator and copy-back unit testbenches
   * - SR-2
     - An add shorter than /10 was charged one segment's growth, but its merge
       gives each of up to 512 groups its own segment.
     - major
     - The level-1 charge of lengths 1 to 9 is one word per group covered.
     - ``test_short_route_quota`` (lpm4)
   * - SR-3
     - The CPU streamed a delete whose fallback assumed an earlier delete of
       the covering route, which was then refused. The wrong fallback reached
       the trie.
     - major
     - The CPU must not send a delete while a command on a containing prefix of
       the same VRF awaits its status (interface specification, section 5.2).
     - ``test_fallback_after_refusal`` (lpm4)
   * - SR-4
     - One VRF's blocks interleaved with another's in every top-class block, so
       the other VRF's freed words could not rejoin and its minimum was lost.
     - major
     - Each top-class block (page) is owned by one VRF at a time, and the full
       check counts, per VRF, the larger of its unmet minimum and its pending
       charges in whole pages.
     - allocator unit testbench (``test_fragmentation``)
   * - SR-5
     - A /4 add over 2,048 level-2 chunks needs 4,096 cover accesses, about
       32,768 cycles at one token in eight, and a /24 of another VRF waits
       behind it.
     - major
     - Long entries are merged one group per step, with the pending short
       entries merged whole between steps (RV-1).
     - ``test_short_prefix_latency`` and ``test_long_over_chunks`` (lpm4)
   * - SR-6
     - The next-hop-to-port table was never initialized, so a random valid
       entry could pass strict RPF.
     - major
     - Initialization writes every entry invalid before the ports become
       ready.
     - ``test_rpf_table_init`` (rpf2)

1.1 Review of the revision
--------------------------

The plan was revised after the first build to merge long level-1 entries in
group steps, to count usage in owned pages with page holds for pending adds,
and to lend the merge reserve to one step at a time. One reviewer who had only
the requirements and the revised plan worked cases through it. The findings
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RV-1
     - With one short entry between two long steps, a /17 last in a round of
       16 VRFs waited 15 long steps and 15 short merges, over 16,000 cycles,
       while a /1 was merged.
     - high
     - After each step every short entry then pending is merged whole before
       the next step. The bound is stated as a formula in the entries ahead
       (interface specification, section 9).
     - ``test_long_with_vrf_burst`` and ``test_sustained_churn`` (lpm4 in
       ``make test``, rpf2 under ``make capacity``), merge engine unit testbench (step and retirement bounds), and
       ``make capacity`` (a /17 in each of 15 VRFs while a /1 is merged in
       the full build, worst retirement against the bound)
   * - RV-2
     - A delete in a dense chunk took the reserve page, its old block freed a
       whole page to the shared list, no block of that class was left in the
       VRF's pages, and the next dense delete hung.
     - high
     - When the replaced blocks leave a whole page, that page becomes the
       reserve and the VRF keeps the lent one. Otherwise the node is copied
       back into the VRF's own pages.
     - ``test_pool_reserve_lf1`` and ``test_pool_reserve_lf3`` (lpm4),
       ``test_pool_reserve_c2`` and ``test_pool_reserve_lf2`` (lpm4 in
       ``make test``, rpf2 under ``make capacity``, copy-back of a chunk and
       of a level-2 segment), allocator and
       copy-back unit testbenches
   * - RV-3
     - A long delete borrowed the LF1 reserve, was suspended, and a short
       delete of another VRF found the reserve holding live data.
     - medium
     - The return of the reserve is part of the step that borrowed it, and no
       other step or entry is taken until it is back.
     - ``test_pool_long_delete`` (lpm4), merge engine checker
   * - RV-4
     - A VRF filled LF2 pages with one-word segments, deleted most of them and
       grew chunks into fresh pages, owning twice its maximum while its usage
       in words read exactly the maximum.
     - medium
     - Usage is owned pages. Quota compares owned plus held pages plus the new
       hold with the maximum, and a merge takes fresh pages only from its
       entry's hold.
     - ``test_pool_fragment`` (lpm4), allocator unit testbench
   * - RV-5
     - A checker asserting usage within the maximum in every cycle fired when
       software lowered a maximum below usage.
     - low
     - The checker asserts that no grant takes owned plus held pages above
       the maximum in effect.
     - ``test_pool_lower_maximum`` (lpm4), allocator unit testbench

1.2 Findings of the IPv6 specification review
---------------------------------------------

The review of the IPv6 engine's interface specification (Chinle-LPM IPv6
Engine Design Review Record, rows LS-6, LS-8 and LS-14) found three faults
that held in the same words in this block's interface specification. The
specification was fixed as the IPv6 one was. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - IS-1
     - Adds kept back only the last entry available to their VRF, which for
       every VRF past its reserve was the one shared entry common to all of
       them. VRF 1 went past its reserve with nine /9 adds, VRF 0's deletes
       took every shared entry, and VRF 1's next delete was refused full.
     - medium
     - Adds and modifies take at most 7 of their VRF's 8 reserved entries and
       never the last shared entry, while deletes may take both. Every entry
       counts as reserved or shared from its decision until it retires
       (interface specification, section 5.6).
     - ``test_delta_last_entry`` (lpm4), which fills the buffer behind a /1
       delete merged in slow steps and expects VRF 1's delete answered ok,
       and the reference model's self-checks
   * - IS-2
     - DELTA_OCC could count an entry from its decision or from its commit,
       which differ while ``sts_tready`` is held low. With one add decided and
       its status held, two correct designs could read 1 and 0.
     - low
     - An entry counts from its decision until it retires or its command is
       refused (sections 5.6 and 7.2).
     - ``test_delta_occ_decision`` (lpm4), which reads DELTA_OCC and
       DELTA_PEAK while a decided add, a queued add and an add refused for
       quota wait on ``sts_tready``
   * - IS-3
     - The update-time formula left out the short entry being merged at the
       commit and took S as the rest of a step. A /17 committed 10 cycles
       after another /17 was taken, with no long entry in merge, was bounded
       by 1,756 cycles but could retire about 3,500 cycles after its commit.
     - medium
     - The formula adds the rest of the entry in merge, and S is a whole step,
       because an entry that commits during a round of short entries waits
       for the next round (section 9). The figures at the sustained rate and
       of the burst example are unchanged, because they already counted one
       earlier entry and one step.
     - ``make capacity``, whose burst bound for 15 /17s beside a /1 is
       computed by the corrected formula (1,300 + 14 × 1,756 + 1,756 = 27,640
       cycles)

2. Design Changes After Review
==============================

Three choices made during design differ from the reviewed plan. They are
listed below with the cases they were checked against.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Change
     - Reason
     - Cases checked
   * - The allocator keeps its free lists and block state in its own storage
       instead of linking free blocks through the trie RAMs.
     - Allocator operations then use no merge tokens, so a list operation
       never waits for a pipeline slot and never races a lookup.
     - allocator unit testbench, the bounded ownership and reclaim proofs, and
       ``test_mc_reuse`` (lpm4)
   * - The result latency L is 26 cycles in both builds instead of 24.
     - The rpf2 verdict needs the source result, a two-cycle table read and a
       compare after the destination has been resolved, and L is one constant
       for every build.
     - every top-level test checks each result at exactly 26 cycles
   * - A page of the VRF that comes back whole while an entry is merged
       refills that entry's hold, up to its first size, and a short add that
       retires beside a long add of its VRF passes its unused hold on to it.
     - Without it a long add that replaced page-sized segments, or whose free
       space short adds of its VRF used, ran out of hold with its usage flat,
       borrowed the reserve for a grown node and could not return it.
     - merge engine unit testbench with the real allocator (a /3 with short
       adds in its range), allocator unit testbench
