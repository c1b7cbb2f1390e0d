.. ============================================================================
.. interface.rst : home node ports, protocol and registers
.. ============================================================================

=========================================
Jinju Home Node Interface Specification
=========================================

1 Design
========

The home node is the directory home of one address slice on the mesh below
the Jinju-L2 caches. It serializes the requests for the lines of its slice,
keeps a snoop filter that lists the caches holding each line, snoops only
the listed caches, and reads and writes memory through an AXI4 manager port.
It speaks the fabric message set of the Jinju-L2 Interface Specification
(section 3.5) unchanged, with the link directions reversed, and keeps the
requirements that document places on the home (its section 6.5, called the
L2 rules below). The top level is ``jl2_hn_top``.

The block has one clock (``clk``) and one synchronous, active-low reset
(``rst_n``). Inputs are sampled on the rising edge of ``clk``. A line is 64
bytes and is named by its line address ``addr[PADDR_WIDTH-1:6]``, and a line
moves in two 32-byte beats, beat *b* holding bytes 32 *b* to 32 *b* + 31.
Line states are the MOESI states of the article on MESI, MOESI and MESIF
state semantics (section 4).

A transaction is one request of one cache for one line. A transaction other
than an EvictClean is held by a tracker from its allocation until its last
message, and the line is busy for that time. A line is also busy while a
back-invalidation entry holds it (section 7) and while a request for it
passes the pipeline. Requests for a busy line wait, so at most one
transaction or back-invalidation is open on a line.

2 Parameters
============

The top level takes the parameters below.

=============== ======= ================ ====================================
Parameter       Default Range            Meaning
=============== ======= ================ ====================================
``NCACHES``     64      2 to 64          Caches tracked, mesh nodes 0 to
                                         NCACHES − 1
``TRACKERS``    32      4 to 64          Open transactions
``BINV``        8       2 to 16          Back-invalidation entries
``REQ_DEPTH``   15      4 to 15          Request buffer entries, the credits
                                         of ``s_req``
``SF_ENTRIES``  8192    1024 to 32768,   Snoop filter entries
                        power of two
``SF_WAYS``     8       4 to 16, power   Snoop filter ways
                        of two
``SLICE_BITS``  6       0 to 6           Low line-address bits that select
                                         the home slice
``PADDR_WIDTH`` 48      32 to 52         Physical address bits
=============== ======= ================ ====================================

The names derived from the parameters are listed below.

=========== ===================================================================
Name        Value
=========== ===================================================================
LINE_W      PADDR_WIDTH − 6, the width of a line address
SF_SETS     SF_ENTRIES / SF_WAYS
SET_W       log2 SF_SETS
Slice       ``line[SLICE_BITS-1:0]``, none when SLICE_BITS is 0
Set index   ``line[SLICE_BITS +: SET_W]``
Tag         ``line[LINE_W-1 : SLICE_BITS+SET_W]``
Bank        Set index bits [1:0]
Handle      7 bits naming a tracker or a back-invalidation entry (section 4.3)
=========== ===================================================================

The smallest tag, 7 bits, comes with PADDR_WIDTH 32, SLICE_BITS 6 and 8,192
sets. The default build has 8,192 entries, twice the 4,096 lines of one
256 KiB L2, because each of 64 slices sees about one sixty-fourth of the
lines of 64 caches.

3 Ports
=======

3.1 Clock, reset and configuration
----------------------------------

The global signals are listed below. Both configuration inputs must be
static while ``rst_n`` is high.

=============== ================= ===== ========================================
Port            Width             Dir   Meaning
=============== ================= ===== ========================================
``clk``         1                 in    Clock, 360 MHz target
``rst_n``       1                 in    Synchronous reset, active low
                                        (section 11)
``cfg_node_id`` 7                 in    Node number of the home on the mesh,
                                        read in CONFIG1
``cfg_slice``   max(SLICE_BITS,1) in    Slice served by this home. Ignored when
                                        SLICE_BITS is 0
=============== ================= ===== ========================================

3.2 Mesh links
--------------

The home has the six credited links of the L2 with their directions
reversed. Each link carries at most one message per cycle, in which its
``valid`` is high, and has no ready. A message is sent only with a credit
(section 5), and the receiver always takes it. Inbound messages carry the
sending node in ``src``, and outbound ones carry the destination node in
``dst``. The request link, in, is listed below.

================== ============= ===== ========================================
Port               Width         Dir   Meaning
================== ============= ===== ========================================
``s_req_valid``    1             in    Request message
``s_req_crd``      1             out   One credit returned per cycle high
``s_req_op``       3             in    Request opcode (section 4.1)
``s_req_txn``      6             in    Transaction ID of the cache, echoed in
                                       every answer
``s_req_line``     PADDR_WIDTH-6 in    Line address
``s_req_src``      7             in    Requesting node
``s_req_retain``   1             in    Writeback: the cache keeps the line.
                                       Ignored for other opcodes
================== ============= ===== ========================================

The snoop link, out, is listed below.

================== ============= ===== ========================================
Port               Width         Dir   Meaning
================== ============= ===== ========================================
``m_snp_valid``    1             out   Snoop message
``m_snp_crd``      1             in    One credit returned per cycle high
``m_snp_op``       1             out   SnpShared or SnpInv
``m_snp_txn``      8             out   Snoop ID (section 4.3)
``m_snp_line``     PADDR_WIDTH-6 out   Line address
``m_snp_dst``      7             out   Snooped cache
================== ============= ===== ========================================

The response link, in, is listed below.

================== ============= ===== ========================================
Port               Width         Dir   Meaning
================== ============= ===== ========================================
``s_rsp_valid``    1             in    Response message
``s_rsp_crd``      1             out   One credit returned per cycle high
``s_rsp_op``       1             in    SnpResp or CompAck
``s_rsp_txn``      8             in    SnpResp: snoop ID. CompAck: the
                                       request's transaction ID in bits [5:0]
``s_rsp_line``     PADDR_WIDTH-6 in    Line address
``s_rsp_src``      7             in    Responding node
``s_rsp_state``    3             in    SnpResp: final state of the cache, I, S
                                       or O
``s_rsp_data``     1             in    SnpResp: two snoop data beats follow
``s_rsp_dirty``    1             in    SnpResp: the snoop data is dirty
================== ============= ===== ========================================

The response link, out, is listed below.

