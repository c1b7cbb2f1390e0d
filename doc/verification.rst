.. ============================================================================
.. verification.rst : Jinju-L2 verification plan
.. ============================================================================

==========================
Jinju-L2 Verification Plan
==========================

1 Approach
==========

Jinju-L2 is verified at its ports against one transaction-level reference
model and a directory home model, both written from the interface
specification without reference to the RTL. Where the RTL and the
specification disagree, the specification decides which is fixed. Expected
values come from the reference model and the home memory, never from the
design. Invariants inside the units are checked by SystemVerilog checkers
bound to the RTL modules and run in Verilator with the tests. The protocol
and the request pipeline are also checked as Murphi models.

This plan lists what exists in ``dv/``, ``model/`` and the Makefile.
Anything planned is marked as not yet written. No result is recorded here
until a make target has produced it.

2 Test system
=============

The testbench top (``dv/tb/jl2_tb_top.sv``) instantiates NCACHES copies of
``jl2_top`` (one to four), one core driver per copy, one fabric model per copy
and one home node. The core driver (``jl2_core_drv``) issues requests with
random idle gaps, stalls ``s_core_rsp_ready`` at random, and checks response
stability, beat order and ``last``. Each fabric link (``jl2_noc_link``) keeps
its order and adds a random delay and random stalls, and credit returns can
be held at random. The tests set these knobs per run through the
configuration of ``jl2_tb_pkg``: request gaps, response stalls, fixed or
random home latency, reordering of requests to different lines at the home,
credit holding, the initial credits of each link, link delay and stalls,
beat order of grant data, and holding Writebacks or the snoops of one line
at the home.

The testbench builds are listed in ``dv/tb/configs.list`` and shown below.
Every cache of a build has the same parameters, and a parameter not given
keeps its default.

======= ====== ======== ==== ===== ======== ======= =========== =========== ====
Build   Caches CAPACITY WAYS MSHRS IQ_DEPTH VICTIMS SNOOP_DEPTH PADDR_WIDTH Sets
======= ====== ======== ==== ===== ======== ======= =========== =========== ====
one     1      262144   8    16    8        8       8           48          512
two     2      262144   8    16    8        8       8           48          512
four    4      262144   8    16    8        8       8           48          512
small   2      65536    4    4     0        2       2           32          256
large   2      1048576  16   32    8        8       8           52          1024
sets64  4      65536    16   32    1        8       2           52          64
sets4k  2      1048576  4    4     4        2       8           32          4096
tiny    2      256      2    2     8        8       8           48          2
iq1     2      262144   8    16    1        8       8           48          512
======= ====== ======== ==== ===== ======== ======= =========== =========== ====

CAPACITY, WAYS and MSHRS each take both ends of the range of the interface
specification (section 2) and the middle, IQ_DEPTH takes 0, 1, 4 and 8, and
VICTIMS, SNOOP_DEPTH and PADDR_WIDTH take both ends. The builds sets64 and
sets4k also reach the fewest and the most sets of the range. The tiny build
is below the product range and matches the formal build. The build iq1
serves the fence tests at IQ_DEPTH 1 with the default sizes.

3 Home model
============

The home model (``dv/tb/jl2_home.sv``) is a directory home with its own
memory. It keeps the requirements on the home of the interface
specification (section 6.5): one transaction per line at a time, the
requests of one cache for one line in arrival order, snoops only to the
caches its directory lists, the granted states including UpgradeGrant in M
after dirty data, the Writeback data pull with one WbAck per Writeback, and
credits on every link. Only the home reorders requests, and only across
lines. A reset clears its directory and keeps its memory.

The home also checks the cache. It reports a message sent without credit or
with a wrong ``src``, a second request for a line before the first has been
granted, a ReadShared or ReadUnique from a holder, an Upgrade from an E or M
owner, an EvictClean of a line granted dirty, answers and data that match no
transaction, a SnpInv answered other than I, S or O answers that contradict
its directory, snoop data from a non-owner, a dirty owner answering without
data, and Writeback data in a valid state from a non-owner. Tests can send
snoops outside the directory protocol (probes), raw responses, data and
credits, and protocol errors that they inject are then expected.

Tests can also hold grants in batches. Grants that could be sent then wait
until a given number of them are ready, or until the test releases them,
and all of them leave at once, one beat per cycle on the data link, in
ascending or descending line order. A batch of every MSHR's grant gives
back-to-back fills at the cache, and descending order installs the lines of
one set in the reverse of their request order.

3.1 System build over the home node
-----------------------------------

The build ``hnsys`` runs four caches over the RTL home node
(``jl2_hn_top``) in place of the home model, with the home's sources and
bound checkers added and ``JL2_HN_SYSTEM`` defined. The wrapper
``dv/hn/sys/jl2_hn_sys_home.sv`` places a mesh between them and a memory
model on the home's AXI port. The home has 16 trackers, 4 back-invalidation
entries and a snoop filter of 8,192 entries in 8 ways. With fewer sets
every line of a cache set falls into one snoop filter set, and the home
then back-invalidates before a cache ever evicts, so no test would see a
Writeback.

The mesh keeps one queue per cache and direction. Inbound messages wait in
their cache's queue, so each cache's request order is kept, and enter the
home by round robin under the home's credits. Outbound messages wait under
their cache's credits. The memory answers after the latency that the test
sets for the home model and checks every write against the reference
model's view. Two knobs of the home model act on the mesh as well: a held
snoop waits in the mesh while the snoops of other lines pass, and a held
Writeback waits together with the later requests of its line only. Tests
that steer the home model by its internal commands have a variant for this
build that makes the same race through the caches. ``sys_snoop_fill_window``,
for example, moves cache 1's request each round until its snoop reaches
cache 0 zero to three cycles after the second fill beat.

The system list (``dv/tests/hn_system.list``) runs ``rand_4c`` with reset
under traffic and ``fence_mp`` on two seeds each, and eleven directed
system tests. Every run prints the home's SnpShared, SnpInv,
back-invalidation, UpgradeGrant and WbAck counts, and ``rand_4c`` fails
when any of them, or the reset, is missing. The runs seen failing on broken
copies of the wrapper and the home are listed below.

==== ============================== ======================== ============================
No.  Broken copy                    Failing runs             Not caught by
==== ============================== ======================== ============================
A    The mesh drops the 20th snoop  fence_mp 1 and 2,        Before the reset check of
                                    sys_upgrade_race,        section 7, rand_4c 1 and 2
                                    sys_clean_cross_inv,     (the reset under traffic
                                    sys_clean_cross_shared,  cleared the line before the
                                    rand_4c 1 and 2 (reset   bound)
                                    check)
A2   The mesh drops the 2,000th     rand_4c 1 and 2,         The directed tests
     snoop                          fence_mp 1 and 2
B    The mesh turns the 20th SnpInv rand_4c, fence_mp,       The other directed tests
     into a SnpResp I               sys_upgrade_race,
                                    sys_clean_cross_inv
C    The home grants E to a         rand_4c 1 and 2          fence_mp (its shared reads
     ReadShared beside sharers                               always meet an owner)
     without an owner
C2   The home grants E to a         rand_4c, fence_mp and    sys_upgrade_race,
     ReadShared after dirty snoop   8 directed tests         sys_store_merge_rs,
     data                                                    sys_lr_break
==== ============================== ======================== ============================

4 Reference model
=================

The reference model (``dv/ref/jl2_ref.c``) is linked over DPI and fed by one
scoreboard per cache (``dv/ref/jl2_sb.sv``), which monitors only the core
ports: accepted requests, response transfers and line-loss notices, with the
cycle number. Writes are serialized per byte. A store creates one write for
each byte its strobe selects, and an AMO or SC one for each byte of its
operand, so partial stores need no merge in the model and any strobe can be
used on any line. For each byte the model keeps the writes with their
acceptance and response cycles, and a write *W1* is known to come before
*W2* when:

- *W1* responded before *W2* was accepted,
- both come from one cache and *W1* was accepted first,
- *W2* is an AMO whose old value was *W1*,
- a read of *W2*'s cache accepted after *W1* returned *W2*, or a read
  returned *W1* and *W2* is a later write of the same cache.

The relation is kept transitively closed, and a cycle in it is an error.
Orders are inferred from a read only when exactly one write produced the
returned byte, so tests use varied data. A read (every byte of a LOAD, LR or
AMO beat) that returns *W* fails when a write *X* known to follow *W* must
be visible to it:

- *X* is a write of the reader's cache accepted before the read,
- for LR and AMO, *X* responded before the read was accepted,
- for LOAD, *X* responded before the read was accepted and no stale window
  of the reading cache covers *X*.

A stale window of cache *C* on line *L* opens in the cycle in which an
invalidation of *L* enters the queue of *C* and closes at the next line-loss
notice of *L* by *C* (section 7.3 of the interface specification). The queue
is mirrored from ``jl2_sys_iq_chk`` and the notices from the scoreboard. A
window covers *X* for a LOAD of *C* when it opened no later than the
response of *X*, the LOAD was accepted before it closed, and no FENCE of *C*
accepted while it was open responded before the LOAD was accepted. A LOAD
may therefore return the bytes of *L* as they stood when the window opened,
and nothing older. With IQ_DEPTH 0 no window opens, so no stale read is
allowed.

A read also never returns a value older than one its cache read before, a
value that no write produced, or the value of a write accepted after the
read's data beat. The AMO result is computed from the returned old value. A
successful SC needs the cache's last LR to the same line with no SC or
INVAL of that cache in between, and no write, CLEAN or INVAL of another
cache accepted after the LR responded and responded before the SC was
accepted. The model accepts an SC failure in any case. Malformed requests
must answer ERROR and well-formed ones never, and a 64-byte LOAD returns the
addressed beat first.

A write is retired once a later write of its byte has been complete for
1,024 cycles before the oldest open read, so a stale read from a window
longer than that fails as a value that no write produced. A reset of the
whole system clears the model. A line is seeded from the home memory on its
first access after reset, and at the end of a test the home memory, read
after all lines have been taken by INVAL, must hold per byte a write that no
other write is known to follow.

The model counts the figures below, which the random tests print.

==================================== ==============================================
Figure                               Counted
==================================== ==============================================
Loads checked                        LOAD responses whose bytes were checked
Partial stores on shared lines       STOREs without a full strobe to a line that
                                     more than one cache has accessed since reset,
                                     by the state of the line in the writer's tags
                                     at acceptance (I, S, E, O, M)
Stale reads allowed                  LOAD beats with a byte that no current write
                                     explains, passed because a window covered it
Stale windows                        Lines entering an invalidation queue
==================================== ==============================================

The same file holds the ownership check. For each cache it mirrors the
core tag copy (``jl2_coh_chk``), the victim buffer (``jl2_sys_vb_chk``) and
the invalidation queue (``jl2_sys_iq_chk``). At the end of every cycle it
requires at most one cache holding a line in M, E or O, no S beside M or E,
no line in two ways of one cache, and no line in both the tags and the
victim buffer of one cache. A queued line counts as I.

4.1 Broken copies
-----------------

The byte and stale-window checks were seen failing on broken copies of the
RTL. Each copy was made by copying the tree to another folder and changing
one line there, after which the four testbench was built with
``make BUILD_JOBS=2 build/tb/four/Vjl2_tb_top`` and rand_4c was run with
``build/tb/four/Vjl2_tb_top +TEST=rand_4c +SEED=1 +verilator+seed+1
+verilator+rand+reset+2``. The changed lines and the first error of the
reference model are listed below. Cycles are those of the scoreboards.

=================== ===================================== ==========================================
Fault               Changed line                          First reference model error
=================== ===================================== ==========================================
An applied          ``jl2_req_decide.v``, apply branch:   Cycle 1129: cache 2 LOAD of 0x10040
invalidation leaves the state written by ``set_entry``    (accepted 1122) returned byte 0x10060 as
the line in S       changed from ``JL2_ST_I`` to          0xa1, the seed value, where the write of
                    ``JL2_ST_S``                          cache 0 (accepted 1028, responded 1075)
                                                          must be seen, with no stale window open
A partial store     ``jl2_req_data.v``, byte merge: the   Cycle 934: cache 1 LOAD of 0x38020
loses every byte    condition ``store_strobe[b]`` also    (accepted 843) returned byte 0x38021 as
whose halfword      requires ``store_strobe[b ^ 1]``      0x00, from a store of cache 3 accepted at
neighbour it does                                         639, where the next store of cache 3
not write                                                 (accepted 644, responded 649, line in M
                                                          at acceptance) must be seen
A store merges into ``jl2_req_decide.v``: ``writable``    Cycle 1044: cache 0 AMO of 0x28020
an O or S line      also takes ``state_shared``, so a     (accepted 971) returned byte 0x28028 as
without an Upgrade  store, AMO or SC to an O or S line    0x4e, the seed value, where the store of
                    merges in place                       cache 1 (accepted 936, responded 941,
                                                          line in S at acceptance) must be seen
=================== ===================================== ==========================================

With the first fault the ownership check also reported the applied line in
S beside an E or M copy in another cache, before the load. The second fault
drops bytes of partial stores in every state, and its first error came from
a store to an M line. In all three runs the scoreboard stopped the test at
the first error. Run on to the end with ``+verilator+error+limit+100000``,
the second copy ended with 1,662 model errors.

5 Murphi models
===============

The coherence protocol and the request pipeline are checked by two Murphi
models in ``model/``. ``make model`` (from ``model/model.mk``) installs the
rumur package when it is missing, generates C for each run into
``build/model/``, compiles it with ``cc -O2 -mcx16 -pthread`` and runs the
verifiers one after the other on two threads (MODEL_THREADS). A run fails
when the verifier reports a broken invariant, an assertion, an error or a
deadlock, or when it has not finished after MODEL_TIMEOUT seconds (300 by
default). Each run prints its states, its wall time and its CPU time. Every
run must finish within five minutes, and a run that does not is cut down,
with what it leaves out written below. When
``model/hn_model.mk`` is present, its targets (HN_MODEL_TARGETS) run before
these runs as part of ``make model``.

The protocol model (``model/jl2_protocol.m``) holds up to three caches, two
line addresses and the home with its directory. Every cache line carries its
MOESI state, a queued invalidation with its fence mark, one MSHR, one victim
entry and an inbound snoop. The request link of each cache holds two
messages and keeps them in order per line. The home serves the oldest
request of a line once the line has no open transaction, and requests for
other lines may pass it, so their order across lines is not stored. The
response and data links are drained on arrival, and snoops meet the cache in
any later state. The model follows the requirements on the home of the
interface specification (section 6.5), and a message that a state does not
expect stops the run. Data is one flag per copy, set while the copy holds
the last write, so two values catch any stale read. Caches and lines are
scalarsets, so rumur reduces states that differ only by a renaming of
caches or lines. The properties of one line are asserted in one pass over
the caches and a failure names its property. The properties are listed
below.

================== ==========================================================
Property           Statement
================== ==========================================================
Single owner       At most one cache holds the line in M, E or O, in its tags
                   or its victim buffer
S beside E or M    No cache holds S while another holds E or M
Last write         Every readable copy and every victim copy holds the last
                   write. A queued copy may be stale
Dirty data once    At most one place answers for dirty data: a tag or victim
                   in M or O, snoop data handed to the home, the home's
                   buffer, an M grant, or CLEAN data with no newer dirty copy
Memory current     When no place holds dirty data, memory holds the last write
Deadlock           Once the cores stop, every open transaction, queued entry
                   and fence completes
================== ==========================================================

The pipeline model (``model/jl2_pipeline.m``) steps one cache clock by clock.
It holds both tag copies of one set, P0 to P3 with the row each op read, the
tag write of the previous cycle, the MSHR file, the victim buffer, the
invalidation queue, the replay queue and the snoop engine with its lookup
stage. P0 grants in the order of the architecture, and the tag forwarding
is modelled as designed. The home and the fabric interface act at most once
per cycle, the core may offer one LOAD or STORE per cycle, and the home may
snoop a line that it lists and has no open transaction for. The properties
are listed below.

================== ==========================================================
Property           Statement
================== ==========================================================
Current tags       Every op reaching P3, and every snoop lookup, holds the
                   current row
One place          A line is in at most one way, and never in the tags and
                   the victim buffer at once
Tag copies         Core and snoop copies are equal after every cycle
Queued lines       A queued line is S in the tags, or S in a clean victim
                   behind its EvictClean
No message         Requests, EvictClean, Writeback and CompAck are sent only
                   while the line has no queued entry
One miss per line  No two MSHRs hold the same line
Progress           Once the core and the home stop sending work, some
                   request, miss, victim, entry or snoop completes within 8
                   cycles
================== ==========================================================

Three constants of the protocol model merge steps that no other agent can
observe. With SPLIT_ACKS 0 the CompAck is
sent in the step of its grant and the Writeback data in the step of its
WbAck. The home holds the line until then and sends no snoop for it, so
only the requester could act in between, and its line is not free until
the CompAck. With STORE_AT_GRANT 0 a store miss is modelled as a
PREFETCH_W followed by a store hit, which may come at once. With FENCE_MODEL
0 no FENCE is issued. A fence only holds back core ops and applies queued
entries, which are applied at any time anyway, so it removes behaviour and
adds none. Every protocol run of ``make model`` keeps all three steps
(SPLIT_ACKS, STORE_AT_GRANT and FENCE_MODEL at 1).

The four runs of ``make model`` are listed below. Every run uses two
request credits, so two requests for one line (an EvictClean and the next
miss) can meet in a link. The invalidation queue has one entry, so both the
early acknowledge and the apply of a snoop op on a full queue occur, except
in protocol_three, where two entries let both lines be queued at once.
Every run checks every property of its model, including the deadlock
check. The states and times are those of the runs listed in section 11.1.

============== ======== ================================ ========= ==========
Run            Model    Size                             States    Time
============== ======== ================================ ========= ==========
protocol_line  protocol 3 caches, 1 line, 3 open at once 72,964    6 s
protocol_pair  protocol 2 caches, 2 lines, 2 open at     324,993   33 s
                        once
protocol_three protocol 3 caches, 2 lines, 1 open at     1,127,695 202 s
                        once, 2 queue entries
pipeline       pipeline 1 set of 1 way, 2 lines, 1 MSHR, 187,520   75 s
                        1 victim, 1 replay slot, 1
                        queue entry
============== ======== ================================ ========= ==========

The run of three caches and two lines, protocol_three, allows one miss,
victim or CLEAN open at a time over all caches and lines, which is the
largest limit found to finish within five minutes. At a limit of two the
three steps were split over two runs, one with SPLIT_ACKS and
STORE_AT_GRANT at 1 and one with FENCE_MODEL alone at 1, each with one and
with two queue entries. Their verifiers were generated by rumur with the
options of ``make model`` from the model file with these constants
changed, and were run by hand on two threads, two at a time, on the shared
8-core host at a load average of about 29. None finished. The attempts are
listed below, with the states explored and still queued at the last
progress report before the stop.

========================== ===== ========= ======= ======= =======
Steps kept apart           Queue Explored  Queued  Wall    CPU
========================== ===== ========= ======= ======= =======
SPLIT_ACKS, STORE_AT_GRANT 2     810,000   99,409  321 s   91 s
FENCE_MODEL                2     810,000   98,871  321 s   91 s
SPLIT_ACKS, STORE_AT_GRANT 1     5,220,000 350,593 1,592 s 522 s
FENCE_MODEL                1     2,420,000 234,501 900 s   246 s
========================== ===== ========= ======= ======= =======

No error was found before the stops, and every queue was still growing.
The SPLIT_ACKS and STORE_AT_GRANT run with one queue entry had used 522 s
of CPU time (261 s on two free cores) with its queue still growing, so it
is not expected to finish within five minutes even on an idle host. Earlier
attempts agree. With two queue entries and only SPLIT_ACKS at 1 the run had
explored 2,010,000 states after 300 s on one thread, the previous release's
run with all three steps merged had 4,418,602 states and took 680 s, and
runs with every step kept apart did not finish at limits of two and six
(23.8 million states after 4,907 s at a limit of two).

The protocol model leaves out data values beyond one freshness flag per
copy, beats, LR/SC and the LR hold of CompAck, AMO (covered by the store
path), ERROR responses, the delay of the response and data links, and the
credits of the inbound links, which never run out at two lines. The run of
three caches and two lines also leaves out two or more transactions open
at once, so two misses, a miss beside a victim, and two requests that
cross at the home are not explored with three caches on two lines. Three
transactions on one line are covered by protocol_line, and two
transactions on two lines by protocol_pair, each with all three steps kept
apart.

The pipeline model leaves out P4 and P5, data, the data write buffer, byte
merge, AMO and LR, the core interface queue, response backpressure and
FENCE, the ageing of install ops and queue entries, CLEAN and INVAL, and
more than one way, because two lines in two ways never evict. With one way
the second MSHR can never reserve a way, so the file has one entry.

The pipeline run of ``make model`` has one replay slot (REPLAY_DEPTH 1),
because with the two slots of the model file it took longer than five
minutes (section 11.1). With two slots and no queue entry (IQ_DEPTH 0), run
by hand as above, it had explored over 400,000 states after 250 s and was
stopped. The run therefore also leaves out a second core request
while one is parked or in P1 to P3. Two core ops never meet in P1 to P3, a
request never waits behind an older one of its line, and the LOAD, STORE,
LOAD case of review row M2 is not reached. That case is replayed on the
RTL by the directed test ``model_store_between_loads``.

