==========================
Chinle-LPM Model Checking
==========================

1. Models
=========

The ordering rules between commits, merges, retirement, reclaim and in-flight
lookups are checked by two Murphi models, which the rumur model checker turns
into C verifiers. The protocol model works at the level of messages between
the update processor, the delta buffer and the merge engine. The pipeline
model works cycle by cycle on the lookup pipeline, the merge tokens and the
allocator's reclaim. Both models are written from the Chinle-LPM
Microarchitecture (sections 2, 3, 6 and 7) and the Chinle-LPM Interface
Specification, not from the RTL.

Each rule that the models forced is a constant of its model. A run with the
constant set to false must report the counterexample that led to the rule, so
the models are shown to see each fault they guard against.

1.1 Protocol Model
------------------

The protocol model holds one VRF on a 3-bit address space, and groups are
address bits [2:1]. Each run picks three keys from the catalogue below, so
that every pair of its keys collides. The model's lengths stand for the level
boundaries of the real trie, and the right-hand column gives the prefix used
for the same role in the top-level tests of section 7.

.. table::

   =====  ========  ===================================================  ===============
   Id     Key       Place in the trie                                    Test prefix
   =====  ========  ===================================================  ===============
   0      000/0     Default register, one DEF write per merge            0.0.0.0/0
   1      000/1     Level 1, groups 0 and 1, a long entry                8.0.0.0/5
   2      000/2     Level 1, group 0                                     8.10.0.0/16
   3      000/3     Level 2 chunk below group 0, with a cover            8.1.5.0/24
   4      010/3     Level 2 chunk below group 1, with a cover            15.225.5.0/24
   5      010/2     Level 1, group 1                                     15.202.0.0/16
   6      100/1     Level 1, groups 2 and 3, a second long entry         40.0.0.0/5
   =====  ========  ===================================================  ===============

Commands are adds (one of two next hops) and deletes of routes the CPU has.
A delete names as its fallback the longest route that the CPU has had
acknowledged and that covers it, the default route included. A commit
decision locks its target or reserved entry, the status transfer may come at
any later step, and the delta write follows as a separate step. Between the
decision and the write the merge engine can act.

Delta entries are free, reserved, pending or frozen, and carry the lock and
shadow marks of the interface specification. The write applies the shadow
mark and the fallback rewrites on the buffer as it stands at the write. The
delta buffer registers a hand-off offer, and the merge engine takes the
offered entry in a later step. The engine latches the entry's route and
fallback at the take.

A short entry is merged whole. It makes one commit per step: each group word
of its run, then the cover of each chunk below it, or one chunk commit, or
one DEF write, and retires after its last commit. Chunk creation below a
ROUTE or EMPTY leaf and chunk removal follow the Chinle-LPM
Microarchitecture, section 6.3.

A long entry (key 1 or 6) is held in a context of its own and merged one
group per step. A step commits the group word and then the cover of the chunk
below it, and no entry is taken until the step ends. When groups remain, the
end of the step starts a round. The round's snapshot holds the entries that
are then pending, visible and short, and the hand-off offers only snapshot
entries that can still be taken. Once none can, the round ends and the
engine resumes the long entry at the next group, reading the group word and
the cover from the trie. While a long entry is held no other long entry is
offered. When the long entry retires after its last step, a round starts in
the same way before any other entry is taken. The long entry walks its groups
upwards, or downwards in the runs that set WALK_DOWN, because the
specification leaves the order free.

A lookup is evaluated in every state for every address. It walks the trie,
takes the longest visible delta match and resolves by the rule of the
Chinle-LPM Interface Specification (section 4.2). Treating a lookup as one atomic step at its
acceptance is exact because every trie write travels on a merge token and
the delta compare sees the buffer of cycle 1. The pipeline model checks that
claim cycle by cycle.

Any message that arrives in a state that does not expect it stops the run
with an error. A delta write to an entry that is no longer pending or
reserved, a take of an entry that is locked or not pending, and a retirement
of an entry that is not frozen are all errors.

