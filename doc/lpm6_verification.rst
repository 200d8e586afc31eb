===============================================
Chinle-LPM IPv6 Engine Verification Plan
===============================================

1. Approach
===========

The IPv6 engine (``chn_lpm6_top``, build lpm6) is verified against one
transaction-level reference model, ``dv/model/chn_lpm6_model``. The model is a
per-VRF prefix table with the commit rule of the Chinle-LPM IPv6 Engine
Interface Specification (section 5.5), the delta entry and fallback rules of
its section 5.6, the page quota of its section 7 and the registers of its
section 9. It was written from the specification and not from the RTL, and
every expected result, status and register value of the top-level tests comes
from it. The model's own checks run in ``make test``.

The methods below are used together.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Method
     - What it checks
     - Where
   * - Top-level suite
     - Every lookup result at the fixed latency of 110 cycles, every status
       and every register read against the model, with backpressure on every
       stream, resets in mid-traffic and random start states, at the reduced
       size (2 VRFs, pools at 1/16).
     - ``dv/cocotb/test_lpm6.py``, ``dv/cocotb/chn_lpm6_cases.py``, test list
       ``dv/cocotb/tests_lpm6.mk``
   * - Unit testbenches
     - The update path, the allocator, the lookup stages and the merge
       engine on their own ports, each against a reference of its own, and a
       smoke run of the top.
     - ``dv/unit/lpm6_update``, ``dv/unit/lpm6_alloc``,
       ``dv/unit/lpm6_lookup``, ``dv/unit/lpm6_merge``, ``dv/unit/lpm6_top``
   * - Bound checkers
     - Handshakes, ordering, commit barriers, accounting and the range of
       every RAM and pool number that selects from an array in the merge
       engine, as concurrent assertions, and the cover points of section 3.
       They are bound in every simulation, unit and top level.
     - ``rtl/chk``
   * - Mutants
     - One-line faults in the IPv6 engine's own RTL and in the units it
       shares with the IPv4 engine, each applied to a copy and run against
       the test named in its row, which decides the engine it counts for.
     - ``dv/mutants/mutants.tsv``
   * - Coverage
     - Line and branch coverage of the RTL and the cover points of the
       checkers, over the coverage runs of section 2.
     - ``make coverage``

The engine has no formal proof yet. The protocol model of the Chinle-LPM IPv6
Engine Model Checking document checks the commit shapes before the RTL, and
each counterexample it produced is a top-level test (section 3.9).

2. Coverage
===========

2.1 Runs
--------

The goals, the waiver rules and the report are those of the Chinle-LPM
Verification Plan (section 2). The IPv6 runs are chosen for their processor
time, because the top-level model takes about 6.5 CPU-minutes to build and
runs no faster on Verilator than on the simulator. They are the testbenches of
the update path and the allocator, and the short top-level tests in
``COVERAGE_RUNS_lpm6`` of the test list, which reach the front end, the
register block, the merge cases, the lookup paths and the reset points. Every
other top-level test is named in ``COVERAGE_SKIP_lpm6`` and runs only in
``make test``. The tests of section 3.10 are among them, because the merge
cases they drive are reached by the coverage runs already and those runs are
over their processor budget. Three testbenches are left out. The merge engine testbench
cannot be built on Verilator in a useful time, because Verilator inlines its
table walks at every call (577 MB of C++). The lookup testbench took 1.8
CPU-minutes to build for a run of one CPU-second, and the coverage runs reached
the same points with and without it. The top testbench builds the whole
engine again, and its smoke run (initialization, one add, three lookups and
register reads) is a part of what the top-level runs do.

A checker shared by both engines holds the IPv6 engine's own cover points in a
section of its own, generated only where the bound instance has the IPv6
parameters (two-beat frames, 128-bit keys, target stages, the page quota or
the IPv6 register bind), so the IPv4 runs carry none of them. These points
are labelled ``c6_``, and several repeat a point of the IPv4 section for the
IPv6 instance alone, because the report sums a label over every instance. A
point of the IPv6 checkers (``chn_lpm6_*_chk``) needs no prefix, because only
the IPv6 engine binds them.

The table below gives what the IPv6 runs reach alone, with the exclusions of
``dv/coverage/exclusions.txt``, as the coverage report summarized the IPv6
runs of ``make coverage``. The first row is the code in ``rtl/lpm6``, and the
second every file of the lpm6 build.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Code
     - Lines
     - Branches
   * - ``rtl/lpm6``
     - 90.6 % (221 of 244)
     - 88.7 % (385 of 434)
   * - every file of the lpm6 build
     - 94.4 % (625 of 662)
     - 93.8 % (935 of 997)
   * - cover points of section 3
     - 70 of 72 hit, 2 listed as known issues
     -