6 Formal proofs
===============

The SymbiYosys harness in ``dv/formal/`` instantiates two ``jl2_top`` beside
a home node for two lines (``jl2_fv_home.sv``), with the parameters listed
below. Every free choice of the cores and the home is an input of
``jl2_fv_top``, so the solver picks it anew in every cycle.

=============== ===== ==========================================
Parameter       Value Note
=============== ===== ==========================================
``CAPACITY``    256   Two sets
``WAYS``        2
``MSHRS``       2
``IQ_DEPTH``    2
``VICTIMS``     2     Lowest value of the range
``SNOOP_DEPTH`` 2     Lowest value of the range
``PADDR_WIDTH`` 32    Lowest value of the range
=============== ===== ==========================================

Each core (``jl2_fv_core.sv``) offers any operation code, size, AMO function
and byte mask on either line with a free offset, holds a refused request
unchanged, and reuses an ID only after the last transfer of its response.
IDs are limited to four, so at most four requests of one core are
outstanding. Response ready is free. The second line sits in the set of the
first or in the other set, chosen during reset. Store and grant data are two
free bits repeated across the beat, and no property reads data. The APB port
is idle.

The home keeps the rules of section 6.5 of the interface specification. It
queues up to two messages per cache on each outbound link, lends credits
only against free queue slots and takes queue heads at free times. Requests
of one cache are served in arrival order, one transaction per line. Snoops
go only to listed caches, grants follow rule 4 (a ReadShared with no other
holder is granted S or E freely), every Writeback gets one WbAck, and
Writeback data in state I or from a cache that no longer owns the line is
dropped. On an idle line the home may also probe a listed cache with either
snoop. Every message toward a cache waits for a credit and a free choice,
and the two grant beats come in either order. A message the home does not
expect sets ``home_error``, which the harness check ``a_home_rules`` holds
low together with a check that every line sent is one of the two.

The properties are listed below. Each is one expression over registered
state, with helper registers in the harness where it spans cycles, and each
is checked from the end of the reset walk of both caches, because the tags
hold no lines before it.

================ ================= ==================================================
Property         Assertion         Statement
================ ================= ==================================================
Single ownership a_single_owner    Per line, at most one cache in E, O or M, and no
                                   S beside E or M. The state of a cache is that of
                                   its core tag copy, else that of a victim entry
                                   that answers snoops, and I while an
                                   invalidation of the line is queued. Within one
                                   cache no line is in two ways, or in the tags
                                   and a victim entry at once
Dirty data once  a_dirty_once      Memory is stale from the first M or O copy (tags
                                   or victim entry) until the home writes it.
                                   Dropped: a stale line that is quiet (no home
                                   transaction, queued message, MSHR, victim or
                                   snoop entry names it) still has an M or O copy.
                                   Twice: the home never writes memory that is
                                   current, dirty Writeback data never comes from a
                                   cache that no longer owns the line, and two
                                   caches never hold M or O at once
Queued silence   a_queued_silent   No request, CompAck or Writeback data for a line
                                   that was queued for invalidation in the cycle
                                   before
Retire bound     a_retire_bound    An MSHR whose grant is complete retires or sends
                                   its next request within 133 counted cycles
                                   (section 6.2 of the interface specification)
================ ================= ==================================================

Each property was seen to fail on a deliberately broken copy of the RTL (of
the checker, for the retire bound) in a random simulation of the harness
with Verilator (20,000 cycles per seed),
while the unchanged RTL passed on ten seeds. The broken copies are listed
below. With the EvictClean fault two of the three runs stopped making
requests before a dirty line fell quiet, so nothing was checked there.

================ ====================================================== =========
Property         Broken copy                                            Caught on
================ ====================================================== =========
Single ownership A SnpShared leaves an E line in E                      3 of 3
                                                                        seeds
Dirty data once  A dirty victim sends EvictClean instead of Writeback   1 of 3
                                                                        seeds
Queued silence   The MSHR request ignores the invalidation queue        3 of 3
                                                                        seeds
Retire bound     A copy of jl2_retire_chk with the bound set to 3       3 of 3
                                                                        seeds
================ ====================================================== =========

The inductions carry the harness invariants listed below. Each is an
immediate assertion in ``jl2_fv_top.sv`` whose name starts with ``i_``.
Every induction job asserts all of them beside its property, so the
induction rests on all of them and each is proved, or not, in the same run.
The first five relate the directory of the harness home to the line state of
each cache. The others were written from counterexamples to induction, the
unreachable start states that the induction step found.

================ ==========================================================
Invariant        Statement
================ ==========================================================
i_home_bounded   Every queue of the harness home holds no more than its
                 depth together with the credits it has lent, the home holds
                 no more credits than each link has, and each line is in a
                 defined phase
i_directory      Per line, at most one cache is listed as owner
i_copy_listed    A cache holds an E, O or M copy only while the home lists
                 it as owner, an S copy only while the home lists it, and an
                 E or M copy only while the other cache is not listed
i_dirty_listed   A cache holds dirty data, in its tags or a victim entry,
                 only while the home lists it as owner
i_stale_held     Memory is stale only while a cache holds dirty data or the
                 home still serves the line (a transaction or a queued
                 message)
i_tag_copies     The core and snoop tag copies are equal in every set
i_tag_lines      Once the walk has ended, every valid tag entry is line A or
                 line B
i_book_lines     Every MSHR, queue entry and victim entry other than a
                 reservation names line A or line B
i_snoop_open     A busy snoop entry, and a snoop in the inbound register,
                 belongs to a snoop that the home has sent to that cache and
                 not closed
i_queued_clean   A line queued for invalidation is not M or O in the tags
i_walk           Both caches walk their tags once, from set 0, in step, and
                 until the walk ends no MSHR, victim entry, snoop entry,
                 queue entry, outbound message or home transaction is open
i_credits        Per outbound link, the credits the home has lent equal the
                 credits the cache holds plus the message on the link
i_link_lines     Outbound messages and the inbound data register name line A
                 or line B
i_victim_home    A victim entry sending Writeback data has the home in its
                 Writeback data phase for that cache and line, and one
                 waiting for WbAck has its Writeback on the link, in the home
                 queue or served
i_mshr_home      A granted MSHR (ready, install, drain or CompAck phase)
                 holds the home in its CompAck wait for that cache and line,
                 or, for a CLEAN, in its Writeback data phase
================ ==========================================================

The checks hold from the end of reset, and the tags of a cache count as
empty until its reset walk has ended. They used to start at the end of the
walk, and the induction step then began inside the walk with every other
register free.

The harness reads the internal signals below. A renamed signal stops the
read of the harness, so ``make formal`` fails rather than passing.

=================================== ==========================================
Instance in ``jl2_top``             Signals
=================================== ==========================================
``jl2_top``                         ``vb_valid_vec``, ``vb_line_flat``,
                                    ``vb_state_flat``, ``iq_valid_vec``,
                                    ``iq_line_flat``
``u_tag_array``                     ``init_done_reg``, ``walk_reg``,
                                    ``walk_set_reg``, ``mem`` of
                                    ``u_core_tags`` and ``u_snoop_tags``
``u_mshr.g_entry[m].u_entry``       ``valid_reg``, ``phase_reg``,
                                    ``kind_reg``, ``line_reg``
``u_victim_buf``                    ``busy_reg``, ``kind_reg``,
                                    ``phase_reg``, ``state_reg``,
                                    ``line_reg``
``u_snoop``                         ``ent_state_reg``, ``ent_line_reg``
``u_fabric_if``                     ``req_crd_reg``, ``rsp_crd_reg``,
                                    ``dat_crd_reg``
``u_fabric_if.u_fabric_in``         ``snp_in_valid_reg``, ``snp_in_line_reg``,
                                    ``dat_in_valid_reg``, ``dat_in_line_reg``
=================================== ==========================================

``make formal`` reads the harness once with Yosys. For each property in turn
it starts the induction job (smtbmc with yices, lengths up to 40, two solver
processes) and the pdr job (abc pdr, one process) together
(``dv/formal/race.sh``). The first of the two to end with a pass or a
failure decides, and the other is stopped. Both are limited to 21,600 s.
Then ``base_bmc`` checks every property, harness check and invariant
together from reset to depth 40, ``open_bmc`` and ``all_bmc`` follow, and
the cover and home-rule jobs run.
``dv/formal/results.sh`` prints one line per property: proved with its
engine, depth and time, failed with the failing assertion and its trace, or
not proved and bounded at the deepest depth to which no failure exists. A
job that did not run is printed as not run. An unproved property, a harness
check that did not reach its full depth and a missing job each fail the
target. The jobs ``own_step``, ``dirty_step`` and
``retire_step`` run the induction step alone at length 3 and write its
counterexample. ``open_pdr`` runs pdr on single ownership, dirty data and
the retire bound in one process, each decided on its own (``abc
--keep-going pdr``), for a host with few free solver slots. The job
``queued_step`` runs the induction step of queued silence alone at length
6. Two BMC jobs run on abc bmc3 to depth 100 within 3,600 s, because the
smtbmc runs slow down sharply past step 20: ``open_bmc`` checks single
ownership, dirty data and the retire bound, and ``all_bmc`` checks every
assertion and invariant, as ``base_bmc`` does. The cover job ``reach``
searches to depth 40 within 3,600 s, and ``home_bmc`` checks the home rules
alone to depth 40 within 540 s. Every job can be run alone
with ``make formal-<job>``, after which ``dv/formal/results.sh build/formal``
prints the summary. For a property that is not proved, it reports the
deepest depth reached by any BMC job and by the base case of its induction.
A depth of N means that no failure exists in steps 0 to N - 1 from reset.

The AIGER export of the pdr jobs used to stop on x bits. They come from the
30 ``$shiftx`` cells that Yosys builds for variable part selects that can
point past their vector (in ``jl2_mshr.v``, ``jl2_req_lookup.v`` and
``jl2_amo_alu.v``, as named by the source attributes of the cells). The x
bits appear only when those cells are mapped to gates, which sby does after
the job script, so the ``setundef -anyseq`` of the script found none.
Mapping every other cell type leaves no x bit. The pdr and bmc3 jobs now
map the design to gates within the script (``opt -full``, ``techmap``, ``opt
-fast``) and then run ``setundef -anyseq``, so each of those bits becomes a
free value in every cycle. A free value allows every behaviour that an x
allows, so a pass or a bounded result of these jobs holds for the RTL,
while a failure trace would have to be checked against the RTL. The
smtbmc jobs are read without this step.

The results below were measured on the RTL of commit ee65a8f, the release
with the register cut of ``jl2_req_pipe``. The RTL of ``jl2_top`` has not
changed since. The harness read this RTL unchanged, and every internal
signal of the table above was found. The target was not run in one pass.
Each job was started with its own ``make formal-<job>`` target, bound by
``taskset`` to six of the eight cores, with at most three solver processes
at once, and the summary was printed by ``dv/formal/results.sh``. Other
work kept the host at load averages of 27 to 30, so the bmc3 processes of
``open_bmc`` and ``all_bmc`` had only 15 and 12 minutes of CPU time in
their hour. The induction and pdr jobs of the four properties,
``open_pdr``, ``base_bmc`` and the step jobs of single ownership, dirty
data and the retire bound were not run. No new harness invariant was ready,
so no new induction was attempted for those three.

The results of the four properties are listed below.

================ =============================================================
Property         Result
================ =============================================================
Single ownership Not proved. Bounded at depth 27 from reset (``open_bmc``)
Dirty data once  Not proved. Bounded at depth 27 from reset (``open_bmc``)
Queued silence   Proved by k-induction at depth 6. The step (``queued_step``)
                 passes in 132 s and already closes at length 3. The base case
                 comes from ``all_bmc`` (25 steps)
Retire bound     Not proved. Bounded at depth 27 from reset (``open_bmc``)
================ =============================================================

The jobs that ran are listed below. Wall time includes the export of the
model by Yosys (81 s of the 132 s of ``queued_step``).

=============== ================== ========================= ======= ========
Job             Engine             Result                    Depth   Wall
=============== ================== ========================= ======= ========
``queued_step`` smtbmc yices,      Induction step passes     6       132 s
                induction only
``open_bmc``    abc bmc3           Time-out at 3,600 s,      27      3,601 s
                                   no failure
``all_bmc``     abc bmc3           Time-out at 3,600 s,      25      3,601 s
                                   no failure
``home_bmc``    smtbmc yices       Time-out at 540 s,        18      541 s
                                   no failure
``reach``       smtbmc yices,      Time-out at 3,600 s,      31      3,601 s
                cover              seven of nine reached
=============== ================== ========================= ======= ========

The cover job reached a ready core port and an accepted core request (step
6), a core response (step 8), a fabric request (step 10), a grant beat
(step 13), a queued invalidation (step 26) and dirty snoop data (step 27).
An M grant to cache 1 and a memory write were not reached in 31 steps.
Note that dirty snoop data appears first one step past the bound of
``open_bmc``, so the bounded results check very little traffic of dirty
lines. The retire bound counts 133 cycles, so no violation of it can appear
within the depths above, and its bounded result checks nothing beyond the
counter.

The random run of the harness (``make formal-sim``, ten seeds of 20,000
cycles) passed every seed on this release, with the four properties, the
home rules and all fifteen invariants checked in every cycle. Each seed made
1,210 to 1,274 fabric requests and 222 to 251 memory writes, and the longest
retire wait was 70 counted cycles.

On the RTL of commit d7e4256, the induction step of single ownership was
run three times at length 3, each time after adding the invariants that its last counterexample broke.
The first started with both snoop entries of cache 0 busy on line B, which
cache 0 held in M, with no snoop of the home open, and the line left the
tags with no victim entry and no message. That gave i_snoop_open, the line
invariants and i_tag_copies. The second started inside the reset walk of
cache 0, where the checks were off and every other register was free. That
gave the checks from reset, i_walk, and i_credits, i_link_lines,
i_victim_home and i_mshr_home. The third counterexample starts from victim
entries with encodings that no entry takes (state 6, kind 3), a victim
entry of cache 0 that takes a WbAck the home never sent (it sits in the
inbound response queue of ``jl2_fabric_in``), and a snoop entry that
becomes busy from a result of the snoop lookup stage with no snoop of the
home open. The induction still lacks invariants on the valid encodings of
every MSHR, victim and snoop entry, on the inbound response and data queues
of ``jl2_fabric_in`` against the phases of the home, and on the stage
registers of the snoop lookup and of the request pipeline (P1 to P3 and the
P4 tag write) against the MSHR, victim and snoop books. The retire bound
also needs its wait counter related to the MSHR phases and to every cycle
an MSHR may wait. Single ownership, dirty data once and the retire bound
therefore remain unproved, and ``make formal`` fails.

The same properties run in simulation as listed below.

================ ==============================================================
Property         Verilator check
================ ==============================================================
Single ownership a_single_owner of jl2_coh_chk, which fails in the cycle
                 after the ownership check of the reference model (fed by
                 jl2_coh_chk, jl2_sys_vb_chk and jl2_sys_iq_chk, with the same
                 state per cache and the same three rules) reports an error
Dirty data once  a_dirty_kept and a_dirty_once of jl2_dirty_chk, per cache,
                 on its tag writes, victim entries and outbound messages
                 (below)
Queued silence   The three assertions of jl2_sys_iq_chk, on the same messages
                 against the queue of the cycle before
Retire bound     jl2_retire_chk, the same module the harness reads
================ ==============================================================

``jl2_dirty_chk`` keeps a shadow of the core tag copy, written from the tag
writes, and reads the victim entries that answer snoops. A line is held
dirty while it is M or O in either. A handoff is a SnpResp in state I with
data, or the second beat of Writeback data in M or O. A SnpResp O keeps the
line in the cache and is not a handoff. Every time a line becomes held
dirty it owes one handoff. ``a_dirty_once`` fails on a handoff that nothing
owes. ``a_dirty_kept`` fails when a line stops being held dirty and its
handoff does not follow within 4,096 cycles in which both outbound links
hold a credit, or when the line is held dirty again before it. A line that
moves from the tags to a victim entry may be absent for up to two cycles.

The checks were run on broken copies of the RTL of this release. The tree
was copied to ``/tmp``, one line was changed there, build ``two`` was made
with ``make BUILD_JOBS=1 build/tb/two/Vjl2_tb_top`` and one test was run
with ``build/tb/two/Vjl2_tb_top +TEST=<test> +SEED=1 +verilator+seed+1
+verilator+rand+reset+2 +verilator+error+limit+1000``. The error limit lets
the run go on past the first failing checker, so the check named below is
seen to fire even where another checker fires first. The copies and their
results are listed below.

================ ================================================ ============= ====================================
Check            Line changed                                     Test          Result
================ ================================================ ============= ====================================
a_single_owner   ``jl2_req_decide.v`` 717, a SnpShared keeps the  ``rand_2c``   Fails at cycle 991, 526 times in
                 state of an E or S hit (``hit_state`` for                      the run. ``jl2_top_chk`` fires
                 ```JL2_ST_S``)                                                 first, at cycle 966
a_dirty_once     ``jl2_victim_buf.v`` 208, a SnpInv leaves a      ``rand_2c``   Fails 7 times ("handed off
                 victim entry in its state (``state_reg[i]`` for                twice"), first at cycle 685.
                 ```JL2_ST_I``)                                                 ``a_single_owner`` fires first
queued silence   ``jl2_mshr.v`` 515, the MSHR request ignores the ``rand_2c``   Fails at cycle 2,574 (a request for
(jl2_sys_iq_chk) invalidation queue (``req_queued`` tied low)     ``+IQ_LOAD``  a queued line), with
                                                                                ``a_req_not_queued`` of
                                                                                ``jl2_fabric_if_chk`` in the same
                                                                                cycle. ``fence_snoop`` passed
a_retire_bound   ``jl2_mshr_entry.v`` 464, CompAck waits for an   ``rand_2c``   Fails at cycle 848 (MSHR 3 still
                 LR release (``ack_pend`` needs ``lr_done_reg``)                granted 259 cycles after its data)
================ ================================================ ============= ====================================

The four copies were made before the last change of the register-file
simulation model, so they keep each row in a register of its own. That
model holds the same contents and simulates more slowly.

7 Checkers
==========

The bound checkers in ``dv/checkers/`` are compiled into all testbench
builds and are listed below.

================== ============== ==========================================================
Checker            Bound to       Checks
================== ============== ==========================================================
jl2_top_chk        jl2_top        Valid/ready stability, known values on valid outputs,
                                  credits on every link, one response per request ID,
                                  ownership seen at the ports, CompAck within 51 + 9 ×
                                  MSHRS cycles of the last fill beat (64 more after an LR,
                                  stalls excluded) and a watchdog on every request,
                                  transaction and snoop. Every valid, ready and credit
                                  output, ``s_apb_pready`` and ``irq`` low in every reset
                                  cycle, the first included (a_reset_quiet), each one
                                  found high also recorded for reset_outputs_low
jl2_core_if_chk    jl2_core_if    Ready low in reset, in the walk and behind a FENCE, the
                                  input queue bound, no FENCE or ERROR passed to the
                                  pipeline, response slots reserved before use, responses
                                  held while stalled, the two beats of a 64-byte LOAD
                                  together, the fence mark after the earlier responses
jl2_req_pipe_chk   jl2_req_pipe   P0 arbitration, no stall after P0, resources taken at P3
                                  free, response beats reserved at P0, the LR reservation
jl2_replay_q_chk   jl2_replay_q   Handshakes, every slot granted at P0 back at P3, age
                                  order, line matching
jl2_data_ctrl_chk  jl2_data_ctrl  No lost push, wb_hold level, one entry per key, bounded
                                  drain time
jl2_tag_array_chk  jl2_tag_array  The reset walk in order and once, no pipeline write or
                                  snoop read before it ends
jl2_regs_chk       jl2_regs       PREADY low in reset, PSLVERR only on an access, irq, first
                                  error captured
jl2_fabric_if_chk  jl2_fabric_if  Credit use, one candidate per link and cycle, SnpResp
                                  before CompAck, snoop data before Writeback data, no
                                  request, CompAck or Writeback data for a queued line, src,
                                  no inbound credit before the walk ends, inbound credit
                                  totals
jl2_snoop_chk      jl2_snoop      Snoop queue handshakes, data only when announced, a line
                                  never in the tags and the victim buffer at once, credit
                                  returns, and the 20-cycle service bound of every entry (17
                                  cycles inside the engine, 3 on the links), response credit
                                  stalls excluded
jl2_inv_queue_chk  jl2_inv_queue  Apply handshakes, occupancy, one entry per line, no entry
                                  with IQ_DEPTH 0, the marked-pending output, every granted
                                  apply done within 16 cycles
jl2_mshr_chk       jl2_mshr       Handshakes with the pipeline and the fabric interface,
                                  offered messages held until taken, install ops granted and
                                  done once, one entry per line and per {set, way}, data
                                  credits never returned beyond the beats received
jl2_victim_buf_chk jl2_victim_buf Slot life, handshakes, beat 1 after beat 0, data only
                                  after WbAck or for a CLEAN, only Writeback and EvictClean
                                  requests
jl2_sys_iq_chk     jl2_inv_queue  No message for a queued line, and a mirror of the queue
                                  for the ownership check
jl2_sys_vb_chk     jl2_victim_buf Mirror of the victim buffer for the ownership check
jl2_coh_chk        jl2_tag_array  Mirror of the core tag copy for the ownership check, and
                                  a_single_owner on the errors of that check
