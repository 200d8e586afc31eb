============================
Chinle-LPM Verification Plan
============================

1. Approach
===========

The IPv4 engine is verified in both builds (lpm4 and rpf2) against one
transaction-level reference model, ``dv/model/chn_model``. The model is a
per-VRF prefix table with the commit rule of the Chinle-LPM Interface
Specification (section 5.5), the fallback rule of its section 5.6 and the page
accounting of its section 5.7. It was written from the specification and not
from the RTL, and every expected result, status and register value of the
top-level tests comes from it. The model's own checks run in ``make test``.

The methods below are used together. Each one reaches cases that the others
reach poorly.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Method
     - What it checks
     - Where
   * - Top-level suites
     - Every lookup result at the fixed latency, every status and every
       register read against the model, with backpressure on every stream,
       resets in mid-traffic and random start states. Both builds run at the
       reduced size (2 VRFs, pools at 1/16).
     - ``dv/cocotb``, test lists ``dv/cocotb/tests*.mk``
   * - Unit testbenches
     - The hardest units on their own ports, each against a reference of its
       own: allocator, delta buffer, front end, lookup pipeline, merge engine,
       register file and reserve copy-back.
     - ``dv/unit/<unit>``
   * - Bound checkers
     - Handshakes, ownership, ordering and accounting invariants as concurrent
       assertions, and the cover points of section 3. They are bound in every
       simulation, unit and top level.
     - ``rtl/chk``
   * - Proofs
     - Bounded proofs that no block is owned twice or freed while reachable,
       that the reclaim delay holds, and that the arbiter grants every
       eligible port within its bound in both builds.
     - ``formal/alloc``, ``formal/fe``
   * - Mutants
     - 38 one-line faults in the LPM RTL, each applied to a copy and run
       against the test named in its row.
     - ``dv/mutants/mutants.tsv``
   * - Coverage
     - Line and branch coverage of the RTL and the cover points of the
       checkers, over the coverage runs of section 2.
     - ``make coverage``

The protocol models of the Chinle-LPM Model Checking document check the
ordering of commits, merges, retirement and reclaim before the RTL, and each
counterexample they produced is a top-level test.

2. Coverage
===========

Coverage is measured by Verilator on the same cocotb testbench and on the unit
testbenches. The coverage runs are every top-level test of lpm4, rpf2 and the
ECMP resolver except the long runs named in ``COVERAGE_SKIP_<build>`` of the
test lists, and every unit testbench except those of the allocator and the
merge engine, because Verilator took too long to build them. A cover point
counts only if a coverage run hits it.

The goals of ``make coverage`` are listed below. The target fails on any
missed goal, on a run that ends before its test does, and on a report section
that is missing or does not parse.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Measure
     - Goal
     - Waivers
   * - Lines of ``rtl/`` without ``rtl/chk``
     - 90 %
     - ``dv/coverage/exclusions.txt``, each with its reason
   * - Branches of ``rtl/`` without ``rtl/chk``
     - 90 %
     - as for lines
   * - Cover points of ``rtl/chk``
     - every point hit by at least one coverage run
     - ``dv/known_issues.txt``, entry ``cover.<checker>.<label>`` with its
       reason

A cover point is named by its checker module and its label, for example
``chn_update_chk.c_cmd_stalled``. Points of one label are summed over every
instance, build and run. The report (``build/coverage/report.txt``) lists for
each point its hit count, its verdict and the first runs that hit it.

3. Test Plan
============

Each scenario below has a name, the coverage runs that reach it and the cover
point that records it in the design's own signals. The tests named are
coverage runs that hit the point, the most directed first and at most three.
A top-level test is named with the builds in which it hits the point. Where a
review row or a long run names a test that is left out of the coverage runs,
that test is still named in its own document, and here only the coverage runs
are given.

3.1 Commands and status
-----------------------