These figures were measured at revision d8c5aa5, with the route marks of
the merge engine (Chinle-LPM IPv6 Engine Microarchitecture, section 4.8). The
branches of ``rtl/lpm6`` fall short of 90 % in the copy-back unit
(``chn_lpm6_merge_reloc``), which only the merge engine testbench reaches. Its
two cover points are listed as known issues (section 3.5).

2.2 Where the suite runs
------------------------

``make test`` runs every top-level test of ``COCOTB_TESTS_lpm6`` on the
simulator, three of them again from a random start state and
``test_insert_above_deeper`` from each of the five start states of
``COCOTB_START_STATES``, and all five unit testbenches, the merge engine
testbench a second time with the engine from a random start state in the
simulator's two-state mode. ``make coverage`` builds the top-level model and
the update path and allocator testbenches on Verilator and makes the coverage
runs of section 2.1. ``make capacity-lpm6`` holds the full-size runs. The
table below gives the processor time (user plus system, in seconds) of each
run. The test column was measured on the
simulator by the runs of ``make test`` and the coverage column on Verilator by
the runs of ``make coverage``, each started through its own target, three at a
time, on a machine shared with other jobs at a load of about 30 on 8 cores, so
the times are above those of a quiet machine. The IPv6 share of ``make test``
was 22.3 CPU-minutes and that of ``make coverage`` 16.5, of which 10.5 went to
building the three models.

The rows of the tests of section 3.10, with their runs from random start
states, were measured through their own result files, up to three runs at a
time, on a machine shared with other jobs at a load of 7 to 10 on 8 cores.
All of these runs pass. They were measured apart from the other rows,
so they are left out of the total.

==============================================  ============  ============
Run                                                     Test      Coverage
==============================================  ============  ============
``test_init_registers``                                    7            13
``test_pool_query_wait``                                   6            10
``test_command_errors``                                   13            16
``test_status_backpressure``                              54
``test_queue_full``                                        7            10
``test_default_route_under_load``                         17
``test_small_table``                                      34
``test_churn``                                            52
``test_default_and_host``                                 17
``test_host_churn_under_route``                           18
``test_branch_insert_and_collapse``                       26
``test_long_skip``                                        17            21
``test_near_miss_paths``                                  14
``test_covering_route``                                   25            32
``test_dense_rewrite_stage15``                            26
``test_stage15_dense_steps``                              57            63
``test_delete_with_specifics``                            28
``test_fallback_rewrite``                                 24
``test_same_key_burst``                                   36
``test_delta_full``                                       49
``test_long_entry_steps``                                 27            29
``test_quota_while_other_updates``                        49
``test_review_v6_1``                                      50
``test_review_v6_2``                                      44
``test_review_v6_3``                                      35
``test_review_v6_4``                                      34
``test_reset_mid_traffic``                                23            46
``test_reset_mid_merge``                                  38
``test_reset_first_cycle``                                14            23
``test_reset_status_held``                                15            27
``test_lookup_share``                                     26
``test_share_setting``                                    23
``test_fairness``                                         37            40
``test_update_latency``                                   37
``test_sustained_updates``                                77
``test_mc6_collapse_cover``                               38
``test_mc6_new_node``                                     37
``test_mc6_cover_before_retire``                          28
``test_mc6_reclaim``                                      61
``test_insert_above_deeper``                               6
``test_insert_above_random``                              25
``test_collapse_pages``                                   17
``test_path_delete_pages``                                22
``test_long_route_count``                                 16
``test_fallback_count``                                   12
``test_hidden_route_count``                               29
``test_pending_fallback_count``                           45
``test_route_count_random``                               47
``test_teardown_count``                                   22
``test_reset_first_cycle`` from a random start            11
``test_small_table`` from a random start                  41
``test_insert_above_random``, random start                28
``test_insert_above_deeper``, start state 3                7
``test_insert_above_deeper``, start state 11               7
``test_insert_above_deeper``, start state 19               7
``test_insert_above_deeper``, start state 29               9
``test_insert_above_deeper``, start state 41               7
``dv/unit/lpm6_update``                                   33            26
``dv/unit/lpm6_alloc``                                     6             3
``dv/unit/lpm6_merge``                                    15
``dv/unit/lpm6_lookup``                                    3
``dv/unit/lpm6_top``                                       5
build of the top-level model                                           395
build of the ``dv/unit/lpm6_update`` model                              61
build of the ``dv/unit/lpm6_alloc`` model                              174
total                                                   1335           988
==============================================  ============  ============

