======================================
Chinle ECMP Resolver Verification Plan
======================================

1. Approach
===========

The ECMP resolver is verified against one transaction-level reference model,
``dv/model/chn_ecmp_model``. The model holds the group and bucket tables, the
rebalance rule of the Chinle ECMP Resolver Interface Specification (section
6), the buddy allocation of its section 7 and the registers of its section 8.
It was written from the specification and not from the RTL, and every
expected result, status and register value of the top-level tests comes from
it. The model's own checks run in ``make test``.

The methods below are used together.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Method
     - What it checks
     - Where
   * - Top-level suite
     - Every lookup result at the fixed latency, every status, every bucket
       after a rebalance and every register read against the model, with
       backpressure on every stream, resets in mid-command and random start
       states.
     - ``dv/cocotb``, test lists ``dv/cocotb/tests_ecmp*.mk``
   * - Unit testbench
     - The maintenance engine on its own ports against a reference of its
       own, which fails on any write of a refused command, and the DESTROY
       time.
     - ``dv/unit/ecmp_maint``
   * - Bound checkers
     - Stream, queue and access handshakes, the rebalance targets and counts,
       region drain, and the cover points of section 3. They are bound in
       every simulation.
     - ``rtl/chk/chn_ecmp_*``
   * - Proofs
     - Bounded proofs of the command order and of region ownership and drain.
     - ``formal/ecmp``
   * - Mutants
     - 15 one-line faults in the resolver RTL, each applied to a copy and run
       against the test named in its row.
     - ``dv/mutants/mutants.tsv``
   * - Coverage
     - Line and branch coverage of the RTL and the cover points of the
       checkers.
     - ``make coverage``

2. Coverage
===========

The coverage runs, the goals and the waiver rules are those of the Chinle-LPM
Verification Plan (section 2). For the resolver, the coverage runs are every
test of ``COCOTB_TESTS_ecmp`` except those in ``COVERAGE_SKIP_ecmp``, and the
maintenance engine testbench. A cover point counts only if one of these runs
hits it.

3. Test Plan
============

Each scenario below has a name, the coverage runs that reach it and the cover
point that records it in the design's own signals. The tests named are
coverage runs that hit the point, the most directed first and at most three.
The top-level tests named are those of the resolver's own suite.

3.1 Commands and status
-----------------------