================== ============= ===== ========================================
Port               Width         Dir   Meaning
================== ============= ===== ========================================
``m_rsp_valid``    1             out   Response message
``m_rsp_crd``      1             in    One credit returned per cycle high
``m_rsp_op``       1             out   UpgradeGrant or WbAck
``m_rsp_txn``      6             out   Transaction ID of the request answered
``m_rsp_line``     PADDR_WIDTH-6 out   Line address
``m_rsp_state``    3             out   UpgradeGrant: granted state, E, M or I
                                       (section 10). WbAck: I
``m_rsp_dst``      7             out   Requesting node
================== ============= ===== ========================================

The data link, in, is listed below. A message is one beat.

================== ============= ===== ========================================
Port               Width         Dir   Meaning
================== ============= ===== ========================================
``s_dat_valid``    1             in    Data beat
``s_dat_crd``      1             out   One credit (one beat) returned per
                                       cycle high
``s_dat_kind``     1             in    Writeback data or snoop data
``s_dat_txn``      8             in    Writeback data: transaction ID in bits
                                       [5:0]. Snoop data: snoop ID
``s_dat_line``     PADDR_WIDTH-6 in    Line address
``s_dat_src``      7             in    Sending node
``s_dat_state``    3             in    Writeback data: M, O, or I for no valid
                                       data. Snoop data: ignored
``s_dat_beat``     1             in    Beat index within the line
``s_dat_data``     256           in    Beat data
================== ============= ===== ========================================

The data link, out, is listed below. A message is one beat.

================== ============= ===== ========================================
Port               Width         Dir   Meaning
================== ============= ===== ========================================
``m_dat_valid``    1             out   Grant data beat
``m_dat_crd``      1             in    One credit (one beat) returned per
                                       cycle high
``m_dat_txn``      6             out   Transaction ID of the request answered
``m_dat_line``     PADDR_WIDTH-6 out   Line address
``m_dat_state``    3             out   Granted state, S, E, M, or I
                                       (section 10)
``m_dat_beat``     1             out   Beat index within the line
``m_dat_data``     256           out   Beat data
``m_dat_dst``      7             out   Requesting node
================== ============= ===== ========================================

3.3 Memory port
---------------

The memory port is an AXI4 manager with 256-bit data. A burst moves one
64-byte aligned line in two beats (``AxLEN`` 1, ``AxSIZE`` 5, INCR). The
read channels are listed below.

===================== ============= ===== =====================================
Port                  Width         Dir   Meaning
===================== ============= ===== =====================================
``m_axi_arvalid``     1             out   Read address valid
``m_axi_arready``     1             in    Read address ready
``m_axi_arid``        7             out   Handle of the tracker (section 4.3)
``m_axi_araddr``      PADDR_WIDTH   out   Line address × 64
``m_axi_arlen``       8             out   1
``m_axi_arsize``      3             out   5 (32 bytes)
``m_axi_arburst``     2             out   INCR (1)
``m_axi_rvalid``      1             in    Read data valid
``m_axi_rready``      1             out   Read data ready
``m_axi_rid``         7             in    ID of the burst
``m_axi_rdata``       256           in    Beat data
``m_axi_rresp``       2             in    OKAY, EXOKAY, SLVERR or DECERR
``m_axi_rlast``       1             in    Last beat, names beat 1
===================== ============= ===== =====================================

The write channels are listed below.

===================== ============= ===== =====================================
Port                  Width         Dir   Meaning
===================== ============= ===== =====================================
``m_axi_awvalid``     1             out   Write address valid
``m_axi_awready``     1             in    Write address ready
``m_axi_awid``        7             out   Handle of the tracker or
                                          back-invalidation entry
``m_axi_awaddr``      PADDR_WIDTH   out   Line address × 64
``m_axi_awlen``       8             out   1
``m_axi_awsize``      3             out   5 (32 bytes)
``m_axi_awburst``     2             out   INCR (1)
``m_axi_wvalid``      1             out   Write data valid
``m_axi_wready``      1             in    Write data ready
``m_axi_wdata``       256           out   Beat data, beat 0 first
``m_axi_wstrb``       32            out   All ones
``m_axi_wlast``       1             out   High on the second beat
``m_axi_bvalid``      1             in    Write response valid
``m_axi_bready``      1             out   Write response ready, high outside
                                          reset
``m_axi_bid``         7             in    ID of the burst
``m_axi_bresp``       2             in    OKAY, EXOKAY, SLVERR or DECERR
===================== ============= ===== =====================================

At most one memory operation is open per handle and per line, so the home
relies on no ordering between IDs. It accepts read data of different IDs
interleaved and in any order. The R beat with ``m_axi_rlast`` low is beat 0
and the one with it high is beat 1. RRESP or BRESP with bit 1 set (SLVERR,
DECERR) is an error (section 10), and EXOKAY counts as OKAY. The W beats of
a burst may be presented before its AW is accepted, and bursts write their
data in the order of their AW transfers. ``m_axi_rready`` is high outside
reset except in a cycle in which the read beat would meet an inbound data
beat on the same line-buffer array. A subordinate that returns an ID with no
open operation breaks AXI4, and the home's behaviour is then not specified.

3.4 Registers and interrupt
---------------------------

The register port is an APB3 slave with zero wait states (section 12).

================== ===== ===== ===============================================
Port               Width Dir   Meaning
================== ===== ===== ===============================================
``s_apb_psel``     1     in    Select
``s_apb_penable``  1     in    Access phase
``s_apb_pwrite``   1     in    Write
``s_apb_paddr``    12    in    Byte offset
``s_apb_pwdata``   32    in    Write data
``s_apb_prdata``   32    out   Read data
``s_apb_pready``   1     out   Transfer done, high in every cycle outside
                               reset
``s_apb_pslverr``  1     out   Unmapped offset
``irq``            1     out   Level interrupt, registered
================== ===== ===== ===============================================

4 Messages
==========

4.1 Encodings
-------------

The opcodes, kinds and states are listed below. They equal the L2's
encodings, and the defines are in ``rtl/hn/include/jl2_hn_defs.vh``.

============== ================ ==== ==========================
Field          Value            Code Define
============== ================ ==== ==========================
s_req_op       ReadShared       0    JL2_HN_REQ_RS
s_req_op       ReadUnique       1    JL2_HN_REQ_RU
s_req_op       Upgrade          2    JL2_HN_REQ_UPG
s_req_op       Writeback        3    JL2_HN_REQ_WB
s_req_op       EvictClean       4    JL2_HN_REQ_EVC
s_req_op       unknown          5-7  (BAD_OP, section 10)
m_snp_op       SnpShared        0    JL2_HN_SNP_SHARED
m_snp_op       SnpInv           1    JL2_HN_SNP_INV
s_rsp_op       SnpResp          0    JL2_HN_SRSP_SNPRESP
s_rsp_op       CompAck          1    JL2_HN_SRSP_COMPACK
m_rsp_op       UpgradeGrant     0    JL2_HN_MRSP_UPGGRANT
m_rsp_op       WbAck            1    JL2_HN_MRSP_WBACK
s_dat_kind     Writeback data   0    JL2_HN_SDAT_WB
s_dat_kind     Snoop data       1    JL2_HN_SDAT_SNP
state          I                0    JL2_HN_ST_I
state          S                1    JL2_HN_ST_S
state          E                2    JL2_HN_ST_E
state          O                3    JL2_HN_ST_O
state          M                4    JL2_HN_ST_M
============== ================ ==== ==========================