The run of the merge engine testbench from a random start state
(``unit.lpm6_merge_start``) is not in the table. Through its own target,
``make build/test/unit/lpm6_merge_start.log``, at a load of 7 to 10 on 8
cores, it took 12 CPU-seconds, as did the four-state run through its own
target.

3. Test Plan
============

Each scenario below has a name, the coverage runs that reach it and the cover
point that records it in the design's own signals. The tests named are IPv6
coverage runs that hit the point, at most three, the shortest first.
A top-level test is named by its function in ``test_lpm6.py``, a unit
testbench by its folder. Where a review row or a counterexample names a test
that is not a coverage run, that test is named in its own document.

3.1 Commands and status
-----------------------

The command scenarios below follow the two-beat format, validation and commit
rules of the interface specification (sections 5.1 to 5.5). The cover points
are in ``chn_update_chk``.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - C-1
     - Status ok is transferred.
     - ``test_queue_full``, ``test_init_registers``, ``test_command_errors``
     - ``chn_update_chk.c6_sts_ok``
   * - C-2
     - Status quota is transferred.
     - ``test_command_errors``, update path unit testbench
     - ``chn_update_chk.c6_sts_quota``
   * - C-3
     - Status full is transferred.
     - ``test_queue_full``, update path unit testbench,
       ``test_reset_mid_traffic``
     - ``chn_update_chk.c6_sts_full``
   * - C-4
     - Status malformed is transferred.
     - ``test_init_registers``, ``test_command_errors``, update path unit
       testbench
     - ``chn_update_chk.c6_sts_malformed``
   * - C-5
     - A two-beat frame is malformed for its opcode.
     - ``test_init_registers``, ``test_command_errors``, update path unit
       testbench
     - ``chn_update_chk.c6_malformed_opcode``
   * - C-6
     - A two-beat frame is malformed for a length above 128.
     - ``test_command_errors``, update path unit testbench
     - ``chn_update_chk.c6_malformed_len``
   * - C-7
     - A two-beat frame is malformed for a prefix bit set below the length.
     - ``test_command_errors``, update path unit testbench
     - ``chn_update_chk.c6_malformed_prefix``
   * - C-8
     - A two-beat frame is malformed for an absent or disabled VRF.
     - ``test_command_errors``, update path unit testbench
     - ``chn_update_chk.c6_malformed_vrf``
   * - C-9
     - A delete is malformed for a fallback not shorter than its length.
     - ``test_command_errors``, update path unit testbench
     - ``chn_update_chk.c6_malformed_fallback``
   * - C-10
     - A frame of one beat is answered malformed with the seq of that beat.
     - ``test_command_errors``, update path unit testbench
     - ``chn_update_chk.c6_frame_one_beat``,
       ``chn_update_chk.c6_malformed_frame``
   * - C-11
     - A frame of three or more beats is consumed to its last beat and
       answered malformed once.
     - ``test_command_errors``, update path unit testbench
     - ``chn_update_chk.c6_frame_long``, ``chn_update_chk.c6_malformed_frame``
   * - C-12
     - A well-formed command finds its VRF queue of 4 full and is refused full
       at once.
     - ``test_queue_full``, update path unit testbench
     - ``chn_update_chk.c6_full_vrf_queue``
   * - C-13
     - A /128 commits.
     - ``test_long_skip``, update path unit testbench,
       ``test_long_entry_steps``
     - ``chn_update_chk.c6_commit_host``

3.2 Delta buffer
----------------

The delta entry and fallback rules are those of the interface specification
(section 5.6). The cover points are in ``chn_delta_chk``.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - D-1
     - A decided command finds no delta entry for its VRF and is refused full.
     - update path unit testbench
     - ``chn_delta_chk.c6_full_delta``
   * - D-2
     - A delete takes its VRF's eighth reserved entry, which adds and modifies
       leave.
     - update path unit testbench, ``test_long_entry_steps``
     - ``chn_delta_chk.c6_delete_last_reserved``
   * - D-3
     - A command overwrites the pending entry of its key.
     - ``test_command_errors``, ``test_long_skip``, update path unit testbench
     - ``chn_delta_chk.c6_overwrite_pending``
   * - D-4
     - An entry in merge is shadowed by a later command on its key.
     - ``test_command_errors``, ``test_long_skip``, update path unit testbench
     - ``chn_delta_chk.c6_entry_shadowed``
   * - D-5
     - A commit rewrites the fallback of a pending delete (tombstone) inside
       its prefix.
     - ``test_command_errors``, update path unit testbench,
       ``test_long_entry_steps``
     - ``chn_delta_chk.c6_fallback_rewrite_pending``
   * - D-6
     - A commit rewrites the fallback of a delete that is being merged.
     - update path unit testbench, ``test_covering_route``
     - ``chn_delta_chk.c6_fallback_rewrite_frozen``
   * - D-7
     - A short entry is taken in the round between two steps of a long entry.
     - update path unit testbench, ``test_long_entry_steps``
     - ``chn_delta_chk.c6_take_in_round``