The command scenarios below follow the validation, commit and fallback rules
of the interface specification (sections 5.4 to 5.6). The cover points are in
``chn_update_chk`` unless another checker is named.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - C-1
     - An add or modify of length 1 to 32 commits.
     - ``test_small_table`` (both builds), ``test_cover_apb_reset`` (lpm4),
       ``test_mc_retire_edge`` (lpm4)
     - ``chn_update_chk.c_commit_add``
   * - C-2
     - A delete of length 1 to 32 commits.
     - ``test_delete_with_specifics`` (lpm4), ``test_mc_retire_edge`` (lpm4),
       ``test_siblings`` (lpm4)
     - ``chn_update_chk.c_commit_delete``
   * - C-3
     - The default route is added.
     - ``test_default_route_under_load`` (both builds),
       ``test_modify_pending`` (lpm4), ``test_mc_lock`` (lpm4)
     - ``chn_update_chk.c_commit_default_add``
   * - C-4
     - The default route is deleted.
     - ``test_default_route_under_load`` (both builds),
       ``test_mc_default_fallback_late`` (lpm4), ``test_pool_lower_maximum``
       (lpm4)
     - ``chn_update_chk.c_commit_default_delete``
   * - C-5
     - An add of length 1 to 9 commits.
     - ``test_long_over_chunks`` (lpm4), ``test_cover_delta_full`` (lpm4),
       ``test_pc_early_step`` (lpm4)
     - ``chn_update_chk.c_commit_long``
   * - C-6
     - A host route (/32) commits.
     - ``test_host_churn_under_slash8`` (lpm4), ``test_delete_with_specifics``
       (lpm4), ``test_rpf_modes`` (rpf2)
     - ``chn_update_chk.c_commit_host``
   * - C-7
     - Status ok is transferred.
     - ``test_small_table`` (both builds), ``test_cover_apb_reset`` (lpm4),
       ``test_mc_retire_edge`` (lpm4)
     - ``chn_update_chk.c_sts_ok``
   * - C-8
     - Status quota is transferred.
     - ``test_quota_while_other_updates`` (lpm4), ``test_pool_fill_and_drain``
       (lpm4), ``test_pool_quota_exact`` (lpm4)
     - ``chn_update_chk.c_sts_quota``
   * - C-9
     - Status full is transferred.
     - ``test_command_errors`` (lpm4), ``test_cover_delta_full`` (lpm4),
       ``test_cover_command_stall`` (lpm4)
     - ``chn_update_chk.c_sts_full``
   * - C-10
     - Status malformed is transferred.
     - ``test_command_errors`` (lpm4), ``test_cover_command_stall`` (lpm4),
       ``test_vrf_enable_under_load`` (lpm4)
     - ``chn_update_chk.c_sts_malformed``
   * - C-11
     - Malformed for its opcode.
     - ``test_command_errors`` (lpm4), ``test_cover_command_stall`` (lpm4),
       ``test_init_registers`` (both builds)
     - ``chn_update_chk.c_malformed_opcode``
   * - C-12
     - Malformed for a length above 32.
     - ``test_command_errors`` (lpm4)
     - ``chn_update_chk.c_malformed_len``
   * - C-13
     - Malformed for a prefix bit set below the length.
     - ``test_command_errors`` (lpm4)
     - ``chn_update_chk.c_malformed_prefix``
   * - C-14
     - Malformed for an absent or disabled VRF.
     - ``test_vrf_enable_under_load`` (lpm4), ``test_command_errors`` (lpm4)
     - ``chn_update_chk.c_malformed_vrf``
   * - C-15
     - Malformed for a delete whose fallback is not shorter than its length.
     - ``test_command_errors`` (lpm4)
     - ``chn_update_chk.c_malformed_fallback``
   * - C-16
     - Malformed for a frame of more than one beat.
     - ``test_command_errors`` (lpm4)
     - ``chn_update_chk.c_malformed_frame``
   * - C-17
     - An immediate answer waits while a decided status asks for the stream.
     - ``test_command_errors`` (lpm4), ``test_cover_command_stall`` (lpm4)
     - ``chn_update_chk.c_imm_beside_decision``
   * - C-18
     - A command overwrites the pending entry of its key.
     - delta buffer unit testbench, ``test_mc_dense_modify`` (lpm4),
       ``test_mc_back_to_back`` (lpm4)
     - ``chn_delta_chk.c_overwrite_pending``
   * - C-19
     - A command takes a new entry while the entry of its key is being merged.
     - ``test_delete_during_merge`` (lpm4), delta buffer unit testbench,
       ``test_mc_lock`` (lpm4)
     - ``chn_delta_chk.c_new_beside_frozen``
   * - C-20
     - A commit rewrites the fallback of a pending delete inside its prefix.
     - ``test_covering_change`` (lpm4), delta buffer unit testbench,
       ``test_mc_default_fallback_late`` (lpm4)
     - ``chn_delta_chk.c_fallback_rewrite_pending``
   * - C-21
     - A commit rewrites the fallback of a delete that is being merged.
     - ``test_mc_default_fallback_late`` (lpm4), delta buffer unit testbench,
       ``test_pool_lower_maximum`` (lpm4)
     - ``chn_delta_chk.c_fallback_rewrite_frozen``
   * - C-22
     - An entry is shadowed by a later command on its key.
     - ``test_delete_during_merge`` (lpm4), delta buffer unit testbench,
       ``test_mc_lock`` (lpm4)
     - ``chn_delta_chk.c_entry_shadowed``

