.. ============================================================================
.. architecture.rst : Jinju-L2 internal design
.. ============================================================================

===================================
Jinju-L2 Micro-Architecture
===================================

1 Design
========

Jinju-L2 is built around one request pipeline of six stages (P0 to P5) that
performs all operations on the tags and data: core requests, replayed
requests, MSHR installs, snoop ops and invalidation-queue applies. One
operation enters per cycle, and no operation stalls after P0. An operation
that cannot finish parks in the replay queue at P3 and is issued again
later. The fabric side is decoupled from the pipeline: units post messages
as pending flags, and the fabric interface sends them when credit and the
invalidation queue allow. Line states follow the MOESI description of the
article on MESI, MOESI and MESIF state semantics (section 4). What is seen
at the ports is specified in the interface specification, and this document
does not repeat it.

The data flow is shown below.

::

    core (L1 / LSU)                         APB   irq
      | s_core_req       ^ s_core_rsp, m_core_inv |     ^
      v                  |                        v     |
   +-------------------------+               +-----------+
   |       jl2_core_if       |               | jl2_regs  |<-- error events
   +-------------------------+               +-----------+
      | requests       ^ responses, notices
      v                |
   +---------------------------------------+     +---------------+
   |  jl2_req_pipe   P0 .. P5              |<--->| jl2_data_ctrl |
   |  replay queue, PLRU, merge, AMO, LR   |     | 4 banks, WB   |
   +---------------------------------------+     +---------------+
     ^ snoop ops, applies  | tags   | alloc ^ installs
     |                     v        v       |
   +-----------+ +---------------+ +-----------+ +----------------+
   | jl2_snoop | | jl2_tag_array | | jl2_mshr  | | jl2_victim_buf |
   | inv_queue | | core | snoop  | | fill buf  | |                |
   +-----------+ +---------------+ +-----------+ +----------------+
     ^     |                         |     ^         |       ^
     |     v                         v     |         v       |
   +-------------------------------------------------------------+
   |                       jl2_fabric_if                         |
   +-------------------------------------------------------------+
     s_snp  m_rsp  m_req  s_rsp  m_dat  s_dat   (home node)

The units and their boundaries are listed below. Each unit registers its
outputs to other units where it can. The combinational paths between units
are the MSHR line compare and set reservation lookup that P2 uses.

======================= ================= ===================================================
Unit                    Modules           Holds and does
======================= ================= ===================================================
Core interface          jl2_core_if       Decode and checks, ERROR answers, two-entry input
                                          queue, response buffer (8) and port register,
                                          FENCE sequencing, line-loss notice register
Request pipeline        jl2_req_pipe,     Stage registers and P3 actions, P0 arbitration,
                        jl2_req_arb,      P2 lookups, P2 decision, LR reservation and
                        jl2_req_lookup,   per-MSHR flags, P4 data and P5 push, replay
                        jl2_req_decide,   queue with store data, AMO ALU, PLRU array
                        jl2_req_book,     (section 4.1)
                        jl2_req_data,
                        jl2_replay_q,
                        jl2_amo_alu,
                        jl2_plru,
                        jl2_low_pick
Tag array               jl2_tag_array     Core and snoop tag copies, tag-clearing walk
Data array              jl2_data_ctrl     Four data banks, data write buffer
MSHR file               jl2_mshr,         Miss entries, target bookkeeping, way reservation,
                        jl2_mshr_entry,   fill buffer, CompAck and LR hold, round-robin
                        jl2_rr_pick,      picks of the request, CompAck and install
                        jl2_low_pick      candidates, retire in index order
Victim buffer           jl2_victim_buf,   Lines on their way to the home, snoop answers for
                        jl2_rr_pick,      them, CLEAN data beats
                        jl2_low_pick
Snoop engine            jl2_snoop         Snoop queue, lookup, direct answers, snoop ops,
                                          snoop data slots
Invalidation queue      jl2_inv_queue,    Queued SnpInv lines, fence marks, ageing. The
                        jl2_iq_match      line compare against the queue is one module,
                                          used by the pipeline, MSHR file and fabric
                                          interface
Fabric interface        jl2_fabric_if,    Outbound links, credits, send-time queue check and
                        jl2_fabric_in     arbitration (jl2_fabric_if), inbound credits,
                                          registers, response queue and routing
                                          (jl2_fabric_in)
Registers               jl2_regs          APB block, error capture, interrupt
RAM wrapper             jl2_sram_1r1w     Flops or ASAP7 register-file tiles
Top level               jl2_top           Wiring of the units
======================= ================= ===================================================

The file list ``rtl/jl2_rtl.f`` holds the design, and ``rtl/jl2_sim.f``
adds the behavioural models of the register-file macros for simulation. Each
macro model is a shell with the macro's name and ports around the one
generic model ``jl2_regfile_model``.

2 Parameters
============

The top-level parameters and their ranges are listed below. Each unit takes
the parameters it needs by name and derives its widths the same way.

=============== ======== ================= ==========================================
Parameter       Default  Product range     Also elaborates
=============== ======== ================= ==========================================
``CAPACITY``    262144   65536 to 1048576  down to 256 (2 sets of 2 ways)
``WAYS``        8        4 to 16           2
``MSHRS``       16       4 to 32           2
``IQ_DEPTH``    8        0 to 8
``VICTIMS``     8        2 to 8
``SNOOP_DEPTH`` 8        2 to 8
``PADDR_WIDTH`` 48       32 to 52
=============== ======== ================= ==========================================