3.3 Backpressure
----------------

Every stream of the engine is held back in the scenarios below.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - B-1
     - A lookup request waits with ``lookup_req_ready`` low.
     - ``test_queue_full``, ``test_init_registers``, ``test_command_errors``
     - ``chn_fe_chk.c6_lookup_req_stalled``
   * - B-2
     - A port queue holds 8 requests.
     - ``test_queue_full``, ``test_init_registers``, ``test_command_errors``
     - ``chn_fe_chk.c6_port_queue_full``
   * - B-3
     - A port has queued requests and no result credit.
     - ``test_reset_mid_traffic``
     - ``chn_fe_chk.c6_credits_out``
   * - B-4
     - The merge engine takes a slot while every port is eligible.
     - ``test_queue_full``, ``test_init_registers``, ``test_command_errors``
     - ``chn_fe_chk.c6_merge_slot_saturated``
   * - B-5
     - ``cmd_tready`` is low while ``cmd_tvalid`` is high, because immediate
       answers wait for the status stream.
     - ``test_reset_status_held``
     - ``chn_update_chk.c6_cmd_stalled``
   * - B-6
     - A status waits with ``sts_tready`` low.
     - ``test_queue_full``, update path unit testbench,
       ``test_reset_status_held``
     - ``chn_update_chk.c6_sts_held``
   * - B-7
     - An APB read of a pool register waits with ``apb_pready`` low while the
       pool selection settles.
     - ``test_pool_query_wait``
     - ``chn_regs_chk.c6_apb_wait``
   * - B-8
     - An APB access ends with ``apb_pslverr``.
     - ``test_init_registers``
     - ``chn_regs_chk.c6_apb_error``

3.4 Merge cases
---------------

The cases are those of the walk and delete tables of the Chinle-LPM IPv6
Engine Microarchitecture (section 4.3). The cover points are in
``chn_lpm6_merge_chk``. Each walk case is recorded when its commit is pushed.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - W-1
     - The walk ends at the route node, which is rebuilt with the leaf rule.
     - ``test_command_errors``, ``test_reset_first_cycle``,
       ``test_long_entry_steps``
     - ``chn_lpm6_merge_chk.c_case_rebuild``
   * - W-2
     - The walk ends at a route or empty leaf above the route's stage: a new
       route node is built and its parent rebuilt with a pointer.
     - ``test_init_registers``, ``test_command_errors``, ``test_long_skip``
     - ``chn_lpm6_merge_chk.c_case_new``
   * - W-3
     - The walk ends at a chunk below the route's stage whose path agrees: a
       new route node is built above it.
     - ``test_covering_route``
     - ``chn_lpm6_merge_chk.c_case_above``
   * - W-4
     - The walk ends at a chunk whose path parts from the prefix: a branch
       node is inserted.
     - ``test_long_skip``
     - ``chn_lpm6_merge_chk.c_case_branch``
   * - W-5
     - A parent is rebuilt with a second pointer, because the new node parts
       from a sibling at the parent's own stage.
     - ``test_long_entry_steps``, ``test_reset_mid_traffic``
     - ``chn_lpm6_merge_chk.c_parent_second_pointer``
   * - W-6
     - A delete leaves the route node without a route or pointer, and the node
       is removed.
     - ``test_long_skip``, ``test_long_entry_steps``,
       ``test_stage15_dense_steps``
     - ``chn_lpm6_merge_chk.c_node_removed``
   * - W-7
     - A delete leaves the route node with one pointer, and the node collapses
       into its parent.
     - ``test_long_entry_steps``, ``test_covering_route``
     - ``chn_lpm6_merge_chk.c_node_collapsed``
   * - W-8
     - A parent left with one pointer after a removal collapses.
     - ``test_long_skip``
     - ``chn_lpm6_merge_chk.c_parent_collapsed``
   * - W-9
     - The cover of a node that gets a new parent is written with its commit.
     - ``test_long_skip``, ``test_long_entry_steps``, ``test_covering_route``
     - ``chn_lpm6_merge_chk.c_cover_new_parent``
   * - W-10
     - The covers of the nodes below the route are rewritten.
     - ``test_long_entry_steps``, ``test_covering_route``
     - ``chn_lpm6_merge_chk.c_cover_rewrite``
   * - W-11
     - A sparse chunk at stage 15 is rebuilt dense while lookups are in
       flight.
     - ``test_stage15_dense_steps``
     - ``chn_lpm6_merge_chk.c_sparse_to_dense_last``
   * - W-12
     - A dense chunk is rebuilt sparse while lookups are in flight.
     - ``test_stage15_dense_steps``
     - ``chn_lpm6_merge_chk.c_dense_to_sparse``
   * - W-13
     - The default route is merged by its own token.
     - ``test_command_errors``, ``test_reset_first_cycle``,
       ``test_reset_mid_traffic``
     - ``chn_lpm6_merge_chk.c_take_default``
   * - W-14
     - An entry of length 1 to 9 is taken for group steps.
     - ``test_long_entry_steps``
     - ``chn_lpm6_merge_chk.c_take_long``
   * - W-15
     - A step of a long entry ends and starts a round.
     - ``test_long_entry_steps``
     - ``chn_lpm6_merge_chk.c_step_round``
   * - W-16
     - A short entry is taken while a long entry is held.
     - ``test_long_entry_steps``
     - ``chn_lpm6_merge_chk.c_take_in_round``