The model counts, for every pending short entry that could be taken, the long
steps that start after its last delta write, and stops with an error at the
second. A step that starts while the entry is locked, or waits behind its
frozen twin, is not counted, because the CPU can hold its status for any
time. The model also counts the short entries taken since the last long step
and stops with an error when a round takes more than the two other entries
the buffer can hold.

1.2 Pipeline Model
------------------

The pipeline model holds one route key in a trie of three RAMs, read in
fixed stages after the accept cycle as in the real pipeline. Stage 1 reads
the commit word R1 and makes the delta compare. Stage 2 reads the chunk pool
at the address from R1. Stage 3 reads one word of a two-word leaf block at
the address from the chunk and resolves. Each cycle the front end grants a
lookup (with either leaf word), a merge token or nothing, so every mix of
lookups and tokens is covered.

A merge takes a visible, unlocked pending entry and allocates a chunk and a
leaf block from their pools. It then queues the chunk write and the two leaf
word writes, and queues the commit of R1 once those have been popped. Each
RAM has its own request queue, and a token pops the head of a queue when it
reaches that RAM's stage. In the cycle the token carrying the commit is
granted, the engine retires the entry and frees the replaced chunk and leaf
block. A freed block returns to its pool RECLAIM_DELAY cycles after the free.
The engine stalls while no free block is available.

The update processor side keeps the timing of the interface specification.
A decision locks its target, the status transfer may be held off for any
number of cycles, and the delta write lands one cycle after the transfer.
A lookup accepted in the transfer cycle must return the old route and a
lookup accepted one cycle later the new one (COMMIT_DELAY = 1).

2. Properties
=============

The table below lists the properties each model checks. Liveness is checked
as "from every reachable state a drained state can be reached", which rules
out deadlock and a merge that never retires.

.. table::

   ========  ===========================================================================
   Model     Property
   ========  ===========================================================================
   Protocol  Every lookup, in every state and at every address, equals the longest
             match over the routes committed before its acceptance.
   Protocol  At most one visible entry per key.
   Protocol  Every frozen entry is held by exactly one merge context, the short or
             the long one, so a second long entry never replaces a held one.
   Protocol  No unexpected message (see section 1.1).
   Protocol  A short entry that can be taken is passed by at most one long step
             after its last delta write.
   Protocol  A held long entry takes a step after at most one round of short
             entries.
   Protocol  Once the buffer has drained, the trie holds exactly the committed routes,
             covers included, so no update is lost.
   Protocol  The buffer can always drain.
   Pipeline  Every lookup result, from the delta buffer or from the trie, equals the
             route committed before its acceptance, and no lookup reads a word that
             was never written.
   Pipeline  No token writes a block that an in-flight lookup has still to read.
   Pipeline  No block returns to its pool while an in-flight lookup has still to read it.
   Pipeline  At most one visible entry, and the drained trie holds the committed route.
   Pipeline  Lookups see successive commands on the key in commit order, because each
             result is checked against the latest command committed before acceptance.
   Pipeline  The buffer can always drain.
   ========  ===========================================================================

3. Sizes and Omissions
======================

Each run must finish within five minutes. The table below gives the sizes of
the runs. Every protocol run has two next hops and three delta entries, which
is the smallest buffer that holds a suspended long entry, its shadowing
successor and one short entry.

.. table::

   =================  ============================================================
   Run                Size
   =================  ============================================================
   protocol_default   Keys 0, 1 and 3, the long entry merged whole
   protocol_levels    Keys 1, 2 and 3, the long entry merged whole
   protocol_chunks    Keys 1, 3 and 4, group steps walked upwards
   protocol_ahead     Keys 1, 4 and 5, group steps walked upwards
   protocol_passed    Keys 1, 4 and 5, group steps walked downwards
   protocol_two_long  Keys 1, 4 and 6, group steps walked upwards
   pipeline           Three chunk blocks, three leaf blocks of two words, three
                      route values, two delta entries, RECLAIM_DELAY = 3
   pipeline_reuse     As pipeline, with RECLAIM_DELAY = 1 and the free check off
   =================  ============================================================