4.2 Outbound fields
-------------------

An answer to a request copies the request's ``txn`` and ``line`` and is
sent to its ``src``. The fields of the outbound messages are listed below.

============== ============ ============================= ==================== ==========
Message        Link         ``txn``                       ``state``            ``dst``
============== ============ ============================= ==================== ==========
Snoop          ``m_snp``    Snoop ID of the tracker or    none                 Snooped
                            entry                                              cache
UpgradeGrant   ``m_rsp``    Request ``txn``               E, M or I            Requester
WbAck          ``m_rsp``    Request ``txn``               I                    Requester
Grant data     ``m_dat``    Request ``txn``               S, E, M or I, the    Requester
                                                          same on both beats
============== ============ ============================= ==================== ==========

Grant data is sent beat 0 first, then beat 1. The two beats need not be in
consecutive cycles, and beats of other grants may come between them. The
data of a grant in state I carries no meaning.

4.3 Handles and IDs
-------------------

Each tracker and back-invalidation entry is named by a 7-bit handle.
Tracker *t* has handle *t*, and back-invalidation entry *b* has handle 64 +
*b* (bit 6 set). The 8-bit snoop ID is the handle with bit 7 clear, and the
AXI ID of a memory operation is the handle of the tracker or entry that
issues it. Trackers read and write memory, and back-invalidation entries
only write it.

An inbound snoop ID names a handle when bit 7 is clear and either bit 6 is
clear and bits [5:0] are below TRACKERS, or bit 6 is set, bits [5:4] are
clear and bits [3:0] are below BINV. Any other value names nothing. An
inbound 8-bit ``txn`` that carries a request's transaction ID (CompAck,
Writeback data) must have bits [7:6] clear.

5 Credits
=========

5.1 Inbound links
-----------------

The home returns credits for its three inbound links once the snoop filter
clearing walk has ended (section 11). It first returns its initial credits,
one pulse per cycle on each link, and then one credit for each slot freed or
message taken. The credits are listed below.

========== ================ ===================================================
Link       Initial credits  Returned later
========== ================ ===================================================
``s_req``  REQ_DEPTH        One when a request leaves the request buffer for
                            good, after its pipeline pass has allocated or
                            finished (section 8), and one for each request
                            dropped as BAD_OP
``s_rsp``  8                One for each message taken, whatever its outcome
``s_dat``  8 beats          One for each beat taken, whatever its outcome
========== ================ ===================================================

Responses and data beats are taken in their arrival cycle. Each link pays
out the credits it owes one per cycle. No inbound link ever has more than 15
credits outstanding, so a cache's 4-bit counter never overflows (L2 rule 8).
A message counts against the credits returned in earlier cycles, never
against a credit pulse of its own cycle. One that arrives with no credit
outstanding is an IN_OVF error. It is dropped and returns no credit.

5.2 Outbound links
------------------

On ``m_snp``, ``m_rsp`` and ``m_dat`` the home counts the credits it
receives from the first cycle after reset. Each counter starts at 0 and holds
at most 15. A credit that arrives in the cycle of a send is counted after the
send. A credit that would take the counter above 15 is a CRD_OVF error and
is dropped. A message is sent only with a credit (L2 rule 7). A message
waits only for the credit of its own link. The snoop link never waits for
the data link, and the reverse.

6 Transactions
==============

6.1 Snoop filter
----------------

The snoop filter holds SF_ENTRIES entries in SF_SETS sets of SF_WAYS ways. An
entry holds a tag, one holder bit per cache and an owner field that names at
most one holder. An entry is valid while any holder bit is set.

When no transaction or back-invalidation is open on a line, the holder bits
of its entry (none when the line has no entry) include every cache that
holds the line in S, E, O or M, and the owner field names the cache that
holds it in E, O or M, if any. The entry may also list a cache whose
EvictClean or Writeback for the line has been sent and not yet served, and
the owner field may name such a cache. A cache whose invalidation is queued
counts as not holding the line. An owner in E may have become M silently, so
the home treats an owner as possibly dirty.

6.2 Transaction table
---------------------

The home decides a request from the snoop filter entry of its line, read in
the pipeline. The entry is written in the same pass with the state the line
will have when the transaction ends. "Listed" means that the cache's holder
bit is set, and "owner" that the owner field names a cache. The requester's
own holder bit and owner field are ignored when a ReadShared or ReadUnique is
decided, because a cache that sends one does not hold the line. The cases
are listed below.

==== ====================== ===================== ======================== ==========================
Case Request and entry      Snoops, memory        Answer to the requester  Entry written, end
==== ====================== ===================== ======================== ==========================
T1   ReadShared, no other   None. Memory read at  Grant data E from        Requester listed and
     cache listed           once                  memory                   owner. Ends at CompAck
T2   ReadShared, others     None. Memory read at  Grant data S from        Requester added. Ends at
     listed, no owner       once                  memory                   CompAck
T3   ReadShared, another    SnpShared to the      Grant data S, from the   Requester added, owner
     cache is owner         owner. Memory read    snoop data if the owner  kept. Update pass when the
                            after the owner's     sent data, else from     owner answers S or I.
                            SnpResp if it has no  memory                   Ends at CompAck
                            data
T4   ReadUnique             SnpInv to every other Grant data M when a      Requester sole holder and
                            listed cache. Memory  SnpResp had ``data``     owner. Ends at CompAck
                            read at once when no  and ``dirty`` set, with
                            other cache is owner, the snoop data. Else E,
                            else after the        from memory or from
                            owner's SnpResp if it clean snoop data
                            has no data
T5   Upgrade, requester     SnpInv to every other UpgradeGrant M when the  Requester sole holder and
     listed                 listed cache. No      requester is owner or a  owner. Ends at CompAck
                            memory read           SnpResp had ``data``
                                                  and ``dirty`` set, else
                                                  E
T6   Upgrade, requester not As T4                 As T4, with grant data   As T4
     listed