The derived widths are listed below.

=========== =================================================================
Name        Value
=========== =================================================================
SETS        CAPACITY / (64 × WAYS)
SET_W       log2 SETS, at least 1
WAY_W       log2 WAYS, at least 1
LINE_W      PADDR_WIDTH − 6 (line address ``addr[PADDR_WIDTH-1:6]``)
TAG_W       LINE_W − SET_W (tag ``line[LINE_W-1:SET_W]``, set
            ``line[SET_W-1:0]``)
ENTRY_W     TAG_W + 3, one way as {tag, state}
ROW_W       WAYS × ENTRY_W, way *w* at ``[w*ENTRY_W +: ENTRY_W]``
DROW_W      data bank row {set >> 1, way}, SET_W − 1 + WAY_W bits
=========== =================================================================

The fixed internal sizes are listed below. They are defines in
``rtl/include/jl2_defs.vh``.

=================== ===== ======================================================
Define              Value Use
=================== ===== ======================================================
JL2_CREQ_DEPTH      2     Core input queue
JL2_RSPQ_DEPTH      8     Core response buffer
JL2_REPLAY_DEPTH    16    Replay queue slots, each with 256 data and 32 strobe
                          bits
JL2_SRSP_DEPTH      2     Inbound response queue
JL2_INSTALL_AGE     8     Cycles after which an install op beats snoop ops once
JL2_IQ_AGE_LIMIT    64    Cycles after which a queued invalidation is promoted
JL2_LR_HOLD_LIMIT   64    Longest CompAck hold after an LR grant
JL2_FLOP_RAM_BITS   384   Largest array kept in flops
=================== ===== ======================================================

3 Storage
=========

The tag, data, PLRU, replay, fill, victim data and snoop slot arrays and the
core response queue go through ``jl2_sram_1r1w``, which has one read and one
write port, returns read data the cycle after the read, and returns the old
data when one address is read and written in the same cycle. Arrays of up to
384 bits (JL2_FLOP_RAM_BITS) are flops. Larger ones are tiled from the ASAP7
register-file macros (``fakeregfile_128x64`` for 128 rows or more,
``fakeregfile_64x64`` above 32 rows, ``fakeregfile_32x46`` otherwise), whose
behavioural models are used only in simulation. Contents are never reset.
In simulation every model row starts from its own random value, or from X
in Icarus, so a read of a row that was never written shows in the data.

The arrays of the default build are listed below.

================== ====================== ============= ==========================
Array              Organisation           Bits          Built from
================== ====================== ============= ==========================
Core tag copy      SETS × ROW_W           512 × 288     Register-file tiles
Snoop tag copy     SETS × ROW_W           512 × 288     Register-file tiles
Data bank (×4)     SETS / 2 × WAYS rows   2048 × 256    Register-file tiles
                   of 256
PLRU               SETS × (WAYS − 1)      512 × 7       Register-file tiles
Replay queue data  16 × 288               4608          Register-file tiles
Fill buffer (×2)   MSHRS × 256, one per   16 × 256      Register-file tiles
                   beat
Core response      4 × 266, even and odd  4 × 266       Register-file tiles
queue (×2)         slots
Victim data (×2)   VICTIMS × 256, one     8 × 256       Register-file tiles
                   per beat
Snoop data slots   SNOOP_DEPTH × 512, one 8 × 512       Register-file tiles
(×2)               per writer
Write buffer       8 × 256                2048          Flops
Forwarded beats    2 × 256                512           Flops
================== ====================== ============= ==========================

In the default build a data bank takes 64 ``fakeregfile_128x64`` tiles, a
tag copy 20 and the PLRU array 4. The replay queue data takes 7
``fakeregfile_32x46`` tiles, each fill buffer, each victim beat array and
each half of the core response queue 6, and each snoop slot array 12. The
write buffer is a register array inside its unit and does not go through the
wrapper.

The keys, states and valid bits of the victim buffer and the snoop queue
stay in flops, because the snoop lookup and the candidate picks compare all
entries in every cycle. Only the line data, which is read one entry at a
time, is in tiles. The victim buffer and the snoop engine register every
tile output in their own flops before it leaves the unit, because each unit
is hardened as a block and the register-file Liberty views have a single
corner.