The first two runs check the commit protocol. They merge the /1 whole, as the
first build did, because their properties do not depend on the steps and the
steps would take them over five minutes. The four step runs take an offered
entry in the step that offers it and make the delta write in the step of the
status transfer, which halves their state space. The registered offer, its
withdrawal and the late delta write are checked by the first two runs.

The step runs cover the cases where requests meet a suspended long entry. A
short add creates a chunk, and a short delete removes one, in a group that the
long entry has passed (key 3 in protocol_chunks, key 4 in protocol_passed) and
in one it has not reached (key 4 in protocol_chunks and protocol_ahead). A
short level-1 entry changes a group on either side (key 5). A delete of a
chunk route or a /2 takes the long route as its fallback, and a command on the
long key while it is suspended shadows it. protocol_two_long adds a second
long key.

The models leave out the following, which are covered by unit and top-level
tests instead:

* More than one VRF. VRFs share no routes, so they meet only in the delta
  entry pool and the round robin, which change timing and not ordering.
* Sibling prefixes and the interval join rule of the table format.
* Quota and pool refusals. A refusal changes nothing, so the models simply do
  not make the command. The allocator's page accounting is not modelled.
* The command queues and malformed commands. Decisions are made one at a
  time in command order.
* The real stage offsets. The pipeline model keeps their order, with one RAM
  per stage, and scales them to stages 1 to 3. Rule 9 of section 6 gives the
  reclaim bound for the real offsets.
* Cover writes and the DEF register in the pipeline model. Both are
  in-place commit writes at one stage, which the commit of R1 stands for.
* Deletes of routes the CPU does not have.
* The rpf2 pairing of source and destination lookups.
* Long entries of more than two groups. Two groups give one suspension, and
  every later suspension starts from the same kind of state.
* A long route as the fallback of another long entry. A long delete's
  fallback in the model is the default route or none, so it is never written
  into a leaf. Rule 6 covers a rewritten fallback, since the command that
  rewrote it is itself a long entry and follows the first.
* Chunks below more than one position of a group, and a long entry over a
  group that holds both a short level-1 route and a chunk.
* The merge reserve, its return and the copy-back of a step, and the cycle
  timing of a step. The pipeline model is unchanged and still checks one
  merge of one key.
* The round robin over VRFs within a round. The model may take the entries of
  a snapshot in any order.

4. Running the Models
=====================

``make model`` generates each run's model from the sources in model/ with
its constants set, compiles the verifier with ``-O2 -mcx16`` and runs it in
build/model/. Idle fields are left undefined in both models, so states that
differ only in unused fields are one state. A normal run passes when the
verifier reports no error within 300 seconds. A fault run passes when the
verifier reports the expected counterexample, and fault runs use one thread
so that the counterexample found first is always the same. The target fails
if any run fails, and its summary is written to build/model/results.txt. It
is not part of CI. The variable MODEL_OUT of model/model.mk moves the run
folder. The rumur model checker must be installed (it is a Debian package).

5. Results
==========

The table below gives the results of the normal runs as measured by
``make model`` on the 8-thread build machine while other simulations kept it
loaded about 2.5 times over. The whole target, fault runs included, took 20
minutes 29 seconds, and all 23 runs gave the expected result. Times grow with
the load on the machine. In an earlier run under the same load protocol_chunks
took 117 seconds, so the longest run keeps more than a third of its limit
only while the machine is not loaded further.

.. table::

   =================  ===========  ========  ========
   Run                States       Time (s)  Result
   =================  ===========  ========  ========
   protocol_default   297,045      61        pass
   protocol_levels    410,524      87        pass
   protocol_chunks    477,105      187       pass
   protocol_ahead     433,036      103       pass
   protocol_passed    581,374      141       pass
   protocol_two_long  320,922      83        pass
   pipeline           2,835,951    145       pass
   pipeline_reuse     368,178      14        pass
   =================  ===========  ========  ========

