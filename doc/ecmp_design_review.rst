=============================================
Chinle ECMP Resolver Design Review Record
=============================================

1. Findings
===========

The resolver's architecture was reviewed before design work by reviewers who
had only the requirements and the plan. Each finding was shown with a concrete
failing case. The table below lists every finding with its severity, the fix
taken, and the test or run that would fail on the original fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - EC-1
     - REMOVE chose the members that get q + 1 among all members, the removed
       one included. In a 64-bucket group of 64 members with one bucket each,
       removing the member seen first gave it the only q + 1 target, the
       survivors' targets summed to 63, and one bucket found no receiver. It
       kept a dead next hop or went empty, and the next ADD overflowed the
       working set.
     - high
     - The r members that get q + 1 are chosen among the members that remain
       (interface specification, section 6.2). The engine's checker asserts
       that the targets sum to B and that every count equals its target when
       the rewrite pass ends.
     - ``test_remove_one_bucket_members`` (REMOVE of the first-seen and the
       last-seen member of 64, and from counts 11, 11, 11, 11, 10, 10, every
       bucket against the model) and the maintenance unit testbench
   * - EC-2
     - REPLACE had no count pass, so REPLACE g, b, a with a already a member
       rewrote 32 buckets before it met a. It then either refused after
       writing or left the group's member count wrong for every later ADD
       and REMOVE.
     - high
     - ADD, REMOVE and REPLACE decide every refusal that depends on the
       members in a read-only count pass, before any write (section 6.1).
     - ``test_refusals_leave_buckets`` (REPLACE onto a member, ADD of a
       member, REMOVE of an absent member, each with its status and the
       buckets unchanged) and the maintenance unit testbench, which fails on
       any write of a refused command
   * - EC-3
     - 1,024 groups at the minimum of 64 buckets need 65,536 buckets, but the
       table held 32,768, so the 513th CREATE returned full.
     - medium
     - The bucket table holds 65,536 words.
     - ``test_every_group_live`` (every group created at 64 buckets, then
       DESTROY and CREATE at mixed sizes until full, every status and
       FREE_BUCKETS against the model)

2. Review of the Interface Specification
========================================

The interface specification, written from the plan, was reviewed in the same
way by a reviewer who had only the requirements, the plan and the
specification. No critical or high fault was found, and the member-change bound
was recomputed and holds. The findings and their fixes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - ES-1
     - With 1,024 groups of 64 buckets, groups 0, 1 and 5 were destroyed.
       Taking the free region with the lowest start put the next 64-bucket
       group at unit 0, which split the only free pair, so a following
       128-bucket CREATE was refused full where a buddy allocator would have
       placed it.
     - medium
     - CREATE takes the lowest part of the smallest free buddy block that
       holds it, lowest start first (section 7).
     - ``test_every_group_live`` (the case above, expecting ok for the
       128-bucket group), the model's own checks and the maintenance unit
       testbench's reference
   * - ES-2
     - With weights 2, 1, 1 and 1 the arbitration text granted every port
       once a visit, so the promised share of 2/5 for port 0 could not be
       derived and the cost of a grant was not stated.
     - medium
     - The rounds and passes of the arbiter are stated (section 4.3).
     - the front-end unit testbench, which checks every grant of the shared
       arbiter against the pass rule, and ``test_fairness``
   * - ES-3
     - "Accepted" meant both the transfer into the queue and the issue from
       it, so LOOKUPS had two readings while a port waited for credits.
     - low
     - The port table says "taken into the port queue", and acceptance is
       the issue (section 4.1).
     - ``test_lookups_full_rate`` and ``test_init_registers`` (LOOKUPS
       against the model)
   * - ES-4
     - With the status held, it was not stated whether the executing command
       counts among the 8 queue entries, so ready could fall after 8 or 9
       transfers.
     - low
     - The 8 entries include the command that is executing or holding its
       status (section 5.4).
     - ``test_queue_full``
   * - ES-5
     - An APB access while the core was in reset completed, against the
       requirement that no port accepts a transfer while the logic behind it
       is in reset.
     - low
     - ``apb_pready`` is low while the core is in reset (section 8.1). The
       LPM's register block was changed the same way.
     - ``test_reset_first_cycle`` (an access held in reset, then accesses in
       the first cycle after it)
   * - ES-6
     - The REMOVE rows never lowered the count of m, so the rule that every
       count ends at its target failed for m.
     - low
     - The count of m falls with every bucket it gives up (section 6.3).
     - the maintenance checker's end-of-pass assertion in every test
   * - ES-7
     - DESTROY had no completion bound, the cycles in which FREE_BUCKETS and
       GROUPS change were not stated, and the status time of a frame of
       several beats was open.
     - low
     - A DESTROY bound is given (section 11), the register update cycles and
       the early status of a long frame are stated (section 5.4).
     - ``test_queue_full`` (registers while a status is held),
       ``test_command_errors`` (frames of several beats) and the maintenance
       unit testbench (DESTROY time)