jl2_dirty_chk      jl2_top        Dirty data handed off exactly once (a_dirty_kept,
                                  a_dirty_once)
jl2_arb_cnt_chk    jl2_req_pipe   Counts of P0 install grants, snoop-op grants, cycles with
                                  a snoop op waiting, and installs granted while a snoop op
                                  waits, for the tests
jl2_retire_chk     jl2_top        The MSHR retire bound of the interface specification
                                  (section 6.2), also read by the formal harness
================== ============== ==========================================================

A reset clears the records of jl2_top_chk, so a request that is stuck when
the random tests reset under traffic never reaches the 20,000-cycle
watchdog. When reset is asserted, a core request, fabric transaction or
snoop that has been open for more than 2,000 cycles fails the run. Passing
runs reach 165 cycles at a reset, and 363 for the snoop that err_ovf drops.

8 Tests
=======

Each test prints ``PASS <name>`` or ``FAIL <name>``. The directed tests of
one cache (``dv/tests/tests_directed.svh``) take their expected values from
the home memory and the fabric message log. They are listed below with the
builds and seeds of ``dv/tb/tests.list``.

================ ============================================== ========================
Test             Shows                                          Build (seeds)
================ ============================================== ========================
load_miss        ReadShared per miss, E granted to a lone       one (1 2)
                 reader, 32-byte loads of either beat and
                 64-byte loads with the addressed beat first
load_hit         First beat within 5 cycles of acceptance, no   one (1 2), large (1)
                 fabric message, back-to-back hits
store_hit        Stores to E and M lines, no fabric message     one (1 2)
store_miss       ReadUnique on a store miss and the stored data one (1 2)
partial_store    Strobed stores merge into the beat             one (1 2 3), small (1),
                                                                one (4 +STRESS=2)
evict_clean      EvictClean for S and E victims                 one (1)
evict_dirty      Writeback, WbAck and the data pull for O and M one (1 2), small (1),
                 victims                                        large (1), one (4
                                                                +STRESS=2), small (4
                                                                +STRESS=2)
snp_not_present  SnpResp I for a line not held                  one (1)
snp_s_shared     SnpShared on S answered S at once              one (1)
snp_s_inv_queued SnpInv on S answered at once and applied       one (1 2), small (1)
                 later, with a notice
snp_s_inv_full   SnpInv floods beyond the queue depth with hits one (1 2), small (1),
                 streaming                                      one (4 +STRESS=2)
snp_e            SnpShared and SnpInv on E, without data        one (1)
snp_m_o          Snoops on M and O lines through the pipeline,  one (1 2), large (1),
                 with dirty data                                one (4 +STRESS=2)
snp_victim       A dirty line in the victim buffer answers      one (1), small (1), one
                 snoops                                         (4 +STRESS=2)
iq_store         A store to a queued line waits for the apply   one (1 2), small (1),
                 and sends ReadUnique                           one (4 +STRESS=2)
fence            FENCE waits for earlier requests, holds later  one (1 2), small (1),
                 ones, and applies queued invalidations         one (4 +STRESS=2)
clean            CLEAN of E and M lines, Writeback with retain, one (1 2), small (1),
                 the line kept in E                             one (4 +STRESS=2)
inval            INVAL of E and M lines, the line ends I        one (1 2), small (1),
                 everywhere                                     one (4 +STRESS=2)
prefetch_w       PREFETCH_W gains E or M without data           one (1)
amo              The nine AMO functions in .W and .D forms      one (1 2), small (1),
                                                                one (4 +STRESS=2)
lr_sc            LR/SC success, failure, and clearing of the    one (1 2), one (4
                 reservation                                    +STRESS=2)
lr_sc_miss       An LR that misses and an SC of the same        one (1 2)
                 address taken 1, 2 or 5 cycles after it (8
                 bytes) or 1 or 2 cycles after it (4 bytes).
                 The LR returns the memory value, the SC
                 succeeds, and the line and memory then hold
                 its operand. In two more pairs a SnpInv is
                 sent once the LR's grant has arrived, or
                 answered before the SC is sent. There the SC
                 must succeed only if no snoop or notice for
                 the line came between the LR's acceptance
                 and the SC's response
decode_err       Unknown ops, bad sizes, misalignment and empty one (1)
                 strobes answer ERROR with no effect
apb_regs         Register reset values, fields and access types one (1), small (1),
                                                                large (1), two (1)
apb_err          Protocol errors injected by the home set       one (1)
                 ERR_STATUS, capture the first error and raise
                 irq
reset_mid        Reset under random traffic, then the home      one (1 2 3), small (1),
                 memory decides                                 one (4 5 +STRESS=2),
                                                                small (4 +STRESS=2)
reset_first      A request waiting during reset is taken in the one (1 2), one (4
                 first ready cycle                              +STRESS=1)
================ ============================================== ========================

The system tests (``dv/tests/tests_system.svh``) run two to four caches
against the reference model and the ownership check. They are listed below
with the builds and seeds of ``dv/ref/tests.list``.

======================= ============================================ ==================
Test                    Shows                                        Build (seeds)
======================= ============================================ ==================
rand_4c                 Random loads, stores, AMOs and LR/SC from    four (1 2 3 4)
                        four caches on few lines and sets, checked
                        by the reference model, the ownership check
                        and home memory. Stores to the shared lines
                        take full, word and byte strobes
rand_2c                 The same random traffic from two caches at   tiny (1 2)
                        the formal size (2 sets, 2 ways, 2 MSHRs),
                        so that misses, evictions and snoops collide
                        on every set
load_hit_latency        Cycles from acceptance to the first beat of  one (1)
                        load hits, printed
miss_bw                 Bytes per cycle of 64-byte sequential load   one (1)
                        misses at an 80-cycle home, printed
hit_rate                Accesses per cycle of back-to-back hits      one (1)
                        (loads, full and partial stores, stores to E
                        lines), printed
snoop_bound             Largest snoop service time with 16 MSHRs     one (1)
                        busy and hits streaming, printed
fence_mp                Message passing across two caches with the   two (1)
                        SnpInv of a queued at the reader, no
                        reordering allowed (section 8.1)
fence_mp_nofence        The same pattern without FENCEs, reordering  two (1)
                        required (section 8.1)
fence_snoop             A FENCE whose marked entry is held by a      two (1)
                        stream of snoop ops answers only after its
                        line-loss notice (section 8.1)
sys_upgrade_race        Two S holders store at once, the loser's     two (1)
                        Upgrade answered with data
sys_snoop_victim        A snoop hits an M line in the victim buffer  two (1)
sys_snoop_fill_window   A snoop to the set arrives between a fill's  one (1)
                        data and its install
sys_lr_break            A snoop breaks an LR reservation             two (1)
sys_store_merge_rs      A store merges into a pending ReadShared     two (1)
                        miss
sys_clean_cross_inv     CLEAN of an M line crossed by a SnpInv       two (1)
sys_clean_cross_shared  CLEAN of an M line crossed by a SnpShared    two (1)
sys_three_targets       A miss with AMO, LOAD and AMO targets under  two (1)
                        core response backpressure, with a SnpInv
                        waiting at the home
sys_upgrade_dirty_evict UpgradeGrant in M after the owner gave dirty two (1)
                        data, then an eviction
sys_poll_queued         A polling load sees a new value within 4 ×   two (1)
                        64 cycles of the store
sys_sc_no_resv          SC without a reservation on I, S and O lines two (1)
                        sends nothing
======================= ============================================ ==================

The directed tests below were added for later review findings and for the
counterexamples of the Murphi models. They are listed in ``dv/tb/tests.list``.

=========================== ======================================== ==================
Test                        Shows                                    Build (seeds)
=========================== ======================================== ==================
clean_pin_set               CLEAN of every way of a set with data    one (1 2)
                            credits held back, then a miss to the
                            set completes
clean_pin_victim            With the data link out of credits,       one (1 2),
                            CLEANs pin as many ways of a set as      tiny (1 2),
                            leave a way, a victim slot and an MSHR   small (1)
                            free (7 of 8 on one, 1 on tiny and
                            small). A miss to the set completes
                            before any credit with one EvictClean of
                            an unpinned line, no pinned line sees a
                            request, and each pinned line hits when
                            loaded after its Writeback data
review_wb_refill            A merged beat in the write buffer never  two (1 2 3 5),
                            lands on a way evicted and refilled      four (4)
review_inv_notice           A line-loss notice precedes the FENCE    two (1 2 3 5),
                            response and every later response, for   four (4)
                            SnpInv, capacity evictions and INVAL
review_lr_sc_progress       Two caches in lock-step LR/SC loops both two (1 2 3),
                            make progress, values checked            four (4)
model_iq_victim_race        A SnpInv swept across the cycle its S    tiny (1 2 3)
                            line moves to the victim buffer
model_store_between_loads   LOAD, STORE, LOAD to one line under an S tiny (1 2 3),
                            grant, CompAck before the Upgrade        two (1 2)
=========================== ======================================== ==================

The three tests below cover review rows R8, R11 and M3. They are listed in
``dv/tests/review.list``. In review_victim_snp_shared the home holds back
the request credits of cache 0 (``cfg.req_crd_hold``) and the cache spends
the ones it has on misses to empty sets, so the EvictClean of the clean
victim waits while the snoop finds it. The state of the victim is sampled
every cycle from the ownership check's state export.

=========================== ======================================== ==================
Test                        Shows                                    Build (seeds)
=========================== ======================================== ==================
review_victim_snp_shared    E and S victims waiting for request      two (1 2, 3
                            credit answer SnpShared with SnpResp S   +STRESS=1)
                            and no data, stay clean and leave by
                            EvictClean
review_upgrade_owner_evict  PREFETCH_W on an O line beside a sharer  two (1 2, 3
                            gets UpgradeGrant M, and the eviction    +STRESS=1)
                            writes the dirty data to home memory
review_upgrade_way          A STORE merged into a ReadShared that is tiny (1 2)
                            granted S becomes an Upgrade, and two
                            misses to the set before the grant evict
                            each other, not the line, at 2 ways
=========================== ======================================== ==================

The tests below were added for mutant rows 19, 21 and 141, which no
earlier test caught, or caught only on one random seed. They are listed in
``dv/tests/mshr_wait.list``.

=========================== ======================================== ==================
Test                        Shows                                    Build (seeds)
=========================== ======================================== ==================
hit_mshr_full               With every MSHR holding a miss at a      one (1)
                            1000-cycle home and one more miss parked
                            for a free MSHR, 64 load hits are
                            accepted one per cycle, each with its
                            first beat within 5 cycles, printed
lr_load_order               A LOAD accepted 2 to 10 cycles after an  two (1)
                            LR to an S line is answered after the
                            LR. When a store of the other cache
                            reaches the home first, the LOAD returns
                            the stored bytes like the LR
park_reissue_order          A STORE to an S line parks for a free    tiny (1)
                            MSHR and is woken early by an install.
                            A LOAD of the line, swept over 31
                            delays, reissues at P0 while the STORE
                            parks again at P3 with other lines at P1
                            and P2 (5 rounds, printed), and returns
                            the stored bytes
=========================== ======================================== ==================

The tests below exercise the resources that the parameters size. They are
in ``dv/tests/tests_param.svh`` and watch the ports of cache 0. Each runs on
the builds that put its parameter at its ends, listed in
``dv/tests/param.list``.

============ ================================================== ====================
Test         Shows                                              Builds
============ ================================================== ====================
way_plru     Random hits between misses to one full set. Each   one, small, large,
             miss evicts exactly one resident line, and never   sets64, sets4k
             one of the log2(WAYS) lines used last
mshr_full    MSHRS + 4 misses to empty sets at a 400-cycle      one, small, large,
             home. Exactly MSHRS are open at the port at once,  sets4k
             STATUS.MSHRS_BUSY reads MSHRS, and a hit issued
             behind them is answered first
victim_full  VICTIMS + 3 misses into dirty sets while the home  one, small, sets64,
             holds every Writeback. Exactly VICTIMS misses go   sets4k
             out and are answered, the rest wait, and memory
             holds every evicted line afterwards
snoop_full   SnpShared to SNOOP_DEPTH + 3 M lines with no data  one, small, sets64,
             credit. The cache gives SNOOP_DEPTH snoop credits  sets4k
             after reset and returns one only after a snoop
             has sent its SnpResp and both data beats
iq_full      SnpInv floods on S lines with hits streaming. At   one, small, sets64,
             no time are more than IQ_DEPTH lines answered I    sets4k
             without their line-loss notice, so with the queue
             full or IQ_DEPTH 0 the notice comes first. The
             queue fills, and FENCE clears it
addr_top     Two lines that differ only in address bit          one, small, large,
             PADDR_WIDTH − 1, and the highest line, held,       sets4k
             snooped, evicted and written back apart
============ ================================================== ====================

The random test of several caches runs on every build of section 2 that
holds more than one cache: rand_4c on four and sets64, rand_2c on two, small,
large, sets4k, tiny and iq1. The snoop bound is measured at both MSHR ends
(snoop_bound on small and large), and the message-passing test runs at
IQ_DEPTH 0, 1, 4 and 8 (fence_mp on small, iq1, sets4k and two) and at
32 MSHRs (fence_mp on large). It needs 256 sets at least, so it does not run
on sets64. The directed tests evict_dirty, snp_s_inv_full and snp_victim
also run on sets64 and sets4k.

Each cache of rand_4c and rand_2c runs 1,500 operations (``+OPS``) in two
halves, with a reset of the whole system in the middle of the first half.
Every operation picks a line of one pool in three sets, and set 0 holds
WAYS + 2 of the lines, so every line is shared and set 0 overflows its ways.
At most six operations of a cache are outstanding. The mix is listed below.

=================== ======= ==================================================
Operation           Share   Detail
=================== ======= ==================================================
LOAD                25%     32 or 64 bytes
STORE, full beat    12%     Unique word values
STORE, partial      13%     One byte, an aligned halfword, a half beat,
                            scattered bytes or whole words, one in five each,
                            with random data
AMO                 14%     Random function, 32 or 64 bits
LR and SC           8%      After the cache drains, sometimes a LOAD between
PREFETCH_W          6%
FENCE               8%
CLEAN               7%
INVAL               7%
=================== ======= ==================================================

The test prints the loads checked, the partial stores to shared lines by
the state of the line in the writer's tags at acceptance, the stale reads
allowed and the stale windows opened, all counted by the reference model
(section 4). Without ``+IQ_LOAD`` it fails when no load was checked or no
partial store found its line in S, O or M.

The runs below were made with the reference model of this section on the
RTL of commit d7e4256, by ``dv/tb/run_tests.sh`` and the builds of
``make test``. Partial stores are summed over the runs of a row, by the
state that the store found.

======= ======================== ==== ============= ============================= ============ ======
Build   Test (seeds)             Runs Loads checked Partial stores, shared lines  Stale reads  Result
                                                    (I / S / E / O / M)           allowed
======= ======================== ==== ============= ============================= ============ ======
four    rand_4c (1 to 4,         9    1,675 to      3,001 / 292 / 108 / 193 / 603 0            pass
        301 to 305)                   1,813
four    rand_4c +IQ_LOAD (1,     3    35,199 to     none                          17 to 22     pass
        301, 302)                     37,144
two     rand_2c (1, 301 to 305)  6    832 to 888    660 / 128 / 67 / 82 / 425     0            pass
two     rand_2c +IQ_LOAD (1)     1    17,788        none                          31           pass
tiny    rand_2c (1, 2,           5    839 to 888    724 / 61 / 55 / 26 / 247      0            pass
        301 to 303)
tiny    rand_2c +IQ_LOAD (1)     1    10,137        none                          3            known
                                                                                               failure
======= ======================== ==== ============= ============================= ============ ======

The other lines of the lists on build four (review_wb_refill,
review_inv_notice and review_lr_sc_progress on seed 4, maint_rand on seed
2) passed as well, and so did the 47 runs of the other lines on build two
and the 8 runs of the other lines on tiny. The tiny run with ``+IQ_LOAD``
fails only its listed queue-fill target (peak 2 of 3), with no model error.
No line of small and sets64 was run with this model, because their builds
did not finish in the time available on a loaded machine.

The tests of CLEAN and INVAL, of the error capture, of the LR hold, of the
aged install, of register access right after reset and of the RAM tiles
(``dv/tests/tests_maint.svh``) are listed below with the builds and seeds of
``dv/tests/maint.list``. Longer seeds are in ``dv/tests/maint_long.list`` and
run only in ``make regress``.

==================== ============================================== ========================
Test                 Shows                                          Build (seeds)
==================== ============================================== ========================
maint_rand           CLEAN and INVAL mixed into loads, stores,      four (2), and in make
                                                                    regress four (1), four
                                                                    (3 to 6, 3000 ops)
                     AMOs, LR/SC, PREFETCH_W and FENCE from four
                     caches on few lines with backpressure on
                     every link, each CLEAN and INVAL checked as
                     described below
maint_victim         CLEAN and INVAL of a dirty line in the victim  two (1)
                     buffer wait for the entry to free
maint_mshr           CLEAN and INVAL wait behind an open miss of    two (1)
                     the line (load, store or AMO)
maint_queued         CLEAN and INVAL of a line whose SnpInv is      two (1 2)
                     queued regain it by ReadUnique after the apply
maint_pinned         CLEAN and INVAL of a line pinned by an         one (1)
                     earlier CLEAN whose data has no credit
maint_cross          CLEAN and INVAL crossed by a SnpInv or a       two (1 2)
                     SnpShared, forced by holding the Writeback
                     at the home and at random delays. Memory
                     holds the Writeback data after a SnpShared,
                     and after a SnpInv only when the data left
                     in state M. The other cache's INVAL then
                     leaves memory as the reference model
maint_pinned_miss    A LOAD or STORE of cache 0 meets its own       two (1)
                     CLEAN while the Writeback waits at the home
                     and a SnpInv or SnpShared has crossed it. No
                     request leaves before the Writeback data
maint_pinned_install A LOAD or STORE of cache 0 after a SnpInv      two (1)
                     crossed its CLEAN, issued from 6 cycles
                     before the WbAck reaches the cache to 16
                     after it. No request leaves before the
                     Writeback data, and the sweep places requests
                     in each of the 8 cycles before the CLEAN's
                     OKAY
err_ovf              CRD_OVF on each outbound link and IN_OVF on    one (1)
                     s_snp in ERR_STATUS, ERR_INFO, ERR_ADDR and
                     irq, a later error keeping the capture
err_mshr_targets     A grant in S to a ReadUnique or an Upgrade     one (1)
                     answers every merged target ERROR, one
                     CompAck, BAD_STATE captured
err_upg_lost         Both sharers INVAL at once and the home        two (1)
                     grants the loser's Upgrade without data. The
                     loser answers ERROR, sends one CompAck and
                     captures UPG_LOST, and the line then misses
                     again
lr_hold_expire       CompAck after an LR grant waits 64 cycles,     two (1)
                     also after the UpgradeGrant of an LR on an S
                     line, another cache's store waits for it, an
                     SC or a plain miss releases it at once
lr_hold_merged       An LR merged behind a store or load miss of    two (1)
                     its line gets no CompAck hold, a prompt SC
                     succeeds when no other cache stores, and
                     memory ends as the reference model
install_age          Installs win P0 against waiting snoop ops      one (1)
                     while SnpShared streams and core responses
                     stall, counted by jl2_arb_cnt_chk, the snoop
                     bound held
apb_first_cycle      APB read and write with the setup or the       one (1)
                     access phase in the first cycle after reset
ram_tiles            Every set and way written and read back as     one (1), sets64 (1),
                     hits, and one load miss per MSHR with all      and in make regress
                     MSHRs busy, on 128-deep, 64-deep and 32-deep   large (1), sets4k (1)
                     tiles
==================== ============================================== ========================

The test err_mshr_targets passes on the design with the error answers of
parked requests (build one, seed 1): every merged target answers ERROR,
with one request and one CompAck per round. The home model sends the grant
in S of err_mshr_targets and the UpgradeGrant of
err_upg_lost once on request of the test (``bad_grant`` and ``lost_grant``
in ``dv/tb/jl2_tb_pkg.sv``), and leaves its directory without a holder
after the refused UpgradeGrant. In install_age the snoop stream reaches
about 0.6 snoop ops per cycle, because eight snoop credits cover the round
trip of a snoop, so the installs are also held back by core response
backpressure until they age.

maint_pinned_install on build two, seed 1, accepted 26 of its 48 requests
before the CLEAN's OKAY, at least two in each of the 8 cycles before it,
and every LOAD or STORE sent its ReadShared or ReadUnique after the last
Writeback data beat.

Arrays above 1024 bits are built from register-file tiles (architecture
specification, section 3). The tile depth is 128 rows for arrays of 128 rows
or more, 64 rows above 32 rows and 32 rows otherwise. The arrays of each
build of section 2 are listed below with their rows, bits per row and tile
depth.

=================== ============= ============= ============= ============ ============
Build               Tag copy      Data bank     PLRU          Replay queue Fill buffer
=================== ============= ============= ============= ============ ============
one, two, four, iq1 512 × 288,    2048 × 256,   512 × 7,      16 × 288,    16 × 256,
                    128           128           128           32           32
small               256 × 84, 128 512 × 256,    flops         16 × 288, 32 flops
                                  128
large               1024 × 624,   8192 × 256,   1024 × 15,    16 × 288, 32 32 × 256,
                    128           128           128                        32