The fault runs below each remove one rule and report the counterexample
named. Sections 6 and 7 give the rule and the test that each one became.

.. table::

   ===============  ========================  =========================================================
   Fault run        Rule removed              Counterexample reported
   ===============  ========================  =========================================================
   no_lock          Rule 1, lock              Commit overwrites an entry that is no longer pending
   no_withdraw      Rule 2, withdrawal        Take of an entry that is locked or not pending
   early_search     Rule 3, search            Two visible entries with one key
   frozen_fb        Rule 4, rewrite           Lookup differs from the longest committed match
   no_default_fb    Rule 5, fallback          Lookup differs from the longest committed match
   early_commit     Rule 7, commit order      Chunk written while a lookup still reads it
   early_free       Rule 8, free              Chunk freed while a lookup still reads it
   short_reclaim    Rule 9, reclaim           Leaf block freed while a lookup still reads it
   early_retire     Rule 10, retire           Trie result differs from the route committed at
                                              acceptance
   split_step       Rule 12, whole step       Lookup differs from the longest committed match
   stale_group      Rule 13, re-read          Lookup differs from the longest committed match
   second_long      Rule 14, one long         Frozen entry without a merge context
   early_step       Rule 15, snapshot first   A short entry passed by a second long step
   open_round       Rule 16, closed round     A third short entry taken between two long steps
   no_retire_round  Rule 17, last round       A short entry passed by a second long step
   ===============  ========================  =========================================================

The fault runs of rules 1 to 5 use the keys of protocol_default, split_step,
early_step, open_round and no_retire_round those of protocol_chunks,
stale_group those of protocol_ahead and second_long those of
protocol_two_long. The counterexamples of the new runs are short:

* split_step: /3 is merged whole and creates its chunk below an empty group
  0, and its delete is committed. The /1 step commits group 0 (still a
  pointer), the delete is taken before the cover and removes the chunk, and
  the cover write is lost. After the /1 retires, addresses in group 0 miss.
* stale_group: after the /1 step on group 0, 010/3 is merged and creates a
  chunk below group 1. The /1 resumes from its copy of group 1 and writes a
  ROUTE leaf over the pointer, so address 2 returns the /1.
* second_long: 100/1 is in the snapshot after the first step of 000/1 and is
  taken, which replaces the held context.
* early_step: /3 is pending when the /1 is taken and is in the first round's
  snapshot, but the /1 resumes first.
* open_round: in the first round /3 is merged, then its delete and a new add
  are committed and taken in the same round.
* no_retire_round: /3 is committed after the round start of the /1, a delete
  of the /1 commits as its shadowing successor, and after the last step of
  the /1 the successor is taken before /3.

With every rule in place both models pass. The plan as written holds where
it states a rule. Rules 2, 3, 5 and 17 cover points the plan left open, where
a natural implementation fails.

6. Rules the Models Forced
==========================

The rules below are part of the interface specification. Rules 1, 4, 7, 8
and 10 confirm the plan, and the fault runs show that each is needed.

1. A commit decision locks the entry it will overwrite, or the free entry it
   reserves, from the decision to the delta write. The merge engine can
   neither take nor retire a locked entry.
2. The hand-off offer is withdrawn in the cycle a decision locks the offered
   entry, and merge_delta_take is honoured only for an entry that is pending
   and unlocked in the take cycle. A registered offer can otherwise name an
   entry that a decision locked in the meantime.
3. A commit decision searches the delta buffer only after the previous
   decision's write has landed. With a status transfer in cycle c the write
   lands at the end of cycle c + 1, so the next search starts in cycle c + 2
   at the earliest, or the write is forwarded to it. A search that misses the
   write creates a second visible entry for the same key.
4. Fallback rewrites apply to pending and frozen tombstones, and an add of
   the default route rewrites every tombstone of the VRF whose fallback is
   invalid.