T7   Writeback, requester   None                  WbAck at allocation,     Requester removed, or with
     is owner                                     then the two beats are   ``retain`` kept as owner.
                                                  taken. Memory written    Update pass with
                                                  unless the data state    ``retain`` when the data
                                                  is I                     state is O. Ends at BRESP,
                                                                           or at the last beat for
                                                                           data state I
T8   Writeback, requester   None                  WbAck at allocation,     Unchanged. Ends at the
     not owner                                    the two beats are taken  last beat
                                                  and dropped
T9   EvictClean             None                  None                     Requester removed (and
                                                                           cleared as owner) if
                                                                           listed. Takes no tracker
                                                                           and ends with its pass
T10  Request that cannot be None                  Section 6.5              Not read or written
     served (section 6.5)
==== ====================== ===================== ======================== ==========================

The grant states follow L2 rule 4. ReadShared is granted E only when no
other cache is listed. ReadUnique, and an Upgrade answered with data, get M
only when an invalidated owner returned dirty data. An Upgrade from a listed
cache gets UpgradeGrant M when the requester is the owner, which under the
L2's state table means it holds O, or when an invalidated owner returned
dirty data. An Upgrade from a cache that is no longer listed, because a
SnpInv or a back-invalidation took its copy while the Upgrade waited, is
answered as a ReadUnique (T6).

A request of T1, T4 or T6 whose line has no entry takes a snoop filter way
in its set. It takes a way whose entry is not valid if there is one, and
otherwise a valid way chosen by pseudo-LRU among the ways that are not held.
The line in that way is then back-invalidated (section 7). A way is held
while a tracker of its line is live, from allocation until the tracker
frees, whatever the tracker's case. Which valid way is chosen is not part of
the interface, and a reference model must accept any valid way of the set
whose line is not busy. When every way of the set is held, the request
waits (section 8.3).

6.3 Messages of a transaction
-----------------------------

The snoops of a transaction leave after its allocation, one per cycle
across all trackers and back-invalidation entries (section 13.5). The grant
and its data wait as listed below.

================ ===============================================================
Message          Sent when
================ ===============================================================
WbAck            At once after allocation, because the tracker's line buffer is
                 reserved with it
UpgradeGrant     The SnpResps of all snooped caches are in
Grant data       Both beats of the data it carries are in the tracker's line
                 buffer and the SnpResps of all snooped caches are in
================ ===============================================================

A tracker frees when all messages that it awaits (section 6.4) have been
taken, its memory operation has ended and its update pass, if any, has
written the snoop filter. A grant tracker awaits the SnpResp of each cache
it snooped, both snoop data beats when a SnpResp had ``data`` set (also for
an Upgrade, which does not use them), both memory beats when it read memory,
and the CompAck. A Writeback tracker awaits both Writeback data beats and,
when it writes memory, the write response. A tracker frees at the earliest
in the cycle after the last of these events. Frees of trackers and
back-invalidation entries are broadcast one per cycle, and the line is not
busy from the cycle of the broadcast.

The L2 sends both Writeback data beats in one state. In a T7 transaction
the line is written to memory unless a beat carries state I (L2 rule 6), and
a beat in state O with ``retain`` set makes update U3. Data in state I from
the owner cannot occur under the L2 rules, because a SnpInv that takes the
line delists the cache before its Writeback is served. If it does occur,
nothing is written and the entry stays as written at allocation.

6.4 Matching of inbound answers
-------------------------------

Answers are matched so that a stray, late or repeated message never
completes another transaction. SnpResp and snoop data find their tracker or
entry by snoop ID. CompAck and Writeback data find their tracker by line,
which is unique among open transactions. The rules are listed below.

============== =================================================================
Message        Taken when
============== =================================================================
SnpResp        The ID names a live tracker or entry whose line equals
               ``s_rsp_line``, which has sent a snoop to ``s_rsp_src`` and has
               not yet taken its SnpResp
CompAck        A grant tracker of the line (T1 to T6, T10) has sent both grant
               beats or the UpgradeGrant, ``s_rsp_src`` is its requester,
               ``s_rsp_txn`` is the request's ID with bits [7:6] clear, and no
               CompAck was taken
Snoop data     The ID names a live tracker or entry whose line equals
               ``s_dat_line``, which has sent a snoop to ``s_dat_src`` whose
               SnpResp is either not yet in or had ``data`` set. No snoop data
               beat with that index has been taken, and any snoop data taken
               before came from the same cache
Writeback data A Writeback tracker of the line (T7, T8 or T10) has sent its
               WbAck, ``s_dat_src`` is its requester, ``s_dat_txn`` is the
               request's ID with bits [7:6] clear, and it has not yet taken a
               beat with that index
============== =================================================================

A response that is not taken is an RSP_NOMATCH error and a data beat that
is not taken is a DAT_NOMATCH error. Either is dropped, and its credit is
returned. Snoop data may arrive before or after its SnpResp.

A cache that answers outside the L2's state table (snoop data from a cache
that was not the owner, SnpResp O to a SnpInv, SnpResp I with data to a
SnpShared) leaves the grant's state and data unspecified. The tracker still
frees once all messages it awaits have been taken, and the home stays live.
A cache that announces snoop data and never sends it holds the tracker for
good.

6.5 Requests that cannot be served
----------------------------------

A request whose slice bits differ from ``cfg_slice`` (BAD_SLICE), or whose
``src`` is NCACHES or above (BAD_SRC), is answered so that the cache does not
hang, but the snoop filter is neither read nor written for it. It still
takes a tracker, which holds its line, so the answer's CompAck or data has a
place to land. The answers are listed below.

============ ====================================================== ===============
Request      Answer                                                 Tracker ends at
============ ====================================================== ===============
ReadShared   Grant data in state I                                  CompAck
ReadUnique   Grant data in state I                                  CompAck
Upgrade      UpgradeGrant in state I                                CompAck
Writeback    WbAck. Both data beats are taken and dropped           Last beat
EvictClean   None, and no tracker is taken                          Its pass
============ ====================================================== ===============

The L2 answers a grant in state I with a BAD_STATE error to its core. A
request with both faults records both errors. An unknown opcode (5 to 7) is
dropped at the link as BAD_OP, with its credit returned and no answer.

6.6 Update passes
-----------------

Where the final state of a line depends on an answer, the tracker corrects
the entry in an update pass through the pipeline before it frees. The line
is still busy, and no request reads the entry in between. Update passes take
the pipeline ahead of new requests. The cases are listed below.

==== ======================================== ==================================
Case Cause                                    Correction
==== ======================================== ==================================
U1   T3, the owner answers SnpResp S          Owner field cleared, the owner
                                              stays listed