3.5 Holds, quota and the merge reserve
--------------------------------------

The limits are those of the interface specification (section 7).

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - P-1
     - The memory check refuses a command for quota.
     - allocator unit testbench, ``test_command_errors``, update path unit
       testbench
     - ``chn_alloc_chk.c6_quota``, ``chn_update_chk.c6_quota_memory``
   * - P-2
     - The memory check answers full because the holds of pending entries
       exceed the maximum.
     - allocator unit testbench
     - ``chn_alloc_chk.c6_full_from_holds``
   * - P-3
     - The memory check answers full because the claims leave no free page in
       a pool.
     - allocator unit testbench, ``test_reset_mid_traffic``, update path unit
       testbench
     - ``chn_alloc_chk.c6_full_from_pool``, ``chn_update_chk.c6_full_memory``
   * - P-4
     - An allocation takes a whole page under its entry's hold.
     - allocator unit testbench, ``test_init_registers``,
       ``test_command_errors``
     - ``chn_alloc_chk.c6_hold_page``
   * - P-5
     - A retired entry releases the rest of its hold.
     - allocator unit testbench, ``test_init_registers``,
       ``test_command_errors``
     - ``chn_alloc_chk.c6_hold_release``
   * - P-6
     - The merge reserve is lent to a step.
     - allocator unit testbench, ``test_stage15_dense_steps``
     - ``chn_alloc_chk.c6_reserve_lend``,
       ``chn_lpm6_merge_chk.c_reserve_lent``
   * - P-7
     - A lent reserve page comes home.
     - allocator unit testbench, ``test_stage15_dense_steps``
     - ``chn_alloc_chk.c6_reserve_home``
   * - P-8
     - A segment placed in the reserve is copied back into the VRF's own
       pages.
     - none, listed in ``dv/known_issues.txt``
     - ``chn_lpm6_merge_chk.c_copy_back_segment``
   * - P-9
     - A chunk placed in the reserve is copied back into the VRF's own pages.
     - none, listed in ``dv/known_issues.txt``
     - ``chn_lpm6_merge_chk.c_copy_back_chunk``
   * - P-10
     - A freed block leaves the reclaim queue after its delay.
     - allocator unit testbench, ``test_command_errors``, ``test_long_skip``
     - ``chn_alloc_chk.c6_reclaim``
   * - P-11
     - A VRF's maximum is lowered below its usage.
     - allocator unit testbench
     - ``chn_alloc_chk.c6_max_below_usage``

3.6 Lookup paths
----------------

Path compression lets a pointer name a deeper stage, so a lookup passes
through the stages between, and each node compares the path above its byte
(Chinle-LPM IPv6 Engine Microarchitecture, section 2.2). The cover points are
in ``chn_chunk_chk``, summed over the fourteen chunk stages.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - L-1
     - A lookup passes through a stage with a pointer to a sparse chunk
       deeper.
     - ``test_command_errors``, ``test_long_skip``, ``test_long_entry_steps``
     - ``chn_chunk_chk.c6_pass_sparse``
   * - L-2
     - A lookup passes through a stage with a pointer to a dense chunk deeper.
     - ``test_stage15_dense_steps``
     - ``chn_chunk_chk.c6_pass_dense``
   * - L-3
     - A lookup misses the path of a sparse chunk.
     - ``test_command_errors``, ``test_long_skip``, ``test_long_entry_steps``
     - ``chn_chunk_chk.c6_path_miss_sparse``
   * - L-4
     - A lookup misses the path of a dense chunk.
     - ``test_stage15_dense_steps``
     - ``chn_chunk_chk.c6_path_miss_dense``

