=================================================
Chinle-LPM IPv6 Engine Design Review Record
=================================================

1. Findings on the Plan
=======================

The engine's plan was reviewed before design work by a reviewer who had only
the requirements and the plans. Each finding was shown with a concrete failing
case, in which S is 2001:db8:1::/48 in one VRF. The table below lists every
finding with its severity, the fix taken in the plan, and the test that
covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V6-1
     - A node kept its cover when it got a new parent. With S and
       2001:db8:1:100::/64 (node N7a, cover S), adding 2001:db8:1:200::/64
       put a branch node B6 above N7a. Deleting S with a miss fallback then
       cleared B6's cover while N7a still carried S, so 2001:db8:1:1ff::1
       returned /48 after the tombstone retired. The mirror case, a /56
       deleted so that its node collapses, lost S instead.
     - high
     - A cover is the longest route of the parent node's own stage. When a
       node gets a new parent, by an insert above it or a collapse, its cover
       is rewritten on the same merge token as the commit.
     - ``test_review_v6_1`` (both sequences, then with lookups at full rate through every commit), ``test_mc6_collapse_cover``, and the merge engine unit testbench, which checks the cover of every reachable chunk after every entry
   * - V6-2
     - A leaf serves a whole interval, so a leaf commit could not give one
       position a pointer. With S, two /64s and then 2001:db8:1:500::/64, the
       commit pointed positions 03 to ff of the branch node at the new node,
       and a later /56 set that node's cover, so 2001:db8:1:ff00::1 returned
       /56 instead of /48. A sibling that parted at the parent's own stage
       needed a branch node that cannot exist.
     - high
     - Adding or removing a pointer position rebuilds the node that holds it,
       with the position split out as its own interval, and commits it at its
       parent. An entry builds at most three nodes (route node, branch node
       and rebuilt parent).
     - ``test_review_v6_2`` (three to ten /64s under S, a /56 over them, and deletes), and the merge engine unit testbench at sparse and dense sizes with a sibling that parts at the parent's stage
   * - V6-3
     - A quota in routes left the stage pools unprotected. One VRF filled
       C\ :sub:`15` with /128 loopbacks far below its maximum, and another
       VRF's committed /128 then waited for memory without limit.
     - high
     - Quota is counted in pages, with a minimum and a maximum per VRF as
       fractions of every pool and holds taken at commit for the worst-case
       growth. Quota and full are decided at commit, so no committed entry
       waits for memory.
     - ``test_review_v6_3`` (lpm6), in which VRF 0 commits /128s until one
       is refused and VRF 1's adds within its minimum must be answered ok and
       retire within the specification's bound. Its last run passed, with
       the three adds retired 1,483 to 2,363 cycles after their commits
       against a bound of 7,100.
   * - V6-4
     - An entry waiting for memory blocked deletes. A shadowed add waiting for
       C\ :sub:`15` held back the delete on its key, and a waiting long add
       kept the only long-entry slot from the long delete that would have
       freed LF1.
     - medium
     - The waiting state is gone with the fix of V6-3.
     - ``test_review_v6_4`` (a delete of a pending /128 with the pools at their reserve, and a /9 delete with LF1 pledged)

2. Review of the Interface Specification
========================================