5. The fallback of a delete is the longest route the CPU has had
   acknowledged that covers the prefix, and it is the default route (length
   0) when no longer route covers it and a default route is set. A delete
   sent before the status of an earlier command on a covering prefix of the
   same VRF is wrong if that command is refused, so software waits for that
   status first. The block trusts the fallback.
6. The merge engine may latch an entry's route and fallback at the take. A
   fallback rewritten during the merge is made good by the merge of the
   command that caused the rewrite, which always follows. A successor entry
   needs no hand-off logic of its own to wait for its shadowed twin, because
   the twin is frozen only while the engine works on it.
7. A commit write is queued only after every write that it makes reachable
   has been popped. Queued together, the commit can pass a RAM before a later
   word of the new block is written.
8. The free request for a replaced block is sent in or after the cycle the
   token carrying the commit is granted, never when the commit is queued.
9. A freed block returns to its pool only after every lookup accepted before
   the commit token has passed that pool's read stage. A block freed in the
   grant cycle t can be read until cycle t - 1 + S, where S is the pool's
   read address cycle, so RECLAIM_DELAY must be at least S - 1. The deepest
   pool is LF3 with S = 19, so the bound is 18, and RECLAIM_DELAY = 34 meets
   it with 16 cycles of margin. Reuse itself is safe at any delay because a
   token that rewrites a reused block always follows every lookup that could
   reach the block. The pipeline_reuse run shows this at a delay of 1.
10. The merge engine retires an entry in or after the cycle the token
    carrying its last commit is granted. A lookup accepted in the cycle
    before that grant then still sees the entry, and every later lookup
    follows the token.
11. A command committed in cycle c is seen by lookups accepted in cycle c + 1
    or later and by no earlier lookup (COMMIT_DELAY = 1), which the pipeline
    model checks with the delta write at the end of cycle c + 1 and the
    compare in cycle 1 of each lookup.

The rules below come from the runs with long entries in group steps. Rules
12 to 16 confirm the plan for the suspension, and rule 17 is new.

12. A step is never interrupted. No entry is taken from the group word
    commit of a step to its last cover commit. A short delete taken between
    the two can remove the chunk below the group, so that its parent leaf
    takes the cover that the step has not yet rewritten. The step's cover
    write then reaches no leaf, and the old long route stays in the trie after
    the long entry retires.
13. A resumed long entry reads the group word and the chunk covers of its
    next group again. A copy taken at the end of the previous step misses a
    chunk that a short add created during the round, and writing the rebuilt
    copy back drops the pointer to it.
14. While a long entry is held, no other long entry is offered. A second take
    would replace the held entry's context, and the first entry would stay
    frozen and visible for good.
15. The long entry resumes only when no entry of the round's snapshot can be
    taken. A step taken earlier makes a short entry of the snapshot wait for
    two steps or more.
16. A round offers only the entries of its snapshot. Entries that become
    pending during the round wait for the next one, so the long entry takes a
    step after at most NUM_ENTRIES - 1 short entries. A round open to new
    entries lets a steady stream of short commands hold the long entry for
    ever.
17. The retirement of a long entry starts a round like the end of any other
    step, and the entries of that snapshot are taken before any long entry.
    Without it a short entry committed during the last round of one long
    entry waits for that entry's last step and then for the first step of the
    next long entry, for example the successor of a shadowed long entry.

The rules fix three points for the specification. The round ends as soon as
no snapshot entry can be taken, so a snapshot entry that is locked by a new
decision at that moment waits for the next round. The wait of a short entry
counts from its last commit, because the CPU can hold the status of a
decision on it for any time. A short entry committed just after a round
start waits for the rest of that round and then one whole step, so the
retire bound of a /16 to /24 entry must allow one whole long step, not only
the rest of one.

7. Top-Level Tests
==================