U2   T3, the owner answers SnpResp I          Owner field cleared and the owner
                                              removed
U3   T7 with ``retain``, data state O         Owner field cleared, the requester
                                              stays listed
U4   Memory read error (T1 to T4, T6)         Requester removed, and cleared as
                                              owner. Every other cache stays as
                                              written
==== ======================================== ==================================

When U4 meets U1 or U2 in one transaction, the tracker makes two update
passes, the owner's correction first and the requester's removal second.
A read error after the owner answered SnpResp I therefore removes both the
owner and the requester. An owner answer of O to a SnpShared needs no pass.
An entry whose last holder is removed becomes not valid.

6.7 L2 rules
------------

The L2 rules and the sections of this document that keep them are listed
below.

==== ============================================================== ==============
Rule Requirement on the home                                        Kept by
==== ============================================================== ==============
1    One transaction per line, no snoop to the requester for the    1, 8.1, 6.3
     line before its CompAck or last Writeback beat
2    One cache's requests for one line served in arrival order      8.1
3    Only listed caches are snooped                                 6.2, 7
4    Grant states                                                   6.2
5    SnpShared leaves an O or M owner as owner, memory not written  6.2 (T3)
6    One WbAck per Writeback, Writeback data rules, EvictClean of   6.2 (T7 to T9)
     an unlisted cache ignored
7    No message without credit, data buffers freed without waiting  5.2, 6.3
     for other messages
8    At most 15 credits outstanding on each inbound link            5.1
==== ============================================================== ==============

7 Back-invalidation
===================

A request that takes a valid snoop filter way (section 6.2) also takes a
back-invalidation entry, in the same cycle as its tracker. The victim line
leaves the set at once and is held by that entry, which sends SnpInv to
every cache listed for it, takes their SnpResps and any snoop data, and
writes dirty data to memory. The request's own tracker goes on without
waiting for it. The victim line is busy until the entry frees, so a later
request for it waits and then finds no entry.

Snoop data is written to memory once both beats are in, whenever a SnpResp
announced it (``data`` set, which the L2 sends only with dirty data). The
entry frees after the last SnpResp and snoop data beat, or after the write
response when it wrote memory. A write error is recorded as MEM_WR and the
entry frees as usual. Back-invalidation waits for nothing but snoop answers
and memory, so it cannot deadlock with requests.

A cache whose Writeback of the victim line is still in flight answers the
SnpInv from its victim buffer with the dirty data, as the L2's state table
says, and the entry writes that data to memory. The Writeback is served
after the entry frees, finds no entry and is T8, so its data, now in state
I, is dropped. An EvictClean of the victim line in flight then has no
effect, and an Upgrade in flight is served as T6.

8 Request queue and pipeline
============================

8.1 Order
---------

Requests for one line, from any caches, are served in the order of their
arrival on ``s_req``. A request is decided only after all older requests
for its line have passed the pipeline, and after the tracker or
back-invalidation entry holding its line has freed. This keeps L2 rule 2
and keeps each memory read of a line behind the memory writes of that line
that came before it. Requests for different lines are served in any order.
The home offers the pipeline the oldest ready request each cycle, so a
request never waits behind one for another line.

8.2 Wakeup
----------

A request whose line is busy when it arrives waits for the tracker or entry
that holds the line, or for the youngest older request of the same line in
the buffer. When a request leaves the buffer it broadcasts its slot and
whether it took a tracker. A request waiting on that slot becomes ready when
no tracker was taken (an EvictClean), and otherwise waits on the new
tracker. A request waiting on a tracker or entry becomes ready when that
handle's free is broadcast.

A wait that is recorded in a cycle takes that cycle's broadcasts. A request
that arrives in the cycle in which the older request of its line leaves the
buffer waits on the tracker that request took, or is ready if it took none.
A request that arrives, or loses at H3 to a busy line, in the cycle in which
the handle holding its line frees is ready. No request therefore waits on a
handle that has already freed or on a slot that has already left.

8.3 Pipeline pass and reservation
---------------------------------

A request passes the pipeline stages H0 to H3 (section 13.2). Before it
allocates at H3, its line is compared once more with every live tracker and
entry, including one allocated in that cycle. The request loses at H3, and
returns to the buffer with no message sent and no snoop filter write, when:

- its line is busy,
- it needs a tracker and none is free,
- it needs a back-invalidation entry and none is free,
- it needs a way and every way of its set is held, or
- the reservation below forbids the allocation.

A request that lost for a busy line waits as in section 8.2. One that lost
for a resource is ready again at the latest when the next tracker or entry
frees, counting one that frees in the cycle of its H3. It may also be
retried at once.

The oldest request that has lost for want of a tracker, a back-invalidation
entry or a way, and has not yet allocated, holds the reservation. The
reservation records the holder and its set, not what the holder lacked,
because the holder's needs can change while it waits (a request older than
it may evict its line). While the reservation is held, a younger request may
allocate only if, after its allocation, at least one tracker and one
back-invalidation entry are free and the holder's set still has a way that
no tracker holds and that does not hold the holder's line. A younger
request whose line hits in the holder's set counts as holding that way.
Older requests are not held back. When the holder allocates, the
reservation passes to the oldest other request that has lost for a resource
and not yet allocated, if there is one. EvictClean
passes and update passes take none of these resources and are never held
back. Each request therefore allocates within a bounded time while the
caches answer their snoops.

9 Requests that meet
====================

The cases in which requests, answers, back-invalidations and memory
operations meet on one line, one snoop filter set or one resource are
listed below. Where the order is free, the reference model must accept
either order.

==== ================================ =========================================================
ID   Meeting                          Outcome
==== ================================ =========================================================
C1   Two requests, same line          Arrival order, whatever their caches (section 8.1)
C2   Two requests, different lines    Order free
C3   A request and the transaction    The request waits until the tracker frees, then is
     open on its line                 decided on the entry as the transaction left it
C4   A request and the                The request waits until the entry frees, then finds no
     back-invalidation of its line    entry. A Writeback is then T8, an Upgrade T6
C5   A request at H3 in the cycle its The H3 compare finds the line busy. The request returns
     line becomes a victim or gets a  to the buffer unanswered and waits for the entry or
     tracker                          tracker
C6   Two requests, same snoop filter  Order free. The younger is held at H0 until the older
     set                              has written the set, so it reads the written entry
C7   A request that needs a way while The request waits. The reservation (section 8.3) keeps
     every way of its set is held     younger requests from taking the way it needs
C8   Requests waiting for trackers or Order free, oldest ready first, under the reservation
     entries
