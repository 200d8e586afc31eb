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