3.2 Backpressure
----------------

Every stream of the block is held back in the scenarios below.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - B-1
     - A lookup request waits with ``lookup_req_ready`` low.
     - ``test_fairness`` (both builds), front-end unit testbench,
       ``test_mc_retire_edge`` (lpm4)
     - ``chn_fe_chk.c_lookup_req_stalled``
   * - B-2
     - A port queue holds 8 requests.
     - ``test_fairness`` (both builds), front-end unit testbench,
       ``test_mc_retire_edge`` (lpm4)
     - ``chn_fe_chk.c_port_queue_full``
   * - B-3
     - A port has queued requests and no result credit.
     - ``test_reset_mid_traffic`` (both builds), front-end unit testbench
     - ``chn_fe_chk.c_credits_out``
   * - B-4
     - The merge engine takes a slot while every port is eligible.
     - ``test_lookup_share`` (both builds), front-end unit testbench,
       ``test_mc_retire_edge`` (lpm4)
     - ``chn_fe_chk.c_merge_slot_saturated``
   * - B-5
     - ``cmd_tready`` is low while ``cmd_tvalid`` is high, because four
       answers wait for the status stream.
     - ``test_cover_command_stall`` (lpm4)
     - ``chn_update_chk.c_cmd_stalled``
   * - B-6
     - A status waits with ``sts_tready`` low.
     - ``test_modify_pending`` (lpm4), ``test_mc_lock`` (lpm4),
       ``test_cover_command_stall`` (lpm4), ``test_delta_occ_decision`` (lpm4)
     - ``chn_update_chk.c_sts_held``
   * - B-7
     - An APB access waits with ``apb_pready`` low for the next-hop-to-port
       table.
     - ``test_rpf_table_init`` (rpf2), ``test_rpf_modes`` (rpf2), register
       unit testbench
     - ``chn_regs_chk.c_apb_wait``
   * - B-8
     - An APB access ends with ``apb_pslverr``.
     - ``test_init_registers`` (both builds), register unit testbench
     - ``chn_regs_chk.c_apb_error``

3.3 Merge cases
---------------

