.. ============================================================================
.. interface.rst : Jinju-L2 ports, protocols and registers
.. ============================================================================

================================
Jinju-L2 Interface Specification
================================

1 Design
========

Jinju-L2 is a private, non-blocking, MOESI-coherent L2 cache for one core.
The core's L1 and load-store unit sit above it, and a directory home node on
the mesh sits below it, reached over four credited fabric channels (request,
snoop, response, data). The default build holds 256 KiB in 8 ways of 64-byte
lines, with 16 MSHRs, 8 victim buffers, an 8-entry snoop queue and an
8-entry invalidation queue. Core and fabric data paths carry one 32-byte beat
per transfer, so a line moves in two beats.

The block has one clock (``clk``) and one synchronous, active-low reset
(``rst_n``). Inputs are sampled on the rising edge of ``clk``. A test
system instantiates two to four copies beside one home node, each with its
own ``cfg_node_id``.

A line is 64 bytes and is named by its line address,
``addr[PADDR_WIDTH-1:6]``. Beat *b* of a line holds bytes 32 *b* to 32 *b* +
31. Byte *i* of a 256-bit data field is bits [8 *i* + 7 : 8 *i*], and
multi-byte values are little-endian.

2 Parameters
============

The top level ``jl2_top`` takes the parameters below.

=============== ======== ===================================================
Parameter       Default  Range
=============== ======== ===================================================
``CAPACITY``    262144   65536 to 1048576 bytes, power of two
``WAYS``        8        4 to 16, power of two
``MSHRS``       16       4 to 32
``IQ_DEPTH``    8        0 to 8 (0 acknowledges a SnpInv only after apply)
``VICTIMS``     8        2 to 8
``SNOOP_DEPTH`` 8        2 to 8
``PADDR_WIDTH`` 48       32 to 52
=============== ======== ===================================================

The number of sets is CAPACITY / (64 × WAYS), 64 to 4096 in the product range.
The formal build (CAPACITY 256, WAYS 2, MSHRS 2, two sets) is below the
product range and is used only for proofs.

3 Ports
=======

3.1 Clock, reset and configuration
----------------------------------

The global signals are listed below.

================ ===== ====== ===============================================
Port             Width Dir    Meaning
================ ===== ====== ===============================================
``clk``          1     in     Clock, 360 MHz target
``rst_n``        1     in     Synchronous reset, active low (section 9)
``cfg_node_id``  7     in     Node number of this cache on the mesh, static
                              while out of reset, sent as ``src`` in every
                              outbound fabric message
================ ===== ====== ===============================================

3.2 Core request
----------------

The core request port is a valid/ready channel driven by the core.

======================= ============= ===== ==================================
Port                    Width         Dir   Meaning
======================= ============= ===== ==================================
``s_core_req_valid``    1             in    Request present
``s_core_req_ready``    1             out   Request can be accepted, driven
                                            from registered state and
                                            ``rst_n`` only
``s_core_req_op``       4             in    Operation (section 4)
``s_core_req_id``       6             in    Request ID, echoed in the response
``s_core_req_addr``     PADDR_WIDTH   in    Byte address
``s_core_req_size``     3             in    log2 of the access size in bytes
``s_core_req_wdata``    256           in    Store data or AMO, SC operand, at
                                            its byte lanes
``s_core_req_wstrb``    32            in    STORE byte mask
``s_core_req_amo``      4             in    AMO function (section 4)
======================= ============= ===== ==================================

3.3 Core response
-----------------

The core response port is a valid/ready channel driven by the cache.

======================= ===== ===== =========================================
Port                    Width Dir   Meaning
======================= ===== ===== =========================================
``s_core_rsp_valid``    1     out   Response present
``s_core_rsp_ready``    1     in    Core takes the response
``s_core_rsp_id``       6     out   ID of the request answered
``s_core_rsp_status``   2     out   OKAY, SC_FAIL or ERROR (section 4)
``s_core_rsp_data``     256   out   One beat of read data
``s_core_rsp_beat``     1     out   Index of the beat carried in the line
``s_core_rsp_last``     1     out   Last transfer of this response
======================= ===== ===== =========================================

3.4 Line-loss notice
--------------------

The notice port tells the L1 that a line has left the cache. It has no ready
and is always accepted.

===================== ============= ===== ====================================
Port                  Width         Dir   Meaning
===================== ============= ===== ====================================
``m_core_inv_valid``  1             out   A line has left the cache
``m_core_inv_line``   PADDR_WIDTH-6 out   Line address of that line
===================== ============= ===== ====================================

3.5 Fabric links
----------------

Each fabric link carries one message per cycle in which its ``valid`` is
high. There is no ready. A message is sent only with a credit (section 6.1),
and the receiver always takes it. The ``src`` field of outbound messages is
``cfg_node_id``. The request link, out, is listed below.

================== ============= ===== =======================================
Port               Width         Dir   Meaning
================== ============= ===== =======================================
``m_req_valid``    1             out   Request message
``m_req_crd``      1             in    One credit returned per cycle high
``m_req_op``       3             out   Request opcode (section 4)
``m_req_txn``      6             out   Transaction ID (section 6.2)
``m_req_line``     PADDR_WIDTH-6 out   Line address
``m_req_src``      7             out   Requesting node
``m_req_retain``   1             out   Writeback of a CLEAN, the cache keeps
                                       the line, 0 otherwise
================== ============= ===== =======================================

The snoop link, in, is listed below.