The command scenarios below follow the validation and refusal rules of the
interface specification (section 5.3), in the order of its refusal table. The
cover points are in ``chn_ecmp_maint_chk``.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - C-1
     - CREATE succeeds.
     - ``test_destroy_create_reuse``, ``test_cover_table_full``,
       ``test_remove_one_bucket_members``
     - ``chn_ecmp_maint_chk.c_create_ok``
   * - C-2
     - CREATE is refused exists.
     - ``test_command_errors``, ``test_status_backpressure``, maintenance
       engine unit testbench
     - ``chn_ecmp_maint_chk.c_create_exists``
   * - C-3
     - CREATE is refused full, because no free region holds the group.
     - ``test_cover_table_full``
     - ``chn_ecmp_maint_chk.c_create_full``
   * - C-4
     - DESTROY succeeds.
     - ``test_destroy_create_reuse``, ``test_cover_table_full``,
       ``test_queue_full``
     - ``chn_ecmp_maint_chk.c_destroy_ok``
   * - C-5
     - DESTROY is refused absent.
     - ``test_command_errors``, ``test_queue_full``, maintenance engine unit
       testbench
     - ``chn_ecmp_maint_chk.c_destroy_absent``
   * - C-6
     - ADD succeeds.
     - ``test_resilience``, ``test_remove_one_bucket_members``,
       ``test_share_setting``
     - ``chn_ecmp_maint_chk.c_add_ok``
   * - C-7
     - ADD is refused absent, because the group is absent.
     - ``test_command_errors``, ``test_status_backpressure``, maintenance
       engine unit testbench
     - ``chn_ecmp_maint_chk.c_add_group_absent``
   * - C-8
     - ADD is refused exists, because the member is in the group.
     - ``test_refusals_leave_buckets``, maintenance engine unit testbench,
       ``test_command_errors``
     - ``chn_ecmp_maint_chk.c_add_member_exists``
   * - C-9
     - ADD is refused limit, because the group has 64 members.
     - ``test_remove_one_bucket_members``, ``test_command_errors``,
       maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_add_limit``
   * - C-10
     - REMOVE succeeds.
     - ``test_resilience``, ``test_remove_one_bucket_members``,
       ``test_share_setting``
     - ``chn_ecmp_maint_chk.c_remove_ok``
   * - C-11
     - REMOVE is refused absent, because the group is absent.
     - ``test_command_errors``, ``test_status_backpressure``, maintenance
       engine unit testbench
     - ``chn_ecmp_maint_chk.c_remove_group_absent``
   * - C-12
     - REMOVE is refused absent, because the member is not in the group.
     - ``test_refusals_leave_buckets``, ``test_status_backpressure``,
       maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_remove_member_absent``
   * - C-13
     - REPLACE succeeds.
     - ``test_resilience``, ``test_lookups_full_rate``,
       ``test_status_backpressure``
     - ``chn_ecmp_maint_chk.c_replace_ok``
   * - C-14
     - REPLACE is refused absent, because the group is absent.
     - ``test_command_errors``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_replace_group_absent``
   * - C-15
     - REPLACE is refused absent, because the member is not in the group.
     - ``test_refusals_leave_buckets``, maintenance engine unit testbench,
       ``test_command_errors``
     - ``chn_ecmp_maint_chk.c_replace_member_absent``
   * - C-16
     - REPLACE is refused exists, because the new member is in the group.
     - ``test_refusals_leave_buckets``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_replace_new_exists``
   * - C-17
     - Status malformed is returned.
     - ``test_command_errors``, maintenance engine unit testbench,
       ``test_init_registers``
     - ``chn_ecmp_maint_chk.c_malformed_status``
   * - C-18
     - Malformed for its opcode.
     - ``test_command_errors``, maintenance engine unit testbench,
       ``test_init_registers``
     - ``chn_ecmp_maint_chk.c_malformed_opcode``
   * - C-19
     - Malformed for a reserved bit.
     - ``test_command_errors``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_malformed_reserved``
   * - C-20
     - Malformed for a field that its opcode does not use.
     - ``test_command_errors``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_malformed_unused``
   * - C-21
     - Malformed for a group of 1,024 or more.
     - ``test_command_errors``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_malformed_group``
   * - C-22
     - Malformed for a CREATE size that is not a power of two from 64 to
       4,096.
     - ``test_command_errors``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_malformed_buckets``
   * - C-23
     - Malformed for a member that names a group.
     - ``test_command_errors``, maintenance engine unit testbench,
       ``test_init_registers``
     - ``chn_ecmp_maint_chk.c_malformed_member``
   * - C-24
     - Malformed for a frame of more than one beat.
     - ``test_command_errors``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_malformed_frame``

3.2 Rebalance
-------------

The rebalance cases below follow the interface specification (sections 6 and
7). The cover points are in ``chn_ecmp_maint_chk``.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - E-1
     - REMOVE from a group of 64 members.
     - ``test_remove_one_bucket_members``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_remove_split``
   * - E-2
     - REMOVE of the last member leaves the group empty.
     - ``test_resilience``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_remove_last``
   * - E-3
     - A destroyed group's region is freed after the lookups that read it
       drain.
     - ``test_destroy_create_reuse``, ``test_cover_table_full``,
       ``test_queue_full``
     - ``chn_ecmp_maint_chk.c_region_free``

3.3 Backpressure and queues
---------------------------

Every stream of the resolver is held back in the scenarios below.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - B-1
     - A lookup request waits with ``lookup_req_ready`` low.
     - ``test_fairness``, ``test_remove_one_bucket_members``,
       ``test_share_setting``
     - ``chn_ecmp_fe_chk.c_lookup_req_stalled``
   * - B-2
     - A port queue holds 8 requests.
     - ``test_fairness``, ``test_remove_one_bucket_members``,
       ``test_share_setting``
     - ``chn_ecmp_fe_chk.c_port_queue_full``
   * - B-3
     - A port has queued requests and no result credit.
     - ``test_reset_mid_command``, ``test_lookups_full_rate``
     - ``chn_ecmp_fe_chk.c_credits_out``
   * - B-4
     - The engine takes a slot while every port is eligible.
     - ``test_share_setting``, ``test_destroy_create_reuse``,
       ``test_refusals_leave_buckets``
     - ``chn_ecmp_fe_chk.c_maint_slot_saturated``
   * - B-5
     - Every port is eligible with unequal weights.
     - ``test_fairness``, ``test_reset_mid_command``
     - ``chn_ecmp_fe_chk.c_weighted_saturated``
   * - B-6
     - ``cmd_tready`` is low while ``cmd_tvalid`` is high, with 8 commands in
       the queue.
     - ``test_queue_full``, ``test_status_backpressure``, maintenance engine
       unit testbench
     - ``chn_ecmp_maint_chk.c_cmd_queue_full``
   * - B-7
     - A status waits with ``sts_tready`` low.
     - ``test_status_backpressure``, ``test_cover_table_full``,
       ``test_queue_full``
     - ``chn_ecmp_maint_chk.c_sts_held``
   * - B-8
     - An APB access ends with ``apb_pslverr``.
     - ``test_init_registers``
     - ``chn_ecmp_regs_chk.c_apb_error``