The merge cases below are those of the microarchitecture's merge engine and
allocator. The cover points are in ``chn_merge_chk`` unless another checker is
named.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - M-1
     - A level-1 leaf segment is rewritten.
     - ``test_small_table`` (both builds), ``test_cover_apb_reset`` (lpm4),
       ``test_mc_retire_edge`` (lpm4)
     - ``chn_merge_chk.c_leaf_rewrite``
   * - M-2
     - A chunk is built below a leaf that held no pointer.
     - ``test_small_table`` (both builds), ``test_mc_retire_edge`` (lpm4),
       ``test_siblings`` (lpm4)
     - ``chn_merge_chk.c_chunk_create``
   * - M-3
     - A sparse chunk is rebuilt sparse.
     - ``test_siblings`` (lpm4), ``test_modify_pending`` (lpm4),
       ``test_delete_with_specifics`` (lpm4)
     - ``chn_merge_chk.c_chunk_sparse_rebuild``
   * - M-4
     - A dense chunk is rebuilt dense.
     - ``test_mc_dense_modify`` (lpm4), ``test_quota_while_other_updates``
       (lpm4), ``test_delete_during_merge`` (lpm4)
     - ``chn_merge_chk.c_chunk_dense_rebuild``
   * - M-5
     - A sparse chunk is rebuilt dense while lookups are in flight.
     - ``test_mc_dense_modify`` (lpm4), ``test_quota_while_other_updates``
       (lpm4), ``test_delete_during_merge`` (lpm4)
     - ``chn_merge_chk.c_sparse_to_dense``
   * - M-6
     - A dense chunk is rebuilt sparse while lookups are in flight.
     - ``test_pc_open_round`` (lpm4), ``test_churn`` (rpf2),
       ``test_pool_lower_maximum`` (lpm4)
     - ``chn_merge_chk.c_dense_to_sparse``
   * - M-7
     - A level-3 chunk is linked.
     - ``test_host_churn_under_slash8`` (lpm4), ``test_siblings`` (lpm4),
       ``test_delete_with_specifics`` (lpm4)
     - ``chn_merge_chk.c_level3_chunk``
   * - M-8
     - A chunk that holds no route and no pointer is removed and its parent
       takes the cover.
     - ``test_mc_retire_edge`` (lpm4), ``test_pc_split_step`` (lpm4),
       ``test_pc_stale_group`` (lpm4)
     - ``chn_merge_chk.c_chunk_removed``
   * - M-9
     - The covers of chunks below a changed leaf are rewritten.
     - ``test_delete_with_specifics`` (lpm4), ``test_pc_early_step`` (lpm4),
       ``test_delete_during_merge`` (lpm4)
     - ``chn_merge_chk.c_cover_rewrite``
   * - M-10
     - The default route is merged by its own token.
     - ``test_default_route_under_load`` (both builds),
       ``test_modify_pending`` (lpm4), ``test_mc_lock`` (lpm4)
     - ``chn_merge_chk.c_take_default``
   * - M-11
     - An entry of length 1 to 9 is taken for group steps.
     - ``test_long_over_chunks`` (lpm4), ``test_cover_delta_full`` (lpm4),
       ``test_pc_early_step`` (lpm4)
     - ``chn_merge_chk.c_take_long``
   * - M-12
     - A long entry resumes at its next group.
     - ``test_pc_split_step`` (lpm4), ``test_cover_delta_full`` (lpm4),
       ``test_pc_early_step`` (lpm4)
     - ``chn_merge_chk.c_step_resume``
   * - M-13
     - A group loaded ahead is built after the step before it ends.
     - ``test_pc_early_step`` (lpm4), ``test_pc_split_step`` (lpm4),
       ``test_pc_stale_group`` (lpm4)
     - ``chn_merge_chk.c_step_ahead``
   * - M-14
     - A short entry is taken in the round between two steps.
     - ``test_pc_open_round`` (lpm4), delta buffer unit testbench,
       ``test_pc_early_step`` (lpm4)
     - ``chn_delta_chk.c_take_in_round``
   * - M-15
     - A short entry retires while a long entry is held.
     - ``test_pc_retire_round`` (lpm4), ``test_pc_early_step`` (lpm4),
       ``test_pc_split_step`` (lpm4)
     - ``chn_merge_chk.c_long_held_retire``
   * - M-16
     - The merge reserve is lent to a step.
     - ``test_pool_reserve_lf1`` (lpm4), ``test_pool_limit_full`` (lpm4),
       ``test_long_over_chunks`` (lpm4)
     - ``chn_alloc_chk.c_reserve_lend``, ``chn_merge_chk.c_reserve_lent``
   * - M-17
     - The merge reserve is lent during a step of a long entry.
     - ``test_long_over_chunks`` (lpm4), ``test_pc_open_round`` (lpm4),
       ``test_churn`` (rpf2)
     - ``chn_merge_chk.c_reserve_lent_long``
   * - M-18
     - The reserve comes back by a swap with the whole page that the step
       freed.
     - ``test_pool_reserve_lf1`` (lpm4), ``test_pool_limit_full`` (lpm4),
       ``test_pc_open_round`` (lpm4)
     - ``chn_alloc_pool_chk.c_reserve_swap``
   * - M-19
     - The reserve comes back by a free of the lent block.
     - ``test_long_over_chunks`` (lpm4), ``test_pool_limit_full`` (lpm4),
       ``test_pool_lower_maximum`` (lpm4)
     - ``chn_alloc_pool_chk.c_reserve_back_free``
   * - M-20
     - The reserve comes back by a copy of the lent node into the VRF's own
       pages.
     - copy-back unit testbench, ``test_pool_limit_full`` (lpm4),
       ``test_pool_reserve_lf1`` (lpm4)
     - ``chn_reloc_chk.c_copy_back_start``, ``chn_reloc_chk.c_copy_back_done``
   * - M-21
     - A freed block leaves the reclaim queue after its delay.
     - ``test_churn`` (rpf2), ``test_mc_retire_edge`` (lpm4),
       ``test_siblings`` (lpm4)
     - ``chn_alloc_chk.c_reclaim``
   * - M-22
     - A retired entry releases its page hold.
     - ``test_small_table`` (both builds), ``test_siblings`` (lpm4),
       ``test_modify_pending`` (lpm4)
     - ``chn_alloc_chk.c_hold_release``
   * - M-23
     - A whole page returns to the shared list.
     - ``test_pool_fill_and_drain`` (lpm4), ``test_mc_retire_edge`` (lpm4),
       ``test_mc_dense_modify`` (lpm4)
     - ``chn_alloc_pool_chk.c_page_to_shared``
   * - M-24
     - A page is split for a block of a smaller class.
     - ``test_small_table`` (both builds), ``test_cover_apb_reset`` (lpm4),
       ``test_mc_retire_edge`` (lpm4)
     - ``chn_alloc_pool_chk.c_block_split``