================== ============= ===== =======================================
Port               Width         Dir   Meaning
================== ============= ===== =======================================
``s_snp_valid``    1             in    Snoop message
``s_snp_crd``      1             out   One credit returned per cycle high
``s_snp_op``       1             in    SnpShared or SnpInv (section 4)
``s_snp_txn``      8             in    Snoop ID, echoed in the answer
``s_snp_line``     PADDR_WIDTH-6 in    Line address
================== ============= ===== =======================================

The response link, out, is listed below.

================== ============= ===== =======================================
Port               Width         Dir   Meaning
================== ============= ===== =======================================
``m_rsp_valid``    1             out   Response message
``m_rsp_crd``      1             in    One credit returned per cycle high
``m_rsp_op``       1             out   SnpResp or CompAck
``m_rsp_txn``      8             out   Snoop ID (SnpResp) or the MSHR
                                       transaction ID in bits [5:0] (CompAck)
``m_rsp_line``     PADDR_WIDTH-6 out   Line address
``m_rsp_src``      7             out   Responding node
``m_rsp_state``    3             out   SnpResp: final state, I, S or O
``m_rsp_data``     1             out   SnpResp: two snoop data beats follow
``m_rsp_dirty``    1             out   SnpResp: the snoop data is dirty
================== ============= ===== =======================================

The response link, in, is listed below.

================== ============= ===== =======================================
Port               Width         Dir   Meaning
================== ============= ===== =======================================
``s_rsp_valid``    1             in    Response message
``s_rsp_crd``      1             out   One credit returned per cycle high
``s_rsp_op``       1             in    UpgradeGrant or WbAck
``s_rsp_txn``      6             in    Transaction ID of the request answered
``s_rsp_line``     PADDR_WIDTH-6 in    Line address
``s_rsp_state``    3             in    UpgradeGrant: granted state, E or M
================== ============= ===== =======================================

The data link, out, is listed below. A message is one beat.

================== ============= ===== =======================================
Port               Width         Dir   Meaning
================== ============= ===== =======================================
``m_dat_valid``    1             out   Data beat
``m_dat_crd``      1             in    One credit returned per cycle high
``m_dat_kind``     1             out   Writeback data or snoop data
``m_dat_txn``      8             out   Writeback: transaction ID in bits
                                       [5:0]. Snoop data: snoop ID
``m_dat_line``     PADDR_WIDTH-6 out   Line address
``m_dat_src``      7             out   Sending node
``m_dat_state``    3             out   Writeback: state of the line when the
                                       data was read, I meaning no valid
                                       data. Snoop data: I, ignored by the
                                       home
``m_dat_beat``     1             out   Beat index within the line
``m_dat_data``     256           out   Beat data
================== ============= ===== =======================================

The data link, in, is listed below. A message is one beat.

================== ============= ===== =======================================
Port               Width         Dir   Meaning
================== ============= ===== =======================================
``s_dat_valid``    1             in    Grant data beat
``s_dat_crd``      1             out   One credit (one beat) returned per
                                       cycle high
``s_dat_txn``      6             in    MSHR transaction ID of the request
``s_dat_line``     PADDR_WIDTH-6 in    Line address
``s_dat_state``    3             in    Granted state, S, E or M
``s_dat_beat``     1             in    Beat index within the line
``s_dat_data``     256           in    Beat data
================== ============= ===== =======================================

3.6 Registers and interrupt
---------------------------

The register port is an APB3 slave (section 10).

================== ===== ===== ===============================================
Port               Width Dir   Meaning
================== ===== ===== ===============================================
``s_apb_psel``     1     in    Select
``s_apb_penable``  1     in    Access phase
``s_apb_pwrite``   1     in    Write
``s_apb_paddr``    12    in    Byte offset
``s_apb_pwdata``   32    in    Write data
``s_apb_prdata``   32    out   Read data
``s_apb_pready``   1     out   Transfer done, high in every access phase
                               outside reset (zero wait states)
``s_apb_pslverr``  1     out   Unmapped offset
``irq``            1     out   Level interrupt, registered
================== ===== ===== ===============================================

4 Encodings
===========

The core operation codes are listed below. Codes 9 to 15 are unknown and
answered ERROR.

============== ==== ==============
Operation      Code Define
============== ==== ==============
LOAD           0    JL2_OP_LOAD
STORE          1    JL2_OP_STORE
AMO            2    JL2_OP_AMO
LR             3    JL2_OP_LR
SC             4    JL2_OP_SC
PREFETCH_W     5    JL2_OP_PREFETCH_W
FENCE          6    JL2_OP_FENCE
CLEAN          7    JL2_OP_CLEAN
INVAL          8    JL2_OP_INVAL
============== ==== ==============

The size field takes the codes below. A LOAD, AMO, LR or SC with another
code, or with a size that its operation does not take (section 5.2), is
answered ERROR. STORE, PREFETCH_W, FENCE, CLEAN and INVAL ignore the size.

====== ==== ============
Bytes  Code Define
====== ==== ============
4      2    JL2_SIZE_4
8      3    JL2_SIZE_8
32     5    JL2_SIZE_32
64     6    JL2_SIZE_64
====== ==== ============

The AMO function codes follow the RISC-V A extension. A 4-byte access is the
.W form and an 8-byte access the .D form. MIN and MAX compare signed values,
MINU and MAXU unsigned values, all of the access width. Codes 9 to 15 are
answered ERROR.

