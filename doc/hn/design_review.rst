.. ============================================================================
.. design_review.rst : home node review findings and covering tests
.. ============================================================================

=============================
Jinju Home Node Design Review
=============================

1 Result
========

The plan of the home node was reviewed before design work against the L2's
requirements on the home, by working concrete cases through it: ordinary
transactions, limits, errors and resets, and the budgets recomputed. Every
fault shown with a failing case was fixed in the plan, and the fixes are
part of the interface specification (``doc/hn/interface.rst``) and the
architecture document (``doc/hn/architecture.rst``). The Murphi models of
the protocol and of the pipeline add their own findings (rows starting with
HM, whose directed tests ``model_p1`` to ``model_p4`` replay the pipeline
model's counterexamples). Every finding is listed below with its severity,
its fix and the test or run that covers it. The directed test of row H\ *n*
is ``review_hn`` in ``make hn-tb``, and the models run in ``make hn-model``.

==== ============================================ ======== ======================================== ==========================
ID   Failing case                                 Severity Fix                                      Test or run
==== ============================================ ======== ======================================== ==========================
H1   Cache C's ReadShared Y chose line V as its   serious  A line is busy while a tracker or a      review_h1, make hn-model
     snoop filter victim while cache A's                   back-invalidation entry holds it. H3
     Writeback V was one stage behind. The                 compares the line again with every live
     Writeback saw V gone from the set and was             tracker and entry, and a request that
     taken as from a non-owner, the                        loses returns to the queue unanswered
     back-invalidation then found V gone, and A's          (interface, sections 8.3 and 9)
     dirty data was dropped. A ReadShared V in
     that place got stale memory data in E
H2   Cache A sent EvictClean X, then ReadShared   serious  Every request leaving the buffer         review_h2, make hn-model
     X. The ReadShared waited on the EvictClean,           broadcasts its slot and whether it took
     which takes no tracker, so no free ever woke          a tracker. A waiter becomes ready, or
     it and A's MSHR hung. The same happened when          moves to the tracker taken (interface,
     the older request took a tracker                      section 8.2)
H3   A request that needed a back-invalidation or serious  Back-invalidation has its own pool of    review_h3, make hn-model
     a way in a full set lost at H3 again and              BINV entries. The oldest request that
     again while younger one-tracker requests              lost for a resource holds a reservation,
     took each tracker as it freed, and its cache          and younger ones allocate only if they
     waited without bound                                  leave what it needs (interface, section
                                                           8.3)