3.7 Reset points
----------------

The engine has one reset, ``rst_n``, so each reset alone is that reset. It is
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
     - ``test_reset_first_cycle``, ``test_reset_status_held``,
       ``test_reset_mid_traffic``
     - ``chn_fe_chk.c6_reset_mid_traffic``
   * - R-2
     - Reset while lookups are in the pipeline.
     - ``test_reset_first_cycle``, ``test_reset_status_held``,
       ``test_reset_mid_traffic``
     - ``chn_lpm6_top_chk.c_reset_in_flight``
   * - R-3
     - Reset while a command is being decided.
     - update path unit testbench, ``test_reset_status_held``,
       ``test_reset_mid_traffic``
     - ``chn_update_chk.c6_reset_mid_command``
   * - R-4
     - Reset while a status waits for ``sts_tready``.
     - ``test_reset_status_held``
     - ``chn_update_chk.c6_reset_status_held``
   * - R-5
     - Reset while the merge engine is busy.
     - ``test_reset_first_cycle``, ``test_reset_status_held``,
       ``test_reset_mid_traffic``
     - ``chn_lpm6_merge_chk.c_reset_mid_merge``
   * - R-6
     - A lookup is accepted in the first cycle of ``lookup_req_ready``.
     - ``test_reset_first_cycle``, ``test_reset_status_held``,
       ``test_reset_mid_traffic``
     - ``chn_fe_chk.c6_lookup_first_ready``
   * - R-7
     - A command transfers in the first cycle of ``cmd_tready``.
     - ``test_reset_first_cycle``
     - ``chn_update_chk.c6_cmd_first_ready``
   * - R-8
     - An APB access is held while the engine is in reset.
     - ``test_reset_first_cycle``, ``test_reset_status_held``
     - ``chn_regs_chk.c6_apb_held_in_reset``
   * - R-9
     - An APB access completes in the first cycle after reset.
     - ``test_reset_first_cycle``, ``test_reset_status_held``
     - ``chn_regs_chk.c6_apb_first_cycle``

3.8 Review findings
-------------------

Each finding of the Chinle-LPM IPv6 Engine Design Review Record is a scenario
below. Its cover point records the situation in which the fix acts, and the
failing case itself is checked by the assertions of the checkers and by the
test that the review record names. Findings LS-9, LS-11 and LS-15 have no
test in the review record and no cover point, and LS-14 is checked by an
assertion alone.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - V6-1
     - A node gets a new parent, by a branch insert above it or by a collapse,
       and its cover is written with the commit. The value of the cover is
       checked as section 4 describes.
     - ``test_long_skip``, ``test_long_entry_steps``, ``test_covering_route``
     - ``chn_lpm6_merge_chk.c_cover_new_parent``,
       ``chn_lpm6_merge_chk.c_case_branch``
   * - V6-2
     - A new node parts from a sibling at its parent's stage, and the parent
       is rebuilt with a second pointer.
     - ``test_long_entry_steps``, ``test_reset_mid_traffic``
     - ``chn_lpm6_merge_chk.c_parent_second_pointer``
   * - V6-3
     - Quota and full are decided at commit in pages, from holds and from the
       pool.
     - allocator unit testbench, ``test_command_errors``
     - ``chn_alloc_chk.c6_full_from_holds``, ``chn_alloc_chk.c6_quota``
   * - V6-4
     - A delete with the pools at their reserve borrows the reserve, which
       comes home.
     - allocator unit testbench, ``test_stage15_dense_steps``
     - ``chn_alloc_chk.c6_reserve_lend``, ``chn_alloc_chk.c6_reserve_home``
   * - LS-1
     - The memory check answers full from the pool's free pages against the
       claims of every VRF, unmet minimums included.
     - allocator unit testbench, ``test_reset_mid_traffic``
     - ``chn_alloc_chk.c6_full_from_pool``
   * - LS-2
     - A cover rewrite below the route is one write.
     - ``test_long_entry_steps``, ``test_covering_route``
     - ``chn_lpm6_merge_chk.c_cover_rewrite``
   * - LS-3
     - A delete or a step borrows the reserve and copies one node back.
     - none, listed in ``dv/known_issues.txt``
     - ``chn_lpm6_merge_chk.c_copy_back_segment``,
       ``chn_lpm6_merge_chk.c_copy_back_chunk``
   * - LS-4
     - An excess that comes from pending holds is answered full, not quota.
     - allocator unit testbench
     - ``chn_alloc_chk.c6_full_from_holds``
   * - LS-5
     - A port without credits holds its requests.
     - ``test_reset_mid_traffic``
     - ``chn_fe_chk.c6_credits_out``
   * - LS-6
     - An entry commits while another is in merge.
     - ``test_command_errors``, ``test_long_skip``, update path unit testbench
     - ``chn_delta_chk.c6_entry_shadowed``
   * - LS-7
     - A lent reserve page counts as free in the memory check.
     - allocator unit testbench, ``test_stage15_dense_steps``
     - ``chn_alloc_chk.c6_reserve_lend``
   * - LS-8
     - A delete takes its VRF's eighth reserved entry, which adds leave.
     - update path unit testbench, ``test_long_entry_steps``
     - ``chn_delta_chk.c6_delete_last_reserved``
   * - LS-9
     - VRF_ROUTES holds 18 bits.
     - none
     - none
   * - LS-10
     - A command on a key in merge takes a new entry, and one on a pending key
       overwrites it.
     - ``test_command_errors``, ``test_long_skip``, update path unit testbench
     - ``chn_delta_chk.c6_entry_shadowed``,
       ``chn_delta_chk.c6_overwrite_pending``
   * - LS-11
     - A queued command whose VRF is disabled before its decision commits when
       answered ok.
     - none
     - none
   * - LS-12
     - A lent page comes home after the step's frees.
     - allocator unit testbench, ``test_stage15_dense_steps``
     - ``chn_alloc_chk.c6_reserve_home``
   * - LS-13
     - A command arrives with 4 commands of its VRF unanswered.
     - ``test_queue_full``, update path unit testbench
     - ``chn_update_chk.c6_full_vrf_queue``
   * - LS-14
     - DELTA_OCC counts an entry from its decision.
     - the delta buffer checker's count assertion, in every run
     - none
   * - LS-15
     - The pool registers read their reset values during initialization.
     - none
     - none

