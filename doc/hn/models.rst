.. ============================================================================
.. models.rst : Murphi models of the home node
.. ============================================================================

=======================
Home Node Murphi Models
=======================

1 Design
========

Two Murphi models check the home node ahead of its RTL. The protocol model
(``model/jl2_hn_protocol.m``) runs the caches of the L2's own protocol model
over a home that has a snoop filter, trackers, back-invalidation entries and
memory. The pipeline model (``model/jl2_hn_pipeline.m``) steps the request
queue and the stages H0 to H3 clock by clock, with the trackers and entries
reduced to what the queue and the pipeline see of them. Both are run by
rumur through the target ``hn-model`` of ``model/hn_model.mk``, which
``model/model.mk`` includes (variable HN_MODEL_TARGETS) so that
``make model`` runs it.

Each run is built from its model file with some constants changed by sed.
rumur writes C into ``build/hn_model/``, which is compiled with
``cc -O2 -mcx16 -pthread`` and run on three threads. Fields of an idle slot,
tracker or entry are undefined, because states that differ only in stale
fields would otherwise be counted apart. A message that the receiving state
does not expect stops the run with an error, in the caches as in the home.

2 Protocol model
================

2.1 Caches
----------

The caches are those of the L2 protocol model, with their rules unchanged.
A cache opens one transaction per line. A dirty victim sends Writeback and
sends its data only after WbAck, a clean victim sends EvictClean, and a
CLEAN is a Writeback with ``retain`` whose line stays pinned until WbAck.
Snoops are answered by the L2's state table, from the tags or the victim
buffer, and a SnpInv on an S line is answered early while the invalidation
queue has room. Data is one flag per copy, set while the copy holds the last
write. Grant data in state I is the L2's BAD_STATE case. The MSHR then
installs nothing and still sends CompAck.

2.2 Home
--------

The snoop filter has one way, and two lines compete for it, so every
allocation of one line evicts the other. An entry holds a presence bit per
cache and an owner field, and the owner's presence bit is also set. Each
line has at most one tracker or one back-invalidation entry, since a line
with either is busy. The number of live trackers and entries is bounded by
TRACKERS and BINV, and a request that finds no tracker, no entry, or the
way held by a busy line stays in its link.

A request is started in one step that stands for H0 to H3: the snoop filter
is read, the case of the transaction table is decided, the set is written
with the state that the line will have at the end, and the tracker (with
the entry for the victim, when the set was full) is loaded. The victim's
presence bits move into the entry, which sends SnpInv to every listed cache,
collects the answers and any dirty data, writes memory and frees. An update
pass, a memory read and each message are separate steps. A memory read may
fail when MEM_ERRORS is 1, and the grant is then in state I with an update
pass that removes the requester. The memory write of a Writeback or an entry
and its write response are taken as one step with the last beat or answer,
because nothing else can act on a busy line in between.

The oldest request of any cache for a line may be started next, which
covers every order in which the requests of different caches can arrive.
The request link of each cache keeps its order per line, as the L2 model's
does.

2.3 Constants
-------------

The constants of the protocol model are listed below with the values in the
file.

============== ======= ==========================================================
Constant       Value   Meaning
============== ======= ==========================================================
CACHE_COUNT    3       Caches
ADDR_COUNT     2       Lines, both in the one snoop filter set
REQ_CREDITS    2       Request credits of each cache
IQ_DEPTH       1       Invalidation queue entries of each cache
OPEN_LIMIT     2       Misses, victims and CLEANs open at once over all caches
TRACKERS       2       Trackers
BINV           1       Back-invalidation entries
MEM_ERRORS     1       Memory reads may fail
SPLIT_ACKS     1       0 merges CompAck into the grant step and Writeback data
                       into the WbAck step
STORE_AT_GRANT 0       1 performs a store in the grant step of its miss
FENCE_MODEL    0       1 adds FENCE
DRAIN_CHECK    1       The cores may stop, and the open work must then finish
============== ======= ==========================================================

3 Pipeline model
================

3.1 State
---------