The interface specification was then reviewed by a reviewer who had the
requirements, the plan with its findings and the IPv4 engine's interface
specification. The reviewer worked every case by hand from the specification's
own rules and opened no RTL. No fault was found in the latency, reclaim delay,
lookup share, page size, register width (other than LS-9) and initialization
budgets. The findings and their fixes are listed below. LS-10 to LS-15 are
ambiguities that would let two correct designs differ at the ports. Section
numbers refer to the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - LS-1
     - Minimums were rounded up over the whole pool. With 16 VRFs at
       VRF_MIN 9, every 32-page pool gave each VRF 2 pages, which left no
       room for the merge reserve, so every add longer than /16 was refused
       full in every VRF for good.
     - high
     - The minimum is a floor over the pages that can be owned, the pool less
       its reserve page and, in LF1, the shared empty page (section 7.2).
       Minimums that sum to 256 or less, set before the adds, never lock out
       an add within a minimum (section 7.5).
     - the allocator unit testbench, with both VRFs at VRF_MIN 128 and a /128
       of each answered ok, and the allocator checker, which predicts every
       charge code
   * - LS-2
     - A short entry could take 4,600 cycles to merge while commands may
       arrive every 4,000, so a steady stream of short adds behind one long
       step retired its eighteenth command after 16,100 cycles, and the
       backlog grew until entries or holds ran out.
     - high
     - A cover rewrite is one write, because the new cover is computed while
       the route node is built, which brings a short entry to 3,550 cycles.
       The condition under which the engine keeps up with one command every
       4,000 cycles is stated (section 6).
     - ``test_update_latency`` and ``test_sustained_updates`` (retire times at
       full lookup load), and the merge engine unit testbench's merge times
   * - LS-3
     - Every borrower was charged the return of three copied nodes, so the
       specification gave up the 16,000-cycle figure when two or three terms
       borrowed (17,300 and 20,700 cycles), although only deletes and steps
       borrow and each copies one node or one segment.
     - high
     - The formula has separate return terms for a delete (1,330 cycles) and
       a step (490 cycles), and short adds never borrow. The sustained bound
       is 11,550 cycles in the worst case, within 16,000 (section 6).
     - ``test_review_v6_4`` (a delete on the reserve), and the merge engine unit
       testbench's copy-back cases. Bursts still exceed 16,000 cycles by the
       formula (see the known issues).
   * - LS-4
     - Quota counted the holds of pending entries. A VRF at VRF_MAX 16 that
       owned one LF\ :sub:`3` page was refused quota for a second /64 while
       the first was pending, although neither grew LF\ :sub:`3`. Below
       VRF_MAX 8 no route longer than /16 fitted at all.
     - medium
     - Quota is decided on owned pages plus the command's own hold, and an
       excess that comes from pending holds is answered full. The smallest
       VRF_MAX that admits a route longer than /16 is 8 in the full build and
       16 in the reduced one (section 7.3).
     - the allocator unit testbench: a /17 refused quota and a /16 answered
       ok at VRF_MAX 15, a second /64 answered full while the first is held
       at VRF_MAX 16, and quota once an LF\ :sub:`3` page is owned
   * - LS-5
     - 32 result credits over a latency of 110 cycles capped a port at 0.288
       of the cycles, so with weights 2, 1, 1 and 1 port 0 could not reach
       the two fifths of the slots that section 4.3 promises.
     - medium
     - ``CREDITS`` is 128 in both builds (section 3.3). The top's parameter
       is changed with the top.
     - ``test_fairness`` with weights 1 to 4, and ``test_reset_mid_traffic``, which counts each port's credits after a reset
   * - LS-6
     - The formula left out the entry in merge at the commit. An add taken in
       cycle 0 and another committed in cycle 10 gave a bound of 4,600
       cycles, while the second could retire 9,190 cycles after its commit.
     - medium
     - The formula adds the rest of the entry in merge, and S is a whole step,
       because an entry that commits during a round waits for the next one
       (section 6).
     - ``test_review_v6_3``, which applies the formula to entries committed
       while others are merged
   * - LS-7
     - The full rule used POOL_FREE, which is one page lower while another
       VRF's delete borrows the reserve, so an add within its VRF's minimum
       was answered ok outside that step and full inside it.
     - medium
     - The memory check counts a lent reserve page as free (sections 7.3 and
       7.4).
     - the allocator unit testbench: VRF 1 at VRF_MIN 128, VRF 0 owning 8 of
       the 16 C\ :sub:`2` pages, and VRF 1's /20 answered ok with the reserve
       home and again while VRF 0 borrows it
   * - LS-8
     - Adds kept back only the last entry available to their VRF, which was
       the one shared entry common to every VRF past its reserve. A delete of
       one VRF took it, and the next VRF's delete was refused full.
     - medium
     - Adds and modifies take at most 7 of their VRF's 8 reserved entries and
       never the last shared entry, while deletes may take both. Every entry
       counts as reserved or shared until it retires (section 5.6).
     - the update path unit testbench, which fills the buffer from two VRFs
       and expects the first delete of each VRF to be answered ok, and the
       delta buffer checker's assertions on every entry an add takes
   * - LS-9
     - VRF_ROUTES[16:0] stopped at 131,071, while one VRF at the default
       maximum can hold 163,327 routes.
     - low
     - VRF_ROUTES is 18 bits wide (section 9.2). The register file is changed
       with the top.
     - none
   * - LS-10
     - "Pending" covered both entries waiting for merge and entries in merge,
       so an add on the key of an add in merge could overwrite it or take a
       new entry and hold, and DELTA_OCC and the codes differed.
     - low
     - Pending and in merge are defined apart. Only a pending entry is
       overwritten, and a key in merge gets a new entry and hold (sections
       5.6 and 7.2).
     - the update path unit testbench, whose reference overwrites only
       pending entries and counts the shadowed ones
   * - LS-11
     - The code of a queued command whose VRF was disabled before its
       decision was not given.
     - low
     - It is decided by the usual rules and commits when answered ok
       (sections 5.4 and 8).
     - none
   * - LS-12
     - It was open whether a lent reserve page counts in the borrowing VRF's
       POOL_OWNED and against its maximum, and whether a freed block leaves
       owned at the commit or after the reclaim delay.
     - low
     - A lent page counts in neither POOL_FREE nor POOL_OWNED, nor against the
       maximum, and a page that a freed block leaves whole leaves owned after
       the reclaim delay (section 7.4).
     - the allocator checker's page balance in every allocator unit testbench
       run, and the testbench's page reads after blocks are given back
   * - LS-13
     - Near a full queue or a limit, a slow design and a fast one could both
       be correct and answer different codes.
     - low
     - The codes that a testbench must accept are listed, for a full queue and
       for the window of a decision (section 5.4).
     - the update path unit testbench, which accepts full without a decision
       only while more than 4 commands of the VRF are unanswered
   * - LS-14
     - DELTA_OCC could count an entry from its decision or from its commit,
       which differ while ``sts_tready`` is held low.
     - low
     - An entry counts from its decision (section 5.6).
     - the delta buffer checker, which counts the entry set aside for an open
       decision
   * - LS-15
     - A read of POOL_FREE, POOL_OWNED or POOL_HELD during initialization had
       no defined value.
     - low
     - These registers read their reset values until STATUS[0] is set
       (section 9.1).
     - none