======== ==== ================ ===============================
Function Code Define           Value written
======== ==== ================ ===============================
ADD      0    JL2_AMO_ADD      old + operand (modulo width)
SWAP     1    JL2_AMO_SWAP     operand
XOR      2    JL2_AMO_XOR      old ^ operand
OR       3    JL2_AMO_OR       old | operand
AND      4    JL2_AMO_AND      old & operand
MIN      5    JL2_AMO_MIN      signed minimum
MAX      6    JL2_AMO_MAX      signed maximum
MINU     7    JL2_AMO_MINU     unsigned minimum
MAXU     8    JL2_AMO_MAXU     unsigned maximum
======== ==== ================ ===============================

The core response status takes the codes below. Code 3 is never sent.

======== ==== ================
Status   Code Define
======== ==== ================
OKAY     0    JL2_RSP_OKAY
SC_FAIL  1    JL2_RSP_SC_FAIL
ERROR    2    JL2_RSP_ERROR
======== ==== ================

The fabric opcodes and line states are listed below.

============ ================ ==== ======================
Field        Value            Code Define
============ ================ ==== ======================
m_req_op     ReadShared       0    JL2_REQ_RS
m_req_op     ReadUnique       1    JL2_REQ_RU
m_req_op     Upgrade          2    JL2_REQ_UPG
m_req_op     Writeback        3    JL2_REQ_WB
m_req_op     EvictClean       4    JL2_REQ_EVC
s_snp_op     SnpShared        0    JL2_SNP_SHARED
s_snp_op     SnpInv           1    JL2_SNP_INV
m_rsp_op     SnpResp          0    JL2_MRSP_SNPRESP
m_rsp_op     CompAck          1    JL2_MRSP_COMPACK
s_rsp_op     UpgradeGrant     0    JL2_SRSP_UPGGRANT
s_rsp_op     WbAck            1    JL2_SRSP_WBACK
m_dat_kind   Writeback data   0    JL2_MDAT_WB
m_dat_kind   Snoop data       1    JL2_MDAT_SNP
state        I                0    JL2_ST_I
state        S                1    JL2_ST_S
state        E                2    JL2_ST_E
state        O                3    JL2_ST_O
state        M                4    JL2_ST_M
============ ================ ==== ======================

The defines above are in ``rtl/include/jl2_defs.vh``.

5 Core interface
================

5.1 Handshakes
--------------

A request is accepted in a cycle in which ``s_core_req_valid`` and
``s_core_req_ready`` are both high. Once the core raises
``s_core_req_valid`` it must hold it and all request fields unchanged until
the request is accepted. ``s_core_req_ready`` depends only on registered
state and ``rst_n``, never on another input in the same cycle. It is gated
with ``rst_n``, so it is already low in the first cycle of a reset that
arrives in mid-traffic. It is low during reset, during
the tag-clearing walk that follows reset (section 9), from the acceptance of
a FENCE until the FENCE has completed and its response is queued (section
7.2), and while the two-entry input queue is full.

A response transfer takes place in a cycle in which
``s_core_rsp_valid`` and ``s_core_rsp_ready`` are both high. The cache holds
``s_core_rsp_valid`` and all response fields unchanged until the transfer.
The core may hold ``s_core_rsp_ready`` low for any time. Snoops, fills and
fabric traffic continue meanwhile, and only the issue of further core
operations stops once the response buffer is full.

5.2 Operations
--------------

The operations, their checks and their responses are listed below. "Gains E or
M" means the line is brought to E or M first: a hit in E or M goes on at
once, a line in S or O sends Upgrade, and a missing line sends ReadUnique.

============ ================ ================================ ===================
Operation    Size, address    Effect                           Response
============ ================ ================================ ===================
LOAD         32 or 64,        Reads the beat ``addr[5]``, or   OKAY with one beat,
             ``addr[4:0]`` 0  the whole line. A miss sends     or two for 64 bytes
                              ReadShared
STORE        size ignored,    Gains E or M, writes the bytes   OKAY, no data
             ``addr[4:0]`` 0  of beat ``addr[5]`` selected by
                              ``wstrb``. The line becomes M
AMO          4 or 8, aligned  Gains E or M, applies the        OKAY with the beat
                              function atomically. The line    as it was before
                              becomes M                        the operation
LR           4 or 8, aligned  Gains E or M, reads, sets the    OKAY with the beat
                              reservation on the line
SC           4 or 8, aligned  Writes the operand only if the   OKAY, or SC_FAIL,
                              reservation is set on this line, no data
                              which implies E or M. The line
                              becomes M. Always clears the
                              reservation. Without the
                              reservation nothing is sent
PREFETCH_W   size and         Gains E or M, or is dropped      OKAY, no data
             ``addr[5:0]``    with no effect (section 5.2)
             ignored
FENCE        size and         Full barrier (section 7.2)       OKAY, no data
             address ignored
CLEAN        size and         Gains E or M. An M line is       OKAY, no data
             ``addr[5:0]``    written back and kept in E
             ignored
INVAL        size and         Gains E or M. An M line is       OKAY, no data
             ``addr[5:0]``    written back, an E line evicted
             ignored          clean. The line ends in I
============ ================ ================================ ===================