The request buffer holds REQ_DEPTH entries, each with its line, its kind,
its age, what it waits on (an older request's slot, a tracker or an entry),
an in-pipe flag and a flag that it has lost for a resource. Stages H1, H2
and H3 hold a request or an update pass with the snoop filter set that it
read at H0. There are TRACKERS trackers, each with its line, whether it holds
its way, and the state of its update pass, and BINV back-invalidation
entries with their lines. Three lines map to two sets of one way, lines 0 and
1 to set 0 and line 2 to set 1, and each set is its own bank.

Requests are of three kinds, because ReadShared, ReadUnique and Upgrade
differ only in the tracker's plan. A read takes a tracker and holds the way
of its line, evicting the line in the way into an entry on a miss. A
Writeback takes a tracker and holds the way only on a hit. An EvictClean
takes no tracker and may empty the entry of its line.

3.2 Cycle
---------

Each step is one clock edge. In it, a request may arrive (line 2 only as a
read), one tracker or entry may free or ask for an update pass, and the
stages act in the order below.

1. The arriving request is compared with the trackers and entries live at
   the start of the cycle and with the older requests in the buffer, and it
   records the youngest older request of its line, or else the holder of its
   line.
2. H3 compares its request's line with every live tracker and entry. It
   loses to a busy line and waits on the holder, or loses for a tracker, an
   entry or a way and is ready again at once. Otherwise it allocates, writes
   the set, and leaves the buffer with a broadcast of its slot and its
   tracker.
3. A tracker or entry frees, with its broadcast.
4. The broadcasts wake the waiters, including waits recorded in this cycle.
5. H0 takes a wanted update pass, else the oldest request that was ready at
   the start of the cycle, on a bank that H1 to H3 do not hold, and reads its
   set.

Allocations are seen by the queue and by H3 from the next cycle, and a set
written at H3 is read only by an H0 of a later cycle. The broadcasts of a
cycle reaching the waits recorded in that cycle are the only same-cycle
path, and the bank rule is the only stall.

3.3 Constants
-------------

The constants of the pipeline model are listed below.

============ ======= ===========================================================
Constant     Value   Meaning
============ ======= ===========================================================
REQ_DEPTH    3       Request buffer entries
TRACKERS     2       Trackers
BINV         1       Back-invalidation entries
LINE_COUNT   3       Lines
SET_COUNT    2       Snoop filter sets of one way, one bank each
HOLD_LIMIT   16      Cycles that the reservation holder may go unserved while it
                     could allocate. Two older requests of its bank and its own
                     pass take four cycles each, and two update passes may go
                     first
STALL_LIMIT  10      Cycles without progress allowed while arrivals are stopped
============ ======= ===========================================================

4 Properties
============

The properties of the protocol model are listed below. The filter
properties are asserted only while no tracker or entry holds the line.

================== ==========================================================
Property           Statement
================== ==========================================================
Single owner       At most one cache holds the line in E, O or M, in its tags
                   or its victim buffer
S beside E or M    No cache holds S while another holds E or M
Last write         Every readable copy holds the last write
Dirty data once    At most one place holds dirty data: a cache, a tracker's
                   snoop data or a back-invalidation entry
Memory current     Memory holds the last write when no place holds dirty data
No holder missed   Every cache that holds the line is listed, and a cache in
                   E, O or M is the owner field
No stale listing   A listed cache that does not hold the line, and an owner
                   field naming a cache no longer in E, O or M, are allowed
                   only while that cache's EvictClean or Writeback of the
                   line is in its request link
One transaction    No line has both a tracker and an entry, and no start finds
                   its line busy
Per-line order     By construction, each cache's requests for a line start in
                   the order sent
Grant rules        ReadShared is granted E only with no other holder, and
                   UpgradeGrant M only to a cache in O or after dirty data
Deadlock           Once the cores stop, every transaction, entry, queued
                   invalidation and request completes
================== ==========================================================

The properties of the pipeline model are listed below.

================== ==========================================================
Property           Statement
================== ==========================================================
One transaction    No two live trackers or entries share a line
Fresh set          No set is written, at H3 by a request or an update pass,
                   from a read that an earlier write overtook
Per-line order     A request leaves the buffer only when no older request of
                   its line is in it
Live waits         Every wait names a valid older request of the same line,
                   or a live tracker or entry of that line
Reservation        A younger allocation never takes the tracker, entry or way
                   that the holder could have used
No starvation      The holder allocates within HOLD_LIMIT cycles of a run of
                   cycles in which it waits on no line and what it needs is
                   free
Deadlock           Once arrivals stop and the trackers and entries free as
                   soon as they can, something completes every STALL_LIMIT
                   cycles until the home is idle
================== ==========================================================

Each model also carries cover statements for the races it is meant to reach.
rumur counts a cover that is never hit as an error, so a run passes only
when its covers are hit, apart from those that its make variable
``<run>_UNHIT`` names.

5 Runs
======

The runs of ``make hn-model`` are listed below with the constants that they
change. The figures were measured by ``make model HN_MODEL_THREADS=2``,
which runs them first, with each run on two threads on a shared 8-core host
at a load average of about 28. Each run must finish within HN_MODEL_TIMEOUT
(300 s) and fails otherwise. Every run passed.

=================== ========================================= ========= ====== ======
Run                 Settings                                  States    Wall   CPU
=================== ========================================= ========= ====== ======
hn_protocol_pair    2 caches, 2 open at once                  909,830   127 s  81 s
hn_protocol_wide    2 caches, 3 open at once, merged acks,    1,457,861 226 s  152 s
                    no memory errors
hn_protocol_three   3 caches, 1 open at once, no memory       999,162   250 s  171 s
                    errors
hn_protocol_tracker 2 caches, 2 open at once, 1 tracker       841,897   125 s  85 s
hn_pipeline         as in section 3.3                         1,928,048 249 s  172 s
=================== ========================================= ========= ====== ======

The three-cache run cannot reach a SnpShared on a pinned CLEAN, which needs
two open transactions. Memory read errors are left out of the two largest
runs to keep them within the time limit, so their covers are not hit there,
and the errors are checked by the other two protocol runs.

6 What the models leave out
===========================

The protocol model leaves out the following:

- three caches with more than one transaction open at once. Such a run had
  explored 5.7 million states after 546 s with its queue still growing and
  was stopped. The races of two or three open transactions are checked with
  two caches.
- requests that cannot be served (bad source or slice), opcode errors,
  credits and credit errors, and stray or repeated messages.
- memory write errors, and the gap between a memory write and its response.
- more than one set and more than one way, and the pseudo-LRU choice.
- FENCE and stores performed in the grant step, in every run.

The pipeline model leaves out the following:

- the messages of a transaction, which are replaced by a free event that
  the environment may choose in any cycle once the update pass is done.
- which caches are listed, and the content of the snoop filter beyond the
  line held by each way.
- more than one way per set, more than one set per bank, and pseudo-LRU.
- the wait for a free broadcast after a resource loss, because a loser is
  ready at once.
- error answers and the requests of section 6.5 of the interface
  specification, other than as a Writeback that misses.

7 Decisions
===========

The rules below were fixed while writing the models. They are also rules of
the interface specification (section 14).

==== ====================================================================== =========
ID   Decision                                                               Model
==== ====================================================================== =========
D1   An entry is a presence bit per cache plus an owner field, and the      Protocol
     owner's bit is set
D2   An entry whose last presence bit is cleared is invalidated in the same Protocol
     write, so a victim always lists a cache
D3   A ReadShared whose owner answers SnpResp I and whose memory read fails Protocol
     removes both the owner and the requester in one update pass
D4   Every tracker whose line has an entry holds that way, whatever its     Both
     case, so a back-invalidation never takes a busy line
D5   A request keeps its slot from H0 to H3 and leaves the buffer at H3     Pipeline
D6   A request that loses for a resource is ready again at once             Pipeline
D7   The arrival compare and H3 see trackers and entries from the cycle     Pipeline
     after their allocation
D8   H0 picks only requests that were ready at the start of the cycle       Pipeline
D9   A ReadShared whose owner answers S or I without data is granted S      Protocol
D10  A ReadUnique with no owner listed reads memory at once, and snoop data Protocol
     for it is an error
D11  An Upgrade from the listed owner is planned as M, from a sharer as E,  Protocol
     and as M after dirty data
D12  Owner Writeback data in state I, and valid data for a dropped          Protocol
     Writeback, are errors
D13  The holder is the oldest request that has lost for a resource. A       Pipeline
     younger allocation leaves a tracker and an entry free and takes or
     holds no way of the holder's set
==== ====================================================================== =========

8 Counterexamples
=================

The pipeline model found the four counterexamples below, each with the rule
that removed it and the directed test that replays it. The first three are
rows HM1 to HM3 of the design review. The protocol model found none against
the transaction table.

P1. A ReadShared X arrives in the cycle in which the older EvictClean X
passes H3 and leaves the buffer. Its compare still sees the EvictClean's
slot and records a wait on it, and the leave broadcast of that cycle is
missed, so the ReadShared never becomes ready. The same happens when the
older request takes a tracker, and when the tracker of the line frees in the
arrival cycle. A wait recorded in a cycle must therefore take that cycle's
broadcasts. Test ``model_p1``.

P2. A ReadShared W evicts line V into an entry at H3, and a ReadShared V
arrives in that cycle. It sees no entry yet and is ready. It reaches H3 in
the cycle in which the entry frees, loses to the busy line, and records a
wait on the entry whose free broadcast it misses. A loss at H3 must take the
free broadcast of its cycle. Test ``model_p2``.

P3. A request that lost for a tracker while its line hit recorded that it
needed only a tracker. An older request then evicted its line, so it needed
a way and an entry, and a younger hit in its set took the only way, which
the recorded needs allowed. The reservation must protect a tracker, an entry
and the way of the holder's set, whatever the holder lacked. Test
``model_p3``.

P4. With a Writeback on a hit holding no way, a ReadShared of another line
of the set chose the Writeback's line as victim, so a tracker and an entry
were live on one line, and the entry's SnpInv would reach the owner inside
its open Writeback. Decision D4 removes it. Its directed test, with every
other way of the set held by open transactions and the owner's Writeback
data held back after WbAck, is ``model_p4``.