3.4 Pool and queue limits
-------------------------

The limits below are those of the interface specification (sections 3.3, 5.4,
5.6 and 5.7).

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - L-1
     - A well-formed command finds its VRF queue of 4 full and is refused full
       at once.
     - ``test_command_errors`` (lpm4), ``test_cover_command_stall`` (lpm4),
       ``test_fallback_after_refusal`` (lpm4)
     - ``chn_update_chk.c_full_vrf_queue``
   * - L-2
     - A decided command finds no delta entry for its VRF and is refused full.
     - ``test_cover_delta_full`` (lpm4), delta buffer unit testbench,
       ``test_delta_last_entry`` (lpm4)
     - ``chn_delta_chk.c_full_delta``
   * - L-3
     - A VRF uses shared delta entries beyond its 8 reserved ones.
     - delta buffer unit testbench, ``test_cover_delta_full`` (lpm4),
       ``test_mc_dense_modify`` (lpm4)
     - ``chn_delta_chk.c_shared_entry_used``
   * - L-4
     - The memory check refuses a command for quota.
     - ``test_quota_while_other_updates`` (lpm4), ``test_pool_fill_and_drain``
       (lpm4), ``test_pool_quota_exact`` (lpm4)
     - ``chn_update_chk.c_quota_memory``
   * - L-5
     - The memory check refuses a command because the pool is full.
     - ``test_pool_limit_full`` (lpm4), ``test_pool_fill_and_drain`` (lpm4),
       ``test_pool_quota_exact`` (lpm4)
     - ``chn_update_chk.c_full_memory``
   * - L-6
     - A VRF's maximum is lowered below its usage.
     - ``test_pool_lower_maximum`` (lpm4), ``test_command_errors`` (lpm4),
       ``test_reset_mid_traffic`` (both builds)
     - ``chn_alloc_chk.c_max_below_usage``
   * - L-7
     - Adds and modifies leave a VRF's eighth reserved entry and the last
       shared entry, which deletes then take.
     - ``test_delta_last_entry`` (lpm4)
     - ``chn_delta_chk.c_shared_entry_used``

3.5 Reset points
----------------

