.. ============================================================================
.. design_review.rst : review findings, fixes and covering tests
.. ============================================================================

======================
Jinju-L2 Design Review
======================

1 Result
========

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets recomputed. Every fault shown with
a failing case was fixed in the plan. The changes that followed got the same
review (rows S1 to S6), and the Murphi models of the protocol and of the
pipeline add their own findings (rows starting with M). Row L1 was found by
reading the RTL against the specification and confirmed by simulation, and
row L2 by a directed test. Every finding is
listed below with its fix and the test or run that covers it.

==== ============================================ ======== ======================================== ==========================
ID   Failing case                                 Severity Fix                                      Test or run
==== ============================================ ======== ======================================== ==========================
R1   A FENCE marked the invalidation queue at     serious  The FENCE marks only after every earlier fence_mp (early load b),
     acceptance. A SnpInv queued while an earlier          request has responded                    fence_mp_nofence,
     load was outstanding escaped it, and a load                                                    fence_snoop, fence,
     after the FENCE read stale data                                                                rand_2c and rand_4c with
                                                                                                    +IQ_LOAD (verification
                                                                                                    plan, section 8.1)
R2   A CLEAN made its M line E when the Writeback serious  The line stays M or O, pinned, until its sys_clean_cross_inv,
     left. A crossing SnpInv then found E and              data is sent. Then M becomes E, O        sys_clean_cross_shared
     answered without data, and the dirty data             becomes S, and a line taken by SnpInv
     was lost                                              stays I
R3   A snoop after CompAck, before the remaining  serious  CompAck waits until every target that    sys_three_targets
     targets ran, took the line, and an AMO                the granted state can serve has passed
     target was lost                                       P3
R4   Writeback data held the home's buffers while serious  Writeback pulls its data after WbAck,    rand_4c
     the home waited for this cache's snoop data,          and the home frees data buffers without
     which had no credit                                   waiting on other messages
R5   A ReadShared overtook an EvictClean at the   serious  The home serves one cache's requests for evict_clean, rand_4c
     home, which then delisted the cache beside a          one line in arrival order, on an ordered
     valid S copy                                          request link
R6   The invalidation queue was checked at P1     minor    The fabric interface checks the queue at jl2_sys_iq_chk,
     only, so a message decided just before a              send time                                jl2_fabric_if_chk in every
     push was sent for a queued line                                                                test, make formal
R7   E to M on store hits took the single core    minor    Both tag copies have one read and one    hit_rate
     tag port and halved the store rate                    write port
R8   An Upgrade MSHR released its way at the S    serious  The way stays reserved from allocation   rand_2c,
     install. The line was evicted and the grant           to retire, and an Upgrade reserves the   review_upgrade_way
     found no way                                          way of its line
R9   Replay space was checked at acceptance, so   serious  A replay slot is reserved at P0 for      rand_2c, rand_4c,
     three ops in flight could all need the one            every granted op                         jl2_top_chk watchdog
     free slot
R10  Fill writes from a fixed delay chain held    serious  Fills wait in the fill buffer and the    snoop_bound
     the banks through a fill burst and kept               install op writes them at P3. Every bank
     snoop ops out for about 32 cycles                     access is at P3
R11  SnpShared turned clean victims into O,       minor    Victims follow the state table           review_victim_snp_shared
     making a second owner
R12  A 12-bit physical address left no tag bits   minor    PADDR_WIDTH ranges from 32 to 52         make lint (builds small
     at any product size                                                                            and large)
R13  An SC without a reservation sent ReadUnique  minor    Such an SC answers SC_FAIL at once and   sys_sc_no_resv
     or Upgrade and took lines from other caches           sends nothing
R14  Miss bandwidth came to about 10.8 bytes per  serious  The install op writes the fill and       miss_bw
     cycle                                                 answers from the fill buffer, and the
                                                           parked request reaches P3 the cycle
                                                           after the retire
R15  A partial store used its bank twice, so      serious  Partial stores and AMOs merge into a     hit_rate, snoop_bound
     partial-store streams ran at 0.57 per cycle           coalescing write buffer with forwarding
     and late writes starved snoop ops
R16  Install ops promoted after 4 cycles took     serious  An aged install op beats snoop ops at    snoop_bound, jl2_top_chk
     every slot in a fill burst, and the last of           most once per 8 cycles                   retire bound
     eight snoops was answered at cycle 46
R17  The first beat of a load hit came 6 to 7     serious  P0 runs in the acceptance cycle, and P4  load_hit_latency, load_hit
     cycles after acceptance                               data goes straight to the port register
R18  Per-MSHR store merge buffers exceeded the    minor    No per-MSHR merge buffer. Store targets  sys_store_merge_rs
     flop limit and could not merge at full rate           wait in the replay queue with their data