C9   An update pass and a new request The update pass first. Its line is busy, so only the
                                      order of other lines changes
C10  A Writeback crossing a snoop of  The snoop is answered from the victim buffer. After a
     its line                         SnpShared the cache stays owner and the Writeback is T7.
                                      After a SnpInv it is T8 and the dirty data came with
                                      the snoop
C11  An EvictClean crossing a snoop   The cache answers from what it still holds, and the
     of its line                      later EvictClean removes it if it is still listed
C12  Two Upgrades from sharers of one The first is T5 and invalidates the second cache. The
     line                             second is then T6 and gets data
C13  Snoop data and its SnpResp       Either order
C14  Memory read and write, same line Never open together. A later transaction on the line
                                      starts after the write response of an earlier one
C15  Memory operations, different     Order free. AR and AW are issued in any order
     lines
C16  Snoops of several trackers and   Round robin over handles, one snoop per cycle
     entries
C17  Answers of different trackers on Order free. A WbAck and an UpgradeGrant compete only for
     ``m_rsp`` or ``m_dat``           ``m_rsp`` credit
C18  A read beat and an inbound beat  The inbound beat is written, and ``m_axi_rready`` is low
     for the same line-buffer array   for that cycle
C19  A memory read error and the      The requester gets state I and is removed. An owner that
     other holders of the line        answered SnpResp I is removed too, in a pass ahead of
                                      the requester's. The other holders stay listed
                                      (section 6.6)
C20  A request arriving, or losing to The wait takes that cycle's broadcasts. The request
     a busy line, in the cycle in     waits on the tracker taken, or is ready (section 8.2)
     which the older request of its
     line leaves or its holder frees
==== ================================ =========================================================

10 Errors
=========

Errors never hang the home. A message that breaks the protocol is dropped,
or answered where section 6.5 says, sets its bit in ERR_STATUS, is captured
in ERR_INFO and ERR_ADDR when ERR_STATUS was clear (section 12), and raises
``irq`` when enabled. The error types are listed below.

==== ============ ============================================== ==================================
Type Name         Cause                                          Effect and what the cache sees
==== ============ ============================================== ==================================
1    CRD_OVF      A credit arrives on ``m_snp``, ``m_rsp`` or    Credit dropped
                  ``m_dat`` with that link's counter at 15
2    IN_OVF       A message arrives on ``s_req``, ``s_rsp`` or   Message dropped, no credit
                  ``s_dat`` without a credit                     returned. A transaction that
                                                                 needed it does not end
3    RSP_NOMATCH  A response that no tracker or entry takes      Dropped, no further effect
                  (section 6.4)
4    DAT_NOMATCH  A data beat that no tracker or entry takes     Dropped, no further effect
                  (section 6.4)
5    BAD_SRC      A request from node NCACHES or above           Answered per section 6.5
6    BAD_SLICE    A request whose slice bits differ from         Answered per section 6.5
                  ``cfg_slice``
7    BAD_OP       A request with opcode 5, 6 or 7                Dropped, credit returned, no
                                                                 answer
8    MEM_RD       RRESP SLVERR or DECERR on either beat of a     Grant data in state I, which the
                  grant's read                                   L2 answers with BAD_STATE.
                                                                 Update pass U4
9    MEM_WR       BRESP SLVERR or DECERR                         None. The line's memory copy is
                                                                 lost
==== ============ ============================================== ==================================

The recorded node and line of each type are listed below.

============ =========================================================
Type         ERR_INFO.NODE and ERR_ADDR
============ =========================================================
CRD_OVF      0 and 0
IN_OVF       ``src`` and ``line`` of the dropped message
RSP_NOMATCH  ``src`` and ``line`` of the dropped message
DAT_NOMATCH  ``src`` and ``line`` of the dropped message
BAD_SRC      ``src`` and ``line`` of the request
BAD_SLICE    ``src`` and ``line`` of the request
BAD_OP       ``src`` and ``line`` of the request
MEM_RD       Requester and line of the grant
MEM_WR       Requester of the Writeback, or 0 for a back-invalidation, and
             the line written
============ =========================================================

Errors of one cycle are those whose message or credit arrives, or whose
memory response (R beat or B response) is taken, in that cycle. Among them
the one first in the order CRD_OVF, IN_OVF, BAD_SRC, BAD_SLICE, BAD_OP,
RSP_NOMATCH, DAT_NOMATCH, MEM_RD, MEM_WR is captured (the errors of the link
checks before those of the trackers). Every error also fires an assertion
of the home's bound checker, which the error tests expect and other tests
treat as a failure.

11 Reset
========

While ``rst_n`` is low every valid, ready and credit output is low,
including ``m_axi_rready``, ``m_axi_bready``, ``s_apb_pready`` and ``irq``,
and inputs are ignored. No port accepts a transfer while the logic behind it
is in reset. Reset discards all trackers, back-invalidation entries, queued
requests, credit counts and error registers.

In the first cycle after ``rst_n`` rises the home begins to count outbound
credits, the APB port works normally, and a walk clears the snoop filter,
writing one set per cycle in each of the four banks. STATUS.READY reads 1 at
most SF_SETS / 4 + 8 cycles after ``rst_n`` rises. Until then no inbound
credit is returned, and any message that arrives is IN_OVF. Once READY is 1
the initial credits of section 5.1 are returned and traffic starts.

The home, the caches, the mesh and the memory must be reset together. A
reset of the home alone drops all lines it tracks, while the caches keep
theirs and the memory may still answer old bursts. A reset of one cache
alone is not supported either, because the home does not give that cache
its initial credits again, and the home's open transactions with it end
only with a CompAck or Writeback data that the cache no longer sends.

12 Registers
============

The registers are reached over APB3 with zero wait states. A transfer to an
offset that is not listed, including one not a multiple of 4, completes with
PSLVERR and read data 0. Writes to read-only registers are ignored. Reads and
writes work normally during the clearing walk. The registers are listed
below, and ``include/jl2_hn_regs.h`` defines their offsets (``JL2_HN_ID`` and
so on) and fields (``JL2_HN_<register>_<field>_SHIFT`` and ``_MASK``).

======= ============== ====== ===========
Offset  Name           Access Reset
======= ============== ====== ===========
0x000   ID             RO     0x4A480100
0x004   CONFIG         RO     parameters
0x008   CONFIG1        RO     parameters
0x00C   STATUS         RO     0
0x010   ERR_STATUS     W1C    0
0x014   ERR_INFO       RO     0
0x018   ERR_ADDR       RO     0
0x01C   ERR_ADDR_HI    RO     0
0x020   IRQ_ENABLE     RW     0
======= ============== ====== ===========

