.. ============================================================================
.. architecture.rst : home node internal design
.. ============================================================================

======================================
Jinju Home Node Micro-Architecture
======================================

1 Design
========

The home node is built around one request pipeline of four stages (H0 to
H3) that reads the snoop filter, decides each request and allocates the
tracker that carries it to its end. One request or update pass enters per
cycle, and nothing stalls after H0. A request that cannot allocate at H3
returns to the request queue and is offered again later. Trackers and
back-invalidation entries then run on their own, sending snoops, grants and
memory operations as their answers and beats arrive. What is seen at the
ports is specified in the Jinju Home Node Interface Specification
(``doc/hn/interface.rst``), and this document does not repeat it.

The data flow is shown below.

::

      s_req  s_rsp  s_dat  m_snp  m_rsp  m_dat                    APB    irq
        |      |      |      ^      ^      ^                       |      ^
        v      v      v      |      |      |                       v      |
    +------------------------------------------------+        +-------------+
    |                jl2_hn_fabric_if                | errors | jl2_hn_regs |
    |      checks, credits, output registers         |------->|             |
    +------------------------------------------------+        +-------------+
       |     ^                |              ^                     ^
       |     | credits        | answers,     | snoops, WbAck,      | errors,
       |     |                | beats        | UpgradeGrant,       | counts
       v     |                v              | grant beats         |
    +---------------+      +-------------------------------------------------+
    | jl2_hn_req_q  | free | jl2_hn_tracker                                  |
    | order, wakeup |<-----| trackers, back-invalidation entries, snoop      |
    | reservation   |      | pick, grants, update passes                     |
    +---------------+      +-------------------------------------------------+
       |       ^              ^        |              |               ^   |
       | offer | outcome      | alloc  | update       | beats    R, B |   | AR, AW
       v       |              |        v              v               |   v
    +--------------------------------------+   +-----------------+ +---------------+
    | jl2_hn_pipe  H0 .. H3                |   | jl2_hn_data_buf |-| jl2_hn_mem_if |
    +--------------------------------------+   +-----------------+ +---------------+
       |               ^                                              AXI4 manager
       | read, write   | row
       v               |
    +--------------------------------------+
    | jl2_hn_sf  four banks, clearing walk |
    +--------------------------------------+

The units and their boundaries are listed below. Inbound messages are not
registered in the fabric interface. They reach the request queue and the
tracker file in their arrival cycle, so that a request is compared, an
answer counted and a beat written in that cycle. Outbound messages are
registered in the fabric interface, so each message field is driven from a
flop. Every valid and credit output is gated with ``rst_n`` after its flop,
because a synchronously reset flop still holds its old value in the first
cycle of reset.

=================== ======================= ==================================================
Unit                Modules                 Holds and does
=================== ======================= ==================================================
Fabric interface    jl2_hn_fabric_if        Inbound credit, opcode, source and slice checks,
                                            inbound credit returns, outbound credit counters
                                            and output registers
Request queue       jl2_hn_req_q            REQ_DEPTH request entries, arrival compare, wait
                                            and wakeup, age order, oldest-ready offer,
                                            reservation
Pipeline            jl2_hn_pipe,            H0 arbitration and bank rule, tag match, held
                    jl2_hn_pipe_decide      ways and victim choice, transaction table,
                                            compare with live handles, resource and
                                            reservation checks, row write, allocation
Snoop filter        jl2_hn_sf,              Four banks of tag, holder and owner rows with
                    jl2_hn_sram_1p          their pseudo-LRU bits, clearing walk
Tracker file        jl2_hn_tracker,         Trackers and back-invalidation entries, answer and
                    jl2_hn_tracker_entry,   beat matching, grants, WbAck, memory requests,
                    jl2_hn_tracker_snp,     update passes, two-stage snoop pick, round-robin
                    jl2_hn_tracker_rr       picks, free broadcast
Data buffer         jl2_hn_data_buf,        One line per tracker and per entry in four
                    jl2_hn_rf_1r1w          one-read, one-write arrays
Memory interface    jl2_hn_mem_if           AR, AW and W registers, R and B routing by ID,
                                            read and write errors
Registers           jl2_hn_regs             APB block, error capture, interrupt
Top level           jl2_hn_top              Wiring of the units
=================== ======================= ==================================================

The file list ``rtl/hn/jl2_hn_rtl.f`` holds the design, and
``rtl/hn/jl2_hn_sim.f`` adds the behavioural models of the PDK macros for
simulation. Neither reads the L2's RTL.

2 Parameters
============

Every unit takes the top-level parameters it needs by name and derives its
widths the same way. The derived widths are listed below.