PREFETCH_W is a hint. When it would have to wait, because no MSHR, way of
the set or victim slot is free, or the line has an open miss, sits in the
victim buffer or is queued for invalidation, it is answered OKAY at once
with no effect. LR and PREFETCH_W leave an E line in E. CLEAN and INVAL act
on the whole coherence domain, because gaining E or M removes every other
copy. Once the Writeback data of a CLEAN has reached the home, memory holds
the line's value and this cache keeps it in E, or in S or I when a snoop
crossed the CLEAN (section 6.3). When an INVAL answers OKAY no cache holds
the line and the line-loss notice of the line has been given, and memory
holds its value once the Writeback data has arrived.
The OKAY of a CLEAN or INVAL is given when the line has reached its final
local state with its fabric message posted, not when the message has left.

5.3 Data placement
------------------

Store data and operands sit at their own byte lanes. For STORE, byte *i* of
``wdata`` is written to byte *i* of beat ``addr[5]`` when ``wstrb[i]`` is
set. For AMO, LR and SC the operand is bytes ``addr[4:0]`` to
``addr[4:0]`` + size − 1 of ``wdata``, and ``wstrb`` is ignored. Read data
is always a whole beat in line order: a LOAD, LR or AMO returns in
``s_core_rsp_data`` byte *i* of beat ``s_core_rsp_beat``, so the old value
of an AMO or the value of an LR is found at bytes ``addr[4:0]`` onward. A
4-byte value is returned as stored, without sign extension.

A 32-byte LOAD, an LR and an AMO return one transfer with ``beat`` =
``addr[5]`` and ``last`` = 1. A 64-byte LOAD returns two transfers with the
same ID: first the addressed beat (``beat`` = ``addr[5]``, ``last`` = 0),
then the other beat (``last`` = 1), with no other response between them.
Responses without data have ``last`` = 1, and their ``data`` and ``beat``
carry no meaning.

5.4 Request errors
------------------

A request is answered ERROR, with no data and no other effect, when its
opcode is unknown, its size is not one the operation takes, its address is
not aligned as section 5.2 requires, a STORE has an all-zero ``wstrb``, or an
AMO has an unknown function. An ERROR answer to a decode error can overtake
responses to earlier requests. A request whose miss is answered by the home
with a protocol error is also answered ERROR (section 11).

5.5 Ordering
------------

The core must keep these rules:

- An ID is reused only after the last transfer of its response, so
  outstanding requests have distinct IDs, and each receives exactly one
  response.
- Responses are taken in any order across IDs.

The cache keeps these rules:

- Requests to one line are performed in acceptance order, whatever their
  operations. A LOAD accepted after a STORE to the same line returns that
  STORE's bytes or newer ones.
- Requests to different lines are performed in any order. Only a FENCE
  orders them.
- A FENCE responds after every request accepted before it has responded.

5.6 Line-loss notice
--------------------

``m_core_inv_valid`` pulses for one cycle, with the line address, whenever a
line leaves the cache's tags: an invalidation-queue entry is applied, a
snoop invalidates the line, the line is evicted (to the victim buffer, or
silently when it sits in the invalidation queue), an INVAL removes it, or
the install of a grant replaces a copy whose invalidation was still queued.
Notices come one per cycle at most and also name lines the L1 does not hold.

A notice is given before the response of every request that reads the cache
after the loss, so a request accepted after the notice never returns the
lost copy, and the notices of every entry applied for a FENCE precede the
FENCE response. A response whose data was read before the loss can still
reach the core after the notice. The L1 must therefore drop a fill for a
line named by a notice that arrived while the request was outstanding. The
data may still complete the request that asked for it.

6 Fabric interface
==================

6.1 Credits
-----------

All six links are credited. The receiver returns one credit per cycle in
which the ``crd`` signal is high, and a message costs one credit. On the
data links one message is one beat.

On the three outbound links (``m_req``, ``m_rsp``, ``m_dat``) the cache
counts credits from the first cycle after reset. The counter holds at most
15. A credit received with the counter at 15 is a CRD_OVF error and is
dropped. The cache sends a message only with a credit. The home chooses how
many credits to give, at least one on each link.

On the three inbound links the cache returns its buffer space once the
tag-clearing walk has ended, one pulse per cycle per link, and then one
credit per freed slot. The initial credits are listed below.

========== ================ =============================================
Link       Initial credits  Returned later
========== ================ =============================================
``s_snp``  SNOOP_DEPTH      One when a snoop queue entry frees, after its
                            SnpResp and any snoop data have been sent
``s_rsp``  2                One when the response is taken from the
                            two-entry input queue
``s_dat``  2 × MSHRS beats  Two per line, one per cycle, once the line is
                            installed or its MSHR retires in error
========== ================ =============================================

A message that arrives on an inbound link without a credit is an IN_OVF
error and is dropped, and it returns no credit. A message sent with a credit
returns its credit even when it is dropped as a protocol error.

6.2 Transactions and IDs
------------------------

An outbound transaction ID names the entry that owns it: MSHR *i* uses
``txn`` = *i* and victim entry *v* uses ``txn`` = 32 + *v* (bit 5 set). The
home echoes ``txn`` and ``line`` in its answers. Snoop IDs are chosen by
the home, 8 bits wide, and are echoed in the SnpResp and the snoop data.
Eight-bit ``txn`` fields carrying an outbound ID hold it in bits [5:0] with
bits [7:6] zero.

The cache opens at most one fabric transaction per line at a time. A grant
transaction ends when the cache sends CompAck, a Writeback when its last data
beat is sent, and an EvictClean when it is sent. A miss on a line that waits
in the victim buffer is held until that entry frees.