H4   Caches A and B held L in S and C's           serious  A read error grants state I, and update  review_h4, make hn-model
     ReadShared L got a memory read error. The             pass U4 removes the requester. An owner
     plan listed nobody, so D's later ReadUnique           that answered SnpResp I is removed too,
     snooped no one and A and B kept stale S               in a pass ahead of U4 (interface,
     beside D's M                                          section 6.6, rule R10)
H5   A repeated CompAck from A arrived after A's  serious  CompAck and Writeback data are taken     review_h5
     transaction ended and matched B's new                 only by the tracker that awaits exactly
     transaction on the same line. B's grant               that message from that source and ID,
     freed early, C's ReadShared snooped B before          after its grant or WbAck. SnpResp and
     B had installed, and C kept S beside B's M.           snoop data are taken only while their
     A stray Writeback beat likewise became grant          handle awaits them from that cache
     data                                                  (interface, section 6.4)
H6   A request with foreign slice bits, or from a serious  Such a request takes a tracker and is    review_h6
     node at or above NCACHES, was dropped. The            answered in state I, or with WbAck and
     L2 has no time-out, so its MSHR or victim             its data dropped, without touching the
     entry hung                                            snoop filter (interface, section 6.5)
H7   After A took a line in E and B read it, A    serious  When the owner answers a SnpShared with  review_h7, make hn-model
     stayed listed as owner. A's Upgrade then got          S or I, or a Writeback with retain
     UpgradeGrant M for a clean S line, which the          brings data in O, an update pass
     L2 rules forbid                                       corrects the entry before the tracker
                                                           frees (interface, section 6.6)
H8   The snoop filter is one-port SRAM, and one   serious  Four banks chosen by the low set bits.   review_h8,
     request per cycle needs the H0 read of one            H0 skips a request whose bank is used in budget_req_rate,
     request and the H3 write of another in the            H1 to H3, so a younger request for the   make hn-model
     same cycle, so the plan sustained half a              set reads it after the write
     request per cycle                                     (architecture, section 5.2)
H9   Once the snoop filter was full, every read   serious  Back-invalidation entries are a pool of  review_h9,
     took a second tracker for its                         their own with their own line buffers    budget_read_bw
     back-invalidation for about 14 cycles, and            (interface, section 7)
     32 trackers fell to about 16.5 bytes per
     cycle, under the 18 of the target
H10  The idle read latency counted from the first minor    The grant latency counts from the last   review_h10,
     R beat, and request to AR took 7 cycles               data beat needed and the last answer.    budget_ar_latency,
     through the queue and H0 to H3                        The arrival compare runs in the arrival  budget_grant_latency
                                                           cycle and the AR is loaded from H3
                                                           (interface, section 13)
H11  The forwarded-data target counted from the   minor    One grant-data target from the later of  review_h11,
     last snoop data beat, while the grant also            the last data beat and the last answer   budget_grant_latency
     waits for every SnpResp, which a slow sharer          (interface, section 13.4)
     or 63 SnpInvs can delay far beyond 3 cycles
H12  REQ_DEPTH 16 returned 16 request credits,    serious  REQ_DEPTH is 4 to 15, default 15, and no review_h12
     one more than a 4-bit counter holds, so               inbound link has more than 15 credits
     every reset ended in a credit overflow at             outstanding (interface, section 5.1)
     the far end
HM1  A ReadShared X arrived in the cycle in which serious  A wait recorded in a cycle takes that    model_p1, make hn-model
     the older EvictClean X left the buffer. Its           cycle's leave and free broadcasts
     arrival compare saw the EvictClean and                (interface, section 8.2)
     waited on its slot, but missed that cycle's
     leave broadcast, and waited for ever. The
     same happened when the older request took a
     tracker, or when the tracker of X freed in
     the arrival cycle
HM2  ReadShared V arrived as V was moved into a   serious  A loss at H3 to a busy line takes the    model_p2, make hn-model
     back-invalidation entry, was ready, and lost          free broadcast of its own cycle
     at H3 to that entry in the cycle the entry            (interface, section 8.2)
     freed. It waited on a free broadcast that
     had already passed
HM3  The reservation kept only what the holder    serious  The reservation records the holder and   model_p3, make hn-model
     lacked at its loss. An older request then             its set, and a younger allocation leaves
     evicted the holder's line, so the holder              one tracker, one entry and one unheld
     needed a way, and younger hits to the                 way of that set (interface, section 8.3)
     holder's set took every way again and again
HM4  A Writeback Y from the owner hit in a        serious  Every tracker whose line has an entry    model_p4, make hn-model
     one-way set and opened its tracker without            holds that way, whatever its case
     holding the way. A ReadShared X to that set           (interface, section 6.2, rule R4)
     then chose Y as its victim, and a
     back-invalidation of Y ran beside the open
     Writeback of Y, snooping the cache inside
     its own transaction
==== ============================================ ======== ======================================== ==========================

2 Tests
=======

Each directed test drives the failing case of its row and checks the
outcome with the reference model. The checks it needs are listed below.

========== =====================================================================
Test       Case and check
========== =====================================================================
review_h1  A dirty Writeback and a ReadShared of a line, each one cycle behind a
           request that evicts that line from a full set. Memory holds the dirty
           data and the ReadShared gets it
review_h2  EvictClean then ReadShared of one line from one cache, behind a busy
           tracker on that line. The ReadShared is granted
review_h3  Every tracker, then every way of one set, held by CompAcks that the
           test releases one at a time, with a younger request arriving around
           each release. No younger request allocates while the oldest waiting
           one holds the reservation, and that request's first message leaves
           within 21 cycles of the CompAck that frees its resource
review_h4  A memory read error on a ReadShared with two sharers and on a
           ReadUnique, each followed by a ReadUnique from a fourth cache. That
           ReadUnique snoops exactly the caches that still hold the line. A
           read error after the owner answered SnpResp I is checked only by
           the protocol model
review_h5  A repeated CompAck, a stray Writeback beat and a SnpResp from a cache
           that was not snooped, each during another cache's transaction on the
           same line, and a second repeated CompAck inside the other cache's
           fill window. Each is RSP_NOMATCH or DAT_NOMATCH and the transaction ends
           normally
review_h6  A ReadShared, an Upgrade and a Writeback with foreign slice bits, and a
           request from a node at or above NCACHES, each followed by normal
           traffic. The answers are in state I or WbAck, and the errors are
           recorded
review_h7  An E grant, a ReadShared from a second cache, then an Upgrade from the
           first. The UpgradeGrant is E
review_h8  Back-to-back requests to one set and to rotating banks. Each reads the
           entry written before it
review_h9  Reads into a full snoop filter. Each read back-invalidates a line, and
           its AR leaves as early as it would without the back-invalidation
review_h10 A ReadShared to an idle home. The request-to-AR count is printed
review_h11 A ReadShared whose owner answers late. The grant latency from the last
           answer is printed
review_h12 REQ_DEPTH 15. The credits outstanding on every inbound link never
           exceed 15
model_p1   EvictClean X, then ReadShared X from another cache arriving 0 to 6
           cycles later. Again with a ReadShared X in place of the EvictClean,
           and with the second request arriving as the first one's tracker
           frees. The second request is granted within a cycle watchdog
model_p2   A ReadShared W that evicts V from a full set, and a ReadShared V
           arriving in its H3 cycle, with the SnpResp for V delayed 0 to 8
           cycles. The ReadShared V is granted after any memory write of V
model_p3   TRACKERS 4, BINV 2 and SF_WAYS 4 over one set. An old request
           evicts the line of a waiting request while younger hits stream
           to the set. The waiting request is granted within a watchdog
           bound
model_p4   A full set whose other ways are held, an owner's Writeback Y with
           its data beats held back after WbAck, then a ReadShared X to the
           set. X waits or takes another way, and no SnpInv Y is sent while
           the Writeback is open
========== =====================================================================