=========== ==================================================================
Name        Value
=========== ==================================================================
LINE_W      PADDR_WIDTH − 6
SLICE_W     max(SLICE_BITS, 1), the width of ``cfg_slice``
SF_SETS     SF_ENTRIES / SF_WAYS
SET_W       log2 SF_SETS, set index ``line[SLICE_BITS +: SET_W]``
TAG_W       LINE_W − SLICE_BITS − SET_W, the line bits above the set index
NODE_W      max(log2 NCACHES, 1), a cache index inside the home
TRK_W       max(log2 TRACKERS, 1)
BINV_W      max(log2 BINV, 1)
WAY_W       log2 SF_WAYS
WAY_BITS    TAG_W + 2 + NODE_W + NCACHES, one way as {holders, owner, owner
            valid, valid, tag} from the top bit down
ROW_W       SF_WAYS × WAY_BITS + SF_WAYS − 1, one set with its pseudo-LRU bits
            at the top
=========== ==================================================================

Mesh node fields stay 7 bits wide. A cache index is the low NODE_W bits of
its node number once the source check has passed. The valid bit of a way
always equals the OR of its holder bits. It is kept apart so that the tag
match does not wait for that OR.

3 Storage
=========

The snoop filter is held in one-port SRAM behind ``jl2_hn_sram_1p``, and
the line buffers in one-read, one-write register-file tiles behind
``jl2_hn_rf_1r1w``. Both wrappers live in ``rtl/hn/ram/``, keep arrays of
up to 4,096 bits in flops and build larger ones from ASAP7 macros, whose
behavioural models in ``rtl/ram/sim/`` are used only in simulation. A read
returns its data the cycle after it is issued. Contents are never reset.

The arrays of the default build are listed below.

====================== ======================== ============= ===============================
Array                  Organisation             Bits          Built from
====================== ======================== ============= ===============================
Snoop filter bank (×4) SF_SETS / 4 rows of      256 × 791     4 ``fakeram7_256x256`` columns
                       ROW_W
Line buffer (×4)       A quarter of the slots,  20 × 256      6 ``fakeregfile_32x46``
                       a beat per row                         columns
====================== ======================== ============= ===============================

A bank of fewer than 256 rows is built from ``fakeram7_64x256``. Tracker
and entry state (kinds, lines, snoop vectors, flags) and the request entries
stay in flops, because they are compared or picked from in every cycle.

The SRAM macros have no write mask, and the pad columns are written with
zeros. A pass therefore writes the whole row that it read at H0, with its
own changes merged at H2, and the bank rule (section 5.2) keeps any other
pass from touching that row in between. The pseudo-LRU bits of a set sit in
the same row, so they cost no second access.

The line buffer has one slot per tracker and per back-invalidation entry.
Slot *s* is tracker *s*, or entry *s* − TRACKERS. Slot bits [1:0] choose the
array, and the row is {*s* >> 2, beat}. Each array takes one write and one
read per cycle.

4 Fabric interface
==================

``jl2_hn_fabric_if`` checks each inbound message in its arrival cycle and
passes it on combinationally. A message counts only against credits returned
in earlier cycles, and one that finds none is dropped as IN_OVF. A request
with an unknown opcode is dropped as BAD_OP and its credit is still
returned. A request from a node at or above NCACHES, or with slice bits
other than ``cfg_slice``, is passed on with a ``bad`` flag and reported as
BAD_SRC or BAD_SLICE. Responses and data beats go to the tracker file, which
takes every one in its arrival cycle.

Each inbound link starts after reset owing its whole buffer and pays it
back, one credit pulse per cycle, once ``sf_ready`` is high. Every freed
request slot, taken response and taken beat adds one to what is owed.

Each outbound link has a credit counter and one output register. A message
transfers from the tracker file when it is valid and the counter is not
zero, and the output register is loaded in that cycle, so the message is on
the port the next cycle. A credit returned in the cycle of a send is counted
after the send, so the counter never passes 15 and a CRD_OVF is raised only
when it would. Grant data has two stages. The header waits one cycle for the
beat data, which the line buffer returns the cycle after the transfer, and
both reach the port together two cycles after the transfer.

5 Request queue and pipeline
============================

5.1 Request queue
-----------------

``jl2_hn_req_q`` holds REQ_DEPTH entries of {opcode, txn, line, src,
retain, bad, bank} with a wait state and an age matrix. The arrival compare
matches the new request against the lines of the live trackers and entries
and of the older entries in the buffer, which include those in the
pipeline. It then waits on the youngest older entry of its line if there is
one (WAIT_SLOT), or else on the handle holding its line (WAIT_HID), or it is
ready. The compare runs in the arrival cycle only, so no entry's line is
compared with the whole buffer in any later cycle.

The pipeline reports the H3 outcome of every request with its slot: ALLOC
(a tracker was taken, with its handle), NONE (the pass ended without a
tracker), BUSY (the line was busy, with the handle holding it) or SHORT (a
resource was missing). The outcomes and the free broadcast move the waiting
entries as listed below.