The fields are listed below. Bits not listed read 0.

=========== ================== =============== ========================================
Register    Bits               Field           Meaning
=========== ================== =============== ========================================
CONFIG      [6:0]              NCACHES         NCACHES
CONFIG      [13:7]             TRACKERS        TRACKERS
CONFIG      [18:14]            BINV            BINV
CONFIG      [22:19]            REQ_DEPTH       REQ_DEPTH
CONFIG      [26:23]            LOG2_SF_ENTRIES log2 SF_ENTRIES
CONFIG      [29:27]            LOG2_SF_WAYS    log2 SF_WAYS
CONFIG1     [5:0]              PADDR_WIDTH     PADDR_WIDTH
CONFIG1     [14:8]             NODE_ID         ``cfg_node_id``
CONFIG1     [18:16]            SLICE_BITS      SLICE_BITS
CONFIG1     [29:24]            SLICE           ``cfg_slice``, 0 when SLICE_BITS is 0
STATUS      [0]                READY           The clearing walk has ended
STATUS      [1]                IDLE            No tracker or back-invalidation entry
                                               busy, no request in the buffer or the
                                               pipeline
STATUS      [8:2]              TRACKERS_BUSY   Trackers busy
STATUS      [13:9]             BINV_BUSY       Back-invalidation entries busy
STATUS      [19:16]            REQ_QUEUED      Requests in the buffer
ERR_STATUS  [8:0]                              One sticky bit per error type, bit type
                                               − 1, cleared by writing 1
ERR_INFO    [3:0]              TYPE            Type of the captured error, 0 for none
ERR_INFO    [14:8]             NODE            Node of the captured error (section 10)
ERR_ADDR    [31:0]                             Byte address bits [31:0] of the captured
                                               error's line (line × 64)
ERR_ADDR_HI [PADDR_WIDTH-33:0]                 Byte address bits [PADDR_WIDTH-1:32] of
                                               the same line
IRQ_ENABLE  [8:0]                              One enable per error type, bit type − 1
=========== ================== =============== ========================================

ERR_INFO, ERR_ADDR and ERR_ADDR_HI capture an error that occurs while
ERR_STATUS reads all zero and keep it until the next such capture. Among
errors of one cycle the order of section 10 decides. An error in the cycle of a
write that clears its bit leaves the bit set. ``irq`` is ERR_STATUS AND
IRQ_ENABLE, reduced by OR, and follows a change of either register by one
cycle. The counts in STATUS are sampled once per cycle and may lag the ports
by two cycles.

13 Budgets
==========

13.1 Targets
------------

The targets are listed below with the tests and the make target that
measure them.

============== ================================================ ====================
Target         Budget                                           Test
============== ================================================ ====================
Request rate   One request into H0 per cycle while consecutive  budget_req_rate
               requests fall in different snoop filter banks
AR latency     ``m_axi_arvalid`` high within 6 cycles of the    budget_ar_latency
               request on ``s_req``, idle home, ReadShared
               with no holder
Grant latency  First grant beat on ``m_dat`` within 3 cycles of budget_grant_latency
               the later of the last data beat it needs (R or
               snoop data) and the last SnpResp
Snoop rate     One snoop per cycle on ``m_snp`` while any       budget_snoop_rate
               tracker or entry has snoops to send
Bandwidth      At least 18 bytes per cycle of grant data with   budget_read_bw
               32 trackers, four caches and an 80-cycle
               memory, before the snoop filter fills and once
               every read back-invalidates a line
Clock          2.78 ns (360 MHz), ASAP7 slow corner             ``make hn-synth``
============== ================================================ ====================

The tests run in ``make hn-tb``, and their figures are given in the Jinju
Home Node Verification Plan (``doc/hn/verification.rst``, section 6.2). The
latency targets hold with credit on the outbound links, no other grant
ready in the same cycle and no memory backpressure. The bandwidth target is
18 bytes per cycle against a ceiling of 32 × 64 / 80 = 25.6.

``make hn-synth`` synthesizes the default and layout builds and times each
netlist at the slow corner, with the paths from ``rst_n`` left out until
placement. The results are listed below.

======= ======= ====== =========== ================ =========== ===================================
Build   Cells   Flops  Macros      Area (µm²)       Worst slack Worst path
======= ======= ====== =========== ================ =========== ===================================
default 124,511 13,995 16 SRAM, 24 62,222.5         249.3 ps    ``s_dat_src`` to ``m_axi_rready``
                       register
                       file
layout  81,695  13,817 4 SRAM      17,595.2         521.7 ps    ``s_dat_line`` to ``m_axi_rready``
======= ======= ====== =========== ================ =========== ===================================

13.2 Request pipeline
---------------------

The path of one request is listed below. Cycle *a* is its arrival on
``s_req``.

===== ===== ===================================================================
Cycle Stage Work
===== ===== ===================================================================
a           Request written into the buffer and compared with the live
            trackers and entries, the pipeline stages and the older requests
a+1   H0    Offered as the oldest ready request whose bank is free, snoop
            filter bank read
a+2   H1    Set returned, tag match, held ways, victim choice
a+3   H2    Decision, compare with the live trackers and entries, resource and
            reservation checks
a+4   H3    Snoop filter write, tracker and back-invalidation entry allocated
            at the end of the cycle
===== ===== ===================================================================

H0 takes a request only if no request or update pass in H1, H2 or H3 uses
its bank, so at most one pass per bank is in flight, and a younger request
for a set always reads it after the older write. Consecutive lines of the
slice fall in consecutive sets and rotate through the four banks. The
request rate for requests to banks 0, 1, 2, 3 and again 0, arriving one
per cycle from cycle *a*, is listed below.

===== ========= ========= ========= ========= =========
Cycle Bank 0    Bank 1    Bank 2    Bank 3    Bank 0
===== ========= ========= ========= ========= =========
a+1   H0
a+2   H1        H0
a+3   H2        H1        H0
a+4   H3        H2        H1        H0
a+5             H3        H2        H1        H0
a+6                       H3        H2        H1
===== ========= ========= ========= ========= =========

Two requests for one bank enter H0 at least 4 cycles apart. An update pass
takes an H0 slot like a request.

13.3 AR latency
---------------

A ReadShared with no holder to an idle home is on the memory port as listed
below.

===== ======================================================================
Cycle Work
===== ======================================================================
a     Request on ``s_req``
a+4   H3, tracker allocated with its memory read
a+5   AR register loaded
a+6   ``m_axi_arvalid`` high
===== ======================================================================

