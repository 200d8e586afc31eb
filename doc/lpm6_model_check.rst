=====================================
Chinle-LPM IPv6 Engine Model Checking
=====================================

1. Model
========

The commit shapes of the IPv6 engine are checked by one Murphi model
(``model/lpm6_shapes.m``), which the rumur model checker turns into a C
verifier. It works cycle by cycle on a lookup pipeline, the merge tokens and
the reclaim of replaced blocks, like the IPv4 pipeline model, and adds the
shapes that path compression brings: a node built above an existing node, a
branch node, a parent rebuilt with a second pointer, a node removed, a node
collapsed into its parent, and the cover of a node that gets a new parent.
The model is written from the Chinle-LPM IPv6 Engine Interface Specification and the
plan of the engine, not from the RTL.

1.1 Trie
--------

The address has 3 bits and each stage takes one of them: level 1 takes bit 2,
stage 2 bit 1 and stage 3 bit 0. A route of length k sits in stage k. This is
the smallest trie in which a pointer can skip a stage, two paths can part at
a stage between their parent and their nodes, and a route can lie above a
deeper node. Each run picks three keys of the catalogue below, which gives the
IPv6 prefix that plays the same role in the top-level tests.

.. table::

   ====  =======  ==============================================  ============================
   Id    Key      Place in the trie                               IPv6 role
   ====  =======  ==============================================  ============================
   0     0/1      level 1, position 0                             2001:db8:1::/48 (S)
   1     000/3    stage-3 node under path 00, reached past        2001:db8:1:100::/64
                  stage 2
   2     010/3    stage-3 node under path 01, parts from key 1    2001:db8:1:200::/64
                  at stage 2
   3     100/3    stage-3 node under path 10, parts from key 1    a /64 under another /48
                  at level 1
   4     00/2     stage-2 route above key 1                       2001:db8:1:100::/56
   5     001/3    sibling of key 1 in the same node               2001:db8:1:100::1/128
   ====  =======  ==============================================  ============================

Nodes exist exactly as the specification states. A node holds a route of its
own stage or two pointers, a node left with one pointer and no route is
removed and its parent points at the child, and a node's cover is the route
of its parent's stage over the parent position. Every node has two physical
blocks, so a rebuild writes the spare block while the live one stays readable.

1.2 Merge and pipeline
----------------------

Commands add an absent key or delete a present one, with the delete's fallback
taken from the committed routes and rewritten as later commands commit. The
merge engine takes one pending entry at a time. From the routes merged so far
and the entry, it derives the new trie and its write plan:

* every node whose positions change kind (empty, route or pointer) is built
  in its spare block, because a leaf serves a whole interval,
* the one pointer that makes the new nodes reachable is written in place in a
  kept parent, or the level-1 group word moves to the rebuilt level-1 block,
* a kept node that gets a new parent has its cover written on the same token
  as that pointer,
* a kept node whose cover changes under the same parent has its cover written
  on a token of its own after the commit.

The model stops with an error when an entry needs more than one commit. Each
write travels on a merge token and is made at the stage of its RAM as the
token passes it. The old blocks of rebuilt and removed nodes enter reclaim
when the commit token is granted and return to their pool RECLAIM_DELAY
cycles later. The entry retires once its last token is granted.

A lookup takes its delta match against the buffer at acceptance, reads the
level-1 block at stage 1, the stage-2 and stage-3 blocks that its pointers
name at their stages (cover first, then path compare, then the leaf), and is
resolved at stage 4 by the specification's rule.

2. Properties
=============

The table below lists the properties.

.. table::

   ====================================  ========================================================
   Property                              Meaning
   ====================================  ========================================================
   Lookup equals longest committed       Every lookup returns the longest match over the routes
   match                                 committed before its acceptance.
   One commit per entry                  Every entry's new blocks become reachable through one
                                         pointer or group-word write.
   No free block read                    A lookup never reads a block that is free.
   No reachable block freed              A block returns to its pool only when no lookup in
                                         flight holds a pointer to it.
   One live block per node               A node never has both blocks live.
   Quiet trie                            With the merge engine idle and no token in flight, the
                                         trie alone returns the longest match over the merged
                                         routes at every address.
   Progress                              From every state a state is reachable in which no rule
                                         but the clock is enabled (rumur's stuck check).
   ====================================  ========================================================

3. Sizes and Omissions
======================

The model leaves out what the other models or the tests hold:

* Only one lookup is in flight at a time. Lookups never meet each other, only
  tokens, so this loses no order between a lookup and the writes it sees.
* A key under merge takes no command. Shadowing, the lock and the hand-off
  belong to the IPv4 update protocol model, whose rules the IPv6 engine keeps.
* There is one next hop, so a route is present or absent. Modifies and the
  default route (a register written on a token) are left out.
* Long level-1 entries in group steps, the allocator's pages and holds, and the
  merge reserve are left out.
* A stride is one bit, so a position is its own interval. The interval split
  of a real chunk is modelled only by the rule that a change of kind rebuilds
  the node.

4. Running the Model
====================

``make model`` runs the model with the IPv4 models. Each run must finish with
no error within five minutes, and each fault run must report its
counterexample.

5. Results
==========

The table below gives the runs of ``make model`` on this model, with the
states explored on one thread.

.. table::

   ====================  ============  ===========================================
   Run                   Keys          States
   ====================  ============  ===========================================
   lpm6_branch           0, 1, 2       690,780
   lpm6_parent           1, 3, 0       663,800
   lpm6_above            1, 4, 2       434,177
   lpm6_sibling          1, 5, 4       389,292
   ====================  ============  ===========================================

No run needed more than one commit for an entry, which confirms at this size
the plan's claim that every entry commits through one pointer or group-word
write.

6. Rules the Model Forced
=========================

Each rule below is a constant of the model. Its fault run sets the constant to
false and must report the counterexample listed.

.. table::

   ======================  ======================  =============================================
   Fault run               Rule removed            Counterexample
   ======================  ======================  =============================================
   lpm6_late_cover         COVER_ON_COMMIT         Add S, key 1 and key 2 (a branch node above
                                                   key 1's node), then delete key 1. Key 2's node
                                                   collapses to level 1, and with its cover
                                                   written a token later a lookup at 001 in
                                                   between misses instead of returning S.
   lpm6_early_commit       BUILD_BEFORE_COMMIT     With the commit queued before the builds, a
                                                   lookup reaches a block not yet written.
   lpm6_early_retire       COVERS_BEFORE_RETIRE    Add key 1, then S above its node. With the
                                                   entry retired at its commit token, a lookup at
                                                   001 sees the old cover and misses.
   lpm6_short_reclaim      RECLAIM_DELAY           Add and delete key 1. The old level-1 block is
                                                   freed while a lookup holds a pointer from it.
   ======================  ======================  =============================================

The rules are those of the interface specification: a node that gets a new
parent has its cover written on the commit's token, a commit is queued only
after every write of the blocks it makes reachable, an entry retires only
after its last cover write, and a replaced block returns to its pool only
after every lookup that can reach it has left the pipeline.

7. Top-Level Tests
==================

Each counterexample is replayed at the top level with the IPv6 roles of
section 1.1 and lookups on every port through every commit, checked against
the reference model.

.. table::

   ======================  ===================================================
   Fault run               Top-level test
   ======================  ===================================================
   lpm6_late_cover         ``test_mc6_collapse_cover``
   lpm6_early_commit       ``test_mc6_new_node``
   lpm6_early_retire       ``test_mc6_cover_before_retire``
   lpm6_short_reclaim      ``test_mc6_reclaim``
   ======================  ===================================================