Once an MSHR has taken the last message of its grant (the second data beat,
the UpgradeGrant, or the WbAck of a CLEAN), it sends its CompAck and retires,
or sends its next request, within 115 + 9 × MSHRS cycles (133 in the formal
build). Cycles in which a core response waits for ``s_core_rsp_ready``,
``m_rsp`` has no credit, or a SnpResp is sent on ``m_rsp`` are not counted.
The bound contains the 64-cycle CompAck hold after an LR (section 8).

The messages, their senders and their causes are listed below.

=============== ============ ========================================================
Message         Link         Sent when
=============== ============ ========================================================
ReadShared      ``m_req``    A LOAD misses. ``txn`` is the MSHR
ReadUnique      ``m_req``    An operation that gains E or M misses, or it replaces
                             an Upgrade not yet sent when the notice that
                             invalidates the Upgrade's line is given. An Upgrade
                             on ``m_req`` in the cycle of that notice stays an
                             Upgrade, which the home answers with data (section
                             6.5, rule 4)
Upgrade         ``m_req``    An operation that gains E or M finds S or O
Writeback       ``m_req``    A victim in O or M leaves (``txn`` = 32 + *v*,
                             ``retain`` = 0), or a CLEAN finds M (``txn`` = MSHR,
                             ``retain`` = 1). Carries no data
EvictClean      ``m_req``    A victim in S or E leaves. Not sent when a SnpInv took
                             the victim first
SnpShared       ``s_snp``    Home: another cache reads the line
SnpInv          ``s_snp``    Home: another cache gains E or M
SnpResp         ``m_rsp``    Once for each snoop (section 6.4)
CompAck         ``m_rsp``    A grant has been installed and the waiting requests
                             ahead of the first one that the granted state cannot
                             serve have been performed. After the grant of an LR it
                             is held (section 8)
UpgradeGrant    ``s_rsp``    Home: answer to an Upgrade from a sharer, state E or M
WbAck           ``s_rsp``    Home: answer to every Writeback, once it has opened the
                             transaction and reserved a buffer for the data
Writeback data  ``m_dat``    Two beats after WbAck, read from the line's state at
                             that time: M or O with the data, I if a SnpInv took
                             the line meanwhile
Snoop data      ``m_dat``    Two beats for each SnpResp with ``data`` = 1
Grant data      ``s_dat``    Home: two beats answering ReadShared, ReadUnique, or
                             an Upgrade from a cache that is no longer a sharer
=============== ============ ========================================================

The two beats of grant data, Writeback data or snoop data may come in either
order and need not be adjacent. Snoop data has priority over Writeback data
on ``m_dat``, so the beats of one Writeback can be split by snoop data.
Snoop data may reach the home before or after its SnpResp. The snoop,
response and data links never wait on the request link. Both beats of one
grant carry the same state.

6.3 Line states
---------------

A line is in one of the MOESI states of the article on MESI, MOESI and
MESIF state semantics (section 4). A snoop read of an M line leaves it in O
and supplies the data without a memory write, and only an O or M line that
leaves the cache is written back. The transitions are listed below. A line
in the victim buffer follows the same rows for snoops. "Write need" stands
for STORE, AMO, successful SC, LR, PREFETCH_W, CLEAN and INVAL.

=============== ============= ============= =============== =============== ===============
Event           I             S             E               O               M
=============== ============= ============= =============== =============== ===============
LOAD            ReadShared,   hit           hit             hit             hit
                then S or E
Write need      ReadUnique,   Upgrade       hit (STORE,     Upgrade         hit
                then E or M                 AMO, SC: to M)
UpgradeGrant                  to E or M as                  to M
                              granted
SnpShared       SnpResp I     SnpResp S     to S,           stays O,        to O,
                                            SnpResp S       SnpResp O with  SnpResp O with
                                                            data            data
SnpInv          SnpResp I     to I,         to I,           to I,           to I,
                              SnpResp I     SnpResp I       SnpResp I with  SnpResp I with
                                                            data            data
Eviction                      EvictClean    EvictClean      Writeback       Writeback
CLEAN, after                                stays E, no                     Writeback with
E or M gained                               message                         ``retain``, to E
INVAL, after                                EvictClean,                     Writeback, to I
E or M gained                               to I
=============== ============= ============= =============== =============== ===============

Snoop data always comes from an O or M line, so ``m_rsp_dirty`` equals
``m_rsp_data``. A CLEAN on an M line keeps the line in the tags, pinned,
from its Writeback until the WbAck, and snoops in that window are answered
by the state table. After the WbAck the line is read with its state, the
CLEAN answers OKAY, and M becomes E, O (after a SnpShared) becomes S, and a
line taken by a SnpInv stays I. The two data beats carry the state read, M,
O or I.

6.4 Snoop lookup
----------------

Snoops are looked up in the snoop tag copy, the victim buffer and the
invalidation queue, one per cycle, and are never held behind core requests.
The lookup result decides the answer as listed below.

============================================= =================================================
Lookup result                                 Answer
============================================= =================================================
Not present                                   SnpResp I at once
Queued in the invalidation queue, which a     SnpResp I at once
correct home never snoops (section 6.5)
S, SnpShared                                  SnpResp S at once
S, SnpInv, invalidation queue not full        Entry queued, SnpResp I at once (section 7)
S, SnpInv, queue full or IQ_DEPTH 0           Snoop op invalidates the line, then SnpResp I
E, O or M                                     Snoop op through the request pipeline, answer
                                              per section 6.3