LS-6, LS-8 and LS-14 applied in the same words to the IPv4 engine's interface
specification, which was fixed in the same way (Chinle-LPM Design Review
Record, section 1.2).

3. Exact Route Counts
=====================

VRF_ROUTES was wrong in the two cases below. RC-1 was shown by
``test_fallback_count`` and RC-2 in the merge engine unit testbench. Their fix
adds a route mark to every leaf and cover that is not a pointer and a presence
bit for each route of length 1 to 9, which changes the trie's table format (Chinle-LPM IPv6
Engine Microarchitecture, sections 4.2, 4.4 and 4.8). Lookups are unchanged.
The table below lists each case with its severity, the fix and the tests that
cover it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - RC-1
     - 74d4::/14 was added and merged. Then a /128 elsewhere was added, the
       /14 deleted with no fallback and 74d0::/12 added, back to back, so the
       delta buffer rewrote the delete's fallback to the /12. The delete was
       merged before the /12's add and wrote /12 leaves into the /14's
       positions, so the add found the /12 present and was not counted.
       VRF_ROUTES read 1 instead of 2, and 262,143 once the /12 and the /128
       were deleted. By reading, a delete of the /12 that overwrote its
       pending add would have counted down a route that was never counted.
     - medium
     - A delete whose fallback is not yet merged writes the fallback's leaves
       and covers provisional, and a provisional leaf does not make its route
       present. The count of a route of length 1 to 9 comes from a presence
       bit per prefix and VRF, set and cleared as its entries retire.
     - ``test_fallback_count``, ``test_pending_fallback_count``,
       ``test_route_count_random``, and the merge engine unit testbench's
       count cases that offer a delete before the add of its fallback, with
       and without a delete of that route overwriting the add
   * - RC-2
     - 76fd:7000::/20 was added, then both of its /21s (76fd:7000::/21 and
       76fd:7800::/21), which took every position of the /20 in its node. The
       /20 was left with no leaf and no cover, so its delete was not counted.
       In the same way, 4600::/14 added again with a new next hop under
       4600::/16 to 4603::/16 was counted a second time.
     - medium
     - Every leaf and cover that is not a pointer carries a mark naming the
       merged routes of its stage that contain its position, other than its
       own route. A route is present when a leaf or cover in its range holds
       it, not provisional, or names it. Level 1 tracks lengths 10 to 15, and
       shorter routes are counted through their presence bits.
     - ``test_hidden_route_count``, ``test_route_count_random``, and the merge
       engine unit testbench's count cases of a route under longer routes of
       its stage (a /20 under both /21s, a /14 under four /16s, a /5 under
       both /6s and a /127 under both /128s), each modified and deleted