S1   An Upgrade from S lost the dirty data of an  serious  UpgradeGrant carries E or M, and the     sys_upgrade_dirty_evict
     invalidated owner, because the dataless               home grants M when an invalidated owner
     grant was E                                           returned dirty data
S2   A stale write-buffer entry drained over a    serious  Entries and in-flight merges of a {set,  review_wb_refill
     newly filled way                                      way} are killed when the line leaves or
                                                           the way is installed again
S3   The L1 was never told that a line had been   serious  Line-loss notice port m_core_inv         review_inv_notice,
     invalidated                                                                                    snp_s_inv_queued
S4   A polling core could read a queued stale     serious  A queued entry is promoted after 64      sys_poll_queued
     line for ever                                         cycles
S5   Contending LR/SC loops could livelock        serious  After an LR grant, CompAck is held until review_lr_sc_progress
                                                           the SC, or for at most 64 cycles
S6   Single-ported banks could not sustain        serious  Data banks are one-read one-write        hit_rate
     partial stores to different lines of one
     bank
M1   A SnpInv lookup in the P3 cycle that moves   serious  An apply that finds no line frees its    make model (pipeline run),
     an S line to the victim buffer queued an              entry with no tag write, and the         model_iq_victim_race
     entry for a line no longer in the tags                victim's EvictClean waits for the apply
M2   LOAD, STORE, LOAD to one line under an S     serious  CompAck waits only for the targets ahead model_store_between_loads
     grant: CompAck waited for the second LOAD,            of the first one that the granted state
     which waited for the STORE, which waited for          cannot serve
     the Upgrade after CompAck
M3   With UpgradeGrant always E, PREFETCH_W on an serious  UpgradeGrant is M when the requester     make model (protocol
     O line with a sharer, then eviction, lost             held O or an invalidated owner returned  runs),
     the dirty data                                        dirty data (as S1)                       review_upgrade_owner_evict
L1   CLEAN of every way of a set, then a miss to  serious  A request waiting for a free way is      clean_pin_set
     the set: the ways stayed pinned until the             also woken when a victim slot frees,
     CLEAN data left, and the miss waited for an           which releases a CLEAN pin
     MSHR retire that never came (hang)
L2   A 64-byte load miss waiting to install was   serious  An install that waits for response       review_inv_notice
     starved by a stream of one-beat load hits,            slots keeps them from later core and
     which took every freed response slot                  replay ops
==== ============================================ ======== ======================================== ==========================

2 Storage and layout change
===========================
==== ============================================ ======== ======================================== ==========================
ID   Failing case                                 Severity Fix                                      Test or run
==== ============================================ ======== ======================================== ==========================
T1   Two 64-byte load hits back to back: the      serious  The response queue payload is two tiles  tile_hit_pairs, hit_rate
     second beat of the first and both beats of            split by slot parity, and the head is
     the second are written in consecutive                 bypassed from the write data when it is
     cycles, so a one-write tile drops a beat              written in the cycle it is read
     while P4 cannot stall
T2   Partial stores leave both beats of a line in serious  The write buffer data stays in flops,    tile_wb_both_beats
     the write buffer. A 64-byte load, eviction            read through a compare by every reader
     or snoop op then needs both entries in one            in every cycle
     cycle, and a drain read a cycle early misses
     a merge of that cycle. A store is lost
T3   Victim data a beat per row: two evicting     serious  A line per row in two beat tiles written tile_victim_stream,
     misses in consecutive cycles need four row            together. The snoop copy and the         tile_victim_pull
     writes in two cycles, and a lost beat leaves          Writeback pull share the read port, and
     as Writeback data                                     the copy wins in the cycle that changes
                                                           the entry state
T4   Two writers of the snoop data slots in one   serious  One tile per writer, with a flag per     tile_snoop_slots
     cycle (a snoop op line from P4, a victim              entry in flops naming the tile to read
     copy from the snoop lookup). A one-write
     tile keeps one, and the other entry later
     sends random dirty data
T5   The register-file Liberty has one corner, so serious  Such outputs are not registered. They    ``make pnr``: after global
     a unit output driven from a tile without a            are hold-checked with 120 ps of extra    route ``jl2_data_ctrl``
     flop is hold-checked at BC with the slow              margin in the SDC, which covers the      holds with the margin
     tile delay. ``jl2_tag_array`` drives                  tile's corner spread (implementation     (+10.3 ps, one buffer on
     ``core_rd_row`` and ``snp_rd_row`` straight           sections 3 and 7.4). A flop on           ``rd_data0``), and so does
     from its tiles, ``jl2_mshr``                          ``rd_data0`` and ``rd_data1`` would add  ``jl2_mshr``. Routed
     ``fill_rd_data``, and ``jl2_data_ctrl``               a cycle to the 5-cycle load hit          figures and
     ``rd_data0`` and ``rd_data1`` through                                                          ``jl2_tag_array`` not run
     selects only
==== ============================================ ======== ======================================== ==========================