3.9 Model-check counterexamples
-------------------------------

Each counterexample of the Chinle-LPM IPv6 Engine Model Checking document
(section 6) is replayed by the top-level test listed there (section 7). The
table below gives the cover point that records the shape each one needs.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - MC6-1
     - lpm6_late_cover: a node collapses to level 1 and its cover is written
       on the commit's token.
     - ``test_long_entry_steps``, ``test_covering_route``, ``test_long_skip``
     - ``chn_lpm6_merge_chk.c_node_collapsed``,
       ``chn_lpm6_merge_chk.c_cover_new_parent``
   * - MC6-2
     - lpm6_early_commit: a new node's blocks are written before the commit
       that makes them reachable.
     - ``test_init_registers``, ``test_command_errors``, ``test_long_skip``
     - ``chn_lpm6_merge_chk.c_case_new``
   * - MC6-3
     - lpm6_early_retire: a route added above an existing node retires only
       after its cover writes.
     - ``test_covering_route``, ``test_long_entry_steps``
     - ``chn_lpm6_merge_chk.c_case_above``,
       ``chn_lpm6_merge_chk.c_cover_rewrite``
   * - MC6-4
     - lpm6_short_reclaim: a replaced block returns to its pool after the
       reclaim delay.
     - allocator unit testbench, ``test_command_errors``, ``test_long_skip``
     - ``chn_alloc_chk.c6_reclaim``

3.10 Merge results, pages and counts
------------------------------------