3.4 Lookups
-----------

The lookup outcomes below follow the result rule of the interface
specification (section 4.2).

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - P-1
     - A group next hop resolves to a member.
     - ``test_lookups_full_rate``, ``test_remove_one_bucket_members``,
       ``test_share_setting``
     - ``chn_ecmp_pipe_chk.c_resolved``
   * - P-2
     - A group next hop finds its group absent or empty.
     - ``test_lookups_full_rate``, ``test_resilience``,
       ``test_destroy_create_reuse``
     - ``chn_ecmp_pipe_chk.c_unresolved``
   * - P-3
     - A next hop outside the groups passes through.
     - ``test_lookups_full_rate``, ``test_share_setting``,
       ``test_destroy_create_reuse``
     - ``chn_ecmp_pipe_chk.c_not_group``

3.5 Reset points
----------------

The resolver has one reset, ``rst_n``. It is applied at the points below, and
a request is offered in the first cycle in which each port can take it. An APB
access can wait only while the block is in reset.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - R-1
     - Reset while requests wait in a port queue.
     - ``test_reset_mid_command``, ``test_reset_first_cycle``
     - ``chn_ecmp_fe_chk.c_reset_mid_traffic``
   * - R-2
     - Reset while a command executes.
     - ``test_reset_mid_command``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_reset_mid_command``
   * - R-3
     - Reset while a status waits for ``sts_tready``.
     - ``test_cover_table_full``
     - ``chn_ecmp_maint_chk.c_reset_status_held``
   * - R-4
     - A lookup is accepted in the first cycle of ``lookup_req_ready``.
     - ``test_reset_first_cycle``, ``test_reset_mid_command``
     - ``chn_ecmp_fe_chk.c_lookup_first_ready``
   * - R-5
     - A command transfers in the first cycle of ``cmd_tready``.
     - ``test_reset_first_cycle``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_cmd_first_ready``
   * - R-6
     - An APB access is held while the block is in reset.
     - ``test_reset_first_cycle``, ``test_reset_mid_command``
     - ``chn_ecmp_regs_chk.c_apb_held_in_reset``
   * - R-7
     - An APB access completes in the first cycle after reset.
     - ``test_init_registers``
     - ``chn_ecmp_regs_chk.c_apb_first_cycle``

3.6 Review findings
-------------------

Each finding of the Chinle ECMP Resolver Design Review Record is a scenario
below. Its cover point records the situation in which the fix acts, and the
failing case itself is checked by the assertions of the checkers and by the
test that the review record names.

.. list-table::
   :header-rows: 1
   :widths: 8 44 28 20

   * - Name
     - Scenario
     - Tests
     - Cover point
   * - EC-1
     - REMOVE of the member seen first in a group of 64 one-bucket members.
     - ``test_remove_one_bucket_members``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_remove_split``
   * - EC-2
     - REPLACE onto a member, ADD of a member and REMOVE of an absent member
       leave the buckets unchanged.
     - ``test_refusals_leave_buckets``, ``test_status_backpressure``,
       maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_replace_new_exists``,
       ``chn_ecmp_maint_chk.c_add_member_exists``,
       ``chn_ecmp_maint_chk.c_remove_member_absent``
   * - EC-3
     - The bucket table holds 65,536 buckets before CREATE is refused full.
     - ``test_cover_table_full``
     - ``chn_ecmp_maint_chk.c_create_full``
   * - ES-1
     - CREATE after DESTROY takes the freed region.
     - ``test_destroy_create_reuse``, ``test_cover_table_full``,
       ``test_remove_one_bucket_members``
     - ``chn_ecmp_maint_chk.c_region_free``,
       ``chn_ecmp_maint_chk.c_create_ok``
   * - ES-2
     - Saturated ports of unequal weights share the slots by passes.
     - ``test_fairness``, ``test_reset_mid_command``
     - ``chn_ecmp_fe_chk.c_weighted_saturated``
   * - ES-3
     - A queued request waits for a credit and is counted when it issues.
     - ``test_lookups_full_rate``, ``test_reset_mid_command``
     - ``chn_ecmp_fe_chk.c_credits_out``
   * - ES-4
     - The queue of 8 holds the command that executes or holds its status.
     - ``test_queue_full``, ``test_status_backpressure``, maintenance engine
       unit testbench
     - ``chn_ecmp_maint_chk.c_cmd_queue_full``
   * - ES-5
     - An APB access is held while the core is in reset.
     - ``test_reset_first_cycle``, ``test_reset_mid_command``
     - ``chn_ecmp_regs_chk.c_apb_held_in_reset``
   * - ES-6
     - REMOVE lowers the count of the removed member with every bucket it
       gives up.
     - ``test_remove_one_bucket_members``, ``test_share_setting``,
       ``test_resilience``
     - ``chn_ecmp_maint_chk.c_remove_ok``
   * - ES-7
     - A frame of several beats is answered once, early.
     - ``test_command_errors``, maintenance engine unit testbench
     - ``chn_ecmp_maint_chk.c_malformed_frame``