Each counterexample becomes a top-level test on the lpm4 build with every
port looking up the listed addresses every cycle. In the table, c is the
cycle in which a command's status transfers, and a lookup accepted in cycle
a returns its result in cycle a + 26. Every lookup is also checked against
the reference model, and each test ends by waiting until the delta occupancy
counter reads 0 and checking the addresses again.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Test
     - Stimulus
     - Expected
   * - MC-1
     - Add 0.0.0.0/0 nh 1 and modify it to nh 2 in consecutive beats. Hold
       status tready low before the first status, release it for one cycle
       (c1), then hold it low for 200 cycles with the merge engine idle and
       release it (c2).
     - Lookups of 192.0.2.1 accepted in [c1 + 1, c2] return len 0 nh 1, and
       those accepted from c2 + 1 on return len 0 nh 2. After draining, nh 2.
       Repeat with 10.1.2.0/24 and lookups of 10.1.2.3.
   * - MC-2
     - In VRF 1 add 10.0.0.0/8 so that the merge engine is busy. In VRF 0 add
       10.1.2.0/24 nh 1 and then modify it to nh 2 (c2), with the arrival of
       the modify swept over 0 to 16 cycles around the retirement of the VRF 1
       entry, one run per offset.
     - In every run, lookups of 10.1.2.3 accepted from c2 + 1 on return len 24
       nh 2, also after draining. The delta buffer checker reports no take of a
       locked entry.
   * - MC-3
     - With tready high, send add 10.0.0.0/8 nh 1 (status in c1) and modify
       10.0.0.0/8 nh 2 (status in c2) in consecutive beats. Repeat with a
       delete (fb_valid 0) as the second command.
     - Lookups of 10.2.0.1 accepted in [c1 + 1, c2] return len 8 nh 1, and
       those accepted from c2 + 1 on return nh 2, or miss after the delete.
       After draining the same holds.
   * - MC-4
     - Add 10.0.0.0/8 nh 1 and let it retire. Delete it with fb_valid 0 (c1),
       then add 0.0.0.0/0 nh 3 (c2). Repeat with c2 at c1 + 10, 50, 100, 200
       and 400, so that the /8 tombstone is pending in some runs and being
       merged in others.
     - Lookups of 10.2.0.1 accepted in [c1 + 1, c2] miss, and those accepted
       from c2 + 1 on return len 0 nh 3, before and after the tombstone
       retires.
   * - MC-5
     - Add 0.0.0.0/0 nh 1 and 10.0.0.0/8 nh 2, then delete 10.0.0.0/8 with a
       valid fallback of len 0 and nh 1 (c).
     - Lookups of 10.2.0.1 accepted from c + 1 on return len 0 nh 1 while the
       tombstone is pending, while it is frozen and after it retires.
   * - MC-6
     - Add ten routes 10.1.2k.0/24 (k = 0 to 9) with nh 1, so that the level-2
       chunk is dense, then modify 10.1.4.0/24 to nh 2 (c).
     - Every lookup of 10.1.x.1 (x = 0 to 19) equals the reference at its
       acceptance, and lookups of 10.1.4.1 accepted from c + 1 on return nh 2.
   * - MC-7
     - Set the maximum of VRF 0 so that LF2 and C2 keep few free pages. Modify
       10.1.2.0/24 through nh 1, 2 and 3 in turn, each as soon as the previous
       one retires, for 50 rounds, while VRF 1 adds and deletes 10.9.0.0/24
       between rounds.
     - Every lookup of 10.1.2.1 and 10.1.3.1 equals the reference at its
       acceptance. The allocator checker reports no block allocated within
       RECLAIM_DELAY cycles of its free, and the merge engine checker reports
       no free before the commit token.
   * - MC-8
     - Add 10.1.2.0/24 nh 1 (c).
     - Lookups of 10.1.2.3 accepted up to c miss, and every lookup accepted
       from c + 1 on returns len 24 nh 1, in particular those accepted in the
       30 cycles around the retirement.

The table below maps each test to the fault run whose counterexample it
reproduces.

.. table::

   ======  ============================================
   Test    Fault run
   ======  ============================================
   MC-1    no_lock
   MC-2    no_withdraw
   MC-3    early_search
   MC-4    frozen_fb
   MC-5    no_default_fb
   MC-6    early_commit
   MC-7    early_free, short_reclaim
   MC-8    early_retire
   PC-1    split_step
   PC-2    stale_group
   PC-3    second_long
   PC-4    early_step
   PC-5    open_round
   PC-6    no_retire_round, and the shadow and fallback cases of the step runs
   ======  ============================================