sets64              64 × 688, 64  512 × 256,    flops         16 × 288, 32 32 × 256,
                                  128                                      32
sets4k              4096 × 68,    8192 × 256,   4096 × 3,     16 × 288, 32 flops
                    128           128           128
tiny                flops         flops         flops         16 × 288, 32 flops
=================== ============= ============= ============= ============ ============

ram_tiles writes and reads back every row of the tag copies and data banks
of cache 0, and every fill buffer row through one load miss per MSHR, all
open at once. The replay queue has 16 rows in every build, so only the fill
buffers at 32 MSHRs reach the upper half of a 32-deep tile. In ``make test``
ram_tiles runs on one (128-deep tiles in several rows of tiles, 32-deep
tiles with 16 rows used) and on sets64 (64-deep tiles, 32-deep tiles with
all 32 rows used, 128-deep data banks), so every tile depth that a build
uses is reached with rows in both halves of its tiles. Mutants 42 to 44
drop the writes to the upper half of every tile of one depth, and each is
killed by ram_tiles. The arrays of large and sets4k, with up to 64 rows of
tiles per array, are swept by ram_tiles on large and sets4k in ``make
regress``. In ``make test`` the builds large and sets4k reach their tiles
through the random and parameter tests, on a few sets only. ram_tiles fills
empty ways, so it does not check the PLRU array, which is checked by
way_plru on one set.

A CLEAN or INVAL of maint_rand is checked once its response has arrived,
its Writeback data, EvictClean or CompAck has reached the home, the home
holds no request or transaction for the line and no cache holds the line in
its victim buffer. The check holds only on a quiet line, on which no request
of any cache was open when the operation was issued and none was issued
until the check. Other requests can change the line legally in that window,
so operations on busy lines are counted as skipped. One operation in ten is
made quiet on purpose: its worker claims the line, waits until no request
on it is open, optionally stores or loads it from its own or another cache,
and issues the operation while the other workers keep off the line. An
operation that finds its line gone sends ReadUnique or Upgrade first, and an
eviction of the line by the same cache can reach the home before that
request, so only the Writebacks and EvictCleans after the operation's last
ReadUnique or Upgrade are counted as its own. A quiet operation must leave
the line as listed below, and the home memory
must hold, per byte, a write that no other write is known to follow in the
reference model. A CLEAN on a claimed line is then loaded again, which must
hit and return the memory value.

================== =============================================================
Operation          State after a quiet operation
================== =============================================================
CLEAN              E in the requesting cache, or I when the cache evicted it
                   before the check (only for operations not claimed), owner
                   in the directory, at most one Writeback
INVAL              I in the requesting cache, not in its victim buffer, the
                   directory empty, exactly one Writeback or EvictClean
Every other cache  I, or queued for invalidation
================== =============================================================

At the end every line is compared between every cache and the home
directory, then taken by INVAL from cache 0, and the memory of each line is
checked against the reference model with every cache holding it in I.

Tests of each cover point are not yet written.

The tests below reset the cache while its queues are in use and check the
timing and order of requests around a miss. They are in
``dv/tests/tests_reset.svh`` and ``dv/tests/tests_hit.svh`` and run on the
builds and seeds of ``dv/tests/reset.list``.

================= ============================================== ========================
Test              Shows                                          Build (seeds)
================= ============================================== ========================
reset_busy        Reset of 1 to 6 cycles while MSHRs, victim     one (1 2)
                  slots, CLEAN pins, parked requests and
                  response slots are in use. Requests queued
                  during reset are taken from the first ready
                  cycle, no request is sent for a line of
                  before reset, each new line sends one
                  request, a CLEAN sends one Writeback with
                  retain, and STATUS reads idle once quiet
reset_status      After such a reset every STATUS count reads 0  one (1)
                  during the walk, and READY and IDLE are set
                  when it ends
hit_beside_miss   Load hits within 5 cycles of acceptance during one (1)
                  an LR CompAck hold and a CLEAN waiting for
                  WbAck, and within 14 cycles while a miss
                  drains eight targets
compack_targets   Stores and loads accepted during a miss are    one (1 2)
                  performed before its CompAck, so a snoop held
                  at the home until the CompAck finds every
                  store
reset_outputs_low Resets of 1 to 8 cycles of four caches at 16   four (1 2)
                  points of random traffic with backpressure:
                  during and right after the tag-clearing walk,
                  while the inbound credits are returned, as
                  requests queued in the walk are taken, under
                  traffic, and with ``irq`` high after a
                  CRD_OVF. In every reset cycle, the first one
                  and power-up included, every valid, ready and
                  credit output, ``s_apb_pready`` and ``irq``
                  of every cache must be low
================= ============================================== ========================

8.1 Message passing and loaded queues
-------------------------------------

The message-passing tests (``dv/tests/tests_fence.svh``) run two
writer-reader pairs in turn, cache 0 writing for cache 1 and then the
reverse, 1000 iterations each by default (``+ITERS``). In iteration *i* the
reader first loads a until it returns *i* - 1, so it holds a in S. The
writer then stores a = *i*, issues a FENCE in fence_mp, and stores b = *i*
to a line that it owns in M and that the reader has never held. The
reader's load of b is sent at once, and the home holds its snoop of the
writer for b until b has been stored. The load therefore misses and returns
the new b while the SnpInv of a may still wait in the reader's queue. The
reader loads a after the b data, behind a FENCE in fence_mp. A quarter of
the fence_mp iterations race load b against the writer instead and leave it
open across the FENCE. Ten hits stay outstanding on the reader throughout,
so that queued entries are not applied in idle slots.

The home holds only the snoops of b that go to the writer. A store of b
that misses then still invalidates the reader, and the pair cannot deadlock
in the testbench. The writer takes its first b in M just before its pair
starts, because the b lines of the first pair evict a line taken earlier.

Core response stalls (5 % of cycles), credit holds (10 %) and link delays
of up to one cycle with 5 % stalls are on. Longer delays or more response
stalls let nearly every entry be applied before the reader sees the new b,
because the path from the SnpInv of a to the load of a is about 60 cycles
against the 64-cycle promotion. Whether a FENCE or a load of a found a in
the queue is read from the queue mirror that ``jl2_sys_iq_chk`` keeps for
the ownership check. A reordering is a new b followed by an older a. When a
FENCE of the reader is accepted with a queued, the line-loss notice of a
must come before the FENCE response. The other checks depend on IQ_DEPTH as
listed below.

========== =============================================== ===============================
IQ_DEPTH   fence_mp                                        fence_mp_nofence
========== =============================================== ===============================
0          No reordering, a never queued                   No reordering, a never queued
1          No reordering, a queued, a FENCE found a queued a queued
2 to 8     No reordering, a queued, a FENCE found a queued At least one reordering
========== =============================================== ===============================

At IQ_DEPTH 1 every queued entry fills the queue and moves above core
requests (interface specification, section 7.1), so it is applied before
the reader can receive the new b, and no reordering is required there.

Each test prints, per reader, the iterations, the loads of b that returned
the new value, the times a entered the queue, the FENCEs and loads of a
that found a queued, the stale loads of a and the reorderings, then the
queue peak and the queue occupancy at each FENCE acceptance of that cache.
With ``+FILLS=n`` the writer also stores n lines that the reader holds in
S together with a, so that up to seven entries are queued with a.

In fence_mp the marked entries are applied in the idle slots of the
FENCE's own wait for the earlier hits, so a FENCE that does not wait for
them goes unseen. fence_snoop closes that gap with snoop ops, which outrank
every apply at P0. The reader (cache 1) holds a in S, a pool of 16 lines in
E (one per set from set 40) and keeps 8 to 12 load hits outstanding, a
number drawn per iteration. Once the writer's store of a = *i* has
responded, the home snoops every pool line of the reader with SnpInv, as
probes outside the directory protocol. Each E line needs a snoop op, and
the reader's SNOOP_DEPTH entries give bursts of eight ops in consecutive
cycles. After 0 to 12 cycles the reader stops its hits and issues a FENCE
and then a load of a. The entry of a is then a few cycles old and the queue
is not full, so between the snoop ops and the earlier hits it has no idle
slot before the FENCE marks and promotes it. The test runs 200 iterations
(``+ITERS``) with a fast home (two cycles) and quiet links. A FENCE accepted
with a queued fails the test when it responds before the line-loss notice
of a (interface specification, section 7.3), and the load of a that
follows it fails the test when it finds a still queued or returns an older
a. The test prints the iterations, the FENCEs that found a queued, those
answered before the notice, the loads of a that found it queued, the stale
loads, the stale reads counted by the reference model and the queue
occupancy at each FENCE acceptance. At IQ_DEPTH 1 the entry of a fills the
queue and moves above the hits, so it is applied before the FENCE, and the
test then requires no FENCE to find it. With IQ_DEPTH 0 it fails when a is
ever queued.

With ``+IQ_LOAD`` the random tests rand_2c and rand_4c run on a pool of up
to 16 lines, fewer when the tags cannot hold them beside one hit line per
cache. Every cache streams loads, two in three to a line of its own in set 0
and one in three to the pool, so it holds most pool lines in S while its
pipeline stays busy. One random operation in ten is a burst that stores to
every pool line at once, and about one in twelve is a sweep that loads
every pool line, so that the cache holds the whole pool in S when the next
burst of another cache comes. Request gaps and core response stalls are off and
the home answers after a fixed two cycles, so the SnpInvs of one burst
reach the other caches within a few cycles. The test prints the peak
occupancy of each queue, from the same mirror, and the stale reads counted
by the reference model. It fails when no queue reached IQ_DEPTH, or the
pool size when that is smaller, because a queued line stays in the tags
until its apply. With IQ_DEPTH 0 it fails when any entry or stale read was
seen.

The CI runs are listed in ``dv/tests/fence.list``, and longer runs for
``make regress`` in ``dv/tests/fence_long.list``. The runs below were made
with the testbench builds of ``make test`` on the RTL of commit 35d1fae, at
1000 iterations per pair.
The figures of both pairs are added up. At IQ_DEPTH 0 (small) the SnpInv of
a is answered after its apply, so a is never queued.

================ ====== ==== ========== ======= ============ ============ ===========
Test             Build  Seed Iterations New b   FENCEs with  Loads of a   Reorderings
                                                a queued     with a
                                                             queued
================ ====== ==== ========== ======= ============ ============ ===========
fence_mp         two    1    2000       1651    733          0            0
fence_mp         two    2    2000       1643    718          0            0
fence_mp_nofence two    1    2000       2000    none issued  457          400
fence_mp_nofence two    2    2000       2000    none issued  488          429
fence_mp         iq1    1    2000       1658    59           0            0
fence_mp_nofence iq1    1    2000       2000    none issued  0            0
fence_mp         small  1    2000       1608    0            0            0
fence_mp_nofence small  1    2000       2000    none issued  0            0
================ ====== ==== ========== ======= ============ ============ ===========

On the RTL of commit 767f82c, build two gave 413 reorderings in 2000 iterations of
fence_mp_nofence (seed 1, 491 loads of a with a queued) and 730 FENCEs with
a queued and no reordering in fence_mp (seed 2).

The loaded-queue runs with the pool sweeps gave the figures below, seed 1,
one run per build of section 2 that holds more than one cache. The times
full are added up over the caches of the build. Builds two, four and large
ran the RTL of commit 23b172d, the others that of commit 08d3b5c.

================ ====== ==== ============ ============= ============
Test             Build  Seed Queue peak   Times full    Stale reads
================ ====== ==== ============ ============= ============
rand_2c          two    1    8 of 8       56            230
rand_4c          four   1    8 of 8       51            164
rand_2c          large  1    8 of 8       61            121
rand_4c          sets64 1    1 of 1       5425          6
rand_2c          sets4k 1    4 of 4       43            91
rand_2c          tiny   1    2 of 8       0             45
rand_2c          iq1    1    1 of 1       765           1
rand_2c          small  1    0 of 0       0             0
================ ====== ==== ============ ============= ============

Before the sweeps, four peaked at 7 of 8 entries (seed 1, 659 bursts), and
two filled its queues only 3 times with 0 to 17 stale reads. On tiny the
four lines of the build limit the pool to three, and the queues peaked at
2 on seeds 1 to 3 (1,500 ops) and reached 3 only on seed 4 at 6,000 ops,
so the tiny run is listed in ``dv/tests/known_failures.txt``. On small
(IQ_DEPTH 0) the reference model first counted one stale read, a load
that returned a value both caches had written, taken as the older of the
two writes. The model now counts a read as stale only when no write of
its value is current, and small then gave 0 stale reads on seeds 1 and 2.
The stale reads of the other rows were counted before that change. The CI runs
one seed of the mode on every build in the table (``dv/tests/fence.list``).

A FENCE that responds without waiting for its marked entries (mutant 31 of
``dv/mutants/mutants.tsv``) survives fence_mp, because the marked entries
are applied in the idle slots of the FENCE's wait for the ten earlier hits.
fence_snoop gave the figures below on build two (RTL of commit 23b172d).
Every FENCE of the reader was accepted with exactly one entry queued, the
entry of a. With mutant 31 applied to a copy, the load of a after a FENCE
answered too early still returned the new a, because the apply of a came
first at P0. Its failures are the notice order and the loads that found a
queued, not stale data.

====== ==== ========== ============ ============== ============== ======
Design Seed Iterations FENCEs with  FENCE answered Loads of a     Stale
                       a queued     before the     with a queued  reads
                                    notice of a
====== ==== ========== ============ ============== ============== ======
RTL    1    200        200          0              0              0
RTL    2    200        200          0              0              0
Row 31 1    300        300          36             36             0
Row 31 2    300        300          33             33             0
Row 31 1    200        200          23             23             0
====== ==== ========== ============ ============== ============== ======

The last row is the run of ``dv/mutants/run.sh 31`` on the RTL of commit
08d3b5c, the others were made by hand on copies of the RTL of commit
23b172d.

On seed 1 fence_snoop also passed on four (200 of 200 FENCEs with a
queued) and on sets4k at IQ_DEPTH 4 (200 of 200). On iq1 no FENCE found a
queued, which failed the run before the check was limited to IQ_DEPTH 2
and up, and that change has not been run on iq1 again.

8.2 Buffer tiles, fill storms and first victims
-----------------------------------------------

The tests of ``dv/tests/tests_tiles.svh`` drive the cases of design review
rows T1 to T4, in which a line or beat buffer kept in a one-read, one-write
tile is accessed twice in one cycle. The accesses themselves are not
visible at the ports, so each test sweeps the timing of the second access
across the first and prints port figures that show the sweep crossed. Every
line compared holds random data written by the test, and the reference
model checks every load. The tests are listed below with the builds and
seeds of ``dv/tests/tiles.list``.

=================== ============================================== ========================
Test                Shows                                          Build (seeds)
=================== ============================================== ========================
tile_hit_pairs      Streams of 64-byte load hits, some 32-byte,    one (1 2)
                    at 10 to 85 % response stalls, return their
                    lines. Pairs of 64-byte loads accepted in
                    consecutive cycles while the response port
                    stalls are counted and must occur (T1)
tile_wb_both_beats  Partial stores to both beats of a line and a   one (1 2)
                    one-beat hit, then a 64-byte load of the line,
                    a miss that can only evict it, or a SnpShared
                    or SnpInv of it. A held fill to a set of the
                    same parity is let go 0 to 3 cycles before
                    the stores. The load data, the written back or
                    kept line and the snoop data hold both stores,
                    and each of the three readers must find both
                    beats in the write buffer at least once (T2)
tile_victim_stream  Every way of every set made dirty, then one    one (1)
                    64-byte load miss per line of the cache in
                    sequence. Memory holds every evicted line,
                    and Writebacks leave in consecutive cycles
                    (T3)
tile_victim_pull    Two dirty victims wait for WbAck. The snoop    one (1 2)
                    of one and the Writeback of the other are let
                    go at offsets of -6 to 8 cycles, so the snoop
                    reaches the cache from 8 cycles before to 6
                    cycles after the WbAck. Snoop data, memory and
                    Writeback data are compared (T3)
tile_snoop_slots    A snoop of an M line (snoop op) and a snoop    one (1 2)
                    of a dirty victim (victim copy) sent -4 to 10
                    cycles apart, and 1 to 5 cycles apart again
                    with the snoop kinds swapped. Both snoop data
                    lines, the victim's memory and the M line
                    after the snoop are compared, and both slots
                    must be written in one cycle at least once
                    (T4)
plru_reset_victim   The victims of the first two evicting misses   one (1)
                    in every set after reset are the same in every
                    set, and no line leaves a set with a free way
snoop_bound         Snoop service under fill storms (below)        one (1), large (1), with
                                                                   ``+FILL_STORM``
=================== ============================================== ========================

A one-read tile can serve two beats of the write buffer in one cycle only
when both are still held there. A store at P0 in cycle t is pushed at P5 in
cycle t + 5, and a bank drains its oldest entry in every cycle from t + 6 in
which no install writes the bank. A reader close behind the stores is
served by the P4 forwarding of the two most recent merges. A reader at P0 in cycle r therefore finds both
beats in the buffer only when the two stores were at P0 in cycles r − 4 and
r − 3 and an install to a set of the same parity was at P0 in cycle r − 1.
That install takes both write ports of the parity in the cycle in which the
first store would drain. tile_wb_both_beats sends the stores, a one-beat hit
and the reader back to back and lets a held fill go 0 to 3 cycles earlier.
Installs go ahead of core requests at P0, so in one of the four releases the
install lands between the hit and the reader. The snoop is sent with the
stores and reaches P0 four cycles after the first store, just behind the
install of the same release. The test reads the T2 count of
``jl2_data_ctrl_chk`` before and after every round, and the snoop data of a
round that reached the case must hold both stores.

In the eviction rounds of tile_wb_both_beats the set is filled first, and
the grants of WAYS − 1 misses to the set are held at the home, so that every
way but the stored line's is reserved. These held fills are let go and give
the install, and the miss behind the stores can only evict the stored line.
When the miss reaches P0 after the first held fill has retired, it can take
that way instead. The stored line then stays in the cache and is loaded and
compared. A round in which the line left before the stores is counted as not
reached.

The interface specification does not state which invalid way a miss takes
or the victim of a set after reset. The architecture specification
(section 4.4) gives a tree PLRU updated on every hit and install, the
victim as an invalid way when there is one and else the PLRU way among the
ways that no MSHR reserves, and (section 11) the PLRU array cleared by a
walk after reset. plru_reset_victim therefore checks only what follows from
these rules. Every set starts from the same cleared tree and sees the same
accesses, so every set must pick the same victims, and no line may leave a
set that still has a free way. In each set half the ways are installed one
at a time, the other half are reserved by misses held at the home, and one
more miss must then evict a valid line. The PLRU picks it while the part of
the tree above the reserved ways has seen no install since reset. The held
fills are then installed in descending line order and one more miss is
made. On build one every set evicts tag 0 first and tag 2 second.

The mode ``+FILL_STORM`` of snoop_bound holds every grant at the home until
each MSHR has one ready. The test then sends a burst of 2 × MSHRS + 16
probes to E lines, which the home sends as fast as the snoop credits
return, and after SNOOP_DEPTH + 4 cycles the home sends the held grants
back to back, one beat per cycle. Installs and snoop ops then wait at P0
together for the whole storm. Four storms are run with hits streaming and
the miss stream refilling the MSHRs between them. The mutant runner passes
no plusargs, so the test name ``snoop_bound+FILL_STORM`` selects the same
mode.

The mode ``+UPGRADE_STORM`` of snoop_bound (``dv/tests/snoop_storm.list``,
build large) makes installs ready faster than P0 can take them. Before the
storms the test loads 2 × MSHRS lines and takes each from E to S with a
SnpShared probe. In each storm half of the MSHRs hold the Upgrade of a
PREFETCH_W to one of these S lines and the other half hold a 32-byte LOAD
miss. The home holds every grant until all of them are ready, the test
sends a burst of 2 × MSHRS + 16 probes to E lines, and after SNOOP_DEPTH +
4 cycles the home lets the grants go together. The UpgradeGrants carry no
data and follow each other on the response link, while the fills take two
beats each on the data link. For the first MSHRS / 2 cycles installs
therefore become ready at up to 1.5 per cycle and a backlog builds up at
P0. Installs that always went first would take most P0 slots for the
length of the storm, and the queued snoop ops would each wait behind
them. The snoop ops must still be answered within the bound of 20
cycles. Four storms are run. The test prints the UpgradeGrants and fills
received in the storms, the installs granted at P0, how many of them were
granted while a snoop op waited, and the longest run of install grants in
consecutive cycles.

The tests printed the figures below with ``dv/tb/run_tests.sh build
dv/tests/tiles.list`` on the RTL of commit d7e4256. tile_wb_both_beats and
tile_snoop_slots were run again after their change, on the RTL of commit
5b38002 with the build one lines of the list. The times are processor
seconds of one run. Seeds 1 and 2 printed the same counts.

=================== ====== ============================================================ ====== ======
Test                Build  Figures                                                      Time   Result
=================== ====== ============================================================ ====== ======
tile_hit_pairs      one    864 loads, 864 responses compared, 122 back-to-back 64-byte  0.3 s  pass
                           pairs, 25 of them with the response port stalled
tile_wb_both_beats  one    32 rounds, 16 loads compared, 6 stored lines written back    1.0 s  pass
                           and 2 kept and compared (0 not reached), 8 snoops with data.
                           T2 count 8: loads 4, evictions 2, snoops 2, each in the
                           rounds with the fill let go 1 cycle before the stores