The core response queue holds eight slots of {id, status, beat, last, data}
(266 bits), even slots in one tile and odd slots in the other. P4 can hand
over two beats in one cycle (a 64-byte hit behind another), and those go to
consecutive slots, so each tile takes at most one write. While the queue
holds a beat, the tiles read the head slot and the slot after it, one in
each tile, so the head that follows this cycle's pop is read whether or not
the core takes a beat, and the port register is refilled every cycle. A
slot read in the cycle it is written returns its old contents. When a beat
becomes the head in the cycle it is written (the queue empties with this
cycle's pop), it is also kept in a bypass register, which supplies the head
for the next cycle. A beat that finds the queue empty and the port register
free goes straight to the port register as before, so a load hit still
answers in 5 cycles (section 12.2). The tile outputs reach the port only
through the port register.

The write buffer and the two forwarded beats of ``jl2_data_ctrl`` stay
flops. In one cycle the buffer is read by both beats of a 64-byte access, by
up to four bank drains and by a merge that lands in a drain's cycle, far
more reads than a one-read tile has. The forwarded beats are two pipeline
registers, one per beat, not an addressed array.

The flop limit lies below the smallest array meant for tiles, one beat of
two victim entries or two snoop slots (2 × 256 bits in a build with
VICTIMS=2 or SNOOP_DEPTH=2), and at the PLRU array of the layout build
(128 × 3 bits), the largest array that stays in flops. No other array of the
default or layout build lies between 384 and 1024 bits, the earlier limit,
so the lower limit moves nothing else in the synthesized builds. In the
small build it turns the PLRU array (256 × 3) and the fill buffers (4 × 256)
into tiles, and in the formal build (CAPACITY=256) the data banks and fill
buffers (2 × 256 each). Those two builds are simulated and proved only.

A tile with few rows is not smaller than flops. Six ``fakeregfile_32x46``
tiles (102 um2 each by their LEF) hold a 2 × 256 array whose flops take
about 154 um2 before their enables and read mux, so the small build's
2-entry arrays would cost area if synthesized. At four rows the tiles
already gain, because the enables and read muxes of the flops go as well.
With its response queue in tiles, ``jl2_core_if`` of the layout build went
from 2,516.0 to 2,201.7 um2 (``make synth-unit-core_if``, macros at their
Liberty area), or to about 2,440 um2 with the tiles counted at their LEF
size.

A tag entry holds the tag and a 3-bit state (I, S, E, O, M as in the
interface encodings). Both tag copies take the same whole-row write in the
same cycle, so the snoop copy stays exact, and each copy has its own read
port, so snoop lookups never take the core read port and a tag write at P3
never delays a read at P1.

The data array has four banks of 256 bits. The bank is {set[0], beat}, so
both beats of one line sit in two banks that can be used in the same cycle,
and the row is {set >> 1, way}. The banks are one-read one-write arrays, not
single-ported macros. A partial store reads its beat at P3 and writes the
merged beat later through the write buffer. A single-ported bank could take
that write only in a cycle in which P3 did not use the bank, and a stream of
partial stores to different lines of one bank leaves no such cycle. With a
separate write port, reads at P3 never wait, and the write port takes
install writes at P3 first and write-buffer drains otherwise, so such a
stream runs at one store per cycle. The register-file macros are one-read
one-write, so this costs no extra macro type.

4 Request pipeline
==================

4.1 Stages
----------

The work of each stage is listed below.

====== =======================================================================
Stage  Work
====== =======================================================================
P0     Arbitration among the op sources. A core request is granted in the
       cycle it is accepted when the input queue is empty. Replay slot and
       response slot reserved
P1     Core tag read (all ways), PLRU read, same-line check against parked
       requests
P2     Tag compare with forwarding, lookups in the MSHR file, victim buffer
       and invalidation queue, hit way, state and resource decision, data
       bank request
P3     Tag and state write to both copies, MSHR and victim allocation,
       data bank read or install write, replay park, snoop and apply
       completion, line-loss notice, write-buffer kill
P4     Read data with forwarding of the P5 merge and of the beat pushed
       one cycle earlier, byte merge, AMO ALU, load data to the core
       interface, victim and snoop data handed over
P5     Merged or AMO beat pushed into the data write buffer
====== =======================================================================

The modules of the pipeline and their stages are listed below.

=============== ========== ====================================================
Module          Stages     Holds and does
=============== ========== ====================================================
jl2_req_pipe    P1 to P3   Stage registers, P1 reads, forwarding of the tag
                           row, P3 outputs to the other units, same-line
                           ordering of parked requests
jl2_req_arb     P0         Grant order, ageing of install ops, response slot
                           reservation, fields of the granted op
jl2_req_lookup  P2         MSHR line compare with the P3 allocation and
                           install forwarded, reserved ways, free MSHRs and
                           victim slots, victim-buffer and queue compares,
                           forwarded LR reservation
jl2_req_decide  P2         Tag compare, state table, resource decision,
                           lowest free MSHR and victim slot (jl2_low_pick)
jl2_plru        P1, P2     PLRU array, victim walk, update on hit and install
jl2_req_book    P3         LR reservation and hold, error and CLEAN flags per
                           MSHR, CLEAN pins per victim slot
jl2_req_data    P4, P5     Read forwarding, byte merge, AMO, responses, push
jl2_replay_q    P0 to P3   Slots, wake events, reissue order, store data
=============== ========== ====================================================

An op must never act on tags that an older op still in flight has changed.
It takes the newer row by forwarding every tag write made after its read,
which are the P3 writes made in its P1 and P2 cycles, so every op reaching
P3 holds the current row. A read at P3 sees every write-buffer push made up
to that cycle, and P4 forwards the merged beat at P5 and the beat pushed one
cycle earlier, so no read returns data older than an earlier store to the
same beat.

4.2 P0 arbitration
------------------

P0 grants one op per cycle in the order below.

1. Snoop ops.
2. MSHR install ops. An install op that has waited JL2_INSTALL_AGE (8)
   cycles is granted ahead of snoop ops, at most once per 8 cycles.
3. Replay ops woken by an install (install class).
4. Invalidation-queue applies that are promoted.
5. Other replay ops, in acceptance order per line.
6. The core request at the head of the input queue.
7. Invalidation-queue applies in otherwise idle slots.

An op that will answer the core is granted only when a response slot is
free, so response backpressure never blocks a stage after P0. While the
write buffer signals ``wb_hold`` (five or fewer free entries), P0 grants no
op that pushes into it or installs. The ageing of install ops bounds the
MSHR retire time under a snoop flood while keeping the snoop bound, because
one install costs a snoop at most one slot in eight. Promotion of an apply
after JL2_IQ_AGE_LIMIT (64) cycles bounds the life of a queued invalidation
under a core that streams requests, because a promoted apply yields only to
classes 1 to 3.

The grant of a core request and its response slot reservation reach the
core interface through flops, so neither lies on a path that enters
``jl2_req_pipe`` and leaves it in the same cycle. The core interface queues
every accepted request and pops a granted head in the cycle after the
grant. In that cycle P0 reads the entry behind the head, which is the
second queue entry or the request accepted in the same cycle. A request
that finds the queue empty is still presented to P0 in its acceptance
cycle, so the load hit latency is unchanged. The reservation reaches the
slot count one cycle late, and P0 takes its own reservation of the previous
cycle off the free counts that it receives.

4.3 Hits, merge and write buffer
--------------------------------

A load hit reads its beat or both beats at P3, and P4 hands the data to the
core interface, which places it straight into the port register when its
buffer is empty. Stores, AMOs and SCs never write a bank directly. They read
their beat at P3, merge at P4 (the AMO ALU at P5), and push the whole beat
at P5 into the data write buffer. Only an install writes the banks at P3. A
store to an E line writes the tags to M at P3 like any other state change,
which the one-write tag port takes without a slot.

The data write buffer holds 8 entries keyed by {set, way, beat} and
coalesces pushes to one key. It drains into a bank's write port in any cycle
in which no install writes that bank. A read at P3 in cycle *t* returns at
P4 the newest data of all pushes made in cycles up to *t*.

When a line leaves a way (eviction to the victim buffer, a snoop op or apply
to I, an INVAL) or a way is installed again, the write-buffer entries of that
{set, way} are killed in the same cycle, after the read of that cycle has
forwarded them, and merges still at P4 or P5 for that {set, way} are not
pushed. Without the kill, a late drain could land an old beat over a line
newly installed in the way.

4.4 PLRU and victim choice
--------------------------

The PLRU is a tree of WAYS − 1 bits per set in its own array, updated on
every hit and install. The victim is an invalid way if there is one, else the
PLRU way among the ways that no MSHR reserves. At most WAYS MSHRs hold ways
of one set. When all ways of the set are reserved the request parks.

4.5 LR reservation and AMO
--------------------------

The LR reservation is one line address and a valid bit. An LR sets it at the
P3 where it performs, every SC clears it, and it is cleared by a snoop op or
victim-buffer snoop that hits the line, by the line leaving the tags, and by
reset. An SC waits for an open MSHR of its line like any other request.
An SC without the reservation then answers SC_FAIL at P3 and allocates
nothing. The AMO ALU computes the nine RISC-V functions at 32 or 64 bits at
P4, on the beat after forwarding, and the result is registered for the push
at P5. The response of an AMO carries the old beat.

4.6 Stage timing
----------------

Each stage must fit the 2.78 ns clock at the ASAP7 slow corner. The logic
is placed as listed below to keep the long paths short.

============================= ================================================
Path                          Arrangement
============================= ================================================
Core request to P1            The same-line check against a parking op is
                              made on the core request and on the replay
                              candidate before the grant, which only selects
                              a result.
Core request to slot counts   The reservation leaves P0 from a flop. The
                              core interface compares the free response
                              slots against each possible arriving
                              reservation in advance, and P0 takes its own
                              reservation of the previous cycle off the free
                              counts that it receives.
Core request to grant         The grant leaves P0 from a flop. P0 selects
                              the head of the core interface or the entry
                              behind it with its own grant of the previous
                              cycle.
Tag row to P3                 The hit vector is one-hot, so the hit way and
                              state are an OR of the selected fields. The
                              victim holds a line exactly when the PLRU found
                              no invalid eligible way. The LR line is
                              compared with every way before the victim is
                              chosen.
Queue drop at P3 to P2        An apply at P2 compares its line with both
                              lines that a drop at P3 can name, the victim
                              line and the op line, before the queue compare
                              of P3 has chosen one.
Wake events at P2             A retire, victim free or queue event seen in
                              the P2 cycle is registered and matched against
                              the wait kind at P3, with the events of the P3
                              cycle.
AMO result                    Computed at P4 and registered. P4 forwarding
                              and the response take registered data only.
                              The add and both compares use a
                              parallel-prefix carry network, so their depth
                              after the bank read grows with the logarithm
                              of the width.
P3 address fanout             The P3 set and line are registered in copies,
                              all loaded from the P2 address in the same
                              cycle. The tag write port, the write buffer
                              and install write, the hazard compares, the
                              MSHR allocation, the LR reservation and CLEAN
                              pins, and the queue drop each take their own
                              copy, and each data bank takes its own set and
                              way copy for the read address of its tiles.
                              No copy drives more than a few dozen loads.
============================= ================================================

The copies carry a ``keep`` attribute on their ``always`` blocks. Yosys
merges flops with identical inputs in ``opt_merge`` unless the flop cell
itself is kept, and ``read_slang`` passes the attribute to the cell only from
the ``always`` block, not from the register declaration. The checker
``jl2_req_pipe_chk`` asserts that every copy equals the P3 address.

5 Replay queue
==============

A request that cannot complete or allocate at P3 parks in the replay queue
with its store data and waits for the event that blocks it. The waits are
listed below.

==================== ============================================================
Wait                 Woken by
==================== ============================================================
MSHR drain           The MSHR of its line installs (its targets reissue in
                     order, install class)
MSHR retire          The MSHR of its line retires
MSHR free            Any MSHR retires (the file was full)
Set free             An MSHR holding a way of its set retires, or a CLEAN pin
                     on a way of its set is released
Victim line          The victim entry holding its line frees
Victim slot          Any victim entry frees
Invalidation queue   The queued entry of its line is applied
==================== ============================================================

A replay slot is reserved at P0 for each op that may park and released
when the op passes P3 without parking, so parking never fails. When no slot
is free, P0 grants no new core request. Parked requests to one line reissue
in acceptance order, and a new request to a line with a parked request
parks behind it.

6 Misses
========

An MSHR is allocated at P3 only with a way reserved and, when the way holds
a valid line, a victim slot. The old line moves to the victim buffer in the
same cycle, its 64 bytes read from both beat banks at P3. The way stays
reserved until the MSHR retires, so a fill or an UpgradeGrant never waits for
an eviction or finds its way taken. An Upgrade MSHR reserves the way that
holds its line.

An entry moves through these steps: request posted, grant (data beats into
the fill buffer, an UpgradeGrant, or a WbAck for CLEAN), install op
requested, install at P3, drain (targets reissue and each either performs or
parks again), CompAck, retire. The install op writes the whole line into
both beat banks at P3, writes both tag copies, answers its primary request
from the fill data (a LOAD, LR or PREFETCH_W) and drops any queued
invalidation of the line. A dropped entry means that the old copy has been
replaced, so the install then gives a line-loss notice. Later requests to
the line join as targets, in acceptance order, and wait in the replay queue.
The fill buffer returns two data credits when the line is installed.

CompAck is posted once the targets ahead of the first one that the granted
state cannot serve have passed P3, so no snoop can find the line between the
install and those targets. A target behind one that needs E or M parks again
with it, and waiting for it as well would never end, because the Upgrade
follows the CompAck. When the MSHR was opened by an LR, CompAck is further
held until the reservation is used or cleared, or JL2_LR_HOLD_LIMIT (64)
cycles after the install. An LR merged as a target gets no hold. With the hold, contending LR/SC loops on different caches
cannot take the line from each other between LR and SC.

When a store joins a ReadShared miss and the grant is S, the MSHR serves the
targets accepted before the store, sends CompAck, and becomes an Upgrade for
the store. If the line is invalidated before the Upgrade is sent it sends
ReadUnique instead, which saves a round trip, because the home would answer
the Upgrade with data anyway. After sending, it takes either grant into its
reserved way. UpgradeGrant installs the state that it carries (E or M).

A CLEAN on an M line allocates a CLEAN MSHR that pins the line (the way
reserved, later ops to the line parked behind it), reserves a victim slot
and sends Writeback with retain. After WbAck a clean-data op reads the tags
at P3, writes M to E (O to S, I stays I), reads the line, answers the CLEAN
and retires the MSHR, and hands the data to the reserved victim slot at P4,
which sends the two beats with the state read and frees. CLEAN and INVAL on a
line not in E or M first gain it like PREFETCH_W.

The MSHR file keeps one registered candidate each for the request link, the
CompAck and the install op. The next candidate is picked round robin,
starting after the current one, from the entries that will still wait once
the current one has left, so the link handshake steers only the final
select. A blocked request or CompAck is offered again only when no other
entry waits. Entries retire one per cycle, lowest index first, and entries
already waiting to retire go before those that finish in the same cycle.

An entry holds its line, reserved way, victim slot, primary request, phase
and target counts. Only the P2 lookup and the way reservation compare every
entry. Every other line compare or read serves one message at a time and
is made once in the file. The grant data and response links each read the
line of the entry named by their ``txn`` and compare it with the message,
and the request, CompAck and install candidates each read their line
through one mux. The CompAck bypass and the error report of a line lost
after its UpgradeGrant take the line of the entry named at P3 from a
register of the P2 lookup line, because the pipe moves every op from P2 to
P3 without a stall and the entry named at P3 is the one that matched that
line. ``jl2_mshr_chk`` asserts this for every install and every line-loss
report.

7 Victim buffer
===============

A victim entry holds the line, its state, its data and its pending message.
The kinds are listed below.

========== ======================================================================
Kind       Life
========== ======================================================================
EVICT      S or E: EvictClean, frees when sent (at once after a SnpInv).
           O or M: Writeback, WbAck, two data beats with the current state
           (I after a SnpInv), frees when the last beat is sent
RESERVE    Slot held for a CLEAN MSHR, never visible to snoops
CLEANDATA  Same slot, sends the CLEAN's two data beats and frees
========== ======================================================================

An EVICT entry is visible to snoops from the cycle the line leaves the tags
and answers them by the state table, SnpShared leaving S or O and SnpInv
leaving I. A CLEANDATA slot is not visible to snoops, but a miss on its line
waits for it to free, so that only one transaction per line is open. A snoop
waits for the entry's data, which arrives one cycle after allocation.

The request and data candidates are registered and picked round robin like
those of the MSHR file. Both beats of one entry are sent before the data
candidate moves on, and freed entries are released one per cycle, lowest
index first.

The line data is kept in two beat arrays of VICTIMS rows, one row per entry.
A line arrives whole at P4 and is written into both arrays in that cycle, so
two evictions in consecutive cycles need one write per array per cycle. Both
arrays share one read address, and each read returns the whole line a cycle
later into one of two registers, listed below.

============ ===========================================================
Register     Loaded by
============ ===========================================================
Data head    Writeback pull. The next data candidate is read one cycle
             before it becomes the candidate, and both beats are sent
             from the head. A line written again into the head's row
             invalidates the head
Snoop copy   Snoop apply on an O or M entry. The line is on ``snp_data``
             two cycles after ``snp_valid``
============ ===========================================================

The copy has the read port in the cycle of the snoop apply, which is the
cycle that changes the entry's state, and a pull read wanted in that cycle
is made in the next. A row is read only while the entry's data valid bit is
set, so a row is never read before it was written. A new data candidate
costs one idle cycle on the data link before its first beat.

8 Snoop engine
==============

Snoops enter a queue of SNOOP_DEPTH entries, each with a 64-byte data slot.
One entry per cycle is looked up in the snoop tag copy, the victim buffer
vectors and the invalidation queue. The lookup forwards the tag write of the
same cycle to the set it reads. The MSHR file is not consulted, because the
home never snoops a line on which this cache has an open transaction, and a
line held in S under an Upgrade MSHR is in the tags.

The lookup has two stages, listed below. L0 is part of the queue
(``jl2_snoop``), and L1 is ``jl2_snoop_lookup``.

====== ===================================================================
Stage  Work
====== ===================================================================
L0     Oldest entry waiting for a lookup chosen, or the snoop arriving in
       this cycle when none waits. Snoop tag read issued. A tag write to
       the same set in this cycle is captured for forwarding
L1     Tag row (forwarded or read) compared in all ways, victim buffer and
       queued lines compared, decision. Invalidation-queue push and victim
       apply are made in this cycle, and the victim buffer reads a dirty
       line for the slot. The entry moves to answer, snoop op or retry
====== ===================================================================

A lookup that finds nothing, a queued line, or S under SnpShared answers at
once. S under SnpInv pushes an invalidation-queue entry and answers I at
once, or needs a snoop op when the queue is full or IQ_DEPTH is 0. E, O and M
need a snoop op. A victim-buffer hit is applied to the entry. A snoop op
decides the final state at P2 from the core tags, so it sees every earlier
op, posts SnpResp at P3 and copies the data at P4 into its slot, so that
data-link backpressure never delays the response. If the line has left for
the victim buffer by P2, the op reports ``redo`` and the snoop goes back to
the lookup. An entry frees, returning its credit, when its response and data
have been sent.

The data slots have two writers that can meet in one cycle: a snoop op's
line at P4 and the copy of a victim line two cycles after L1. Each writer
has its own slot array of SNOOP_DEPTH rows, and a flag per entry, kept in
flops, names the array written last for that entry. The entry's data is
marked present in the cycle after the write, and only then can its row be
read. The oldest entry with data present is read into a one-line data head,
whose two beats are sent once the entry's SnpResp has gone. The read is made
while the response may still wait, and the next entry is read in the cycle
the head's last beat is sent. The response path does not pass through the
slots or the head, so the bound of section 12.4 is unchanged.

9 Invalidation queue
====================

An entry holds a line address, a fence mark and an age. It is applied by a
pipeline op that writes I into both tag copies at P3 and gives the line-loss
notice. An apply that finds no line in the tags frees its entry with no tag
write. This happens when the SnpInv was queued in the cycle its S line left
for the victim buffer, and the victim's EvictClean then waits for the apply.
An apply is promoted above core requests when the queue is full, a FENCE
waits on a marked entry, a message waits for a queued line (``msg_wait``),
or the entry has waited 64 cycles. The pipe drops an entry at P3 of an
install of the line and of a silent eviction of the line. The queue follows
the invalidate-queue and barrier behaviour of the paper on memory barriers
as a hardware view for software hackers (sections 4.2 and 4.3), with one
full barrier in place of the read and write barriers.

A FENCE is held in the core interface. Once every earlier request has handed
its last response beat to the response buffer, it marks the queue
(``iq_mark``), drives ``fence_wait`` to promote the marked entries, and
responds when ``iq_marked_pending`` falls.

10 Fabric interface
===================

10.1 Outbound links
-------------------

The outbound side (``jl2_fabric_if``) takes candidates from the MSHR file
(requests, CompAck), the victim buffer (requests, Writeback data) and the
snoop engine (SnpResp, snoop data). It checks credit and the invalidation
queue at send time and loads the link register, so every message is on its
link the cycle after it is sent. A candidate whose only obstacle is a queued
line is reported blocked, which promotes the apply. Output order is SnpResp
before CompAck on ``m_rsp``, snoop data before Writeback data on ``m_dat``,
and round robin between MSHRs and victims on ``m_req``. A CompAck or
Writeback beat that has lost its link to snoop traffic for 15 credited
cycles in a row goes first once. The interface counts credits and flags
CRD_OVF.

The MSHR file and the victim buffer offer one registered candidate per link,
picked round robin from the entries with a message pending. The MSHR file
also offers two bypass candidates. A new entry offers its request at its own
P3 when no other request waits, and an install without targets offers its
CompAck at its own P3 when no other CompAck waits. Each bypass saves one
cycle of the miss loop (section 12.3).

The MSHR file makes the queue check of its own candidates. A registered
candidate is compared with the queue of the send cycle. A bypass candidate
carries the line of the op at P3, which the MSHR file looked up at P2, so
its check is made at P2, against the queue and the push of that cycle, and
registered. The check is conservative, because the queue at P3 holds no
line that was neither queued nor pushed at P2. An entry that leaves the
queue at P2 blocks the bypass for one cycle. The victim buffer candidates
are checked in the fabric interface. The timing of a request sent by bypass
is listed below.

===== =================== ==================================================
Cycle Unit                Work
===== =================== ==================================================
a−1   MSHR file           P2 of the missing op. Line compared with the
                          queued lines and the push of this cycle, result
                          registered
a     MSHR file, fabric   P3, entry allocated and offered by bypass. Credit
      interface           and the registered queue check decide the send,
                          the link register is loaded
a+1                       ReadShared, ReadUnique, Upgrade or Writeback on
                          ``m_req``
===== =================== ==================================================

10.2 Inbound links
------------------

The inbound side (``jl2_fabric_in``) counts the credits it has returned and
those the home still holds on each link, and returns its buffer space once
the tag-clearing walk has ended. A message that arrives with no credit held
is dropped and reported as IN_OVF to the outbound side, which reports one
error per cycle. Snoops and grant data are registered once and go to the
snoop engine and the MSHR file. Inbound responses enter a two-entry queue
and are routed by ``txn`` bit 5 to the MSHR file or the victim buffer.

11 Errors and reset
===================

Protocol errors are reported by the fabric interface, the MSHR file and the
victim buffer as a type and a line. The register block keeps one sticky bit
per type, captures the first error, and drives ``irq``. An MSHR whose grant
is in error installs nothing (install kind ERROR), answers its primary and
targets with ERROR, sends CompAck and retires. Requests that park behind the
primary of a miss are not targets of its MSHR. The error install therefore
marks every request of its line that is parked or in flight in the replay
queue, and a marked request is answered ERROR when it reissues, even if the
MSHR has retired by then. A request accepted later waits for the retire and
starts a new miss.

All control registers are reset synchronously. Array contents are not
reset. Instead, the tag array walks all sets after reset, one per cycle,
writing all-I rows to both copies, and raises ``init_done`` when it ends.
The core interface, the credit returns and STATUS.READY wait for it. The
PLRU array is cleared by a walk of the same length in the pipeline.

12 Budgets
==========

12.1 Targets
------------

The binding targets are listed below. The measured figures come from the
named tests, which ``make test`` runs in the build one with seed 1. Figures
not yet measured are marked so.

============== ============================================== ========================
Target         Budget                                         Measured
============== ============================================== ========================
Load hit       First beat at the port within 5 cycles of      5 cycles
               acceptance                                     (load_hit_latency)
Hit rate       One 32-byte access per cycle for loads, full   1.000 per cycle for each
               and partial stores and stores to E lines       kind (hit_rate)
Miss bandwidth At least 11 bytes per cycle for 64-byte        11.25 bytes per cycle
               sequential loads at an 80-cycle home           (miss_bw)
Miss loop      At most 93 cycles from allocation to           about 92 cycles
               re-allocation (16 × 64 / 11)                   (miss_bw)
Snoop answer   Within 20 cycles of acceptance with 16 MSHRs   9 cycles at most
               busy and hits streaming, response-link stalls  (snoop_bound)
               excluded
MSHR retire    After the last data beat, section 12.5         not yet measured
Clock          2.78 ns (360 MHz), ASAP7 slow corner           +629.6 ps slack at WC
                                                              before placement
                                                              (``make synth``)
============== ============================================== ========================

12.2 Load hit
-------------

The timing of a load hit is listed below. Cycle *t* is the P0 grant, which
is the acceptance cycle when the core input queue is empty and bypassed.

===== ===== ==================================================================
Cycle Stage Work
===== ===== ==================================================================
t     P0    Head of the core input queue granted
t+1   P1    Core tag read, PLRU read, same-line check against parked requests
t+2   P2    Tag compare with P3 forwarding, MSHR, victim and queue lookups,
            decision
t+3   P3    Bank read of the beat or beats, tag write when the state changes
t+4   P4    Bank data with merge forwarding into the core port register
t+5         ``s_core_rsp_valid`` high with the first beat, when the response
            buffer is empty
===== ===== ==================================================================

Loads, full and partial stores, stores to E lines and AMOs all pass P0 to P3
at one per cycle. A store reads its beat at P3, merges at P4 and pushes the
whole beat at P5. An AMO computes its result at P4 and pushes it at P5.

The timing of a store or AMO hit is listed below, with cycle *t* again the
P0 grant.

===== ===== ==================================================================
Cycle Stage Work
===== ===== ==================================================================
t     P0    Granted while ``wb_hold`` is low
t+1   P1    Core tag read, PLRU read
t+2   P2    Hit on an E or M line, decision, E changed to M in the tag row
t+3   P3    Bank read of the beat, store data read from the replay slot,
            tag write
t+4   P4    Beat with forwarding, byte merge or AMO ALU, response handed to
            the core interface (the old beat for an AMO)
t+5   P5    Registered beat pushed into the write buffer and forwarded to
            an op at P4 of the same {set, way}
t+6         Pushed beat forwarded once more from its register
===== ===== ==================================================================

A younger access to the same beat takes the P5 result, or
the beat pushed one cycle earlier, at P4, so dependent stores and AMOs run
back to back. Ops that push are held at P0 only while ``wb_hold`` is high.

12.3 Miss loop
--------------

The loop of one MSHR under 64-byte sequential loads with an 80-cycle home is
listed below. Cycle *a* is the P3 of the load that allocates the MSHR.

====== ======================================================================
Cycle  Event
====== ======================================================================
a      P3 of the load, MSHR allocated (way reserved, victim moved)
a+1    ReadShared on ``m_req``
a+81   First data beat
a+82   Second data beat
a+83   Install op granted at P0
a+84   Install at P1 wakes the oldest request parked for a free MSHR
a+85   Install at P2 (fill read), the woken request at P0
a+86   Install at P3: fill written, primary answered, CompAck sent
a+87   MSHR retires, the woken request at P2 sees it free
a+88   The woken request allocates at P3
====== ======================================================================

The planned loop is 88 cycles, 16 × 64 / 88 = 11.6 bytes per cycle. The
test miss_bw measures a loop of about 92 cycles, because the install reaches
P3 about 9 cycles after the last beat at the pins instead of 4. If the woken
request finds no free MSHR at P2, because the install had targets, it parks
again and is reissued from the free vector, which costs 4 cycles (92 cycles,
11.1 bytes per cycle).

12.4 Snoop bound
----------------

A snoop is accepted in cycle *a*, when its message is on ``s_snp``. The
path of one snoop is listed below, with the response link holding credit.

=============================== ============= ==========
Step                            Direct answer Snoop op
=============================== ============= ==========
Accepted on ``s_snp``           a             a
Snoop tag read (L0)             a+1           a+1
Compare and decision (L1)       a+2           a+2
Offered and granted at P0                     a+3
P3, SnpResp posted                            a+6
SnpResp leaves the interface    a+3           a+7
SnpResp on ``m_rsp``            a+4           a+8
=============================== ============= ==========

The worst case is eight snoops accepted in cycles 0 to 7, each needing a
snoop op, with an aged install op taking cycle 3, the first slot a snoop op
could use. Each snoop op is then granted one cycle after it is offered, and
each snoop is on the link nine cycles after its acceptance. The last SnpResp
is on ``m_rsp`` in cycle 16. A snoop op that finds the line gone (``redo``)
adds 4 cycles, a victim entry seen before its data arrives adds 2, an older
entry waiting for the tag read adds 1, and a CompAck aged 15 cycles goes
ahead of one SnpResp once. Each is caused by a single move of the line and
cannot repeat. The worst combination, a redo followed by a victim retry on
the last of the eight, is on the link 12 cycles after acceptance. Cycles
without response credit are excluded by the budget. The checker
``jl2_snoop_chk`` asserts the bound at every snoop queue entry.

12.5 MSHR retire bound
----------------------

An MSHR entry retires at most

    R = 5 + D + W_inst + W_tgt + H + A

cycles after its grant completes, that is after the last data beat, the
UpgradeGrant, or for a CLEAN the WbAck. Cycles of core response backpressure
are not counted. The terms are listed below.

================ =============================================================
Term             Meaning and bound
================ =============================================================
D                Drain of the targets: 0 without targets, else 4 + *k* for
                 *k* targets issued back to back (*k* at most 16)
W_inst           Cycles the install op waits at P0: at most MSHRS − 1 behind
                 other installs, at most 9 × MSHRS under a continuous flood
                 of snoop ops, plus at most 8 while ``wb_hold`` is high
W_tgt            Cycles in the drain in which P0 grants another op ahead of a
                 target: other install-class targets (at most the replay
                 depth) and snoop ops
H                CompAck hold after an LR, at most 64, else 0
A                Cycles in which CompAck waits for the response link
================ =============================================================

Install-class replay ops have no ageing, so W_tgt is bounded only while
snoop ops are. An entry that ends its drain with a target that needs E or M
under an S or O grant becomes an Upgrade or a ReadUnique, and the bound
applies again from that grant. The unloaded timing is listed below, cycle
*t* being the last data beat.

========== ====================================================================
Cycle      Event
========== ====================================================================
t          Last beat accepted, install candidate chosen
t+1        Beat written to the fill buffer, install op granted at P0
t+3        Install at P2, fill buffer read
t+4        Install at P3. Without targets CompAck is offered and sent
t+5        Fill credits returned. Without targets the entry retires. With
           targets the first target is granted at P0
t+7+k      P3 of the *k*-th target
t+8+k      CompAck sent
t+9+k      Entry retires
========== ====================================================================

At the formal size, with no LR, no snoop op and the response link free, R is
5 without targets and 9 + *k* with *k* targets. The checker ``jl2_top_chk``
allows 48 cycles from the last fill beat to CompAck, stalls excluded.