The block has one reset, ``rst_n``, so each reset alone is that reset. It is
applied at the points below, and a request is offered in the first cycle in
which each port can take it.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - R-1
     - Reset while requests wait in a port queue.
     - ``test_reset_mid_traffic`` (both builds), front-end unit testbench,
       ``test_cover_delta_full`` (lpm4)
     - ``chn_fe_chk.c_reset_mid_traffic``
   * - R-2
     - Reset while a command is being decided.
     - ``test_reset_mid_traffic`` (both builds), ``test_cover_apb_reset``
       (lpm4), ``test_cover_command_stall`` (lpm4)
     - ``chn_update_chk.c_reset_mid_command``
   * - R-3
     - Reset while a status waits for ``sts_tready``.
     - ``test_cover_command_stall`` (lpm4)
     - ``chn_update_chk.c_reset_status_held``
   * - R-4
     - Reset while the merge engine is busy.
     - ``test_reset_mid_traffic`` (both builds), ``test_cover_delta_full``
       (lpm4), ``test_cover_command_stall`` (lpm4)
     - ``chn_merge_chk.c_reset_mid_merge``
   * - R-5
     - A lookup is accepted in the first cycle of ``lookup_req_ready``.
     - ``test_reset_first_cycle`` (both builds), front-end unit testbench,
       ``test_cover_delta_full`` (lpm4)
     - ``chn_fe_chk.c_lookup_first_ready``
   * - R-6
     - A command transfers in the first cycle of ``cmd_tready``.
     - ``test_reset_first_cycle`` (both builds)
     - ``chn_update_chk.c_cmd_first_ready``
   * - R-7
     - An APB access is held while the block is in reset.
     - ``test_cover_apb_reset`` (lpm4), ``test_rpf_modes`` (rpf2)
     - ``chn_regs_chk.c_apb_held_in_reset``
   * - R-8
     - An APB access completes in the first cycle after reset.
     - ``test_cover_apb_reset`` (lpm4), ``test_init_registers`` (both builds)
     - ``chn_regs_chk.c_apb_first_cycle``

3.6 Unicast RPF
---------------

The rpf2 verdicts below follow the interface specification (section 4.4).

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - P-1
     - A lookup passes RPF.
     - ``test_rpf_modes`` (rpf2), lookup unit testbench,
       ``test_rpf_table_init`` (rpf2)
     - ``chn_resolve_chk.c_rpf_pass``
   * - P-2
     - A lookup fails RPF.
     - ``test_rpf_table_init`` (rpf2), ``test_rpf_modes`` (rpf2), lookup unit
       testbench
     - ``chn_resolve_chk.c_rpf_fail``
   * - P-3
     - A next-hop-to-port entry is written.
     - ``test_rpf_table_init`` (rpf2), register unit testbench,
       ``test_rpf_modes`` (rpf2)
     - ``chn_regs_chk.c_nh_port_write``

3.7 Review findings
-------------------