tile_victim_stream  one    4096 dirty lines evicted and compared, 0 wrong, ReadShared   3.1 s  pass
                           in consecutive cycles 608 times, Writeback 555 times
tile_victim_pull    one    15 offsets, snoop 8 cycles before to 6 cycles after the      0.8 s  pass
                           WbAck, 15 snoops with data, 30 lines compared
tile_snoop_slots    one    20 offsets, victim snoop 4 cycles before to 10 cycles after  1.2 s  pass
                           the snoop op, 40 snoops with data, 60 lines compared. T4
                           count 2, at offset 3 of each sweep
plru_reset_victim   one    512 sets, 0 differ from set 0, 0 evictions from a set with a 14.4 s pass
                           free way
snoop_bound         large  4 storms of 32 fills, 320 snoops in bursts of 80, service    1.4 s  pass
``+FILL_STORM``            9 cycles at most, 32 of 32 MSHRs busy
snoop_bound         one    Stopped by the 20,000-cycle response check (see below)       1.8 s  fail
``+FILL_STORM``
=================== ====== ============================================================ ====== ======

The failure of the storm mode on one is a testbench fault and is listed in
``dv/tests/known_failures.txt``. Its miss stream keeps 24 loads open and
waits for the oldest one. A load that found every MSHR busy parks, gets its
MSHR later than younger loads, and its grant is then held for the next
storm. The stream stops with 15 MSHRs busy, and the storm waits for 16
ready grants. The fix is to wait for any finished load.

Each test was also run on a copy of the tree with a fault planted in the
logic it targets, built as one and run on seed 1 with
``build/tb/one/Vjl2_tb_top +TEST=<test> +SEED=1 +verilator+seed+1
+verilator+rand+reset+2``. The faults and results are listed below.

=================== ============================================= ==================================================
Test                Fault planted                                 Result
=================== ============================================= ==================================================
tile_hit_pairs      ``jl2_core_if``: the second response queue    Fails. ``jl2_core_if_chk`` stops the run at cycle
                    write of a cycle is dropped when the first    1723 (``a_rsp_line_together``). With
                    one is made (``if (write1 && !write0)``)      ``+verilator+error+limit+100000`` the driver
                                                                  reports 66 errors (a 64-byte load answered
                                                                  SC_FAIL, beat 1 sent as beat 0) and the watchdog
                                                                  ends the run
tile_wb_both_beats  ``jl2_data_ctrl``: when both beats of a read  Fails. The scoreboard stops the run at cycle 752,
                    are held in the write buffer, the entry of    at the first 64-byte load that found both beats.
                    beat 1 is not forwarded (the second match of  With ``+verilator+error+limit+100000`` the 4
                    the cycle is skipped)                         loads, 2 Writebacks and 2 snoops of the rounds
                                                                  that reached the case differ, and no other round
tile_victim_stream  ``jl2_victim_buf``: a victim data write in    Fails, 1084 of 4096 evicted lines differ in
                    the cycle after another keeps the old beat 1  memory
                    (one row write per cycle)
tile_victim_pull    ``jl2_victim_buf``: the snoop copy reads the  Fails at offsets -2 and -1: the snoop data of the
                    entry of a Writeback pull in the same cycle   first victim is that of the second, and at -1
                    (the pull wins the read port)                 the memory of the first victim differs
tile_snoop_slots    ``jl2_snoop``: a victim copy into a snoop     Fails. ``jl2_snoop_chk`` stops the run at cycle
                    slot is dropped in a cycle with a snoop op    4431 (``a_dat_head``). With
                    write (``.wr_en (copy_wr_vld &&               ``+verilator+error+limit+100000`` the snoop data
                    !snp_data_valid)`` on the copy tile)          of the victim differs at offset 3 of both sweeps,
                                                                  the two rounds that raised the T4 count, and its
                                                                  memory at offset 3 of the second
=================== ============================================= ==================================================

The broken copies of tile_wb_both_beats and tile_snoop_slots were made
from the tree of commit 5b38002 with the changed tests. The earlier form of
tile_wb_both_beats passed on the same fault, because the P4 forwarding or
the banks served every read.

The mode ``+UPGRADE_STORM`` of snoop_bound printed the figures below with
``dv/tb/run_tests.sh build dv/tests/snoop_storm.list`` on the RTL of this
release. The time is processor seconds of one run.

=================== ====== ====================================================== ====== ======
Test                Build  Figures                                                Time   Result
=================== ====== ====================================================== ====== ======
snoop_bound         large  4 storms, 64 UpgradeGrants and 64 fills, 320 snoops    4.8 s  pass
``+UPGRADE_STORM``         in bursts of 80, service 9 cycles at most, 128
                           installs, 24 of them granted while a snoop op
                           waited, longest run of install grants 6 cycles, 32
                           of 32 MSHRs busy
=================== ====== ====================================================== ====== ======

The logic that this mode targets is the P0 arbiter. With mutant row 96
applied, which lets every install win P0 over a waiting snoop op, the mode
fails with a largest service time of 34 cycles (section 11.5).

9 Cover points
==============

The cover points below exist as ``cover property`` statements in the bound
checkers and run with every test.

================== ================== ======================================================
Cover point        Checker            Event
================== ================== ======================================================
c_fence            jl2_core_if_chk    A FENCE marks the invalidation queue
c_full             jl2_core_if_chk    Every response slot reserved or used
c_hold             jl2_data_ctrl_chk  The write buffer raises wb_hold
c_coalesce         jl2_data_ctrl_chk  A push coalesces into an entry
c_install_blocks   jl2_data_ctrl_chk  An install writes while the write buffer holds data
c_hold_push        jl2_req_pipe_chk   A push arrives while wb_hold is high
c_install_write    jl2_req_pipe_chk   An install writes the banks
c_irq              jl2_regs_chk       irq is raised
================== ================== ======================================================

The covergroups below are bound modules in ``dv/coverage/`` and are compiled
only into the coverage builds of ``make coverage``. They are sampled on the
clock and read back from the coverage data file, because ``get_coverage()``
returns 0 in Verilator. The crosses are plain crosses of all bins.

================ ============== ===========================================================
Covergroup       Bound to       Bins
================ ============== ===========================================================
cg_pipe_op       jl2_req_pipe   Every op at P2 (LOAD, STORE, AMO, LR, SC, PREFETCH_W, CLEAN,
                                INVAL, SnpShared, SnpInv, queue apply) crossed with the
                                line state found (I, S, E, O, M)
cg_snoop_lookup  jl2_snoop      Where the lookup found the line (nowhere, queued, tags in S,
                                E, O or M, victim buffer in S, E, O or M) crossed with the
                                snoop kind, and the action (answer, early acknowledge, pipe
                                op, victim buffer, retry)
cg_occupancy     jl2_regs       MSHRs and victim buffer empty and full
cg_error         jl2_regs       Each of the six protocol error types, from any source
cg_inv_queue     jl2_inv_queue  Queue full, fence mark pending, and both at once (builds
                                with IQ_DEPTH above 0)
cg_replay_q      jl2_replay_q   No free replay slot
cg_home_response jl2_top        UpgradeGrant in E, UpgradeGrant in M, WbAck
cg_home_data     jl2_top        Grant data in S, E and M, beats 0 and 1
cg_home_snoop    jl2_top        SnpShared and SnpInv
================ ============== ===========================================================

Some cross bins cannot occur by design. A SnpShared that finds S is
answered at the lookup and never becomes a pipe op, and a queue entry is
dropped when its line is granted again, so an apply never finds E, O or M.

10 Running
==========

The make targets are listed below. The CI script (``.ci/run``) runs ``make
lint``, ``make test``, ``make elab`` and ``make mutants`` from a clean clone
and prints the time each one took. The Murphi models and the formal targets
run outside CI.

=================== ============================================================
Target              Runs
=================== ============================================================
``make lint``       Verilator ``--lint-only -Wall`` and slang on the builds
                    default, small, large, layout and formal
``make test``       Builds all testbench configurations with Verilator
                    (assertions on, random initial values) and runs each entry
                    of the test lists with its seeds. Lists named
                    ``*_long.list`` are left out. Known failures are listed in
                    ``dv/tests/known_failures.txt``
``make elab``       Yosys reads the default and formal builds and fails on any
                    latch, combinational loop, undriven or multiply driven net
``make mutants``    Writes every row of ``dv/mutants/mutants.tsv`` into one copy
                    of the RTL behind a run-time select, builds the copy once
                    per configuration that the table names and runs each
                    row's test (section 11.5). Fails when a row differs from
                    its recorded result
``make model``      The four Murphi runs of section 5 with rumur, and the
                    home node models when ``model/hn_model.mk`` is present,
                    outside CI
``make formal``     The induction and pdr jobs of each property of section 6
                    side by side, then the BMC, cover and home-rule jobs,
                    outside CI, then one result line per property. Fails unless
                    every property is proved. ``make formal-<job>`` runs one
                    job of ``dv/formal/jl2_fv.sby``. ``make formal-book`` runs the two
                    jobs of section 11.5.1 one after another
``make coverage``   The test lists of ``make test`` on coverage builds (line,
                    branch and covergroup points), outside CI. It prints the RTL
                    line and branch figures and the cover points hit and missed
                    of each build alone and then of all builds merged, writes
                    the details to ``build/cov/report.txt`` (one build alone to
                    ``build/cov/report.<build>.txt``), and fails
                    below 90% of RTL lines or branches or when a run leaves no
                    data. A listed known failure that leaves no data is named
                    and left out of the figures. COV_JOBS (3) bounds the
                    parallel jobs and COV_CONFIGS limits the runs to the named
                    builds