The scenarios below check three rules of the interface specification where
merges meet: results never change while a route node is inserted above a
deeper node (sections 4.2 and 8), every page returns to its pool once a VRF
has no route left (section 7.5), and VRF_ROUTES counts the routes present
(section 9.2). Their tests run in ``make test`` only, and every result,
register read and page count is compared with the reference model. The
cover point column names the point that records the shape, which the
coverage runs of section 2.1 reach without these tests.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - M-1
     - A /43 is committed right behind a /103 below it, so its route node is
       built above the /103's node, with every port looking up the /43 and
       the addresses that leave the /103's path at each bit. The test also
       runs from each random start state of ``COCOTB_START_STATES``.
     - ``test_insert_above_deeper``
     - ``chn_lpm6_merge_chk.c_case_above``
   * - M-2
     - Shallow routes (/43, /46, /76, /11, /32) are committed above deeper
       routes of random lengths, together with other routes of their groups,
       on a fixed seed. Every route is then deleted in a random order, and
       every pool is checked against its reset value. The test also runs
       from a random start state.
     - ``test_insert_above_random``
     - ``chn_lpm6_merge_chk.c_case_above``
   * - M-3
     - A /48 held only as the cover of a /100's node is deleted before and
       after the /100, alone and above a branch node, and every pool is
       checked against its reset value after each order.
     - ``test_collapse_pages``
     - ``chn_lpm6_merge_chk.c_node_collapsed``
   * - M-4
     - Routes at eight stage boundaries of one path are added and deleted in
       random orders on a fixed seed, with the same pool check.
     - ``test_path_delete_pages``
     - ``chn_lpm6_merge_chk.c_node_removed``
   * - M-5
     - A level-1 route inside a /9 or a /6 is deleted, back to that route,
       100 to 300 cycles after the long route commits, while its group steps
       are under way. VRF_ROUTES is read after each delete and after the long
       route is deleted. Every pool is checked against its reset value at
       the end.
     - ``test_long_route_count``
     - ``chn_lpm6_merge_chk.c_take_in_round``
   * - M-6
     - A delete is left pending while a route above it in the same stage
       commits, so the delete's fallback is written before that route merges,
       and VRF_ROUTES is read. Every pool is checked against its reset value
       at the end.
     - ``test_fallback_count``
     - ``chn_delta_chk.c6_fallback_rewrite_pending``
   * - M-7
     - A route whose every position is held by longer routes of its own
       stage is added before or after them, given a new next hop by an add
       or a modify, and deleted, and the longer routes are deleted after it.
       The shapes are a /14 under four /16s, a /5 under both /6s, a /20, a
       /44 and a /100 under both halves, a /50 under four /52s and a /127
       under both /128s. VRF_ROUTES is read after each step, and every pool
       is checked against its reset value at the end.
     - ``test_hidden_route_count``
     - none
   * - M-8
     - A delete is left pending behind a far /128 while the route above it
       commits, for seven pairs of lengths within one stage and across
       stages, one of them at fixed addresses. In further rounds the CPU
       names a pending add as the delete's fallback, with and without a
       delete of that add right behind it, and with and without a delta
       entry freed in between. Every round starts from reset, reads
       VRF_ROUTES after each burst and checks every pool against its reset
       value at its end.
     - ``test_pending_fallback_count``
     - ``chn_delta_chk.c6_fallback_rewrite_pending``
   * - M-9
     - Two fixed seeds each send 70 random adds, modifies and deletes in
       bursts of 2 to 8, on the prefixes of four small regions and their
       siblings, from lengths 7 to 12 in the level-1 stage to stage tops and
       interiors down to /128. Each delete carries the fallback of the
       interface specification (section 5.2) from the model's table when it
       is sent. VRF_ROUTES is read each time DELTA_OCC has been waited down
       to 0, after about 70 % of the bursts, and after every eighth delete
       of the final removal. Every pool is then checked against its reset
       value.
     - ``test_route_count_random``
     - none
   * - M-10
     - A /15 under both /16s and a /31 under both /32s, each alone and under
       a /14 or a /30 that merged first, are deleted in one burst behind a
       far /128. The halves' deletes go ahead of the covered route's delete,
       so no delete waits for a status. In further rounds the covered route
       is added again behind its own delete, which overwrites the pending
       delete. Last, a /29 and then a /25 are added above the node of a /48
       under a /12 and a /10, one at a time, and every route is deleted.
       VRF_ROUTES is read each time the buffer drains, and every pool is
       checked against its reset value at the end.
     - ``test_teardown_count``
     - none

4. Cover of a Node With a New Parent
====================================

Finding V6-1 of the design review is a wrong cover value on a node that gets a
new parent. The merge engine's checker asserts only where that cover goes: a
commit that changes a node's parent pushes the cover word in the same cycle,
to a later RAM, while no token is in flight, so one token performs both, and
the word goes to the cover RAM of the child's stage at the child's address.
It cannot read the cover RAMs, so it does not check the value written.

The value is checked by the merge engine testbench (``dv/unit/lpm6_merge``).
After every entry it walks the model RAMs from every group word and compares
the cover of every reachable chunk with the longest route of its parent's
stage over the chunk's path, taken from its reference route list. This is the
check of V6-1. It holds for every cover in the trie after every entry, not
only for the one written with a commit, so it also catches a cover that the
cover pass below the route rewrites wrongly later. A bound checker with a
shadow of the fourteen cover RAMs, fed from their write ports, would check
only the paired write against the leaf of the new parent, and it would need a
second copy of the leaf RAMs and of the pointer decode to find that leaf.

The testbench check does not run in the top-level tests. There a wrong cover
shows only when a lookup reads it, so ``test_review_v6_1`` runs lookups at
full rate through every commit of both failing sequences, and
``test_mc6_collapse_cover`` through a collapse, each against the reference
model.