Each finding of the Chinle-LPM Design Review Record is a scenario below. Its
cover point records the situation in which the fix acts, and the failing case
itself is checked by the assertions of the checkers and by the test that the
review record names. Findings DR-10 and DR-11 are sizing figures, which the
named targets measure, so they have no cover point.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - DR-1
     - A /16 changes over chunks whose covers must be rewritten, instead of
       every segment below.
     - ``test_mc_back_to_back`` (lpm4), ``test_delete_with_specifics`` (lpm4),
       ``test_pc_early_step`` (lpm4)
     - ``chn_merge_chk.c_cover_rewrite``
   * - DR-2
     - One of two sibling /17s is deleted, and a chunk is removed only when it
       holds no route and no pointer.
     - ``test_mc_retire_edge`` (lpm4), ``test_pc_split_step`` (lpm4),
       ``test_pc_stale_group`` (lpm4)
     - ``chn_merge_chk.c_chunk_removed``
   * - DR-3
     - A command overwrites an entry locked by a decision before the merge
       engine can take it.
     - delta buffer unit testbench, ``test_mc_dense_modify`` (lpm4),
       ``test_mc_back_to_back`` (lpm4)
     - ``chn_delta_chk.c_overwrite_pending``
   * - DR-4
     - A shadowed entry retires before its successor is taken.
     - ``test_delete_during_merge`` (lpm4), delta buffer unit testbench,
       ``test_mc_lock`` (lpm4)
     - ``chn_delta_chk.c_entry_shadowed``
   * - DR-5
     - A command is refused because a pool is full, and the merge reserve is
       lent to a step.
     - ``test_pool_fill_and_drain`` (lpm4), ``test_pool_limit_full`` (lpm4),
       ``test_pool_quota_exact`` (lpm4)
     - ``chn_update_chk.c_full_memory``, ``chn_alloc_chk.c_reserve_lend``
   * - DR-6
     - The default route is written by a merge token, after the lookups
       accepted before its commit.
     - ``test_vrf_enable_under_load`` (lpm4),
       ``test_default_route_under_load`` (both builds),
       ``test_modify_pending`` (lpm4)
     - ``chn_merge_chk.c_take_default``
   * - DR-7
     - A covering route changes while a delete inside it is being merged.
     - ``test_mc_default_fallback_late`` (lpm4), delta buffer unit testbench,
       ``test_pool_lower_maximum`` (lpm4)
     - ``chn_delta_chk.c_fallback_rewrite_frozen``
   * - DR-8
     - An add beyond the memory its VRF may still take is refused for quota.
     - ``test_quota_while_other_updates`` (lpm4), ``test_pool_fill_and_drain``
       (lpm4), ``test_pool_quota_exact`` (lpm4)
     - ``chn_update_chk.c_quota_memory``
   * - DR-9
     - A page of one VRF is split into blocks of a smaller class.
     - ``test_pool_fill_and_drain`` (lpm4), ``test_cover_apb_reset`` (lpm4),
       ``test_mc_retire_edge`` (lpm4)
     - ``chn_alloc_pool_chk.c_block_split``
   * - DR-10
     - The level-3 pool holds the enterprise mix.
     - ``make capacity``
     - none
   * - DR-11
     - The clock meets 7/8 of the slots at 525 M lookups/s.
     - ``make synth``
     - none
   * - SR-1
     - The reserve page is lent to one step and returned before the step ends.
     - ``test_pool_reserve_lf1`` (lpm4), ``test_long_over_chunks`` (lpm4),
       ``test_pool_limit_full`` (lpm4)
     - ``chn_alloc_chk.c_reserve_lend``,
       ``chn_alloc_pool_chk.c_reserve_back_free``
   * - SR-2
     - An add shorter than /10 is charged one word per group it covers.
     - ``test_long_over_chunks`` (lpm4), ``test_cover_delta_full`` (lpm4),
       ``test_pc_early_step`` (lpm4)
     - ``chn_update_chk.c_commit_long``
   * - SR-3
     - A command that covers a pending delete is refused, so the delete keeps
       its fallback.
     - ``test_fallback_after_refusal`` (lpm4), ``test_cover_command_stall``
       (lpm4), ``test_churn`` (rpf2)
     - ``chn_update_chk.c_full_vrf_queue``
   * - SR-4
     - Freed blocks of one VRF rejoin into a whole page, which returns to the
       shared list.
     - ``test_pool_fill_and_drain`` (lpm4), ``test_mc_retire_edge`` (lpm4),
       ``test_mc_dense_modify`` (lpm4)
     - ``chn_alloc_pool_chk.c_page_to_shared``
   * - SR-5
     - A long add is merged one group per step.
     - ``test_long_over_chunks`` (lpm4), ``test_cover_delta_full`` (lpm4),
       ``test_pc_early_step`` (lpm4)
     - ``chn_merge_chk.c_step_resume``
   * - SR-6
     - Strict RPF meets a next-hop-to-port entry that was never written.
     - ``test_rpf_table_init`` (rpf2), lookup unit testbench,
       ``test_fairness`` (rpf2)
     - ``chn_resolve_chk.c_rpf_fail``
   * - RV-1
     - Pending short entries are merged whole between the steps of a long
       entry.
     - ``test_pc_open_round`` (lpm4), delta buffer unit testbench,
       ``test_pc_early_step`` (lpm4)
     - ``chn_delta_chk.c_take_in_round``
   * - RV-2
     - The replaced blocks leave a whole page, which becomes the reserve, or
       the node is copied back.
     - ``test_pool_reserve_lf1`` (lpm4), copy-back unit testbench,
       ``test_pool_limit_full`` (lpm4)
     - ``chn_alloc_pool_chk.c_reserve_swap``,
       ``chn_reloc_chk.c_copy_back_start``
   * - RV-3
     - The reserve is lent while a long entry is held, and it is back before
       the next step.
     - ``test_long_over_chunks`` (lpm4), ``test_pc_open_round`` (lpm4),
       ``test_churn`` (rpf2)
     - ``chn_merge_chk.c_reserve_lent_long``
   * - RV-4
     - Whole pages go back to the shared list as a VRF's usage falls.
     - ``test_pool_fill_and_drain`` (lpm4), ``test_mc_retire_edge`` (lpm4),
       ``test_mc_dense_modify`` (lpm4)
     - ``chn_alloc_pool_chk.c_page_to_shared``
   * - RV-5
     - Software lowers a maximum below usage.
     - ``test_pool_lower_maximum`` (lpm4), ``test_command_errors`` (lpm4),
       ``test_reset_mid_traffic`` (both builds)
     - ``chn_alloc_chk.c_max_below_usage``
   * - IS-1
     - A VRF past its reserve by adds deletes after another VRF's delete took
       the last shared entry, and its delete takes the eighth reserved entry.
     - ``test_delta_last_entry`` (lpm4)
     - ``chn_delta_chk.c_full_delta``
   * - IS-2
     - DELTA_OCC and DELTA_PEAK are read while a decided add, a queued add and
       an add refused for quota wait for ``sts_tready``.
     - ``test_delta_occ_decision`` (lpm4)
     - ``chn_update_chk.c_sts_held``
   * - IS-3
     - Short entries of 15 VRFs are committed while a long entry is merged,
       each against the corrected update-time formula.
     - ``make capacity``
     - none