4. Review of the Route Mark Change
==================================

The change of section 3 was reviewed from its written design by a reviewer
who had the requirements, the plan, the interface specification (mainly
sections 4.2, 5, 6, 7 and 9.2), the microarchitecture (sections 2.4 and 4.2 to
4.8) and the change. The reviewer worked every case by hand through the rules
as written, read no RTL and ran no simulation. Apart from the two findings
listed below, every case worked came out right, both faults of section 3
included. Section numbers refer to the Chinle-LPM IPv6 Engine
Microarchitecture.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - MK-1
     - A merged route lost its mark when a fallback passed over it. In VRF 0,
       4600::/15, 4600::/16 and 4601::/16 were added and merged, so the /15
       lived only in the marks of the two /16 leaves. A far /128 add, the
       deletes of both /16s with the /15 as fallback and the /15's delete
       with none then committed back to back, and the /15's delete passed
       its fallback on to the pending /16 deletes. Merged first, these
       emptied both positions and, under the rule as proposed, dropped the
       /15's bit as well. The /15's delete then found it absent and was not
       counted, so VRF_ROUTES ended at 1 instead of 0. A re-add of the /15
       over its pending delete was counted twice, and with 2001:db8::/31 and
       its two /32s the emptied node was removed with the same result.
     - high
     - A mark names every merged tracked route of its stage that contains the
       position, other than the leaf's own, so a delete keeps every bit but
       the fallback's. An empty leaf or invalid cover keeps its mark, and a
       marked empty leaf keeps its node (sections 4.2 to 4.4). The reviewer
       proposed a stand-in route leaf of the skipped route's length. The
       marked empty leaf was built instead, because the mark keeps every
       covering merged route without a leaf of an invented next hop.
     - the merge engine unit testbench's cases that split a /15 by its /16s
       and a /31 by its /32s, alone and under a /14 or a /30, with the split
       route added again over its pending delete, and ``test_teardown_count``
   * - MK-2
     - The new cover of the lower node C, when a node is inserted above it,
       had no stated mark and could be read as keeping C's old one, whose
       bits stand for lengths of another stage. With 2000::/10, 2000::/12
       and 2001:db8:1::/48 merged, the /48's node had the /12 as its cover
       with the /10's bit (bit 0). 2001:db8::/29 then inserted a stage-3 node
       above it, and a kept bit 0 would mean length 25 there, so the add of
       2001:d80::/25 would be taken as present and not counted, and its
       delete would count one too many.
     - low
     - C's new cover is the route, or none, with an empty mark, and the
       present test reads only the covers of the children of a route node
       that existed before the entry (sections 4.3 and 4.8).
     - the merge engine unit testbench's case of a /10, a /12 and a /48 with a
       /29 inserted above the /48's node and a /25 beside it, deleted in both
       orders and again with a /26, and ``test_teardown_count``