============ ================================================= ==============
Wait state   Event                                             Next
============ ================================================= ==============
WAIT_SLOT    The awaited slot's outcome is ALLOC               WAIT_HID on
                                                               its handle
WAIT_SLOT    The awaited slot's outcome is NONE                Ready
WAIT_HID     The handle's free is broadcast, or it is found    Ready
             not busy
WAIT_FREE    Any free is broadcast                             Ready
Own outcome  BUSY                                              WAIT_HID
Own outcome  SHORT, with a free in this or the previous cycle  Ready
Own outcome  SHORT otherwise                                   WAIT_FREE
============ ================================================= ==============

An entry leaves the buffer on ALLOC or NONE, and its ``s_req`` credit is
then owed. While its pass is in H0 to H3 it is not offered again. Each cycle
the queue offers the oldest ready entry whose bank is free.

The reservation is a register holding the slot and the set of the oldest
entry that lost with SHORT. It does not record what the holder lacked,
because an older request can evict the holder's line and change its needs.
A loser older than the holder takes it over, and it is cleared when its
holder allocates. The pipeline applies it at H2, where a younger request
allocates only if it leaves a free tracker, a free entry and, in the
holder's set, a way that no tracker holds and that does not hold the
holder's line.

A wait state written in a cycle takes the broadcasts of that cycle. An
arrival whose older entry leaves in the same cycle waits on the tracker it
took, or is ready, and an entry that loses to a busy line whose handle is
no longer busy is ready in the next cycle.

5.2 Pipeline
------------

The work of each stage is listed below.

===== ========================================================================
Stage Work
===== ========================================================================
H0    Pick an update pass, else the offered request, provided no pass in H1
      to H3 uses its bank and the walk has ended. Issue the bank read
H1    Row returned from the SRAM. Tag match, ways held by live trackers,
      victim choice
H2    Transaction table (``jl2_hn_pipe_decide``), new row, compare with the
      live trackers and entries counting those that H3 allocates in this
      cycle, lowest free tracker and entry, resource and reservation checks,
      all registered
H3    Row write, allocation of the tracker and entry from flops, outcome to
      the request queue
===== ========================================================================

The bank rule lets H0 take a pass only when no pass in H1, H2 or H3 uses
its bank. At most one pass per bank is then in flight, and a younger pass
for a set always reads the row after the older one has written it, so no
bypass path is needed. Sequential lines rotate over the four banks and run
at one pass per cycle. A pass whose outcome is BUSY or SHORT writes nothing.

Update passes come from the tracker file with the tracker, the line and the
correction (clear the owner, remove a cache). They take H0 ahead of the
queue's offer when their bank is free, read the row, apply the correction
at H2 and write the row at H3. They do not move the pseudo-LRU bits and
always write, because their line is held by their own tracker and they need
no resource.

A way is held when a live tracker's set and way name it. Every tracker whose
line has an entry holds its way. The victim is an unheld invalid way when
one exists, otherwise the pseudo-LRU tree is walked over the unheld ways,
turning to the other half at a node whose preferred half has none. A set
whose ways are all held makes the pass lose with SHORT. The pseudo-LRU bits
move to the way that a ReadShared, ReadUnique or Upgrade hits or takes.

The compare with the live handles at H2 covers a line that became busy
after the arrival compare, most often a victim moved into a
back-invalidation entry by the pass of the previous cycle in the bank. The
allocation loads the tracker (and the entry) at the end of the H3 cycle,
and they are live from the next cycle.

6 Snoop filter
==============

``jl2_hn_sf`` has four banks, each a ``jl2_hn_sram_1p`` of SF_SETS / 4 rows
of ROW_W bits, addressed by set index bits [SET_W-1:2]. A bank does one read
or one write per cycle. The pipeline reads a bank at H0 and writes it at
H3, and the bank rule keeps those in different banks in any one cycle.

After reset a walk writes all-zero rows into every bank, one row per bank
per cycle, and raises ``sf_ready`` when it ends. The pipeline takes no pass
before then.

7 Trackers and back-invalidation entries
========================================

7.1 Entries
-----------

``jl2_hn_tracker`` holds TRACKERS trackers and BINV back-invalidation
entries, each a ``jl2_hn_tracker_entry`` whose handle is a parameter. The
state of an entry is listed below.

================== =============================================================
Field              Meaning
================== =============================================================
kind               GRANT, UPGRADE, WB_KEEP, WB_DROP, BAD_GRANT, BAD_UPGRADE or
                   BINV
line, src, txn     The request, or the victim line
set, way           Snoop filter way held, with a valid bit
to send            One bit per cache still to be snooped
wait               One bit per cache snooped whose SnpResp is not yet in
data lock          The cache whose snoop data is taken, once one has sent or
                   announced it