In the victim buffer                          The victim buffer answers per section 6.3
============================================= =================================================

A snoop op that invalidates the line gives its line-loss notice before its
SnpResp is on ``m_rsp``.

Every snoop is answered within 20 cycles of its acceptance, not counting
cycles in which ``m_rsp`` has no credit, with all MSHRs busy and hits
streaming. A snoop that hits the line clears an LR reservation on it.

6.5 Requirements on the home
----------------------------

The cache is correct only with a home node that keeps the rules below. The
testbench home model and the Murphi models implement them.

1. The home handles one transaction per line at a time. A grant ends with
   the requester's CompAck and a Writeback with its data. The home sends that
   cache no snoop for the line before then.
2. Requests from one cache for one line are served in the order they
   arrive, EvictClean included. The request link delivers messages in the
   order they were sent. Requests for different lines may be served in any
   order.
3. The home snoops only the caches that its directory lists for the line.
4. ReadShared is granted S, or E only when no other cache holds the line.
   ReadUnique is granted M when an invalidated owner returned dirty data,
   otherwise E. An Upgrade from a listed sharer gets UpgradeGrant, in M when the
   requester held O or an invalidated owner returned dirty data, otherwise in
   E. An Upgrade from a cache that is no longer listed is answered as a
   ReadUnique, with data.
5. A SnpShared to an O or M owner leaves it the owner, in O, and memory is
   not written. The snoop data goes to the reader.
6. Every Writeback gets exactly one WbAck. Writeback data in state I, or
   from a cache that no longer owns the line, is dropped. Otherwise memory is
   written and the cache is delisted, or, with ``retain``, kept as E (data
   state M) or S (data state O). An EvictClean from a cache that does not
   hold the line is ignored.
7. The home never sends on an inbound link of the cache without a credit,
   and it frees a data buffer without waiting for any other message.
8. The home returns no more than 15 unused credits on any outbound link.

A home that keeps these rules can serve a transaction as follows. For a
ReadShared it sends SnpShared to an E, O or M holder, if there is one, and
grants S with the snoop data, or with memory data when none came. For a
ReadUnique or an Upgrade it sends SnpInv to the other listed caches, waits
for all their SnpResps and snoop data beats, and then grants. A listed cache
may answer SnpResp I without data, because its EvictClean or Writeback can
cross the snoop, and the home then waits for that message as usual.

7 Invalidation queue and FENCE
==============================

7.1 Queued invalidations
------------------------

A SnpInv that finds a line in S is acknowledged at once with SnpResp I, and
the invalidation waits in a queue of IQ_DEPTH entries. Until the entry is
applied, the line stays readable with its old data but is not writable, and
the cache sends no message for the line other than snoop answers (no
request, CompAck, EvictClean, Writeback or Writeback data). A store, AMO, LR
or other write need to the queued line posts an Upgrade, which waits,
promotes the entry, and becomes a ReadUnique once the entry has been
applied. An apply removes the line from both tag copies and gives a
line-loss notice. Evicting a queued line is silent (no EvictClean) and
applies the entry. Installing a grant for the line drops the entry, because
the grant is newer. When a SnpInv is queued in the cycle its S line leaves
for the victim buffer, the apply finds no line and frees the entry, and the
victim's EvictClean waits for that apply. The home ignores the EvictClean,
because the SnpResp I has already delisted the cache.

Entries are applied in idle pipeline slots. An entry moves above core
requests when the queue is full, when a FENCE waits for it, when a message
waits for its line, or once it has waited 64 cycles. A promoted entry yields
only to snoop ops and MSHR install work, so each entry is applied within a
bounded time even when no FENCE comes. With IQ_DEPTH 0 nothing is queued,
and the SnpResp follows the apply.

A line whose invalidation is queued has been given up as far as the
protocol is concerned. The home and the single-owner rule (at most one cache
in E, O or M, and no S beside E or M) treat it as I.

7.2 FENCE
---------

A FENCE is a full barrier. From its acceptance until its response is
queued behind the earlier responses the core interface accepts nothing
else. Once every earlier request has read its data and handed its response
to the response buffer, the FENCE marks the entries then in the queue. When
the marked entries have been applied, its response is queued, and it leaves
the port after the earlier responses. Entries queued after the mark are not
waited for. Marking after the earlier reads, not at acceptance, catches
invalidations that arrived while an earlier load was still outstanding. This
is the invalidate-queue and barrier behaviour of the paper on memory
barriers as a hardware view for software hackers (sections 4.2 and 4.3),
with one full barrier in place of the read and write barriers.

While ``s_core_rsp_ready`` is held low, a later request, another FENCE
included, can be accepted while the FENCE response still waits at the port.
The barrier holds, because responses leave the response buffer in the order
they enter it and nothing is accepted before the marked entries are
applied.

7.3 Stale reads
---------------

The value returned by a read may differ from the last write in exactly one
way, and a reference model must allow exactly this. For a cache *C* and a
line *L*, *C* holds *L* from a grant for *L* (a data beat on ``s_dat`` or an
UpgradeGrant) until its next line-loss notice for *L*. A stale window opens
in the cycle in which *C* sends SnpResp I for a SnpInv of *L* while it holds
*L*, and it closes in the first later cycle in which *C* gives a notice for
*L* or receives a grant for *L*. A LOAD of *L* by *C* accepted before the
window closes may return the bytes of *L* as they stood when the window
opened, instead of their current value. Writes, AMOs, LRs and SCs are never
stale.