13.4 Grant latency
------------------

Cycle *b* is the later of the cycle of the last data beat that the grant
needs (the R handshake or the snoop data on ``s_dat``) and the cycle of the
last SnpResp on ``s_rsp``. The grant leaves as listed below.

===== ======================================================================
Cycle Work
===== ======================================================================
b     Beat written into the line buffer, or answer counted, in its arrival
      cycle. Tracker ready to grant at the end of the cycle
b+1   Grant beat 0 picked, line buffer read issued
b+2   Read data in, output register of ``m_dat`` loaded
b+3   ``m_dat_valid`` high with beat 0
b+4   ``m_dat_valid`` high with beat 1
===== ======================================================================

An UpgradeGrant leaves on the same timing, on ``m_rsp`` in cycle *b* + 2.

13.5 Snoops
-----------

Snoops are picked in two stages. The first chooses, by round robin over the
trackers and entries with snoops left, the next handle one cycle ahead. The
second sends, each cycle, to the lowest-numbered cache left in the chosen
handle's list. Handles change without an idle cycle, and no cycle searches
every list. The first snoop of a transaction leaves as listed below, with
*h* the cycle of its H3.

===== ======================================================================
Cycle Work
===== ======================================================================
h     H3, tracker or entry allocated with its snoop list
h+1   Handle chosen by the first stage
h+2   Cache chosen by the second stage, output register of ``m_snp`` loaded
h+3   ``m_snp_valid`` high, then one snoop per cycle while snoops are left
===== ======================================================================

13.6 Read bandwidth
-------------------

Four caches stream sequential read misses. Each request is a ReadShared
with no holder (T1), and once a cache is full it evicts a clean line with
EvictClean for every miss. The memory returns its first R beat 80 cycles
after the AR handshake. Requests wait in the buffer for trackers, and the
oldest takes a tracker that frees at its next H3. The loop of one tracker
is listed below, with *h* its allocation and *d* the mesh delay in each
direction.

============== =================================================================
Cycle          Event
============== =================================================================
h              H3, tracker allocated
h+2            AR handshake
h+82           First R beat
h+83           Second R beat
h+86           Grant beat 0 on ``m_dat``
h+87           Grant beat 1 on ``m_dat``
h+92+2d        CompAck on ``s_rsp``, five cycles after the L2 takes beat 1
h+93+2d        Tracker done, free picked
h+94+2d        Free broadcast, the tracker is no longer busy
h+95+2d        Oldest waiting request in H0
h+98+2d        Its H3 allocates the freed tracker
============== =================================================================

The loop is 98 + 2 *d* cycles, of which the home adds 12 (2 to the AR, 3
and 1 for the grant beats, 6 from CompAck to the next allocation). With
*d* = 2 it gives 32 × 64 / 102 = 20.1 bytes per cycle, and the target holds
while *d* is at most 7.

Once the snoop filter is full, every read also takes a back-invalidation
entry for a line that one cache holds in E. That entry lives about 16 + 2
*d* cycles (SnpInv on ``m_snp`` at *h* + 3, the L2's snoop op, its
SnpResp), so at 0.28 reads per cycle about 6 of the 8 entries are busy, and
the read's own tracker does not wait for it. Each line then costs two
pipeline passes, the read and the EvictClean, 0.56 passes per cycle at 18
bytes per cycle, which the four banks carry.

14 Rules fixed by the models
============================

The protocol model (``model/jl2_hn_protocol.m``) runs caches that keep the
L2's rules over the home with a snoop filter of one way for two lines, and
the pipeline model (``model/jl2_hn_pipeline.m``) runs the request queue and
H0 to H3 cycle by cycle. Both run in ``make hn-model``. The rules that they
fixed or confirm are listed below, each with the section that states it.
The pipeline counterexamples P1 to P4 are rows HM1 to HM4 of the design
review, and the directed tests ``model_p1`` to ``model_p4`` replay them.

=== ============================================================ ========= ====================
ID  Rule                                                         Section   Model and finding
=== ============================================================ ========= ====================
R1  A wait recorded in a cycle takes that cycle's leave and free 8.2       Pipeline,
    broadcasts, for an arrival and for a loss at H3 to a busy              counterexamples P1
    line                                                                   and P2
R2  The reservation records the holder and its set. A younger    8.3       Pipeline,
    allocation leaves one tracker, one back-invalidation entry             counterexample P3
    and, in the holder's set, one unheld way that does not hold
    the holder's line
R3  A request keeps its buffer slot from H0 to H3 and leaves the 5.1, 8.3  Pipeline
    buffer only at H3, when it allocates or an EvictClean passes
R4  Every tracker whose line has an entry holds that way,        6.2       Pipeline,
    whatever its case, so a back-invalidation never takes a busy           counterexample P4
    line
R5  An entry whose last holder is removed is invalidated in the  6.6       Protocol
    same write, so every valid way lists a cache and its
    eviction sends at least one SnpInv
R6  A ReadShared whose owner answers S or I without data is      6.2       Protocol
    granted S from memory, even when no other cache is left
R7  UpgradeGrant M goes only to a requester that is owner (in O) 6.2       Protocol, review row
    or after dirty snoop data                                              H7
R8  A listed cache that does not hold the line has an EvictClean 6.1       Protocol
    or Writeback for it in flight
R9  A ReadUnique, or Upgrade from an unlisted cache, with no     6.3, 6.4  Protocol
    owner listed reads memory at once and receives no snoop
    data. Owner data in state I never reaches T7, and a T8
    Writeback of a line of the slice always carries data in
    state I
R10 A memory read error after the owner of a ReadShared answered 6.6       Protocol, review row
    SnpResp I removes both the owner and the requester                     H4
=== ============================================================ ========= ====================

The home makes the two removals of rule R10 in two update passes, the
owner's first, and the protocol model makes them in one step. Both give the
same entry, because the line stays busy and no request reads the entry
between the passes. Removing only the requester and clearing the owner field
would also be safe, because such an owner has an EvictClean in flight that
removes its bit (rule R8).

The pipeline model retries a request that lost for a resource at once.
Waiting for the next free instead, which section 8.3 allows, depends on
counting a free that falls in the cycle of the loss or in the cycle before,
and the model does not check that choice.

The pipeline model also checks that the reservation holder allocates within
16 cycles (HOLD_LIMIT) of a run of cycles in which it waits on no line and a
tracker, an entry and a way that it needs are free. A bound of 10 cycles
fails on a legal wait, in which two older requests of its bank take four
cycles each ahead of the holder's own pass. The bound is a check of the
model and not a requirement on the RTL.
