.. ============================================================================
.. verification.rst : home node verification plan
.. ============================================================================

=================================
Jinju Home Node Verification Plan
=================================

1 Design
========

The home node is verified at its ports by a standalone testbench that
drives ``jl2_hn_top`` with cache agents, a mesh model and an AXI memory
model, and checks every message the home sends against a transaction-level
reference model. The testbench and the model were written from the
interface specification (``doc/hn/interface.rst``) and the top's port list,
without reference to the RTL bodies. Expected values come from the model and
the agents, never from the design. Where the RTL and the specification
disagree, the specification decides. The bound checkers of
``dv/hn/checkers/`` are compiled into every build. Any assertion they fire
fails the run, except the error assertions (``a_err_*``) in the runs that
make errors on purpose, and an error test fails unless it sees at least
one, because section 10 of the specification says every error fires one.

The testbench is written in SystemVerilog classes and built by Verilator
with ``--binary --timing --assert``. Nothing in it is randomized with
``randomize()``, and every draw comes from ``$urandom`` on the seed of the
run.

2 Testbench
===========

2.1 Structure
-------------

The testbench files are listed below.

=================================== ==============================================================
File                                Contents
=================================== ==============================================================
``dv/hn/tb/jl2_hn_tb_top.sv``       Clock, the home, port sampling and driving, the run sequence
``dv/hn/tb/jl2_hn_tb_pkg.sv``       Message types, cache agent, mesh model, AXI memory model
``dv/hn/tb/jl2_hn_env_pkg.sv``      Environment stepped once per cycle, port bundles, AXI rules
``dv/hn/ref/jl2_hn_ref_pkg.sv``     Reference model of the home
``dv/hn/tests/jl2_hn_tests_pkg.sv`` Directed, error, random, Murphi and budget tests
``dv/hn/tests/*.list``              Runs: build, test, seeds and plusargs
``dv/hn/tests/configs.list``        Builds and their parameters
``dv/hn/tests/known_failures.txt``  Runs that may fail without failing the target, each with its
                                    reason
``dv/hn/tb/run_tests.sh``           Runs the listed tests and prints the summary
``dv/hn/tb.mk``                     Make target ``hn-tb``
=================================== ==============================================================

Each cycle the environment delivers the home's messages to the agents,
steps the agents and the models, and drives the inputs one time unit after
the clock edge. It reads the outputs in the middle of the cycle, so that
handshakes are decided on stable values. Outputs of a cycle are given to the
reference model before the inputs of the same cycle, because an output can
only have been caused by earlier inputs.

2.2 Cache agents
----------------

One agent sits at every mesh node below NCACHES, and one more at node
NCACHES for the requests from an unknown node. An agent keeps the L2's rules
of the L2 interface specification (sections 6.2 to 6.4, 7 and 8) at the
level the home can see. It has MOESI tags with data, 16 MSHRs with
transaction IDs 0 to 15, eight victim entries with IDs 32 to 39, and a
capacity in lines with oldest-first replacement. The rules are listed
below.

- One transaction per line. A miss on a line in the victim buffer waits for
  the entry to free.
- A load on I sends ReadShared. A store on I sends ReadUnique, and a store
  on S or O sends Upgrade. A store on E or M is a hit, E becoming M.
- A clean victim sends EvictClean, and a dirty victim sends Writeback and
  its two data beats after WbAck, in the state the line has then (M, O, or I
  after a SnpInv).
- CLEAN of an M line sends Writeback with ``retain``. The line stays in the
  tags and becomes E after WbAck, or S when a SnpShared turned it O.
- Snoops are answered from the tags or the victim buffer by the L2's state
  table, with both data beats from O and M lines. A SnpInv to an S line is
  answered at once, as a queued invalidation is. An Upgrade whose line was
  invalidated while it waited expects grant data from then on.
- CompAck is sent after both grant beats or the UpgradeGrant, with a delay
  drawn from a range that the test sets. A test can also hold back the
  CompAck of a line until it releases it. A store waiting behind a
  ReadShared sends its Upgrade in the cycle of the CompAck.

An agent checks every grant against the last value written to the line,
checks every load hit the same way, and records the errors the L2 would
record: BAD_STATE for a grant state its request cannot take, UPG_LOST,
RSP_NOMATCH and DAT_NOMATCH for answers it does not expect, and FILL_WINDOW
for a snoop of a line between its grant and its CompAck. An error not
expected by the test fails the run. Random traffic draws loads, stores,
evictions and CLEANs over a small pool of lines, and every test can set the
CompAck and snoop answer delays of each agent.

2.3 Mesh and memory
-------------------

The mesh model keeps one FIFO per source on each inbound link, so each
source's messages reach the home in the order sent, with a random delay per
message and a random stall per link and cycle. It sends only with a credit
of the home, and checks that the home never holds back more than 15 credits
on a link (more than REQ_DEPTH on ``s_req``) and that every credit is back
at the end of a test. On the outbound links it gives 15 credits from a
buffer per link, returns each as the message is delivered, withholds
returns at random, and fails a message sent without a credit.

The AXI memory model answers with a fixed or random latency, drops the
ready of each channel at random, interleaves read data of different IDs,
and returns SLVERR for reads or writes of chosen lines. It checks every AR
and AW for one aligned two-beat INCR burst, the write strobes, WLAST, that a
valid stays high with its payload until it is taken, and that no two memory
operations are open on one line.

2.4 Reference model
-------------------

The model keeps, for every line, the holders and the owner that the snoop
filter must list, the memory contents, and the requests in their arrival
order on ``s_req``. The first message of a tracker's transaction (a snoop,
an AR, a WbAck, an UpgradeGrant or a grant beat) starts the request at the
head of its line, after any EvictCleans ahead of it, which pass without a
message. A snoop with bit 6 of its handle set starts a back-invalidation.
The checks are listed below.

======================== ======================================================================
Message or event         Check
======================== ======================================================================
Any first message        No transaction or back-invalidation is open on the line, and a
                         request is waiting for it (L2 rules 1 and 2, section 8.1)
Snoop                    Opcode, destination and handle of the case of section 6.2, every
                         listed cache other than the requester, each once, never the
                         requester, never a node at or above NCACHES
Back-invalidation        SnpInv to every listed cache, on a line with nothing open. A cache
                         whose EvictClean waits at the home may or may not be snooped
AR                       Only when the case reads memory, after the owner's SnpResp without
                         data where an owner is snooped, with the tracker's handle as ID
Grant beat               Destination and ID of the request, beat 0 first, state of section
                         6.2, data from memory or the snoop data, only after every SnpResp
                         and the beats it needs
UpgradeGrant             State E or M of case T5, only after every SnpResp
WbAck                    Destination and ID of the Writeback, state I
AW and W                 Only for T7 with data in M or O and for a back-invalidation with
                         snoop data, with that data, beat 0 first
Inbound answer           Taken only as section 6.4 allows. Any other answer is expected as
                         RSP_NOMATCH or DAT_NOMATCH
Writeback data           A T8 Writeback of a line of the slice carries state I (rule R9 of
                         section 14), so no dirty data is dropped
End of a transaction     Holders and owner updated as section 6.2 and the update passes of
                         section 6.6 say, then compared with the agents' own states
End of the test          Nothing open or waiting, all credits back, ERR_STATUS, ERR_INFO and
                         ERR_ADDR as expected, every cached copy and memory holding the last
                         value written
======================== ======================================================================

After each transaction the agents' states must match the entry. A listed
cache must hold the line, in the tags or the victim buffer, or have an
EvictClean on its way. A cache that holds the line must be listed, and a
cache that holds it in E, O or M must be the owner. The model also records
the errors the home must capture, with the node and line of section 10, and
the test compares them with ERR_STATUS, ERR_INFO, ERR_ADDR and ``irq`` read
over APB at its end.

2.5 Watchdogs
-------------

Every run stops with a failure after 400,000 cycles, and every wait for the
home to go idle has its own limit. The random tests and ``model_p3`` also
check the age of every request, from its arrival to the end of its
transaction, against a limit of 6,000 cycles (3,000 in ``model_p3``).
``review_h3`` checks a much tighter bound of its own (section 4.3).

3 Builds
========

The builds are listed in ``dv/hn/tests/configs.list`` and shown below. They
take the default, both ends of NCACHES, TRACKERS, BINV, REQ_DEPTH,
SF_ENTRIES, SF_WAYS, SLICE_BITS and PADDR_WIDTH, and one point inside each
range, as the lint builds do.

======= ======= ======== ==== ========= ========== ======= ========== ===========
Build   NCACHES TRACKERS BINV REQ_DEPTH SF_ENTRIES SF_WAYS SLICE_BITS PADDR_WIDTH
======= ======= ======== ==== ========= ========== ======= ========== ===========
default 64      32       8    15        8192       8       6          48
small   2       4        2    4         1024       4       0          32
middle  33      34       9    9         4096       8       3          42
large   64      64       16   15        32768      16      6          52
======= ======= ======== ==== ========= ========== ======= ========== ===========

4 Tests
=======

4.1 Transaction table
---------------------

Every case of the transaction table (section 6.2) and its update passes is
covered by the directed tests below, on the default build unless the list
says otherwise.

===================== ================================================================================
Test                  What it checks
===================== ================================================================================
txn_t1_rs_alone       T1, grant E from memory, no snoop, the requester listed as owner
txn_t2_rs_sharers     T2, grant S from memory with no snoop, three caches listed, no owner
txn_t3_rs_owner       T3, owner in E answers S (U1), after which a third reader is T2 with no snoop,
                      and owner in M answers O with data, which the reader gets with no memory
                      write, and a second reader snoops the O owner
txn_t3_owner_gone     T3 and U2, the owner's EvictClean crosses the SnpShared, grant S from memory
txn_t4_ru             T4, no holder (E), sharers invalidated (E), dirty owner (M, no memory write)
txn_t5_upgrade        T5, UpgradeGrant E to a sharer, UpgradeGrant M to the owner in O
hn_two_upgrades       T5 and T6, two sharers upgrade at once, the loser is served with data
txn_t7_wb             T7, Writeback, CLEAN with data M (owner kept), CLEAN whose line turned O (U3)
txn_t8_wb_other       T8, the Writeback loses to a ReadUnique, its data in state I is dropped
txn_t9_evict          T9, an evicted cache is not snooped, an EvictClean of an unlisted cache
txn_binv              Back-invalidation of a full set, one victim with two sharers
txn_binv_dirty        Back-invalidation of a dirty victim, written to memory
err_bad_slice         T10, ReadShared, Upgrade, Writeback and EvictClean with foreign slice bits
err_bad_src           T10, ReadShared and Writeback from node NCACHES
===================== ================================================================================

4.2 Review rows
---------------

One test covers each row of the design review, as its test column asks.

========== ===========================================================================================
Test       What it does
========== ===========================================================================================
review_h1  Fills one set with dirty lines, then a request evicts one of them with every Writeback
           (first round) or every ReadShared of those lines (second round) one cycle behind it
review_h2  EvictClean then ReadShared of one line behind a tracker held 100 cycles, and a
           ReadShared of another cache queued behind a Writeback that waits the same way
review_h3  Tracker and way contention with held CompAcks, checking the reservation (section 4.3)
review_h4  Read error on a ReadShared with two sharers, a ReadUnique from a fourth cache then
           snoops both, and a read error on a ReadUnique
review_h5  A repeated CompAck, a SnpResp from an unsnooped cache and a stray Writeback beat during
           another cache's ReadUnique of the line, a second repeated CompAck inside that cache's
           fill window, then a ReadShared of that line
review_h6  Misrouted ReadShared, Upgrade, Writeback and EvictClean, and requests from node NCACHES,
           each followed by normal traffic
review_h7  E grant, ReadShared from a second cache, Upgrade from the first, UpgradeGrant E
review_h8  Back-to-back requests to one set from up to eight caches, then the request rate
review_h9  Read bandwidth before and after the snoop filter fills (400 reads per cache and phase)
review_h10 AR latency and grant latency, printing both counts
review_h11 Grant latency after a sharer that answers its SnpInv 60 cycles late
review_h12 A request buffer filled behind a busy line, request credits never above REQ_DEPTH
========== ===========================================================================================

4.3 Reservation
---------------

``review_h3`` builds, from the ports, the contention that the reservation
of section 8.3 of the specification exists for. The test holds back the
CompAcks of chosen lines, so it decides when each tracker and way frees,
and runs in two parts on quiet links on the small, default and middle
builds.

In the first part every tracker is held by a ReadShared of a line in a set
of its own. Three younger ReadShared requests (two on the small build) are
then sent, and they must lose for a tracker. In the second part the
SF_WAYS ways of one set are held in the same way, and the requests that
lose are ReadShared requests of other lines of that set, which need a way
and a back-invalidation entry. Each part then runs 24 rounds of 40 cycles.
In every round the oldest held CompAck is released, so exactly one tracker
or one way frees. A younger ReadShared arrives between four cycles before
and three cycles after that CompAck, on an offset that steps through the
eight values over the rounds. In the second part every other round also
sends, from another cache, a ReadShared of the line about to be freed,
which waits on that line and then hits in the holder's set. Every request
that allocates keeps its CompAck held, so the contention lasts until the
drain at the end of the part.

A request counts as allocated when its first message (its AR or first
snoop) leaves the home. The checks are listed below.

================ ==========================================================================
Check            The test fails when
================ ==========================================================================
Holder first     A request younger than the holder allocates before it. The holder is the
                 oldest request waiting at the release whose line is not busy
Bound            The holder's first message has not left 21 cycles after the released
                 CompAck
Nothing free     A waiting request allocates before any release, or a second one
                 allocates on one release
Contention built The fill does not allocate every tracker or way, a round finds no
                 request waiting, or fewer than 24 rounds are served oldest first
================ ==========================================================================

The bound adds the two cycles from a CompAck to the free broadcast (section
13.6 of the specification), the 16 cycles of HOLD_LIMIT in the pipeline
model, and the three cycles from H3 to the first snoop (section 13.5). The
specification gives the RTL no bound in cycles, so the test uses the
model's.

Which request holds the reservation is not visible at the ports. The test
takes the oldest waiting request whose line is not busy, which arrived at
least one round earlier and has lost at least one pass. A younger request
of the holder's set can take the freed way only if it enters H0 while the
holder is not ready. The requests arriving just before the CompAck make
that race when a loser waits for the next free. A home that retried every
loser at once would keep the holder's bank busy, and then only the first
part, whose younger requests sit in other banks, could show a missing
reservation.

4.4 The L2's directed cases
---------------------------

The home's side of the L2's directed cases is listed below.

==================== ===========================================================================
Test                 What it checks
==================== ===========================================================================
hn_two_upgrades      Two sharers upgrade at once. One gets UpgradeGrant, the other grant data
                     (T6). Seeds 1 to 3 change which one arrives first
hn_snoop_victim_m    SnpInv to an M line in the victim buffer, crossing its Writeback (T8), and a
                     back-invalidation meeting dirty lines on their way out. The agent counts the
                     snoops it answers from the victim buffer, exactly one in each part
hn_snoop_fill_window A ReadUnique from another cache waits for the reader's CompAck, held 50
                     cycles. The agent fails the run on a snoop inside the window, and the reader
                     sees exactly one snoop, after its CompAck
hn_store_merge       ReadShared then a store from one cache, granted S, then Upgrade (T5) and M,
                     with the other cache invalidated
==================== ===========================================================================

4.5 Errors
----------

Each error test raises the Verilator error limit, so that the checkers'
assertions for the error do not stop it, and checks ERR_STATUS, ERR_INFO
(type and node), ERR_ADDR and ``irq`` against the model, then clears
ERR_STATUS and checks that ``irq`` falls. The tests are listed below.

===================== ================================================================================
Test                  Error and what the cache sees
===================== ================================================================================
err_compack_repeat    RSP_NOMATCH. A repeated CompAck during another cache's ReadUnique does not
                      end it, so the next reader is snooped only after the real CompAck
err_wb_beat_stray     DAT_NOMATCH. A Writeback beat with no Writeback is dropped, and the grant
                      data of the open ReadUnique is unchanged
err_snpresp_unsnooped RSP_NOMATCH. A SnpResp with a live snoop ID from a cache that was not snooped
err_bad_slice         BAD_SLICE. The cache sees grant data and UpgradeGrant in state I, which it
                      answers with BAD_STATE and a CompAck, and a WbAck whose data is dropped
err_bad_src           BAD_SRC, as err_bad_slice for node NCACHES
err_bad_op            BAD_OP. Opcodes 5 and 7 get no answer, and their credits come back
err_no_credit         IN_OVF. A ReadShared, a CompAck and a Writeback beat, sent one cycle apart
                      from the first cycle after reset, are dropped with no answer and no credit
err_credit_overflow   CRD_OVF. A sixteenth snoop credit is dropped and snoops still flow
err_mem_read          MEM_RD. Grant state I, then the same line granted E
err_mem_write         MEM_WR. The Writeback ends and the line's memory copy is lost
===================== ================================================================================

4.6 Murphi counterexamples
--------------------------

The four counterexamples of the Murphi models are replayed as directed
tests. ``model_p1`` sweeps the arrival of a ReadShared from 0 to 6 cycles
after an EvictClean and after a ReadShared of the same line from another
cache, and from 0 to 4 cycles after the CompAck that frees the line's
tracker. ``model_p2`` keeps every way of a set but one held by long
transactions, so that the victim is known, sends a ReadShared of the victim
to arrive in the H3 cycle of the evicting request, and sweeps the victim
holder's SnpResp delay from 0 to 8 cycles, with the victim dirty on odd
steps. ``model_p3`` fills the trackers, queues a request that needs a way
and a back-invalidation behind them, and streams younger hits to its set,
with the age watchdog at 3,000 cycles. ``model_p4`` holds every way of a set
but one with long transactions, lets the owner of the last line write it
back with its data held 100 cycles after the WbAck, and then sends a
ReadShared of a new line of the set. The Writeback's way must stay held, so
the model fails any SnpInv of that line while the Writeback is open.

4.7 Random traffic
------------------

``rand_traffic`` runs 30,000 cycles of random loads, stores, evictions and
CLEANs from up to eight caches over three snoop filter sets of SF_WAYS + 2
lines each, with caches of four lines, a 20 percent stall on every link and
memory channel, delays of up to 6 cycles per message, interleaved read data,
and random CompAck and snoop answer delays. Back-invalidations, crossings of
snoops with Writebacks and EvictClean, full request buffers and waits for
trackers are all frequent. ``rand_reset`` does the same and resets the home,
the caches, the mesh and the memory model together every 2,000 to 5,000
cycles, with a ReadShared issued in the first cycle after each reset.

``reset_outputs_low`` resets the home 16 times, for 1 to 6 cycles each,
under the same traffic and back-to-back STATUS reads. The resets come in the
first cycle after the previous one or later in the snoop filter walk, while
the inbound credits are returned, under traffic, with a memory burst open,
and with ``irq`` high after a BAD_OP. The testbench top samples every valid,
ready and credit output, ``s_apb_pready`` and ``irq`` in every reset cycle,
the first one included, and once before the first clock edge, and the test
fails when one of them is not low. Because its irq rounds make BAD_OP on
purpose, its runs raise the error limit.

4.8 Budgets
-----------

The budget tests run on the default build with no backpressure and print
their figures. The targets of section 13 of the interface specification and
the way each is measured are listed below.

==================== =============================================================================
Test                 Measurement
==================== =============================================================================
budget_req_rate      TRACKERS ReadShared of sequential lines from four caches, one per cycle on
                     ``s_req``, against a 200-cycle memory. The TRACKERS ARs must be on
                     consecutive cycles
budget_ar_latency    Eight ReadShared with no holder to an idle home. AR within 6 cycles of the
                     request on ``s_req``
budget_grant_latency Memory data, snoop data, and a last SnpResp after the memory data. First
                     grant beat within 3 cycles of the later of the last beat needed and the last
                     SnpResp. The model measures every grant of the run
budget_snoop_rate    One ReadUnique with 63 sharers, then eight ReadUniques with 8 sharers each.
                     Snoops on consecutive cycles
budget_read_bw       Four caches stream sequential misses against a memory answering 80 cycles
                     after AR, with mesh delays of 2 cycles in and out and CompAck 5 cycles after
                     beat 1. First with caches of 256 lines that evict a clean line per miss,
                     then with caches that keep every line until the snoop filter is full and every
                     read back-invalidates. At least 18 bytes per cycle in both phases
==================== =============================================================================

5 Running
=========

``make hn-tb`` (from ``dv/hn/tb.mk``) builds the four testbenches in
``build/hn/tb/<build>/``, two at a time with one compile job each, runs
every line of the lists in ``dv/hn/tests/`` with two runs in parallel,
prints one line per run and ends with the line ``N passed, N failed``. A run
passes when it exits 0, prints ``PASS <test>`` and meets the assertion rule
of section 1. A failing run listed in ``dv/hn/tests/known_failures.txt`` is
counted as failed but does not fail the target. ``HN_TB_ARGS`` adds plusargs
to every run, for example a raised error limit to see past a checker
failure. A single run is repeated with
``build/hn/tb/<build>/Vjl2_hn_tb_top +TEST=<test> +SEED=<n>``, and
``+TRACE`` prints every message and model step.

6 Results
=========

6.1 Runs
--------

The lists hold 81 runs on the four builds. They were run with
``make BUILD=build-tb hn-tb`` on the RTL of ``rtl/hn/`` as merged at
commit bbbed11, on an 8-core host with the target confined to two cores
(``taskset -c 2,3``), two builds and two runs at a time. From clean, the
four builds (``make -j2 hn-tb-build``) took 12 minutes 23 seconds of wall
time, and the 81 runs that ``make hn-tb`` then made took 1 minute 21
seconds, so the whole target takes about 14 minutes on two cores. All 81
runs passed, and the known-failure list is empty. The runs per list are
given below.

=============== ==== ===========
List            Runs Result
=============== ==== ===========
directed.list   27   27 passed
review.list     17   17 passed
errors.list     12   12 passed
model.list      7    7 passed
random.list     13   13 passed
budget.list     5    5 passed
=============== ==== ===========

The random runs each served 4,863 to 17,899 requests, with 3 to 20 T5 and
up to 14 T6 Upgrades, and no request older than 1,428 cycles. They made 58
to 413 back-invalidations, except on the large build, whose 16-way sets
never filled with the random line pool. The rand_reset runs went through 7
or 8 resets each. Every error test saw its own error's assertion
(``a_err_<type>``) and no other. ``review_h3`` served all 24 rounds of each
part oldest first on the small, default and middle builds, within 9 cycles
of the released CompAck when trackers were short and within 12 when a way
was short, against its bound of 21.

6.2 Budgets
-----------

The figures measured by ``make hn-tb`` (list ``budget.list``, default
build) are listed below against the targets of section 13 of the interface
specification.

============== ==================== ============================== ===============================
Target         Test                 Budget                         Measured
============== ==================== ============================== ===============================
Request rate   budget_req_rate      One request into H0 per cycle  32 ARs on 32 consecutive cycles
AR latency     budget_ar_latency    6 cycles                       6 cycles on all 8 reads
Grant latency  budget_grant_latency 3 cycles                       3 cycles on every grant
                                                                   measured, also after a sharer
                                                                   60 cycles late (review_h11)
Snoop rate     budget_snoop_rate    One snoop per cycle            63 snoops in 63 cycles, 64 in 64
                                                                   across eight trackers
Read bandwidth budget_read_bw       18 bytes per cycle             20.05 before the snoop filter
                                                                   fills, 20.04 with one
                                                                   back-invalidation per read
============== ==================== ============================== ===============================

6.3 Checks of the tests
-----------------------

The RTL bodies are not read by the testbench, so each acceptance test was
seen failing on a broken rule before it was trusted. Two kinds of break
were used, one in the testbench's own view of the rules and one in the RTL.

The testbench breaks were made when the testbench was first written. A
scratch copy of the reference model, the mesh and the tests was built with
one rule broken per run, and each test listed failed on its broken rule
and passed without it. Row 22 is the exception. Its rule was broken in a
behavioural model of the home that stood in for the RTL before the RTL
existed, and that model is not kept in the repository. The breaks are
listed below.

=== ================================================================ ==================================
No. Rule broken in the copy                                          Tests seen failing
=== ================================================================ ==================================
1   T1 expects S instead of E                                        txn_t1_rs_alone, review_h8,
                                                                     model_p1, rand_traffic
2   T2 expects E, ignoring the other sharers                         txn_t2_rs_sharers
3   U1 keeps the owner that answered S                               txn_t3_rs_owner, review_h7,
                                                                     hn_store_merge, rand_reset
4   U2 keeps the owner that answered I                               txn_t3_owner_gone
5   T4 grants E after dirty snoop data                               txn_t4_ru
6   T5 grants E to the owner in O                                    txn_t5_upgrade
7   An Upgrade from an unlisted cache is taken as T5                 hn_two_upgrades
8   U3 keeps the owner after data in O                               txn_t7_wb
9   A Writeback from a non-owner is taken as T7                      txn_t8_wb_other, hn_snoop_victim_m
10  EvictClean leaves the cache listed                               txn_t9_evict
11  A back-invalidation expects no snoop                             txn_binv, txn_binv_dirty,
                                                                     review_h1, model_p2
12  U4 keeps the requester after a read error                        review_h4, err_mem_read
13  CompAck taken from any cache, before the grant                   review_h5, err_compack_repeat
14  Requests that cannot be served are taken as normal               review_h6, err_bad_slice,
                                                                     err_bad_src
15  Requests of one line served newest first                         review_h2, model_p1
16  Age watchdog at 100 cycles                                       model_p3
17  Latencies counted one cycle longer                               budget_ar_latency,
                                                                     budget_grant_latency,
                                                                     review_h10, review_h11
18  Request credit limit 14                                          review_h12
19  Bandwidth target 21 bytes per cycle                              budget_read_bw, review_h9
20  Snoop run expected one longer                                    budget_snoop_rate
21  AR run expected one cycle shorter                                budget_req_rate
22  Behavioural home frees a grant tracker without its CompAck       hn_snoop_fill_window,
                                                                     err_compack_repeat, review_h5
23  The model expects no error                                       Every err_* test
=== ================================================================ ==================================

Two tests were not run on a testbench break: ``regs_reset``, which compares
register fields with the parameters, and ``model_p4``, which was added
last. ``review_h3`` was then a random run with the age watchdog and also
failed on row 16. It has since been replaced by the test of section 4.3,
which does not use the watchdog and is checked by the RTL breaks below.

The RTL breaks are patches written by the RTL designer against the
repository, each breaking one rule of the RTL. Each was applied to a
scratch copy of the repository without being read, and the small and
default builds were compiled from the copy. The 66 runs of those two builds
in the lists were made twice, once as ``make hn-tb`` makes them and once
with ``HN_TB_ARGS=+verilator+error+limit+100000``, which lets a run go on
past the assertions of the bound checkers so that only the testbench's own
checks at the ports decide. ``review_h5`` and ``txn_t3_rs_owner`` were
changed after the first pass over the nine copies, because rules 4 and 8
below got past them, and the changed tests were run again on every copy.
The middle and large builds were not run on the broken copies.

The RTL breaks and the tests that failed are listed below. The run count
gives the failing runs out of 66, with the count at the ports alone in
parentheses.

=== ====================================================== ======= ==========================================
No. Rule broken in the RTL                                 Runs    Tests failing
=== ====================================================== ======= ==========================================
1   H3 compares the line again with every live tracker and 13 (12) review_h1, hn_snoop_victim_m, model_p3,
    entry (review row H1)                                          rand_traffic, rand_reset. On the small
                                                                   build model_p3 fails only on a checker
                                                                   assertion
2   A request leaving the buffer wakes the requests        31 (31) review_h2, model_p1, model_p3,
    waiting on its slot (row H2)                                   txn_t3_owner_gone, txn_t4_ru, txn_t7_wb,
                                                                   txn_t8_wb_other, txn_t9_evict, txn_binv,
                                                                   hn_two_upgrades, hn_snoop_victim_m,
                                                                   review_h4, review_h6, review_h10,
                                                                   review_h11, review_h12, err_bad_slice,
                                                                   budget_grant_latency, budget_snoop_rate,
                                                                   rand_traffic, rand_reset
3   The oldest request that lost for a resource holds the  14 (3)  review_h3. Failing only on the checker
    reservation (row H3)                                           assertion ``a_younger_of_holder``:
                                                                   model_p3, review_h9, budget_read_bw,
                                                                   rand_traffic, rand_reset
4   CompAck is taken only from the requester (row H5)      2 (2)   review_h5, err_compack_repeat
5   CompAck is taken only after the grant (row H5)         64 (64) Every test but regs_reset
6   A request from node NCACHES or above is BAD_SRC and is 3 (3)   review_h6, err_bad_src
    answered (row H6)
7   H0 skips a request whose bank is used in H1 to H3      26 (24) review_h8, review_h1, review_h3,
    (row H8)                                                       review_h9, review_h12, model_p2,
                                                                   model_p3, model_p4, txn_binv,
                                                                   txn_binv_dirty, hn_snoop_victim_m,
                                                                   budget_read_bw, rand_traffic, rand_reset.
                                                                   On the small build review_h3 fails only
                                                                   on a checker assertion
8   U1 clears the owner field when the owner answers       16 (16) txn_t3_rs_owner, review_h7,
    SnpResp S (row H7)                                             txn_t2_rs_sharers, txn_t5_upgrade,
                                                                   hn_two_upgrades, review_h2, review_h4,
                                                                   review_h11, review_h12, model_p3,
                                                                   budget_snoop_rate, rand_traffic,
                                                                   rand_reset
9   U4 removes the requester after a read error (row H4)   1 (1)   review_h4
=== ====================================================== ======= ==========================================

Before the changes named above, rule 4 was caught by ``err_compack_repeat``
alone, because ``review_h5`` sent its repeated CompAck only before the
grant. Rule 8 got past ``txn_t3_rs_owner``, which did not read the line
again after U1. Rule 3 is caught at the ports by ``review_h3`` alone, and
the random runs see it only through the checker's assertion.

7 Failures found
================

Two failures were found and have been fixed. In reset, ``m_axi_rready`` and
``m_axi_bready`` were high, while section 11 of the specification requires
every valid, ready and credit output to be low, and the checkers'
``a_reset_quiet`` stopped every run in cycle 1. The checkers then fired no
assertion for the errors of section 10, which the error tests require. No
failure is open.

8 Not covered
=============

The system test of L2 instances over the home is outside this testbench.
The testbench does not measure code or functional coverage. The order of
capture among errors of one cycle, the STATUS counts other than READY and
IDLE, the two-cycle bound on credit returns and an error in the cycle of a
write that clears it are not checked. The random traffic sends few
Upgrades from unlisted caches (T6, up to 14 per run), because its caches
hold four lines each.

``review_h3`` does not build a shortage of back-invalidation entries on its
own, nor the case of counterexample P3, in which an older request evicts
the holder's line while it waits. ``model_p3`` builds the second and checks
it only with its age watchdog of 3,000 cycles. The 21-cycle bound of
``review_h3`` comes from the pipeline model, because the specification
gives the RTL none.