4. Runs and Processor Time
==========================

The methods of section 1 run under the make targets below. The top-level
suites run on the simulator in ``make test``, and the coverage runs repeat
them on Verilator less the runs named in ``COVERAGE_SKIP_<build>``. rpf2 runs
its own tests, ``test_churn`` and ``test_share_in_long_merge``, whose floor
allows for a source and destination pair straddling a window edge. Its
repeats of the lpm4 reserve runs, ``test_long_over_chunks``,
``test_long_with_vrf_burst`` and ``test_sustained_churn`` run with the runs of
record under ``make capacity``, outside CI, because they differ from the lpm4
runs only in the lookup ports. The Verilator runtime is compiled once for the
cocotb models and once for the unit testbenches, and the other models copy it.

The processor times below are user plus system time. The figures marked CI
come from the last full ``.ci/run`` on a quiet 8-core machine, summed by
``make cpu-report``. The others were measured with the named target on the
shared 8-core machine while other jobs loaded it, which makes them higher
than on a quiet machine.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12 20

   * - Target
     - Runs
     - Count
     - CPU minutes
   * - ``test``
     - lpm4 top-level suite
     - 54
     - 40.2 (CI)
   * - ``test``
     - rpf2 top-level suite
     - 11
     - 9.9 (``cocotb-rpf2``, without its runs from random state),
       17.0 for 16 runs before (CI)
   * - ``test``
     - runs from random state of lpm4, rpf2, the ECMP resolver and lpm6
     - 8
     - 1.5 (CI)
   * - ``test``
     - unit testbenches of every block
     - 13
     - 1.5 (CI)
   * - ``coverage``
     - coverage runs and models of lpm4, rpf2 and the ECMP resolver, before
       the models shared the Verilator runtime
     - 86
     - 34.2 (CI)
   * - ``formal``
     - the proofs of ``formal/alloc`` and ``formal/fe``, listed below
     - 6
     - 29.9 (each proof alone)
   * - ``mutants``
     - the 38 rows of the LPM, each against the test of its row
     - 38
     - 12.3 (737 CPU-seconds for the 38 rows in the last whole
       ``make mutants`` run)
   * - ``capacity``
     - runs of record and rpf2's repeats of lpm4 runs, outside CI
     - 6
     - not measured whole; four of rpf2's five repeats took 21.8
       (``cocotb-rpf2`` before the move), and the run over chunks was
       stopped before its end

The proofs are listed below with the processor time of each, timed alone by
its job file with three proofs running side by side. The reclaim queue proof
runs to depth 44, the cycle in which the first reused slot of a full queue
reaches the head before its delay, as its job file explains.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Proof
     - Depth
     - CPU seconds
   * - ``formal/alloc/alloc``
     - 36
     - 515
   * - ``formal/alloc/alloc_cover`` (cover)
     - 48
     - 205
   * - ``formal/alloc/pool``
     - 24
     - 332
   * - ``formal/alloc/reclaim``
     - 44
     - 46 (at depth 60: more than 1,015, stopped in cycle 58)
   * - ``formal/fe/fe_progress_lpm4``
     - 40
     - 542
   * - ``formal/fe/fe_progress_rpf2``
     - 40
     - 152