A FENCE bounds the windows. Every window of *C* that is open when the FENCE
is accepted, or that opened before an earlier request of *C* read its data,
closes before the FENCE response. As a consequence, when a LOAD of *C*
accepted before the FENCE returns the value of a write *W* of another cache,
every LOAD of *C* accepted after the FENCE response returns, on every line,
values no older than the writes of that cache that responded before *W* was
accepted. This is the message-passing guarantee.

A model that watches only the core ports can check two consequences of this
rule. When a write *X* of another cache to *L* has responded, a LOAD of *L*
by *C* returns *X* or a newer write if it is accepted after the first notice
of *L* by *C* that follows the response of *X*, or after the response of a
FENCE of *C* that was accepted after the response of *X*.

8 Requests that meet
====================

The cases in which two requests meet on one address or resource, and their
outcomes, are listed below. Where the order is free, each request still
takes effect atomically, and the reference model must accept either order.

================================ ==========================================================
Case                             Outcome
================================ ==========================================================
Core request and snoop, same     Order free. The snoop takes its state from the core tags
line                             after every earlier pipeline op, so its data includes
                                 every write performed before it, and a later request
                                 finds the new state (a miss, or an Upgrade)
Two requests, same line          Performed in acceptance order. A later request waits
                                 behind an earlier one that waits for the fabric
Two requests, same set           Order free. Each miss takes a way not reserved by
                                 another MSHR. When all ways of the set are reserved, the
                                 request waits for an MSHR to retire
Snoop and eviction, same line    The snoop is answered from wherever the line is, the
                                 tags or the victim buffer, per section 6.3. A dirty victim
                                 taken by SnpInv still sends its Writeback, with data in
                                 state I. A clean one frees without EvictClean
Snoop and fill before CompAck    Cannot meet with a correct home (6.5, rule 1). A snoop
                                 after CompAck finds the installed line, with the
                                 waiting requests ahead of the first one that the
                                 grant cannot serve performed. A request that needs E
                                 or M under an S grant, and the requests behind it,
                                 follow after an Upgrade
FENCE and queued invalidations   Entries queued before the mark are applied before the
                                 FENCE response, later ones need not be
CLEAN and SnpInv or SnpShared    The CLEAN answers OKAY. Its Writeback data carries M
                                 (line ends E), O (line ends S) or I (line ends I, the
                                 dirty data left with the snoop data). Dirty data reaches
                                 the home exactly once
Two Upgrades from sharers        The home serves one first and invalidates the other. The
                                 loser's Upgrade becomes a ReadUnique, at the cache when
                                 still unsent, otherwise at the home, which answers with
                                 data
Store to a queued line           The Upgrade waits, the entry is applied, and a ReadUnique
                                 is sent instead. Earlier loads may read the old data
LR and snoops                    A snoop hitting the line clears the reservation. After
                                 a miss or Upgrade opened by an LR, CompAck is held until
                                 an SC or another event uses or clears the reservation,
                                 or 64 cycles after the install, so the home cannot snoop
                                 the line before a prompt SC. An LR merged behind a miss
                                 opened by another request gets no hold, and its SC may
                                 fail
SC without a reservation         SC_FAIL, no message, no state change
PREFETCH_W that would wait       Dropped, OKAY (section 5.2)
Miss on a line in the victim     Waits until the victim entry frees, also when the
buffer                           slot still holds the data of a CLEAN
================================ ==========================================================

An SC must succeed when the same cache accepted an LR to the same line
earlier and, from the LR's acceptance to the SC's response, no other LR, SC,
CLEAN or INVAL of that cache was outstanding, no snoop for the line was
received or answered, and no notice for it was given. Otherwise either
outcome is allowed, but a successful SC must follow its LR with no write of
another cache to the line in between.

9 Reset
=======

The block has one clock domain, reset by ``rst_n``, which is synchronous and
active low. While ``rst_n`` is low, all valid, ready and credit outputs are
low, ``s_apb_pready`` and ``irq`` are low, and inputs are ignored. Reset
discards all lines, dirty ones included, all MSHR, victim, snoop and
invalidation-queue entries, the LR reservation, the credit counters and the
error registers. The caches and the home must be reset together, because
reset loses dirty lines that the home's directory still lists. A reset of
one cache alone is not supported, because neither its outbound credits nor
the home's open transactions with it are recovered.

In the first cycle after ``rst_n`` rises the cache begins to count outbound
credits, the APB port works normally, and a walk writes all sets of both tag
copies to I, one set per cycle, which takes SETS cycles. Until the walk has
ended, ``s_core_req_ready`` is low, no inbound credit is returned, and
STATUS.READY reads 0. Counting the first cycle with ``rst_n`` high as cycle
1, the walk ends in cycle SETS, STATUS.READY reads 1 from cycle SETS + 1,
``s_core_req_ready`` rises in cycle SETS + 2, and the inbound credits of
section 6.1 are returned from cycle SETS + 3, one per cycle per link. The
core may present a request in any cycle, and the first is accepted in the
first cycle in which ``s_core_req_ready`` is high.

10 Registers
============

The registers are reached over APB3 with zero wait states. A transfer to an
unmapped offset completes with PSLVERR and read data 0. Writes to read-only
registers are ignored. Reads and writes work normally during the
tag-clearing walk. The registers are listed below, and
``include/jl2_regs.h`` defines their offsets (``JL2_ID`` and so on) and
fields (``JL2_<register>_<field>_SHIFT`` and ``_MASK``).