The suspension tests below are in the test_lpm4_protocol module. Each one
first places a /24 below two /16 positions (1 and 33) of several groups of
its long route, so that every step of the long entry has chunk covers to
rewrite, and adds the long route. Every port looks up, every cycle, an
address in each /24, one under each chunk's cover, one in a plain leaf, one
in a chunk that the test creates and one in a /16 that it adds, in every
listed group. Every lookup is checked against the reference model, and each
test ends as in MC-1 to MC-8. A long modify of VRF 0 is seen as held while
POOL_USAGE of VRF 0 and LF1 shows a charge, because no other entry of VRF 0
is charged in these tests.

.. list-table::
   :header-rows: 1
   :widths: 8 46 46

   * - Test
     - Stimulus
     - Expected
   * - PC-1
     - Over 8.0.0.0/5 nh 1 with /24 routes in groups 0, 1, 2, 15, 16, 29,
       30 and 31, modify the /5 (c) and, while it is merged, delete the /24
       below position 1 of each of these groups in turn, 60 to 400 cycles
       apart, walking up and then down in the second round.
     - Lookups in each group return the /5 with the new next hop from c + 1
       on, or the /24 until its delete commits. After draining the same holds.
   * - PC-2
     - Over 8.0.0.0/5, modify the /5 (c), then within a few hundred cycles
       toggle, at both ends of the range (groups 0, 1, 30 and 31), a /24 below
       position 50 (a new chunk), the /24 below position 33 (chunk removal
       with the /5 as fallback) and a /16 at position 10. Four rounds.
     - Every lookup equals the reference. After draining, each group holds
       the committed routes, in particular the new chunks and the /5 in the
       removed ones.
   * - PC-3
     - Add 40.0.0.0/5 in VRF 0 and 8.0.0.0/6 in VRF 1 beside 8.0.0.0/5. Modify
       8.0.0.0/5 (c1), then after 300 to 1,500 cycles modify the other two long
       routes (c2, c3) and toggle /24 routes in groups 0 and 31.
     - Lookups of each long route return its new next hop from its commit on,
       and all three retire.
   * - PC-4
     - Over 0.0.0.0/2 with /24 routes in groups 0, 1, 128, 254 and 255, measure
       the merge time T of a modify of the /2 alone. Modify it again (c) and
       add a VRF 1 /24 at c + 4,000, c + 10,000 and so on while the /24 can
       still retire before c + T.
     - Each VRF 1 /24 leaves the delta buffer (DELTA_OCC back to 1 with the /2
       still charged) within 16,000 cycles of its commit.
   * - PC-5
     - Over 8.0.0.0/7 (8 groups), measure the merge time T of a modify of the
       /7 alone and the merge time S of a VRF 1 /24. Modify the /7 again (c)
       and keep two VRF 1 /24 commands pending until the /7 retires or until
       c + 2B, where B = T + 8 x 3 x S.
     - The /7 retires by c + B.
   * - PC-6
     - Over 8.0.0.0/5, modify the /5 (c1) and after 500 to 3,000 cycles modify
       it again (c2), so that the first entry is shadowed and its successor
       is a long entry. Then delete the /24 routes below position 1 of groups
       31 and 0 (fallback the /5), and toggle VRF 1 /24 routes every 800
       cycles until DELTA_OCC reads 0. Three rounds.
     - Lookups in the /5 return the first next hop in [c1 + 1, c2] and the
       second from c2 + 1 on, and every lookup equals the reference.

PC-4 and PC-5 measure the order and progress rules through the registers.
The order of rule 17 cannot be seen at the ports, because one long step is
far shorter than the 16,000-cycle bound, so PC-6 checks results only and the
rule is left to the merge checker.

PC-1 to PC-6 pass on the released RTL, in ``make test``.