``make regress``    Builds the configurations named in ``dv/tests/*_long.list``
                    and runs their seeds, three at a time (REGRESS_JOBS),
                    outside CI. The results go to ``build/regress``
``make gls``        The reset and read tests of ``dv/gls`` on the layout
                    netlist of ``make synth`` in Icarus, outside CI
                    (section 11.6)
``make eqy``        Proves a planted control different, then applies each
                    mutant row of ``dv/formal/eqy/rows.list`` to a copy of the
                    RTL and proves its unit equivalent to the unit of the
                    sources with eqy (sby strategy), at the parameters of
                    every shipped build, outside CI. Fails unless the control
                    fails and every proof passes
``make miter``      Reset-convergence proofs of the mutant rows of
                    ``dv/formal/miter/rows.list`` (section 11.5), outside CI.
                    Fails unless every row is proved and every control line
                    is told apart
``make miter-plru`` Victim proofs of row 26 on ``jl2_plru`` (section 11.5),
                    outside CI. Fails unless every proof passes and every
                    control job fails
=================== ============================================================

The test lists are read by ``dv/tb/run_tests.sh`` and run as listed below.

============================== ================ ===============================================
List                           Target           Tests
============================== ================ ===============================================
``dv/tb/tests.list``           ``make test``    Directed tests of one cache, review findings,
                                                Murphi counterexamples
``dv/ref/tests.list``          ``make test``    System tests against the reference model,
                                                performance figures
``dv/tests/param.list``        ``make test``    Random tests and parameter tests at the
                                                parameter ends, snoop bound and message passing
                                                at the MSHR and IQ_DEPTH ends
``dv/tests/maint.list``        ``make test``    CLEAN and INVAL, error capture, LR hold, aged
                                                install, APB after reset, RAM tiles on one and
                                                sets64
``dv/tests/fence.list``        ``make test``    Message passing and loaded queues
``dv/tests/reset.list``        ``make test``    Reset with busy queues, hits beside misses
``dv/tests/review.list``       ``make test``    Clean victims under SnpShared, an Upgrade from
                                                O followed by an eviction
``dv/tests/mshr_wait.list``    ``make test``    Hits while a request waits for a free MSHR, a
                                                LOAD behind the Upgrade of an LR, a LOAD
                                                reissued behind a STORE that parks again
``dv/tests/snoop_storm.list``  ``make test``    Snoop service under an Upgrade storm on large
``dv/tests/rand_long.list``    ``make regress`` Long seeds of the random tests
``dv/tests/maint_long.list``   ``make regress`` Long seeds of maint_rand, maint_queued and
                                                maint_cross, ram_tiles on large and sets4k
``dv/tests/fence_long.list``   ``make regress`` 10,000 iterations of the message-passing tests,
                                                long seeds of the loaded-queue mode
============================== ================ ===============================================

The random tests of several caches run in both places, as listed below
(``dv/tests/param.list``, ``dv/ref/tests.list`` and
``dv/tests/rand_long.list``).
Every run of ``make regress`` has twice the operations of a CI run (3000 per
cache instead of 1500), and its seeds do not overlap those of CI.

======= ======= ================ ============================================
Test    Build   ``make test``    ``make regress``
======= ======= ================ ============================================
rand_4c four    seeds 1 to 4     seeds 101 to 115
rand_4c sets64  seeds 1 and 2    seeds 101 to 115
rand_2c small   seeds 1 and 2    seeds 101 to 120
rand_2c large   seeds 1 and 2    seeds 101 to 115
rand_2c sets4k  seeds 1 and 2    seeds 101 to 120
rand_2c tiny    seeds 1 and 2    seeds 101 to 120
rand_2c two     seed 1           seeds 101 to 105
rand_2c iq1     seeds 1 and 2    seeds 101 to 105
======= ======= ================ ============================================

A failing regression seed is listed in ``dv/tests/known_failures.txt`` as
``<build>/<test>/<seed>`` until its cause is fixed, so that one seed does
not hide failures of the other seeds of the same test.

10.1 Build and run time
-----------------------

Verilator writes each testbench configuration as one C++ file per split of
the model (``--output-groups 0``), and the files are compiled by a sub-make
that shares the jobserver of ``make -j``. ``make test`` therefore runs at
most NPROC compile jobs over all nine builds, and the builds that finish
last get the processors the others have left idle. A configuration built on
its own compiles with BUILD_JOBS jobs, NPROC by default.

The compiler runs through ccache when it is installed, and ``.ci/run``
installs the Debian package when it is missing. The cache is kept in
``build/ccache`` (CCACHE_DIR) and hashes paths below the tree relative to
the tree (CCACHE_BASEDIR, no hash of the working folder), so a copy of the
tree in another folder finds the objects of the original. The Verilator
run-time objects and the reference model are the same in every
configuration and are compiled once. A clean clone starts with an empty
cache, so in CI the cache saves only the objects that the builds share.

After a change of one line of the RTL, only the C++ files that hold the
changed logic are compiled again, as long as the class headers stay the
same, because every file includes them through the precompiled header.
Verilator's DFG optimizer numbers its temporaries across the whole model,
so with DFG on, 15 of 38 one-line changes tried (rows of the mutant table)
changed a header and had to be compiled in full. The testbench is built
with ``-fno-dfg``, and 2 of 31 such changes then change a header, because
they remove or add a variable of the model. The other 29 change 1 to 8 of
the 68 to 116 C++ files. DFG off costs about a tenth of the simulation
speed (five tests of build one, three times each, 7.1 s of processor time
against 6.3 s).

``make mutants`` does not use the builds of ``make test``. It builds the
testbench of the mutant copy (section 11.5) once for each configuration
that the table names, with the flags of ``make test`` and through the same
compiler cache. The copy adds the package ``jl2_mutant_pkg`` to the symbol
table header that every C++ file includes, so on a clean clone none of the
model comes from the cache. For each row's test and seed the copy first
runs the test with select 0, which must pass and gives the processor time,
the cycles run and the cycle watchdog. Every test prints its cycle count
and watchdog limit at its end. A mutant run is limited to three times the
processor time that the reference run takes to simulate up to the
watchdog, and to at least 60 s. A run that stays within its watchdog stays
within this limit on a machine of any load, so the limit stops only a run
that no longer advances the simulation. The wall clock stops a run at ten
times its processor-time limit. A run stopped by either limit fails the
target, as do a build that fails and a row whose test fails with select 0.
The rows run longest reference first, MUTANT_JOBS (NPROC) at a time. With
MUTANT_CPU_MARGIN=0 and MUTANT_CPU_MIN=2, ``dv/mutants/run.sh 29 26``
stopped both runs at 3 s of processor time, reported each row as stopped by
the processor-time limit and failed.

The figures below were measured on the 8-core machine while other builds
and a synthesis run shared it, at a load average of 5 to 20. Wall times
are therefore long against processor times. "Before" is the flow of commit
23b172d (DFG on, C++ grouped into one file per optimization level), "after"
the flow of this revision. Each figure gives wall time, then processor time
where it was measured.

============================== ============================================ ============== ==============
Measurement                    Measured with                                Before         After
============================== ============================================ ============== ==============
Build one, empty cache         ``make NPROC=2 build/tb/one/Vjl2_tb_top``    277 s, 286 s   246 s, 315 s
Build sets64, empty cache      ``make build/tb/sets64/Vjl2_tb_top``         749 s, 842 s   not measured
``make lint``                  ``make lint``                                not measured   44 s, 35 s
``make elab``                  ``make elab``                                not measured   28 s, 24 s
157 tests of one, two, small,  ``dv/tb/run_tests.sh`` with TEST_JOBS=2      not measured   158 s, 208 s
tiny
============================== ============================================ ============== ==============

The 157 test runs used build one without DFG and the builds two, small and
tiny with DFG on. Verilator's own run takes 16 to 21 s of processor time
for build one and about 50 s for four and sets64.

10.2 Two-processor CI run
-------------------------

The register-file model fills each row at power-up from 32-bit draws of
``$random``. Verilator unrolled the earlier loop over single bits in every
tile of every cache, which made the C++ of each build five to seven times
larger and the Verilator run about three times longer. The run order of ``dv/tb/run_tests.sh``
puts the runs listed in ``dv/tests/run_costs.txt`` first, longest first, and
the others follow in list order. ``.ci/run`` runs the lint and elab builds
with one job per processor, and every testbench build prints the wall and
processor time of its Verilator and C++ steps.

The table below compares the Verilator output of the testbench builds
before (commit 5b38002) and after the change of the model (commit
33f5121), with Verilator's processor time and memory. It was read from
``build/tb/<build>/build.log`` of the two runs of ``.ci/run`` described
next.

========= ============ ============ ==================== ====================
Build     C++ before   C++ after    Verilator before     Verilator after
========= ============ ============ ==================== ====================
one       161 MB       33 MB        47 s, 761 MB         17 s, 261 MB
two       236 MB       43 MB        76 s, 1,365 MB       28 s, 369 MB
small     197 MB       33 MB        72 s, 1,151 MB       20 s, 298 MB
four      477 MB       71 MB        176 s, 2,537 MB      50 s, 549 MB
large     not reached  62 MB        not reached          50 s, 467 MB
sets64    not reached  80 MB        not reached          52 s, 614 MB
sets4k    not reached  45 MB        not reached          41 s, 366 MB
tiny      not reached  35 MB        not reached          24 s, 318 MB
iq1       not reached  43 MB        not reached          32 s, 361 MB
========= ============ ============ ==================== ====================

Both runs used a clean clone, an empty HOME and two processors of the
8-core host (``taskset -c 0,1``). Processes of other jobs on the host were
allowed on the same two processors during both runs, so the wall times are
upper bounds. Neither run finished, because each was stopped to keep to the
time the host was available. The times below are counted from the start of
each target.

==================== ============================== ==============================
Step                 Commit 5b38002                 Commit 33f5121
==================== ============================== ==============================
``make lint``        161 s, passed                  24 s, passed
Build one done       514 s                          285 s
Build two done       1,905 s                        400 s
Build small done     3,605 s                        958 s
Build four done      not done at 3,754 s            1,340 s
Build large done     in Verilator at 3,754 s        2,625 s
Build sets64 done    not started                    3,537 s
Build sets4k done    not started                    3,719 s
Build tiny done      not started                    3,937 s
Build iq1 done       not started                    4,079 s
``make test``        stopped at 3,754 s, 3 of 9     stopped at 4,291 s, 112 of 233
                     builds done, no test run       runs done, all passed
==================== ============================== ==============================

Compiling the nine builds from an empty cache is still most of ``make
test``. Build one takes 275 s of processor time in the compiler and 21 s in
Verilator, and build two 361 s and 32 s. In build two the model code at
-O1 takes 140 s and the test program at -O0 100 s. Compiling the model at
-O0 as well takes build two from 361 s to 239 s, but ``fence_mp`` on two
then took more than 209 s of processor time against 54 s, so the model
stays at -O1.

The longest runs of ``make test``, measured with the binaries of that run
on other processors of the host, are listed in ``dv/tests/run_costs.txt``.
Every run of one, two, four, small and large passed (193 runs, those of one
on a separate build of the same sources). The run costs and the build times
printed by each build were added after commit 33f5121. ``plru_reset_victim``
on one takes 243 s of processor time, because it walks every pair of sets,
and ``rand_4c`` on four about 24 s per seed.

10.3 CI time with the mutant table
----------------------------------

``.ci/run`` runs ``make mutants`` after ``make elab``. Its targets were
timed one at a time on the 8-core host, while other jobs kept it at load
averages of 8 to 11 and were allowed on the same processors. ``make test``
ran on a clean clone of commit 1ce8413 and ``make mutants`` on the same
clone after it, checked out at commit 858e2a4 (81 rows), both under
``taskset -c 0,1``. ``make lint`` and ``make elab`` ran on one processor
(``taskset -c 2``). Because the CI machine is idle, the estimate for CI is
the processor time of each target spread over two processors.

The whole ``.ci/run`` was then timed in one piece on a clean clone of
commit 5ba99eb, with an empty HOME and CI=true under ``taskset -c 0,1``,
while layout runs and other jobs loaded the other six processors of the
host. It passed in 2,674 s: ``make lint`` 17 s, ``make test`` 1,777 s (343
passed and the listed known failure), ``make elab`` 16 s and ``make
mutants`` 864 s (69 killed, 3 survived, 1 equivalent and 8 lost, not run,
every row as recorded). Its processor time was 5,259 s.

The measured and estimated times are listed below. The warm run removed
``build/mutants/tb`` after the cold one and ran the target again, so its
builds came from the compiler cache.

======================== ========== ============== ===================
Target                   Wall time  Processor time Two idle processors
======================== ========== ============== ===================
``make lint``            37 s       37 s           about 20 s
``make test``            2,620 s    3,474 s        about 1,740 s
``make elab``            34 s       31 s           about 17 s
``make mutants``, cold   1,009 s    1,702 s        about 850 s
``make mutants``, warm   213 s      395 s          about 200 s
``.ci/run``, estimate                              about 2,630 s
======================== ========== ============== ===================

The estimate of ``.ci/run`` is about 44 minutes against the limit of 60,
which leaves about 16 minutes for the build that finishes last and for the
other parts that cannot use both processors. The cold run of ``make
mutants`` spent its processor time as listed below. Every row ended as
recorded (69 killed, 3 survived, 1 equivalent and 8 lost, not run).

=============================================== ========== ==============
Step                                            Wall time  Processor time
=============================================== ========== ==============
Copy written and linted on five builds          27 s       not measured
Seven builds of the copy                        905 s      1,362 s
44 reference runs with select 0                 37 s       73 s
72 mutant runs                                  39 s       68 s
=============================================== ========== ==============

The copy was built for one, two, four, small, large, sets64 and tiny.
Compiling is most of both targets. The ten L2 builds of ``make test`` take
2,002 s of processor time, and the builds of the copy cannot draw on them
(section 10.1). The builds four, large and sets64 take 781 s of the 1,362
and serve five rows (33, 96, and 43, 44 and 54). Compiling the copy at
-O0 was not tried. By the figures of section 10.2 it would take about a
third off the compiling and make the runs about four times longer, so it
would gain little.

11 Results
==========

The performance tests below were run from the testbench that ``make test``
builds (build one, seed 1), and printed these figures. The results of
``make formal`` are in section 6. ``.ci/run`` on a clean clone of commit
aa86204 passed ``make lint``, ``make elab`` and ``make mutants``, and its
``make test`` ran 221 tests on nine builds with 220 passing. The one
failure, ``tiny/rand_2c +IQ_LOAD``, is listed in
``dv/tests/known_failures.txt``.

================= ========================================= =================
Test              Figure                                    Target
================= ========================================= =================
load_hit_latency  5 cycles to the first beat                5 cycles at most
hit_rate          1.000 access per cycle for loads, full    1 per cycle
                  stores, 8-byte stores and stores to E
miss_bw           11.25 bytes per cycle                     11 at least
snoop_bound       9 cycles at most over 96 snoops           20 at most
================= ========================================= =================

11.1 Murphi models
------------------

``make model HN_MODEL_THREADS=2`` ran every run on two threads, one after
the other, on the shared 8-core host at a load average of about 28, with
the states and times below. Wall times on that host are upper bounds. Every
run passed with no error and no deadlock. The home node runs came first,
and their figures are given in section 5 of ``doc/hn/models.rst``.

============== ========= ======== ========
Run            States    Wall     CPU
============== ========= ======== ========
protocol_line  72,964    6 s      3 s
protocol_pair  324,993   33 s     23 s
protocol_three 1,127,695 202 s    131 s
pipeline       187,520   75 s     48 s
============== ========= ======== ========

The pipeline run has one replay slot from this release on (section 5).
With two slots it had 2,941,384 states and took 431 s of wall time and
687 s of CPU time in the previous run of ``make model``.

Keeping the request order per line only took protocol_pair from 396,539
states to 324,993, and the one-pass property check halved the time per
state. The merged steps take the same two-cache run from 396,539 states to
126,990.

11.2 Coverage
-------------

Coverage was measured on the L2 RTL of commit ee65a8f (registered core
grant), which is unchanged up to commit 7835e48. Builds one, two and four
were measured on the tree of commit bbbed11, and small, tiny and iq1 on
that of commit 7835e48. Every run was made under ``taskset -c 2-7`` on the
shared 8-core host at a load average of 21 to 33. The build hnsys of
``dv/tb/configs.list`` is left out, because it is the system test of the
home node.

The coverage recipe passes ``--build-jobs 1`` to Verilator, which then
writes the model as one fast and one slow C++ file, and each file compiles
on one job. Compiled that way, builds one, two and four took 3,963 s,
5,543 s and 6,120 s. For small, tiny and iq1 two make variables were set
on the command line, ``VERILATOR="verilator --output-groups 0"`` and
``OPT_MAKEFLAGS="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 -j3"``. Verilator
then writes one file per split, as in the test builds, and the sub-make
compiles three files at a time. The coverage points and the optimization
are the same. Builds small and tiny compiled in 13 minutes each, and iq1
in 16. Each build was measured alone by the target as soon as it had
compiled, with the commands below. The three later commands carry the
two settings above.

============================================== =========
Command                                        Wall time
============================================== =========
``make coverage COV_JOBS=1 COV_CONFIGS=one``   1,038 s
``make coverage COV_JOBS=2 COV_CONFIGS=two``   477 s
``make coverage COV_JOBS=3 COV_CONFIGS=four``  153 s
``make coverage COV_JOBS=3 COV_CONFIGS=small`` 896 s
``make coverage COV_JOBS=3 COV_CONFIGS=tiny``  829 s
``make coverage COV_JOBS=3 COV_CONFIGS=iq1``   1,148 s
============================================== =========

The wall times of one, two and four are those of the runs alone, and those
of small, tiny and iq1 include the compile. The data files of the builds
(``build/cov/merged.<build>.dat``) were then merged by
``verilator_coverage --write`` and reported by ``dv/coverage/report.py
--target 90``, the two steps with which ``dv/coverage/run_coverage.sh``
merges its builds. The figures are listed below. The merged figures meet
the 90% target. Every run left its data file. The one failed run is the
listed known failure tiny/rand_2c ``+IQ_LOAD``, which stops at its own
check and not at an assertion.

============ ============= ============= ============= ============= ============= ============= =============
Measure      one           two           four          small         tiny          iq1           Merged
============ ============= ============= ============= ============= ============= ============= =============
RTL lines    2,210 of      2,218 of      2,199 of      2,182 of      2,207 of      2,188 of      2,263 of
             2,282 (96.8%) 2,282 (97.2%) 2,282 (96.4%) 2,282 (95.6%) 2,287 (96.5%) 2,282 (95.9%) 2,287 (99.0%)
RTL branches 847 of 898    849 of 898    846 of 898    831 of 898    849 of 902    837 of 898    886 of 902
             (94.3%)       (94.5%)       (94.2%)       (92.5%)       (94.1%)       (93.2%)       (98.2%)
Cover bins   96 of 132     118 of 132    115 of 132    110 of 129    113 of 132    112 of 132    127 of 132
Runs passed  96 of 96      49 of 49      9 of 9        26 of 26      10 of 11      5 of 5        195 of 196
============ ============= ============= ============= ============= ============= ============= =============

The totals differ between builds. tiny holds some of its arrays in the
flop arm of ``jl2_sram_1r1w.v``, five lines and four branches that the
other builds do not elaborate, and small (IQ_DEPTH 0) has no bins of the
invalidation queue.

The builds large, sets64 and sets4k were not measured on this RTL. The
compile of sets4k was stopped unfinished at the end of the run, and the
other two were not started. The figures therefore leave out the largest
cache, 32 MSHRs with four caches and 4 MSHRs with IQ_DEPTH 4.

No line, branch or bin is waived. The bins that cannot occur by design
(section 9) stay in the count as missed. What the figures leave out is
listed below.

================================ =========================================================
Left out                         Reason
================================ =========================================================
``rtl/ram/sim/*.v``              Simulation models of the PDK macros, not product RTL
Testbench, checkers, covergroups Not RTL. Only ``rtl/*.v`` and ``rtl/ram/*.v`` are counted
Build hnsys                      System test of the home node, not a build of the L2
Builds large, sets64, sets4k     Not compiled in the time of the run
================================ =========================================================

The lines and branches not reached by the merged builds are listed below
with their line numbers in this RTL. Each reason was found by reading the
RTL at that line. None was proved, and where a group is called reachable
no test of these builds reaches it.

=============================== ===================================================
Lines and branches              Reason
=============================== ===================================================
``jl2_fabric_if.v`` 497 to 499  An inbound overflow in the same cycle as a pending
                                credit-overflow report. Reachable, no test raises
                                both at once
``jl2_fabric_in.v`` 290         The line of an overflow on the snoop link.
                                ``err_ovf`` overflows the response and data links
                                only
``jl2_mshr.v`` 666, 667, 674,   A line lost to a snoop between its UpgradeGrant
``jl2_mshr_entry.v`` 252        and its install (``lost_err``). Reachable race,
                                no test
``jl2_mshr_entry.v`` 303        An UpgradeGrant in E to an Upgrade from O, which
                                the entry takes as M. The testbench home grants M
                                to every Upgrade of an owner, so no test reaches it
``jl2_mshr_entry.v`` 329, 330   A CompAck bypassed at the install without the
                                retire in the same cycle. Not known from reading
                                whether it can occur
``jl2_mshr_entry.v`` 360        A second Upgrade after a ReadShared grant whose
                                line is lost before it is sent, which becomes a
                                ReadUnique. Reachable race, no test
``jl2_plru.v`` 127              A test of the constant WAYS > 1, which holds in
                                every build
``jl2_replay_q.v`` 302, 303     A request parked on a drain woken by its MSHR's
                                retire. An MSHR drains its targets before it
                                retires, so this is a safety path
``jl2_req_decide.v`` 386, 389   PREFETCH_W that needs a way or a victim slot when
                                none is free. Reachable, no test. small reaches
                                the case of no free MSHR (383)
``jl2_req_decide.v`` 495 to 498 A drained target that meets an older op of its line
                                still in the pipe. A narrow window, not reached
``jl2_req_decide.v`` 518, 519   A new request to the line of an MSHR marked in
                                error. The error tests do not send one
``jl2_req_decide.v`` 523, 524,  A new request to the line of an MSHR in its retire
619 to 622                      cycle. A one-cycle window, not reached
``jl2_req_decide.v`` 572 to 576 An SC with a valid reservation on a line that is
                                not E or M. Every event that takes E or M away also
                                clears the reservation, so it is not expected
``jl2_snoop.v`` 514             A lookup result that is neither a retry, an op
                                request nor an answer. The three cover every result
``jl2_victim_buf.v`` 210        SnpShared on a visible victim entry in I. A visible
                                entry is never in I
``jl2_victim_buf.v`` 253        An eviction entry allocated in I. The pipe evicts
                                only valid lines
=============================== ===================================================

Four groups missed by one, two and four were reached by the new builds.
small reaches the IQ_DEPTH 0 arm of ``jl2_inv_queue.v`` (208 to 211), CLEAN
and INVAL with no free MSHR or victim slot (``jl2_req_decide.v`` 584 to
587) and PREFETCH_W with no free MSHR. tiny reaches a queued line dropped
by an eviction or an install while its entry is in flight
(``jl2_inv_queue.v`` 169, ``jl2_req_lookup.v`` 167, ``jl2_req_pipe.v``
1180).

An earlier reading of these figures said that ``err_upg_lost`` never ran
the refusal of an UpgradeGrant for a lost line. That was wrong, because
the line numbers were read one line off. Line 302 of ``jl2_mshr_entry.v``
flags the entry in error on an UpgradeGrant for a lost line or in a state
other than E or M, and it ran four times on two, once per round of
``err_upg_lost``, and twice on one (``err_mshr_targets``). The line not
run is 303, the promotion to M described above. The test checks the
refusal itself. In each of its four rounds the cache that lost must answer
its INVAL with ERROR, send exactly one Upgrade and one CompAck, capture
UPG_LOST in ERR_STATUS, ERR_INFO and ERR_ADDR, raise irq and end in I,
while the other cache captures nothing. With line 302 changed to ignore the
lost flag (``if (!upg_state_ok)``) in a copy of the tree, the test failed
on build iq1, seed 1, with 40 errors, ten per round. Both caches then
answered their INVAL with OKAY, although UPG_LOST was still captured. The
unchanged test passes on the coverage build two and on the test builds
iq1 and sets4k (seed 1). The test was therefore not changed.

The covergroups of builds with two or more caches sample the variables of
cache 0 only. Verilator 5.052 generates one sample function per covergroup,
and that function reads the sampled variables of the instance under
``g_cache[0]`` whichever instance calls it (see
``*cg_error__Vclpkg__0.cpp`` in a coverage build). A sample taken by cache
1 therefore counts the value that cache 0 holds at that moment.
``err_upg_lost`` shows the effect. Cache 1 captures UPG_LOST in every
round, and a coverage run of the test alone on two counted four BAD_STATE
samples and no UPG_LOST. Cache 0 raised no error, so its err_type variable
still held its random initial value, 5 (BAD_STATE). The bins of build one
alone (96 of 132) are sound. A bin reached only on builds with more than
one cache may have been counted from the wrong cache, and a bin missed
there may still have occurred in a cache other than 0. The merged bin
count above is given as measured. The line, branch and cover property
counts are kept per instance and are not affected. The covergroup bins
missed by the merged builds are listed below with their reasons.

============================= ===================================================
Cover point                   Reason
============================= ===================================================
cg_pipe_op apply x E, O, M    Cannot occur by design (section 9)
cg_pipe_op snp_shared x S     Cannot occur by design (section 9)
cg_error upg_lost             Raised only by cache 1 of ``err_upg_lost``, whose
                              samples read cache 0 (see above)
============================= ===================================================

The bin full x marked of cg_inv_queue, missed by one, two and four, was
counted 62 times on iq1. iq1 has two caches, so that count is subject to
the sampling fault above.

The cover properties of the bound checkers were counted in the same data
files, with the counts below.

================== ================= ====== ====== ====== ====== ===== ====== =======
Cover point        Checker           one    two    four   small  tiny  iq1    Merged
================== ================= ====== ====== ====== ====== ===== ====== =======
c_fence            jl2_core_if_chk   13     8,646  2,231  4,637  643   4,640  20,810
c_full             jl2_core_if_chk   3,844  23,263 0      9,609  0     8,942  45,658
c_hold             jl2_data_ctrl_chk 0      0      0      0      0     0      0
c_coalesce         jl2_data_ctrl_chk 37     80     407    155    276   135    1,090
c_install_blocks   jl2_data_ctrl_chk 5,168  592    1,638  232    35    592    8,257
c_both_beats_drain jl2_data_ctrl_chk 16     0      0      0      0     0      16
c_both_beats_merge jl2_data_ctrl_chk 0      0      0      0      0     0      0
c_hold_push        jl2_req_pipe_chk  0      0      0      0      0     0      0
c_install_write    jl2_req_pipe_chk  22,130 35,488 33,870 19,158 4,511 19,178 134,335
c_irq              jl2_regs_chk      684    304    0      0      0     0      988
================== ================= ====== ====== ====== ====== ===== ====== =======

No run of these builds reached c_hold, c_hold_push or c_both_beats_merge.
The write buffer never raised ``wb_hold``, so no push could meet it. The
cause was not looked into. The report of ``make coverage`` counts
covergroup bins only, so these properties are not in its figures.

``make coverage COV_JOBS=4 COV_CONFIGS="one two small tiny"`` was run
before, on the RTL of commit 81c274e, with the figures below. 181 of its
182 runs passed, and the other is the listed known failure tiny/rand_2c
``+IQ_LOAD``.

============== ============= ============= ============= ============= ==============
Measure        one           two           small         tiny          Merged
============== ============= ============= ============= ============= ==============
RTL lines      2,188 (96.9%) 2,193 (97.1%) 2,158 (95.6%) 2,178 (96.2%) 2,239 of 2,263
                                                                       (98.9%)
RTL branches   817 (94.1%)   819 (94.4%)   802 (92.4%)   816 (93.6%)   856 of 872
                                                                       (98.2%)
Cover points   96 of 132     116 of 132    110 of 129    116 of 132    127 of 132
============== ============= ============= ============= ============= ==============

11.3 Parameter range
--------------------

The snoop bound and the message-passing test were also run at the ends of
MSHRS and IQ_DEPTH, seed 1, with the figures below. The rows for large
were run on the RTL of commit 58e2d10, the row for sets4k on that of
commit 23b172d, and the others on earlier RTL.

=========== ====== ============================================ =================
Test        Build  Figure                                       Target
=========== ====== ============================================ =================
snoop_bound small  8 cycles at most over 96 snoops, 4 of 4      20 at most
                   MSHRs busy
snoop_bound large  9 cycles at most over 96 snoops, 32 of 32    20 at most
                   MSHRs busy
fence_mp    large  2000 iterations, 723 FENCEs with a queued,   none allowed
                   no reordering (32 MSHRs)
fence_mp    small  2000 iterations, no reordering (IQ_DEPTH 0)  none allowed
fence_mp    iq1    2000 iterations, no reordering (IQ_DEPTH 1)  none allowed
fence_mp    sets4k 2000 iterations, 740 FENCEs with a queued,   none allowed
                   no reordering (IQ_DEPTH 4, 4 MSHRs)
=========== ====== ============================================ =================

The parameter tests of section 8 passed on one, small, large, sets64 and
sets4k with seed 1 and printed the figures below.

=========== ============= ==================================================
Test        Builds        Figure
=========== ============= ==================================================
way_plru    small, sets4k 24 misses, no victim among the last 2 lines used
way_plru    one           48 misses, no victim among the last 3 lines used
way_plru    large, sets64 96 misses, no victim among the last 4 lines used
mshr_full   small, sets4k 4 of 4 misses open at once, STATUS.MSHRS_BUSY 4
mshr_full   one           16 of 16 misses open at once, STATUS.MSHRS_BUSY 16
mshr_full   large, sets64 32 of 32 misses open at once, STATUS.MSHRS_BUSY 32
victim_full small, sets4k 2 misses sent and answered while 2 Writebacks wait
victim_full one, sets64   8 misses sent and answered while 8 Writebacks wait
snoop_full  small, sets64 2 snoop credits after reset, 2 snoops held at once
snoop_full  one, sets4k   8 snoop credits after reset, 8 snoops held at once
iq_full     small         No line answered before its notice (IQ_DEPTH 0)
iq_full     sets64        At most 1 line queued, STATUS.IQ_ENTRIES 1
iq_full     sets4k        At most 4 lines queued, STATUS.IQ_ENTRIES 4
iq_full     one           At most 8 lines queued, STATUS.IQ_ENTRIES 8
addr_top    small, sets4k Lines 2^25 apart kept apart at PADDR_WIDTH 32
addr_top    one           Lines 2^41 apart kept apart at PADDR_WIDTH 48
addr_top    large, sets64 Lines 2^45 apart kept apart at PADDR_WIDTH 52
=========== ============= ==================================================

Each parameter test was also run once against a copy of the RTL with one
deliberate fault (rows 50 to 55 of ``dv/mutants/mutants.tsv``), and failed
every time.

11.4 Regression
---------------

``make regress`` was run on the RTL of commit bbbed11, whose L2 RTL is that
of commit ee65a8f (registered core grant), under ``taskset -c 2-7`` with
REGRESS_JOBS=3 and the 3,600 s limit per run. The 38 runs left without a
result by the attempt on commit 75c7e38 (listed further below) were given
first as REGRESS_LIST, a list of their own that holds the ``+IQ_LOAD``
lines ahead of the fence lines. The six processors allowed were shared
with other jobs (load average 23 to 33), and each compile job got a tenth
to a quarter of a processor. The C++ of the three builds that
finished took the wall and processor times below.

====== ============ ==============
Build  C++ wall     C++ processor
====== ============ ==============
iq1    3,296 s      304 s
sets4k 3,162 s      292 s
sets64 3,770 s      485 s
====== ============ ==============

The builds small, tiny and two were held back so that these three could
finish, and the nine ``+IQ_LOAD`` runs of iq1, sets4k and sets64 were then
run by ``make regress`` with a list of those three lines (920 s wall). A
``make regress`` of the other 144 runs, started when the first one ended,
compiled parts of four and large for about 20 minutes beside these runs
and was stopped before any of its runs. The results of the 38 runs are
listed below.

================== ================================= ======= ====== ====== =======
Build              Test                              Seeds   Passed Failed Not run
================== ================================= ======= ====== ====== =======
sets64             rand_4c ``+IQ_LOAD``              101-103 3      0      0
sets4k             rand_2c ``+IQ_LOAD``              101-103 3      0      0
iq1                rand_2c ``+IQ_LOAD``              101-103 3      0      0
two                rand_2c ``+IQ_LOAD +OPS=3000``    101-105 0      0      5
tiny               rand_2c ``+IQ_LOAD``              101-103 0      0      3
iq1, small, sets4k fence_mp ``+ITERS=10000``         101-103 0      0      9
iq1, small, sets4k fence_mp_nofence ``+ITERS=10000`` 101-103 0      0      9
two                fence_mp_nofence ``+ITERS=10000`` 103-105 0      0      3
================== ================================= ======= ====== ====== =======

Every run that was made allowed no stale read beyond the queued windows
and filled the invalidation queue of each cache. The sets64 runs peaked
at 1 of 1 entries with 0 stale reads in about 5,200 queued windows each
(46 to 51 s of processor time), the iq1 runs at 1 of 1 with 0 stale reads
(8.5 s), and the sets4k runs at 4 of 4 with 13 to 15 stale reads allowed
in about 1,000 windows (11 s).

The builds of two and tiny were started after these runs and were
stopped unfinished after six minutes, to leave the processors to the
coverage builds of section 11.2, so their eight ``+IQ_LOAD`` runs were not
made. The 21 fence runs were not started. Each needs about 500 s of
processor time (485 s for fence_mp_nofence on two, below), which at a
tenth of a processor is past the 3,600 s limit of a run.

A later run on the tree of commit 7835e48 (same L2 RTL) gave the six
processors to the coverage builds of section 11.2 until its end, so
these 29 runs were again not made. ``make regress`` would also have had
to compile their testbench builds again, because
``dv/tests/tests_system.svh`` changed after iq1, sets4k and sets64 were
built, and two and small had no build.

Of the other 144 runs, 30 runs of ``dv/tests/rand_long.list`` on the
three builds that had compiled were then run by ``make regress`` with a
list of their lines (630 s wall), with the results below. sets64 was
given its first five seeds of 15, so that the run would end in time.

====== ===================== ======= ====== ====== ==============
Build  Test                  Seeds   Passed Failed Processor time
====== ===================== ======= ====== ====== ==============
iq1    rand_2c ``+OPS=3000`` 101-105 5      0      12 to 14 s
sets4k rand_2c ``+OPS=3000`` 101-120 20     0      12 to 17 s
sets64 rand_4c ``+OPS=3000`` 101-105 5      0      38 to 42 s
====== ===================== ======= ====== ====== ==============

The other 114 runs of the three lists were not run on this RTL, and their
last results are those of commit 75c7e38 below. No run failed, so nothing
was added to ``dv/tests/known_failures.txt``.

The earlier runs below were made on the RTL before the registered core
grant.

``make regress`` was started on the RTL of commit 5b38002 with its three
lists, ``dv/tests/fence_long.list`` among them, 182 runs on eight builds.
On the shared host (load averages of 20 to 35 on 8 processors, this run
at nice 10) its testbench builds advanced by a few C++ files a minute, and
only build two, most of whose objects were in the compiler cache, was
finished. The builds four, iq1, large, small, sets4k, sets64 and tiny were
not. The 26 runs of build two in the three lists were run by
``dv/tb/run_tests.sh`` with the settings of ``make regress`` (3,600 s per
run), in three batches of three runs at a time. The results are listed
below.

====== ================ ========================== ====== ====== ============
Build  Test             Seeds                      Passed Failed Not finished
====== ================ ========================== ====== ====== ============
two    fence_mp         101 to 105, 10,000 iter.   0      0      5
two    fence_mp_nofence 101 to 105, 10,000 iter.   3      0      2
two    rand_2c +IQ_LOAD 101 to 105, 3,000 ops      5      0      0
two    maint_queued     3 to 5                     3      0      0
two    maint_cross      3 to 5                     3      0      0
two    rand_2c          101 to 105, 3,000 ops      5      0      0
====== ================ ========================== ====== ====== ============

Seeds 101 to 103 of fence_mp_nofence passed after about 485 s of
processor time and 2,970 s of wall time each, with 3,632 to 3,706
reorderings in the 20,000 iterations printed, as the test expects without
FENCE. Seeds 101 to 103 of fence_mp were stopped by the 3,600 s limit
after about 420 s of processor time each, with nothing printed, so they
give no result, and ``dv/tb/run_tests.sh`` counts them as failed. Seeds
104 and 105 of both tests were stopped early, because they could no
longer finish before the release. On the RTL of commit 58e2d10, built
without C++ optimization, each of these runs took about 2,000 s.
The 156 runs of the other seven builds were not run in that attempt. No
run failed a check, so nothing was added to ``dv/tests/known_failures.txt``.

The three lists were then run again by ``dv/tb/run_tests.sh`` with seven
runs at a time on the nine testbench builds of the ``.ci/run`` clone of
commit 75c7e38 (same RTL, register-file model with 32-bit power-up
draws), with a 3,000 s limit per run, beside coverage builds on the same host.
In 20 minutes 144 of the 182 runs finished and passed, and none failed. Every
run of ``dv/tests/rand_long.list`` without ``+IQ_LOAD`` and every run of
``dv/tests/maint_long.list`` passed, as did fence_mp seeds 101 to 105 and
fence_mp_nofence seeds 101 and 102 on two. The 38 runs still running or
waiting when the run was stopped are listed below. They have no result.

==================================== ======== ============
Build and test                       Seeds    Not finished
==================================== ======== ============
two rand_2c +IQ_LOAD +OPS=3000       101-105  5
two fence_mp_nofence                 103-105  3
iq1 rand_2c +IQ_LOAD                 3 seeds  3
iq1, small, sets4k fence_mp          3 each   9
iq1, small, sets4k fence_mp_nofence  3 each   9
sets64 rand_4c +IQ_LOAD              3 seeds  3
sets4k rand_2c +IQ_LOAD              3 seeds  3
tiny rand_2c +IQ_LOAD                3 seeds  3
==================================== ======== ============

The runs below were made on earlier RTL. ``dv/tb/run_tests.sh`` was run
with the regression lists
``dv/tests/rand_long.list`` and ``dv/tests/maint_long.list`` on the
testbench builds of a clean clone of commit f87da75 (the builds of its
``.ci/run``), three runs at a time with 3,600 s per run, which is what
``make regress`` runs for those two lists. All 117 runs passed, as listed
below. ``dv/tests/fence_long.list`` (10,000 iterations per run) was not run
on that RTL.

====== ============ ================================ ====== ======
Build  Test         Seeds                            Passed Failed
====== ============ ================================ ====== ======
four   rand_4c      101 to 115, 3,000 ops            15     0
sets64 rand_4c      101 to 115, 3,000 ops            15     0
small  rand_2c      101 to 120, 3,000 ops            20     0
large  rand_2c      101 to 115, 3,000 ops            15     0
sets4k rand_2c      101 to 120, 3,000 ops            20     0
tiny   rand_2c      101 to 120, 3,000 ops            20     0
four   maint_rand   1, and 3 to 6 at 3,000 ops       5      0
two    maint_queued 3 to 5                           3      0
two    maint_cross  3 to 5                           3      0
large  ram_tiles    1                                1      0
====== ============ ================================ ====== ======

The entries added to the regression lists later were run on their own on
the RTL of commit 23b172d with the testbench builds of ``make test``:
rand_2c seeds 101 to 105 at 3,000 operations on two and on iq1 (10 runs,
all passed) and ram_tiles on sets4k (passed, 16,384 lines written and read
back). ram_tiles on large passed again on that RTL.

New seeds of the random tests were also run, on the RTL of commit
fbc8660, with the operations of ``dv/tests/rand_long.list`` (3,000 per
run), two runs at a time through ``dv/tb/run_tests.sh``. The builds four
and sets64 had the C++ of ``make test``, the others were compiled
without C++ optimization, which changes only the run time. The results are
listed below.

====== ======= ============ ====== ======
Build  Test    Seeds        Passed Failed
====== ======= ============ ====== ======
four   rand_4c 301 to 340   40     0
sets64 rand_4c 301 to 320   20     0
small  rand_2c 301 to 320   20     0
sets4k rand_2c 301 to 320   20     0
tiny   rand_2c 301 to 320   20     0
====== ======= ============ ====== ======

Of ``dv/tests/fence_long.list`` only the first two lines ran, on the RTL
of commit 58e2d10 built without C++ optimization: fence_mp and
fence_mp_nofence seed 101 with 10,000 iterations on two both passed
(fence_mp 0 reorderings, fence_mp_nofence 4,057 reorderings, about 2,000 s
each). The iq1 lines were stopped unfinished and the other lines were not
run.

11.5 Mutants
------------

The mutant table ``dv/mutants/mutants.tsv`` lists deliberate test bugs, one
line of RTL each, with the line, the old and new text, the test that must
catch it and the recorded result. Rows 1 to 30 were drawn once by
``dv/mutants/draw.sh`` across the units, half in control logic. Rows 31 and
up were placed by hand, each to show that a named test catches a fault in
the logic it targets.

``make mutants`` runs in CI. ``dv/mutants/mux.py`` writes every row
recorded as killed or survived into one copy of ``rtl/`` under
``build/mutants/copy``, where the package variable
``jl2_mutant_pkg::select`` chooses between the row's new and old text. A
run sets it with ``+MUTANT=<id>``, and without the plusarg it is 0, the
unmutated design. The sources carry no select. Each row is placed on its
recorded line or on the nearest line that still holds the old text, as
``dv/mutants/apply.sh`` places it, and the smallest region of that line
that holds the difference becomes
``((jl2_mutant_pkg::select == <id>) ? (<new>) : (<old>))``. The region is
the first of the three below that fits, with the difference widened to
whole identifiers and numbers.

================= ==============================================================
Form              Region
================= ==============================================================
Primary           The differing text itself, when the old and the new text are
                  each one identifier, number or macro, with an optional ``~``
                  or ``!`` and bit selects. A lone inserted ``~`` or ``!``
                  takes the primary after it
Group             The contents of the innermost parenthesis group that holds
                  the difference at the same place in the old and the new line
                  and holds no top-level comma
Right-hand side   The statement after its first top-level ``=`` or ``<=``, up
                  to its ``;``
================= ==============================================================

Rows on one line share one region, and their selects form one chain. Each
arm keeps its own text, so it keeps its width and sign, and ``mux.py``
fails a row whose arms differ in signedness by the declarations and
literals they use. The copy is then linted by Verilator ``-Wall`` and
slang on the five builds of ``make lint``, which fails arms of different
widths and a select in a constant expression. The copy's testbench is
built once for each configuration that the table names (section 10.1),
and each row's test runs once with select 0 and once with the row's id. A
row recorded as lost must be on no line of its file, and a row recorded as
equivalent must be found, but neither is written into the copy or run.
The target prints one line per row and a count line, and fails when a row
is not as recorded, is lost without being recorded so, cannot be written,
does not build or hits its time limit, and when the row's test fails with
select 0.

The select copy was checked against the earlier flow, which wrote one row
into a copy of the whole tree and built that copy alone, on rows 17
(primary), 8 (group), 7 (right-hand side), 91 (right-hand side of a line
shared with 92 and 95) and 93 and 94 (group of a line they share). The
copy of commit 500c1d3 was run by ``dv/mutants/run.sh 17 8 7 91 93 94``
and the earlier flow by the ``dv/mutants/run.sh`` of commit 1ce8413 on the
same RTL. Each of the six
rows was killed in both, and the two logs of each row are the same apart
from the run times, first failure and cycle included. The reference runs
with select 0 of one/evict_dirty, one/load_miss, two/lr_hold_expire and
two/maint_pinned_miss printed the same logs as the unmutated builds.
tiny/rand_2c with seed 1 passed on both but took another random path from
cycle 4003 on, so a random test with select 0 is not the same run as the
same seed of ``make test``.

The test column is written as in the known failures, ``test``,
``config/test`` or ``config/test/seed``, and the test may carry plusargs
as in the result names of ``make test``
(``large/snoop_bound+UPGRADE_STORM``). Without a seed the run uses seed 1,
and the reference run that sets the time limit uses the same seed and
plusargs. A failing test, assertion or cycle watchdog is a kill.

A row whose line a later change removed is recorded as lost and is not
run. It stays in the table, and its fault is placed again, as a row of its
own, on the line that now does the same job, where such a line exists (the
lost rows below). Rows 60 and 61 were added for err_upg_lost and
lr_hold_merged.

A survivor that no test from the specification can catch is given to one
of three proofs, each outside CI and each on one solver process. Rows
recorded as "equivalent" are not run by ``make mutants``.

``make eqy`` (``dv/formal/eqy/``) takes the rows of
``dv/formal/eqy/rows.list``, each with the unit that holds its line. It
applies the row to a copy of ``rtl/``, elaborates ``jl2_top`` with the
parameters of each shipped build (default, small, large, layout and formal)
and proves with eqy that the unit below it equals the same unit of the
sources, with the RAM macros as black boxes. A row counts as equivalent
only when eqy ends with PASS in all five builds. The partitions are proved
with the sby strategy (smtbmc with yices, k-induction to depth 10). The sat
strategy of the installed eqy is not used, because it passes every
partition that holds a register of the gate copy, whatever the register
computes. Its script asks the solver for an undefined initial state and
for a defined ``$anyinit`` value at once, which no model satisfies, so no
counterexample can exist. A register that loads the inverse of its input
passes under it. Every run of ``make eqy`` therefore proves that planted
control first and stops unless eqy reports the difference. Rows 24 and 26
had been recorded as equivalent from sat-strategy runs, and the earlier
proofs quoted for rows 19 and 47 came from the same flow, so none of them
stands. The list holds no row at present.

``make miter`` (``dv/formal/miter/``) proves rows whose change the design
overwrites soon after reset, such as a reset value. Each line of
``dv/formal/miter/rows.list`` names the row, the unit, a cycle k and the
builds. The target applies the row to a copy, flattens the unit of the
sources and of the copy with the behavioural RAM models, and builds a Yosys
miter of the two with shared inputs. yosys-smtbmc with bitwuzla then
checks that every output agrees in cycles 0 to k and every register, memory
words included, agrees in cycle k. Registers without a load are removed by
the optimizer before the check, which they cannot affect. Yices was
dropped for this job because it passed 4 GB on the miter of ``jl2_top``. Both copies start from the same arbitrary power-up state,
with ``rst_n`` low in cycle 0 and high from cycle 1 on. The two copies are
the same deterministic machine apart from the row and see the same inputs,
so registers that agree in cycle k agree in every later cycle and no input
sequence can tell them apart. A later reset is a case of the same check.
The bounded check is therefore a complete proof. A control line marked
"differs" must fail, which shows that the check can fail.

Every source is read with ``FORMAL`` defined, which leaves out the random
power-up rows that the register-file model draws in an initial block, so
its rows start free like every other register. Without the define Yosys
stops on that memory initialization, as it did on this release's tree in
an attempt at row 26 on ``jl2_top`` of the formal build. With the define,
``dv/formal/miter/run.sh 24`` proved row 24 on the RTL before the
registered core grant (1361 registers equal in cycle 2, 244 s of solver
time, 10 min 49 s in all, 3.3 GB at most). That change removed the line of
row 24, and ``dv/formal/miter/run.sh 153`` proves its successor, row 153,
which sets the same bit of the reset value of ``free_reg``. On the tree of
commit f7985b6, with the outputs held low in reset, it proved the row
(1361 registers equal in cycle 2, 827 s of solver time, 16 min 39 s in
all) and told its control line apart (2 s).

``make miter-plru`` (``dv/formal/miter/plru.sh``) checks row 26 at the
victim outputs of ``jl2_plru`` instead of its registers, for the reason
given with the row below. The harness ``jl2_plru_walk_fv`` holds the
unchanged unit and a copy with the row applied under another module name,
and abc pdr proves each size given as sets:ways (by default 4:4, 8:8 and
16:4). A control job at each size drops the rule on touched ways and must
fail.

``make formal-book`` proves the MSHR book invariant that showed the line of
row 23 to be unobservable, with ``jl2_top`` of the formal build and every
input free (section 11.5.1).

Rows 80 to 82 break the logic that the reset and miss tests of section 8
target. Row 80 sends CompAck before the merged requests of a miss are
performed, row 81 parks every request to a line without an MSHR while any
MSHR is open, and row 82 keeps MSHR entries valid through reset.

Row 19 turns the clear of the replay queue's early-wake flag into a set
(the row is not the flag's reset value). A request parked for a free MSHR
then reissues every four cycles and takes P0 from core requests.
hit_mshr_full kills it, with 0.753 hits per cycle and first beats 7 cycles
after acceptance. Row 21 ORs the MSHR drain flag over all entries, so a
LOAD that meets an Upgrade opened by an LR on an S line hits the old copy
at once. lr_load_order kills it, with the LOAD answered about 200 cycles
before the earlier LR. Both rows were run on their own with the steps of
``dv/mutants/run.sh``.

Rows 90 to 97 break logic that the maintenance, LR and snoop tests target
and that no earlier row reached. Row 90 sends the Writeback data of a CLEAN
or INVAL in state I when a SnpShared has left the line in O, so the home
drops the dirty data. Row 91 lets a request pass an open CLEAN MSHR of its
line. Row 92 is the same change, and row 95 the same change run against
maint_pinned_install. Row 93 ends the CompAck hold
of an LR in the MSHR at once, and row 94 ends it only when the reservation
is used or cleared. Row 96 lets every install, not only an aged one, win P0
over a waiting snoop op. Row 97 lets a request pass the pin of an earlier
CLEAN whose data waits for a credit, and row 160 does the same on the
victim-buffer compare that now holds the pin. Row 47 names
maint_pinned_install.

In rows 90, 91, 94, 95 and 160 a bound checker stops the run before the
test's own check (``jl2_top_chk`` on Writeback data in state I from a dirty
line and on a missing CompAck, ``jl2_mshr_chk`` on two MSHRs of one line,
and ``jl2_dirty_chk`` on dirty data that left without a handoff). Run
again with ``+verilator+error+limit+1000``, the tests report their own
checks.
maint_cross reports "memory is not the last write" after every SnpShared
crossing held at the home. maint_pinned_miss reports "requests while the
CLEAN is open" and "request before the Writeback data was done", and
maint_pinned_install reports the latter for every LOAD and STORE issued
from 6 cycles before the WbAck reached the cache to the cycle it did.
lr_hold_expire sees no CompAck of its line within 400 cycles of the fill,
and with row 160 maint_pinned reports "2 requests while the CLEAN data is
pinned" in its round of a CLEAN after a store. Row 93 fails lr_hold_expire
with the CompAck 9 cycles after the fill, against 64 to 88. Row 47 survives (see
the survivors below).

Row 92 was run against maint_pinned, which it survived, because there the
line is still M and pinned in the tags when the second op arrives and the
pin holds the op. The test is deterministic, so no seed changes that, and
with ``+STRESS=1`` or ``+STRESS=2`` maint_pinned fails on the unchanged
design too, because the stress mode returns data credits that the test
withholds. The row therefore names ``two/maint_pinned_miss``, like row 91,
and ``jl2_mshr_chk`` stops its run on two MSHRs of one line.

Row 96 survived snoop_bound on large, where the largest service time rose
from 9 to 14 cycles, and the mode ``+FILL_STORM``, where it rose from 9 to
15 cycles. While grant data streams in, an install is ready at most every
other cycle, so with the row a snoop op loses at most one slot in two. A
backlog of installs builds up when UpgradeGrants, which carry no data,
arrive on the response link beside the fills. The mode ``+UPGRADE_STORM``
(section 8.2) does this with half of the MSHRs of large holding Upgrades,
and the row now names ``large/snoop_bound+UPGRADE_STORM``. With the row
applied, ``jl2_snoop_chk`` stops the run at the service bound
(``a_service``). Run again with ``+verilator+error+limit+100000``, the test
reports a largest service time of 34 cycles over 320 snoops against the
limit of 20, with 120 of the 128 installs granted while a snoop op waited
(24 of 128 on the unchanged design, 9 cycles at most). The row was then
run by ``dv/mutants/run.sh 96`` on the tree of commit 75c7e38, which
reports it killed by ``large/snoop_bound+UPGRADE_STORM``.

Row 100 turns every valid victim entry that a SnpShared hits into O, clean
ones included (review row R11). It was run on its own with the steps of
``dv/mutants/run.sh`` and is killed by review_victim_snp_shared, which finds
the E victim in O after the snoop.

Row 161 writes the way of the op at P3 into the way of every CLEAN pin
other than the one being set, in every cycle, so the pinned ways that
``jl2_req_book`` reports for a set are no longer those of its pins and a
miss may choose a pinned way as its victim. clean_pin_set does not show
it, because its CLEANs hold every victim slot and its miss waits for a
slot whichever ways are pinned. clean_pin_victim leaves a victim slot and
an MSHR free. With the row applied to a copy of the RTL, the miss evicts a
pinned line: on one (seeds 1 and 2) and tiny (seeds 1 and 2) the test
prints no EvictClean of the unpinned line and finds a request for a pinned
line when it is loaded after its CLEAN, and on small (seed 1) the miss is
not answered within 400 cycles and ``jl2_top_chk`` stops the run at its
20,000-cycle progress bound. The unchanged RTL passes all five runs, with
7 of 8 ways pinned on one and 1 on tiny and small, and one EvictClean of
the unpinned line. ``dv/mutants/run.sh 161`` reports the row killed by
``one/clean_pin_victim``, first failure a check of the test.

review_upgrade_owner_evict (review row M3) has no row. A copy whose home
grants E to an Upgrade from O, the behaviour before the finding, fails it
on its check of the granted state. The cache still installs M for an
Upgrade from O on that copy, also with the state selects of the Upgrade
install in ``jl2_mshr_entry`` (two lines) and in ``jl2_req_decide`` forced
to the granted state, one at a time. So the test has not yet been seen to
fail on lost dirty data.

The table begins with a ruled banner that names its rows deliberate test
bugs, followed by the column names. ``dv/mutants/run.sh`` and
``dv/mutants/draw.sh`` skip lines that start with ``#``.

The whole table was run on the RTL of commit bbbed11 by ``taskset -c 2-7
env MUTANT_JOBS=3 make mutants``, from an empty compiler cache. The run used
six processors of the 8-core host, which other jobs shared at load averages
of 9 to 31. The target passed, and each of the 67 rows it ran ended as
recorded. It took 13,839 s of wall time: 4,532 s for the seven unmutated
builds, about 220 s for the 43 reference runs and 9,087 s for the mutant
builds and runs. No run reached its processor-time or wall-clock limit.

Rows 156 to 160, which place the faults of lost rows on their present
lines, and rows 92 and 141 were then run on the same L2 RTL by
``MUTANT_JOBS=2 dv/mutants/run.sh 156 157 158 159 160 92 141``, and row 141
again, against park_reissue_order, by ``dv/mutants/run.sh 141``. Two later
changes reached the L2 RTL: its valid, credit and interrupt outputs are held
low while ``rst_n`` is low (commit f6f53de), and an SC without the
reservation waits behind an open MSHR of its line (commit 855d498), which
moved 16 rows of ``jl2_req_decide.v`` to new line numbers. On the tree of
commit 7c79bd8, ``MUTANT_JOBS=2 dv/mutants/run.sh 141 156 157 158 159 160
92 26 47 41 27`` ran these rows, the two older survivors and the rows
beside the changed lines again, and every one ended as recorded (8 killed,
3 survived). ``make mutants`` then ran the whole table from the select
copy on the same RTL (commit 858e2a4, section 10.3), and every row ended as
recorded. The results of those 81 rows are listed below. Row 161 was
added afterwards and run on its own (above).

========== ===== ===================================================================
Result     Rows  Row numbers
========== ===== ===================================================================
Killed     69    1, 2, 4, 5, 6, 7, 8, 9, 10, 12, 13, 15, 16, 17, 18, 19, 20, 21, 22, 25, 27, 28, 29, 30, 31, 33, 34, 35, 36, 37, 38, 41, 42, 43, 44, 45, 46, 50, 51, 52, 53, 54, 55, 60, 61, 80, 81, 82, 90, 91, 92, 93, 94, 95, 96, 100, 110, 112, 120, 130, 131, 141, 152, 154, 155, 157, 158, 159, 160
Survived   3     26, 47, 156
Equivalent 1     153
Lost       8     3, 11, 14, 23, 24, 39, 40, 97
========== ===== ===================================================================

The first failure of each killed row is counted below by the check that
reported it.

=============================================== ===== ===========================================================
First failure                                   Rows  Row numbers
=============================================== ===== ===========================================================
Check of the test (``TB ERROR``)                24    10, 15, 16, 19, 21, 25, 29, 30, 31, 33, 35, 36, 37, 38, 41, 50, 60, 61, 80, 81, 93, 100, 155, 158
Reference model                                 6     8, 18, 44, 55, 141, 152
Coherence checker                               3     34, 42, 43
``jl2_dirty_chk``                               1     160
Bound assertion of a unit                       21    2, 4, 5, 9, 12, 13, 17, 20, 27, 51, 52, 53, 54, 82, 91, 92, 95, 96, 120, 154, 157
``jl2_top_chk``, 20,000-cycle progress bound    6     6, 7, 22, 28, 110, 112
``jl2_top_chk``, other checks                   8     1, 45, 46, 90, 94, 130, 131, 159
=============================================== ===== ===========================================================

The new rows failed as follows. In row 157 ``jl2_mshr_chk``
(``a_one_way``) finds two MSHRs on one way in tiny/rand_2c. Row 158 ends the LR hold after 8 cycles, and
lr_hold_expire sees the CompAck 16 cycles after the fill, against 64 to 88.
Row 159 never ends the hold by its count, which is the change of row 94,
and ``jl2_top_chk`` finds no CompAck 259 cycles after the grant. Row 156
survives tiny/rand_2c (see the survivors below).

Row 141 is killed by park_reissue_order, where the reissued LOAD returns
the data from before the STORE (reference model error in cycle 8474, the
round at a delay of 84 cycles). tiny/rand_2c kills it only on seed 3
(stale LOAD, cycle 7476), and seeds 1, 2 and 4 to 8 pass. Row 92 is
killed by ``two/maint_pinned_miss``, where ``jl2_mshr_chk``
(``a_one_line``) finds two MSHRs of one line. Sixteen rows (2, 36, 38, 42, 43, 46, 47, 52, 60,
80, 93, 94, 95, 96, 100 and 154) compiled most of the model again in the
run of bbbed11, with 232 to 566 s of processor time in the compiler
against 2 to 104 s for the others. Row 2 was checked and changes the class
header of ``jl2_top`` in the model, which every C++ file includes (section
10.1). Of the rows run afterwards, 92, 159 and 160 took 159 to 254 s of
build wall time and the others 24 to 40 s.

The previous whole run was that of release 1.0, in ``.ci/run`` on a clean
clone of commit aa86204, where the 60 live rows of that time ended as
recorded.

The rows that lost their lines are listed below with the change that
removed each line and the row that now carries the same fault. Where the
job of the line moved, the new row applies the same operator to the same
kind of term on the line that does it now.

==== ======================== ======= ================================= =======================
Row  Line                     Commit  Change that removed the line      Fault now
==== ======================== ======= ================================= =======================
3    ``jl2_victim_buf.v:107`` ffcc5b0 The victim-buffer pick moved into 156, the wrap compare
                                      the round-robin picker            of
                                      ``jl2_rr_pick``                   ``jl2_rr_pick.v:45``
11   ``jl2_core_if.v:217``    ee65a8f Registered core grant. Every      None. The push is now
                                      request is queued, so the push    the acceptance alone,
                                      no longer leaves out a request    so the term that the
                                      granted in its acceptance cycle   row ORed is gone
14   ``jl2_req_decide.v:202`` 2a98b85 The P2 victim validity moved to   157,
                                      the PLRU                          ``jl2_req_decide.v:204``
23   ``jl2_req_book.v:120``   b020188 Area work on the request          None. No line clears
                                      pipeline, which removed the       the CLEAN flag at
                                      clear of the CLEAN flag at        retire
                                      retire (section 11.5.1)
24   ``jl2_core_if.v:458``    ee65a8f Registered core grant and         153, the same reset
                                      response slot reservation, which  bit of ``free_reg``
                                      made ``avail2_reg`` bit 2 of
                                      ``free_reg``
39   ``jl2_req_book.v:88``    d71c63d The 64-cycle count of the LR hold 158, the hold compare
                                      left ``jl2_req_book``, and each   of
                                      MSHR opened by an LR counts its   ``jl2_mshr_entry.v:378``
                                      own
40   ``jl2_req_book.v:88``    d71c63d The same change as row 39         159, the same line
97   ``jl2_req_book.v:193``   b020188 Area work on the request          160, the pin term of
                                      pipeline, which moved the pin     ``jl2_req_lookup.v:146``
                                      compare to the line held by the
                                      victim buffer
==== ======================== ======= ================================= =======================

The area work on ``jl2_req_pipe`` (section 8 of the synthesis and layout
document) also moved the other rows on the pipeline files to their new
line numbers, each checked to hold its old text. One draw of two rows per
changed file (``FIRST_ID=140 dv/mutants/draw.sh 2 jinju-l2 <file>``, the
next file from 142 on) was made on the seven changed files, and the rows
that fell on new logic were kept. They are listed below with the result
of their first run by ``dv/mutants/run.sh 141 152``. The draws on
``jl2_req_lookup.v``, ``jl2_req_decide.v``, ``jl2_req_data.v``,
``jl2_req_book.v`` and ``jl2_replay_q.v`` fell only on unchanged lines and
were not kept.

==== ======================== =============================== ===============
Row  Line                     Change                          First result
==== ======================== =============================== ===============
141  ``jl2_req_pipe.v:450``   A reissued request counts as    survived
                              the line of the op parking at   partial_store
                              P3 when its line differs
152  ``jl2_amo_alu.v:80``     The signed compare takes the    killed by amo
                              sign of a when the signs agree
==== ======================== =============================== ===============

Row 141 parks reissued requests of other lines behind a parking op and lets
a younger reissued request of the same line pass it. On a copy with the row
applied, every line of the test lists for builds one and two and seed 1 of
tiny/rand_2c passed. Seed 2 of tiny/rand_2c failed, with a LOAD that
returned a value older than one its cache had read before (reference model
error in cycle 41130). The row now names ``tiny/park_reissue_order``, and
its present results are given above.

Rows 1, 12, 13, 19, 20, 30 and 34, whose lines lie in or beside the changed
logic, were run again on the new RTL by ``dv/mutants/run.sh`` and were
killed, as recorded.

The registered core grant and response slot reservation of this release
removed the lines of rows 11 (the push of a request granted in its
acceptance cycle) and 24 (the reset value of a response-slot flag), which
are recorded as lost. Three rows were placed by hand on the new logic.
Row 153 sets one bit of the reset value of the free-slot counts of
``jl2_core_if``, as row 24 did, and is proved by ``make miter`` (the
equivalent rows below). Row 154 lets P0 read the head of the core
interface while its granted head waits to be popped, and is killed by
load_hit, where ``jl2_req_pipe_chk`` (``a_core_taken``) finds a grant
without a request. Row 155 keeps the request accepted in the cycle after a
grant away from P0 until the next cycle, and is killed by hit_rate with
0.666 accesses per cycle against 1. Rows 154 and 155 were run by
``dv/mutants/run.sh 141 92 154 155``.

Rows 29 and 31 target the invalidation queue and were run on build two,
seed 1, against tests that need an entry to stay queued, each on a copy
with the row applied, by hand on the RTL of commit 23b172d and by
``dv/mutants/run.sh`` on that of commit 08d3b5c with the same outcome. Row 29 makes the queue age downward, so every entry
is promoted above core requests almost at once. It is killed by
fence_mp_nofence, which saw no reordering in 2000 iterations (0 loads of a
with a queued, against 413 reorderings and 491 such loads on the unchanged
design), and also by rand_2c ``+IQ_LOAD``, whose queues peaked at 7 of 8
with 0 stale reads (8 of 8 and 230 stale reads unchanged). Row 31, a FENCE
that does not wait for its marked entries, survives fence_mp and is killed
by fence_snoop, where 23 of 200 FENCEs accepted with a queued answered
before the line-loss notice of a in the run of ``dv/mutants/run.sh 31``
(section 8.1).

The row proved equivalent is listed below with its proof. It keeps the
test it was last run against, which it survives. The time was measured on
the 8-core host at a load average of 13 to 17.

====== ================================ ===================== ======= ===========
Row    Change                           Proof                 Build   Time
====== ================================ ===================== ======= ===========
153    Reset value of the response-slot ``make miter``,       formal  275 s
       counts of ``jl2_core_if``        ``jl2_top``, k = 2
====== ================================ ===================== ======= ===========

The survivors are explained below. There are three, one more than the two
waived survivors that the requirements allow in the table, so all three
stand in the known issues of the README until they have a test or a proof.

====== ======================================================================
Row    Reason it survives
====== ======================================================================
26     The PLRU clearing walk counts down. From set 0 it steps to the last
       set, which ends the walk, so only the first and last sets are
       cleared and the other PLRU rows keep their power-up contents, while
       section 11 of the architecture clears the whole array. The row
       survives plru_reset_victim (section 8.2, ``dv/mutants/run.sh 26``),
       in which all 512 sets still evicted tag 0 and then tag 2. The victim
       walk reads a tree node only when eligible ways lie on both sides of
       it, and an eligible invalid way is taken before the walk is used.
       A node that decides a victim therefore has valid ways on both
       sides. A way becomes valid only by a fill install, which writes
       every node on the path of its way, so the node has been written
       since reset in both copies and the power-up contents never decide
       a victim. ``make miter-plru`` (``dv/formal/miter/plru.sh``) proves
       this for ``jl2_plru`` with the row applied against the unchanged
       unit. Both copies see the same inputs, no op reaches P1 before the
       walk of the unchanged copy has ended, and at each P2 choice every
       eligible way that is not invalid must have been touched since
       reset. Under these rules the two copies report the same victim at
       every choice that has an eligible way. abc pdr proved it at 4 sets
       and 4 ways (8 s), 8 sets and 8 ways (210 s) and 16 sets and 4 ways
       (354 s). At 128 sets and 4 ways, the PLRU of the layout build, it
       was stopped undecided after 19 min 51 s at frame 133 (under 0.6 GB).
       The control job of each size drops the rule on touched ways and
       fails, as it must. The rule itself, that a valid way was installed
       since the last reset, rests on the tag-clearing walk and on the
       install path of ``jl2_req_decide``, and is not proved. ``make
       miter`` cannot prove the row. The PLRU rows that the row leaves
       uncleared differ between the copies for as long as no install
       writes them, so registers never agree by a fixed cycle k in any
       build with more than two sets. In the two sets of the formal build
       the count down visits the same sets as the count up. With the sby
       strategy of eqy (``dv/formal/eqy/run.sh 26``, 34 minutes for the
       five builds) every partition of ``jl2_plru`` but ``walk_set_reg``
       was proved in the builds default, small, large and layout, and
       ``walk_set_reg`` failed in each. The formal build passed.
47     A request that meets a line pinned by an earlier CLEAN. The row
       survives maint_pinned_miss and maint_pinned_install, which sweeps
       the request across the install of the CLEAN. With the row applied
       a LOAD or STORE that hits the line and reaches the pipeline in the
       one cycle in which the CLEAN's install is written is answered at
       once, instead of after the Writeback data has left. The interface
       specification allows both, because the pin lasts from the Writeback
       until the WbAck (section 6.3) and only a miss must wait for the
       victim entry, so no test of the specification can catch the row. A
       test of the pipeline timing of the architecture specification
       could. The eqy result recorded earlier for this row is withdrawn,
       because inputs are known for which the module outputs differ.
156    The wrap compare of ``jl2_rr_pick`` is inverted, so a picker whose
       pool is empty moves its pointer to index 0 instead of one index on.
       The pointer is read only as the start of the next round-robin pick,
       so the row changes only which of two entries that become pending in
       the same cycle is served first, in the request, CompAck and install
       picks of the MSHR file and the request and data picks of the victim
       buffer. On tiny/rand_2c seed 1 the row is seen at the ports: the
       run ends in cycle 46,984 against 47,262, with 227 successful SCs
       against 229. The test still passes, because the interface
       specification leaves free the order of requests to different lines
       (section 5.5) and the outcome of an SC outside the case that must
       succeed (section 8). No test from the specification can catch the
       row, and no proof of equivalence can exist.
====== ======================================================================

11.5.1 CLEAN flag of row 23
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Row 23 makes the retire of MSHR m set ``clean_reg[m]`` of ``jl2_req_book``
instead of clearing it. It is not a reset value, and the flag differs again
after every retire, so reset convergence does not apply. The flag is read
only as ``lookup_clean`` at the index of the MSHR line match, and
``jl2_req_lookup`` passes it on as ``lk_clean`` only when the match comes
from the MSHR file, because an allocation at P3 forwards its own flag. The
MSHR file matches only entries whose ``valid_vec`` bit is set, and every
allocation writes the flag in both copies. The row is therefore never seen
if no valid entry has been retired since its allocation. If that holds in
every reachable state, the two copies keep equal registers apart from the
flags of entries that are not valid, which are never read, so they cannot
be told apart.

The bound checker ``dv/checkers/jl2_req_book_chk.sv`` keeps one bit per
MSHR, set by an allocation and cleared by a retire in the order of the
book (allocation last), and states the three properties below. ``make
formal-book`` proves them on ``jl2_top`` of the formal build with every
input free, so no rule of the environment is assumed, by k-induction
(``book_ind``) and by abc pdr (``book_pdr``). The testbench checks
a_valid_live in every build.

============== ===========================================================
Property       Statement
============== ===========================================================
a_alloc_free   An allocation names an MSHR that is neither valid nor busy
a_retire_clear A retire names an MSHR that is no longer valid
a_valid_live   Every valid MSHR has been allocated since its last retire
============== ===========================================================

Both jobs were also run on a copy in which an MSHR in the retire phase
stays valid at its retire (line 372 of ``jl2_mshr_entry.v``, ``if
(retire_hit)`` made ``if (1'b0)``). There the base case found no failure
to depth 12 and the induction failed at a_retire_clear. A BMC of the
same copy to depth 24 failed a_retire_clear in step 23 (166 s), and its
pdr job ended without a result at its 1,200 s limit.

The clear of ``clean_reg[m]`` at retire, the line of row 23, has since
been removed from ``jl2_req_book``, because this invariant shows that it
is never seen. Row 23 is recorded as lost. ``make formal-book`` still
proves the three properties, now on the design without the clear.

11.6 Gate-level tests
---------------------

``make gls`` was run on the layout netlist that ``make synth-layout``
wrote from the RTL of commit 5ba99eb, which holds every valid, credit and
irq output low in reset (122,744 cells, 15,198 flops, 32,228.9 um2), and
both tests passed with the figures of the table below. The reset test saw
no control output high or unknown in any reset cycle. The run before it,
on the RTL with the registered core grant (123,002 cells), passed with the
same figures. The earlier run, on the netlist of commit 5b38002 (122,873 cells, 15,193
flops, 32,163.0 um2), ran the two tests side by side, each by
``make gls`` with its own ``GLS_TESTS`` and ``GLS_DIR``. Its results are
listed below.

===== ====== ================================================================
Test  Result Figures printed
===== ====== ================================================================
read  PASS   8 ReadShared and 8 CompAck, 32 beats compared, no cycle with an
             unknown control output, 48 cycles returning a data credit,
             errors 0
reset PASS   No control output high or unknown in reset, no cycle with an
             unknown control in 2,265, ``s_core_req_ready`` high at cycle
             129, 35 cycles returning an inbound credit, 18 register reads
             right, first access complete (ReadShared, two core responses,
             CompAck, SnpResp)
===== ====== ================================================================

The results below are those of earlier netlists.

The reset and read tests of ``make gls`` are described in section 6 of the
synthesis and layout document, with their results. Both pass on the layout
netlist of commit c4caed6. On that of fbc8660 the reset test failed,
because four error registers read X after reset in the simulation, which
the reset of the inbound message fields of ``jl2_fabric_in`` removed.

Both tests were run on broken copies of the layout netlists of ``make
synth`` on the RTL of commits 2ad5991 and fbc8660, by ``make gls`` with
``GLS_NETLIST`` pointing at the copy (for 2ad5991 with the same Icarus
command lines). Each copy has one fault edited into the netlist text.
Either a flop output is cut from the flop and tied to a constant, or the D
input of a flop is fed from its own output while ``rst_n`` is low, which
removes its reset and keeps its power-up X. The copies were made under
``build/`` and are not part of the repository. The earlier tests drove one
line in a set with index bit 0 set and sampled the idle outputs 0.5 ns
after the rising edge. They passed on each of the three copies they were
run on (netlist of 2ad5991), so both tests were extended to the versions
now in ``dv/gls`` until every copy failed. The runs are listed below. The
current tests printed the same messages on both netlists, apart from the
cycle noted and the four error registers that read X in every reset test
on fbc8660.

================================ ====== ======== =====================================
Broken copy                      Test   Earlier  Current test
                                        test
================================ ====== ======== =====================================
``s_core_rsp_data[17]`` tied to  read   not run  FAIL, errors 14. First message
0 (``u_core_if.port_entry_reg``                  "cycle 150: response id 0 status 0
bit 17)                                          beat 0 last 0" with the data beside
                                                 the expected data. The 14 beats of
                                                 32 with bit 17 set were wrong
Bank parity select of the read   read   PASS     FAIL, errors 8. First message
data tied to 1                                   "cycle 338: response id 20 status 0
(``u_data_ctrl.rd_parity_reg``)                  beat 0 last 0". The eight read-hit
                                                 beats of the four lines in the set
                                                 with index bit 0 clear were wrong.
                                                 The miss responses were right,
                                                 because they carry the grant data
Response valid of the core port  reset  PASS     FAIL. "cycle 0: unknown control
without reset                                    0x0000000100" (``s_core_rsp_valid``
(``u_core_if.port_valid_reg``)                   in the half cycle after reset), and
                                                 STATUS read ``00Xx000X`` before and
                                                 after the first access
Request-link credit counter      reset  PASS     FAIL. "cycle 2034: unknown control
without reset                                    100x00000100" on 2ad5991 and "cycle
(``u_fabric_if.req_crd_reg``,                    2041" on fbc8660 (``m_req_valid``
4 flops)                                         once a credit arrived), then
                                                 "request valid x op x", no
                                                 ReadShared, core response or
                                                 CompAck, and 1228 cycles with an
                                                 unknown control
================================ ====== ======== =====================================

The earlier tests could not fail on the last two copies, because an idle
credit counter is never seen at the ports and the response valid is
reloaded at the first clock edge after reset. The parity select survived
the earlier read test because its one line read the bank it was stuck at.
On the unbroken netlist of commit 2ad5991 both current tests passed: the
reset test with ``s_core_req_ready`` high 129 cycles after reset, 18
register reads right and the first access complete, and the read test with
8 ReadShared, 8 CompAck and 32 beats compared.