======= ============== ====== ===========
Offset  Name           Access Reset
======= ============== ====== ===========
0x000   ID             RO     0x4A4C0200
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

=========== ================== ============= ========================================
Register    Bits               Field         Meaning
=========== ================== ============= ========================================
CONFIG      [4:0]              LOG2_CAPACITY log2 CAPACITY
CONFIG      [9:5]              WAYS          WAYS
CONFIG      [15:10]            MSHRS         MSHRS
CONFIG      [19:16]            IQ_DEPTH      IQ_DEPTH
CONFIG      [23:20]            VICTIMS       VICTIMS
CONFIG      [27:24]            SNOOP_DEPTH   SNOOP_DEPTH
CONFIG1     [5:0]              PADDR_WIDTH   PADDR_WIDTH
CONFIG1     [14:8]             NODE_ID       ``cfg_node_id``
STATUS      [0]                READY         The tag-clearing walk has ended
STATUS      [1]                IDLE          No MSHR, victim, snoop or
                                             invalidation-queue entry busy and no
                                             core request outstanding
STATUS      [7:2]              MSHRS_BUSY    MSHRs busy
STATUS      [11:8]             IQ_ENTRIES    Invalidation-queue entries
STATUS      [15:12]            VICTIMS_BUSY  Victim entries busy
STATUS      [21:16]            OUTSTANDING   Core requests accepted and not yet
                                             answered
ERR_STATUS  [5:0]                            One sticky bit per error type, bit type
                                             − 1, cleared by writing 1
ERR_INFO    [3:0]              TYPE          Type of the captured error, 0 for none
ERR_ADDR    [31:0]                           Byte address bits [31:0] of the captured
                                             error's line (line × 64)
ERR_ADDR_HI [PADDR_WIDTH-33:0]               Byte address bits [PADDR_WIDTH-1:32] of
                                             the same line
IRQ_ENABLE  [5:0]                            One enable per error type, bit type − 1
=========== ================== ============= ========================================

STATUS returns the counts of the cycle of the access. The entries that each
field counts are listed below.

============= ================================================================
Field         Counts
============= ================================================================
OUTSTANDING   A core request, from the cycle after its acceptance through the
              cycle of its last response transfer
MSHRS_BUSY    An MSHR until it retires. The count falls at the earliest in
              the cycle in which its CompAck is on ``m_rsp``. The MSHR of a
              CLEAN is counted until its victim entry has freed
VICTIMS_BUSY  A victim entry, at least through the cycle in which its last
              message (EvictClean or Writeback data beat) is on its link
IQ_ENTRIES    An invalidation-queue entry, until it is applied or dropped
IDLE          1 when the four counts above are 0 and no snoop entry is busy.
              A snoop entry is busy from the second cycle after the snoop
              arrives on ``s_snp`` through the cycle before its last message
              (SnpResp or snoop data beat) is on its link
============= ================================================================

A count can therefore fall in the cycle in which the last message of its
entry is on its link, and IDLE can read 1 while a snoop that arrived in the
two cycles before is still to be answered.

ERR_INFO, ERR_ADDR and ERR_ADDR_HI capture an error that occurs while
ERR_STATUS reads all zero and keep it until the next such capture. Among
errors of one cycle, an error of the fabric interface (CRD_OVF, IN_OVF) is
captured first, then one of the MSHR file, then one of the victim buffer. An
error in the cycle of a write that clears its bit leaves the bit set.
``irq`` is ERR_STATUS AND IRQ_ENABLE, reduced by OR, and follows a change of
either register by one cycle.

11 Error handling
=================

Errors never hang the block. A fabric message that breaks the protocol is
dropped, sets its bit in ERR_STATUS, is captured in ERR_INFO and ERR_ADDR
when ERR_STATUS was clear, and raises ``irq`` when enabled. The error types
are listed below.

==== ============== ========================================================== ==================
Type Name           Cause                                                      Further effect
==== ============== ========================================================== ==================
1    CRD_OVF        A credit arrives on ``m_req``, ``m_rsp`` or ``m_dat`` with None
                    that link's counter at 15
2    IN_OVF         A message arrives on ``s_snp``, ``s_rsp`` or ``s_dat``     None
                    without a credit
3    RSP_NOMATCH    An ``s_rsp`` message whose ``txn`` and ``line`` do not     None
                    both match an MSHR or victim entry waiting for that
                    message
4    DAT_NOMATCH    An ``s_dat`` beat whose ``txn`` and ``line`` do not both   None
                    match an MSHR waiting for that beat. A repeated beat of
                    one grant is DAT_NOMATCH
5    BAD_STATE      Grant data in a state other than S or E for a ReadShared   MSHR answers ERROR
                    or other than E or M for any other request, two beats of
                    one grant in different states, or an UpgradeGrant in a
                    state other than E or M
6    UPG_LOST       An UpgradeGrant for an Upgrade whose line was invalidated  MSHR answers ERROR
                    after it was sent
==== ============== ========================================================== ==================

An MSHR hit by an error installs nothing, answers its own request with
ERROR, sends CompAck, and retires. A request of the line accepted before
that CompAck is answered ERROR or, like every request accepted after it,
performed on the line as the error left it, which can start a new miss.
ERR_ADDR holds the line address carried by the offending message. For
CRD_OVF, whose credit carries no line, ERR_ADDR and ERR_ADDR_HI read 0.