4. Unit Testbench
=================

4.1 Timing
----------

The maintenance engine testbench gives the same stimulus, cycle for cycle, on
the simulator and on Verilator, so that its checks and its coverage run agree.
It keeps three rules for that purpose.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Reason
   * - One clocked process drives the command stream, and the cases only
       queue beats for it.
     - No signal is assigned twice in one time step.
   * - Clocked processes act on the rising edge. The cases act on the
       falling edge, after the statuses of that edge are judged.
     - No case changes a setting at the edge on which a clocked process reads
       it, and the cases read the reference after every status has been
       applied to it.
   * - Every process draws its random numbers from a generator of its own,
       seeded from ``+seed=N``, which ``make test`` and ``make coverage``
       take from ``SEED`` (1 by default).
     - The numbers depend neither on the simulator nor on the order in which
       it runs the processes of one edge.

``+trace=FILE`` writes one line a cycle with the stream handshakes, the table
accesses and their returns, and the engine's state. Two runs with the same
seed can be compared with ``diff`` after unknown bits are read as 0.

4.2 Earlier Fault
-----------------

An earlier version of the testbench passed on the simulator and failed on
Verilator, where commands were never answered, the queue-full case saw one
command taken and refusals were never given. The engine was not at fault. The
testbench sent each beat from a task that raised ``cmd_tvalid``, waited for
the transfer, lowered it and, for a following beat, raised it again in the
same time step. Verilator 5.052 keeps the first of two nonblocking assignments
that a process with event controls makes to one variable in one time step, so
the following beat was dropped while the task took it as sent. A dropped last
beat left the engine and the monitor inside a frame, which no later command
closed. That version also drew its stimulus with ``$urandom``, whose numbers
differ between simulators, changed settings at the rising edge that the
clocked processes read, and let the status judge and the cases meet at the
falling edge in an undefined order.

5. Runs and Processor Time
==========================

The resolver's checks run under the make targets below, with the runs of the
Chinle-LPM Verification Plan (section 4). The top-level suite runs on the
simulator in ``make test`` and again on Verilator in ``make coverage``, less
the runs named in ``COVERAGE_SKIP_ecmp``. Its coverage model takes the
Verilator runtime compiled for the lpm4 model, and the maintenance engine
testbench takes the one compiled for the first unit testbench.

The processor times below are user plus system time. The figures marked CI
come from the last full ``.ci/run`` on a quiet 8-core machine, summed by
``make cpu-report``. The proofs were timed alone with ``make formal``'s job
files on the shared 8-core machine while other jobs loaded it, three side by
side.

.. list-table::
   :header-rows: 1
   :widths: 18 50 12 20

   * - Target
     - Runs
     - Count
     - CPU minutes
   * - ``test``
     - top-level suite
     - 17
     - 3.7 (CI)
   * - ``formal``
     - command order proof, depth 35 after initialization
     - 1
     - 6.0 (360 s)
   * - ``formal``
     - region allocator proof, depth 48 from reset
     - 1
     - 4.2 (255 s)
   * - ``mutants``
     - 15 rows, each against the test of its row; row 43 runs
       ``test_cover_table_full``, which catches it sooner than
       ``test_every_group_live``
     - 15
     - not measured whole