data expected      A SnpResp announced snoop data, with its dirty bit
beats              Beats in the line buffer, snoop or Writeback
memory read        Needed, needed if the owner answers without data, issued,
                   beats in, error
memory write       Issued, open until BRESP
Writeback state    A beat came in state I, a beat came in state O
sent, ack          WbAck, UpgradeGrant or both grant beats sent, CompAck taken
update             Owner correction pending, requester correction pending,
                   pass open
================== =============================================================

An entry raises its wants (WbAck or UpgradeGrant, grant beat, AR, AW,
update pass) from these flags, and ``done`` when every answer, beat, memory
response and update pass is in and, for a grant, the CompAck. A round-robin
pick (``jl2_hn_tracker_rr``) serves each want, and another picks one done
entry per cycle to free. The free is broadcast from a register in the next
cycle.

7.2 Answers and beats
---------------------

Every entry sees each inbound response and beat and decides in the arrival
cycle whether it takes it. SnpResp and snoop data match the entry's snoop
ID, line and wait or lock state. CompAck and Writeback data match the line,
the requester, its ID and the sent flag. At most one entry takes a message,
and one that no entry takes is reported as RSP_NOMATCH or DAT_NOMATCH. A
taken beat is written into the line buffer in its arrival cycle, except the
beats of WB_DROP trackers, which are dropped.

7.3 Snoop pick
--------------

Snoops are picked in two stages (``jl2_hn_tracker_snp``). The first stage
holds one entry, chosen by round robin among the entries with snoops left.
The second sends to the lowest-numbered cache in the held entry's to-send
vector when ``m_snp`` has credit. The held entry is left out of the
round-robin pick, and a new entry is loaded in the cycle that the held one
sends its last snoop, so snoops of several entries follow each other
without a gap.

7.4 Grants and memory
---------------------

A grant beat is picked once its tracker has its two beats and all its
answers. The line buffer is read in the transfer cycle and the data follows
one cycle later. An UpgradeGrant is wanted once the answers are in, and a
WbAck at once. AR is wanted at allocation or after the owner's SnpResp
without data. AW is wanted once a WB_KEEP tracker has both beats in a state
other than I, or a back-invalidation entry has both announced snoop data
beats.

A tracker that must correct the snoop filter raises its update when the
deciding answer or read beat arrives, the owner's correction before the
requester's, and frees only after the pass has written at H3.

8 Data buffer
=============

``jl2_hn_data_buf`` is the four arrays of section 3 with their write and
read arbitration. Inbound beats from ``s_dat`` always win the write port,
because the data link cannot be held. A memory read beat is written in the
same cycle when it falls in another array. Otherwise ``m_axi_rready`` is
low for that cycle and the beat is taken later. A grant read is always
served, and a W read waits when the grant read uses its array.

9 Memory interface
==================

``jl2_hn_mem_if`` holds one AR register, one AW register and one W
register. The AR register takes a new request when it is empty or its
transfer is done. R beats are routed by ID to their tracker, with RLAST
naming the beat, and written into its slot. A write burst takes the AW
register and reads its two beats from the line buffer into the W register.
One burst is in the W channel at a time, so W beats follow AW order. B
responses are routed by ID to the tracker or entry. An error response is
reported as MEM_RD or MEM_WR. Memory backpressure holds only the handles
that wait for memory.

10 Registers
============

``jl2_hn_regs`` decodes APB accesses with zero wait states, reads the
parameters, ``cfg_node_id``, ``cfg_slice``, ``sf_ready`` and the counts of
busy trackers, entries and queued requests into a status register once per
cycle, and keeps the sticky error bits, the captured error and the interrupt
enable. The fabric interface and the tracker file each report a vector of
error types with the node and line of their lowest-numbered type in the
cycle, and the capture takes the fabric interface's report first. ``irq``
is registered.

11 Budgets
==========

The budgets and their cycle tables are in section 13 of the interface
specification. The design meets them in the following ways:

- The arrival compare runs in the arrival cycle and the AR request is
  raised from the tracker loaded at H3, so a request with no holder reaches
  AR in 6 cycles.
- Inbound beats and answers update their entry in the arrival cycle, the
  grant beat is picked in the next cycle, and the fabric interface meets the
  line buffer's data at the port, giving 3 cycles to the first grant beat.
- The two-stage snoop pick hands over between entries without a gap, so
  snoops leave one per cycle.
- Back-invalidation runs in its own entries with their own slots, so a read
  that evicts a snoop filter entry keeps its tracker loop unchanged.
- Four banks with the bank rule give one pass per cycle over sequential
  lines, which carries the read and the EvictClean of every line at the
  bandwidth target.
