.. ============================================================================
.. implementation.rst : Jinju-L2 synthesis and layout on ASAP7
.. ============================================================================

======================================
Jinju-L2 Synthesis and Layout
======================================

1 Flow
======

``jl2_top`` is synthesized, placed and routed by the stock OpenROAD flow
scripts on the ASAP7 platform. One flow configuration (``syn/config.mk``) and
one constraint file (``syn/jl2_top.sdc``) serve both ``make synth`` and
``make pnr``. Yosys reads the RTL through its slang frontend from the
synthesis file list ``rtl/jl2_rtl.f``, with the top parameters of each build
passed as ``VERILOG_TOP_PARAMS``. The design is flattened and mapped to the
RVT cells at the slow corner (WC). The flow needs ``FLOW_HOME`` to point at
the flow scripts and ``yosys``, ``openroad`` and ``python3`` on the path.
Both targets stop with a message when one of them is missing.

Every build works in its own folder under ``build/syn/<build>``, and the flow
redoes a step only when its inputs changed. ``syn/report.py`` reads the flow
reports of each build and prints its figures. It fails when a report or a
section of it is missing or when a line cannot be parsed.

The builds are listed below.

========= ============================================== =======================
Build     Parameters                                     Target
========= ============================================== =======================
default   Default parameters (256 KiB, 8 ways)           ``make synth``
layout    CAPACITY=32768 WAYS=4                          ``make synth``
pnr       CAPACITY=32768 WAYS=4, ten blocks (section 7)  ``make pnr``
========= ============================================== =======================

The layout build synthesizes to about 181,000 cells, which is more than the
flow places and routes flat within the run time and memory of one machine.
``make pnr`` therefore lays it out in the flow's hierarchical mode, with each
unit hardened as a block, as section 7 describes.

2 Register-file macros
======================

``jl2_sram_1r1w`` keeps arrays of up to 384 bits (``JL2_FLOP_RAM_BITS``) as
flops and builds larger ones from the ASAP7 register-file macros ``fakeregfile_128x64``,
``fakeregfile_64x64`` and ``fakeregfile_32x46``. Synthesis treats the macros
as black boxes. Their LEF and Liberty views come from the platform through
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, and their GDS is allowed to be
empty (``GDS_ALLOW_EMPTY``). The Liberty views have a single corner, so both
analysis corners read them. The models in ``rtl/ram/sim`` are used only in
simulation.

3 Constraints
=============

One clock, ``clk``, has a period of 2778 ps (360 MHz). Every neighbour is
assumed to launch and capture on flops at the port and to use 30% of the
cycle for its own logic and wire. The SDC has no timing exception, and it
names no design, so it serves ``jl2_top`` and every block of the layout.

Input and output delays are given from the clock pin of one register of the
block (``-reference_pin``). Before clock-tree synthesis that pin has an ideal
arrival and the delays are those of the table. Afterwards they include the
insertion delay of the tree, which a neighbour's flops see too. Given from
the ideal clock, every input of ``jl2_fabric_if`` failed hold by 57 ps at BC
and 114 ps at WC after the tree was built, and an output check was short by
the whole insertion delay in setup (``jl2_mshr`` missed by 0.004 ps at
``ack_line[32]``). ``jl2_top`` has no register of its own in the
hierarchical layout, so there the delays are given from the clock pin of
one block.

The port constraints are listed below.

====================== ========== ==============================================
Constraint             Value      Ports
====================== ========== ==============================================
Input delay, maximum   833 ps     All inputs but ``clk``
Input delay, minimum   40 ps      All inputs but ``clk``
Output delay, maximum  833 ps     All outputs
Output delay, minimum  -20 ps     All outputs
Driving cell           BUFx2      All inputs but ``clk``
Load                   4.0 fF     All outputs
====================== ========== ==============================================

The analysis corners are listed below.

====== ================================ =============================
Corner Libraries                        Use
====== ================================ =============================
WC     RVT SS, 0.63 V, 100 C            Synthesis, setup
BC     RVT FF, 0.77 V, 25 C             Hold
====== ================================ =============================

4 Timing before placement
=========================

``make synth`` times each netlist with OpenSTA at WC (``syn/synth_timing.tcl``)
and prints the cell and flop counts, area, macro count, worst setup slack,
total negative slack and the 20 worst endpoints with their start point and
logic depth. The depth counts the cells between the launching flop, macro or
input and the endpoint, buffers and inverters included.

``make synth-paths`` lists the 3000 worst endpoints of each synthesized build
(``JL2_PATH_COUNT`` sets the number) with the cells of each path
(``syn/synth_paths.tcl``). ``syn/path_groups.py`` then groups them by the RTL
unit of the start and end point and prints the worst path of each group. A
port as start or end unit is a top-level input or output, and a unit ending
in ``_ram`` is a register-file tile of that unit.

Paths from ``rst_n`` are left out of this analysis. The reset is synchronous
and reaches the reset gate of every flop as one net, which the flow buffers
only after placement. Unbuffered, that net would show a delay that says
nothing about the design. The exclusion is made in the timing script, not in
the SDC, and ``make pnr`` times the reset paths with all others.

5 Results
=========

The synthesis results are listed below. They were measured by ``make synth``
on the RTL of commit fbc8660, which holds the error answer of parked requests
(``jl2_replay_q``, ``jl2_req_decide`` and ``jl2_req_pipe``) and the shared
invalidation-queue match (``jl2_iq_match``) and lowest-index pick
(``jl2_low_pick``). The figures of the previous run, on the RTL of commit
2ad5991, are given beside them.

============================ ============= ============= ============= =============
Figure                       default       default       layout        layout
                             fbc8660       2ad5991       fbc8660       2ad5991
============================ ============= ============= ============= =============
Cells                        214,897       215,842       181,459       184,536
Flops                        24,186        24,168        24,027        24,009
Area                         111,299.1 um2 111,276.1 um2 36,170.5 um2  36,248.3 um2
Macros                       319           319           57            57
Worst setup slack, WC        +551.6 ps     +629.6 ps     +558.4 ps     +593.7 ps
Total negative slack, WC     0 ps          0 ps          0 ps          0 ps
============================ ============= ============= ============= =============

Both builds meet the clock before placement. In both, the worst endpoints
are the combinational APB read path from ``s_apb_paddr`` to ``s_apb_prdata``
(depth 7 to 11), which has 1112 ps between the two external delays. Its
slack is 78 ps (default) and 35 ps (layout) lower than on commit 2ad5991,
although ``jl2_regs`` has not changed since. ``make synth-paths`` found
none of the 3000 worst endpoints of either build failing. The worst path
from a register in the default build is the data bank write address, from
``p3_valid_reg`` of ``jl2_req_pipe`` to a tile of ``jl2_data_ctrl``
(+1071.9 ps, depth 12). In the layout build it runs within
``jl2_req_data`` from the P5 set register to the P5 data register
(+1186.2 ps, depth 32). The macro counts include the MSHR fill buffers,
which are register-file tiles because they exceed the flop limit of
``jl2_sram_1r1w``, and in the default build the PLRU array (4 tiles).

The layout build was synthesized once more by ``make synth-layout`` on the
RTL of commit c4caed6, which adds to fbc8660 the free-slot pick at P2 with
``jl2_low_pick``, the removal of the LR-hold count of ``jl2_req_book`` and
the reset of the inbound message fields of ``jl2_fabric_in``. It mapped to
181,546 cells, 24,020 flops, 36,123.0 um2 and 57 macros, with a worst setup
slack of +505.7 ps at WC on the same APB read path (depth 12) and no
negative slack. The default build was not synthesized on that RTL.

The RTL before the P3 address copies (commit 35d1fae) missed the clock in
the default build by 1740.2 ps (TNS -10,750,445 ps). All 3000 worst
endpoints of that build started at ``p3_addr_reg[7]`` to ``[10]`` in
``jl2_req_pipe``, a flop output with 258 loads and 2160 ps of delay before
any buffer. The layout build of that RTL met the clock with +572.9 ps.

The layout figures are in section 7.

6 Gate-level tests
==================

``make gls`` simulates the synthesized layout netlist of ``make synth`` in
Icarus with the platform cell models (``*RVT*.v`` and ``empty.v``) and the
register-file models of ``rtl/ram/sim``. Every flop and macro starts at X.
Two testbenches in ``dv/gls`` are run, and each prints its figures and PASS
or FAIL. Both instance the netlist through ``dv/gls/jl2_gls_dut.vh``, in
which every port is driven or read by a testbench signal of the same name.
Outputs are sampled at the falling clock edge. ``GLS_NETLIST`` and
``GLS_DIR`` point the target at another netlist, for example a broken copy.

The tests are listed below.

=========== ==================================================================
Test        Check
=========== ==================================================================
reset       The inputs sit at their idle values and ``rst_n`` is held low for
            8 cycles. From the second reset cycle on, every valid, ready and
            credit output, ``s_apb_pready`` and ``irq`` are low. From the
            half cycle after the release of ``rst_n`` to the end of the test,
            all twelve control outputs are known. After 2000 idle cycles
            ``s_core_req_ready`` must have risen and inbound credits must have
            been returned. ID, STATUS (READY and IDLE set), the four error
            registers and IRQ_ENABLE must then read their reset values over
            APB, and CONFIG and CONFIG1 must read known values. A first
            access follows: a 64-byte LOAD must miss with one ReadShared and,
            granted in E, give two core responses and one CompAck, and a
            SnpShared of an absent line must be answered. The registers are
            read again.
read        Eight 64-byte LOADs miss, four to the set whose index bits are all
            one and four to the set whose index bits are all zero, which fills
            every way of both sets in the layout build. Each must send one
            ReadShared with its line and node number, and is granted in E
            with data of its own, odd lines with beat 1 first. Both response
            beats of every miss are compared. An 8-byte STORE then hits each
            line, in beat 0 or 1 at one of four byte positions, and a second
            LOAD of each line, addressed at beat 0 or 1, must return the
            merged beats, the addressed one first. Exactly eight ReadShared
            and eight CompAck messages, 32 compared beats and no writeback
            data, line-loss notice, interrupt or unknown control output are
            expected.
=========== ==================================================================

The results of ``make gls`` on the layout netlists of commits fbc8660
(``make synth``) and c4caed6 (``make synth-layout``) are listed below.

=========== ======= ======= ====================================================
Test        fbc8660 c4caed6 Figures printed
=========== ======= ======= ====================================================
read        PASS    PASS    8 ReadShared, 8 CompAck, 32 beats compared, no
                            unknown control output, 48 cycles returning a data
                            credit, on both netlists
reset       FAIL    PASS    No control output high or unknown in reset or after
                            it, ``s_core_req_ready`` high 129 cycles after
                            reset, 35 cycles returning an inbound credit, first
                            access complete (ReadShared, two core responses,
                            CompAck, SnpResp), on both netlists. Register reads
                            wrong: 8 of 18 on fbc8660, 0 of 18 on c4caed6
=========== ======= ======= ====================================================

On the netlist of fbc8660, ERR_STATUS, ERR_INFO, ERR_ADDR and ERR_ADDR_HI
read X after reset, both times. The X started at ``err_rsp_reg`` of
``jl2_mshr`` in the first cycle after reset, and its X cone in the netlist
ended at the payload of the two-entry response input queue of
``jl2_fabric_in`` (``rspq_slot_reg``), which was not reset. The queue valid
bits are reset, so by the RTL the MSHR file sees no response and captures
no error, but the mapped logic let the X of the payload reach the error
register, which then kept it because its own clear depends on it. This is
X pessimism of the simulation. On a copy of that netlist in which the 104
flops of the payload were given a synchronous reset, the reset test passed
with all 18 register reads right. Commit f29899a resets the message fields
of the inbound queues and stages of ``jl2_fabric_in``, and the netlist of
c4caed6, which contains it, passes both tests.

The tests were seen to fail on broken copies of the netlist, as section
11.6 of the verification plan lists.

7 Layout
========

7.1 Hierarchy
-------------

``make pnr`` lays out ``jl2_top`` of the layout build (32 KiB, 4 ways, every
other parameter at its default) in the hierarchical mode of the flow
(``BLOCKS``). Each of the ten units instanced by ``jl2_top`` is a block with
its own configuration, ``syn/jl2_<unit>/config.mk``, which names the unit and
includes the shared block settings of ``syn/jl2_block.mk`` and through them
``syn/config.mk``. Every block is synthesized, placed and routed to GDS at
the parameters of the build, with the register-file tiles of its RAM wrappers
inside it. It is then written as an abstract: a LEF view and one Liberty
timing model per corner. ``jl2_top`` is synthesized with the blocks as black
boxes and placed, routed and timed with the blocks as macros, so every path
that crosses blocks is timed whole on the blocks' models. One SDC
(``syn/jl2_top.sdc``) constrains every block and the top.

The blocks and their register-file tiles are listed below.

============== ============================== =================================
Block          Tiles                          Own settings
============== ============================== =================================
jl2_req_pipe   7 ``fakeregfile_32x46``        .
jl2_mshr       12 ``fakeregfile_32x46``       .
jl2_data_ctrl  32 ``fakeregfile_128x64``      Tiles in columns of four, 25%
                                              utilization, pins on the top
                                              and bottom edges
jl2_tag_array  6 ``fakeregfile_128x64``       20% utilization, core 1.5 times
                                              as tall as wide
jl2_victim_buf 12 ``fakeregfile_32x46``       .
jl2_snoop      24 ``fakeregfile_32x46``       Tiles in columns of four, 25%
                                              utilization
jl2_core_if    12 ``fakeregfile_32x46``       .
jl2_fabric_if  none                           .
jl2_inv_queue  none                           .
jl2_regs       none                           .
============== ============================== =================================

``make pnr`` hardens the blocks one after another and then lays out the top.
``make -jN pnr`` hardens N blocks at once, and ``make pnr-block-<unit>``
hardens one. ``FLOW_CORES`` sets the threads of each run. Every run works in
``build/syn/pnr``, and the flow redoes a step only when its inputs changed.
``make pnr`` then prints the figures of the top and of every block through
``syn/report.py``, and ``make pnr-report`` prints them again. Both fail when
a block or the top is unfinished, misses timing or has a router DRC
violation, or when a report, a line of it or a block model is missing.

7.2 Blocks
----------

A block routes its signals and its power grid on M5 and below
(``MAX_ROUTING_LAYER``, ``syn/jl2_block_pdn.tcl``). The M5 stripes of its
grid are its power pins, so the top can run its M6 stripes across the block,
connect them to these pins, and route its own signals over the block on M6
and M7. This is the arrangement of the platform's block grid, with a grid
added for the M4 power pins of the tiles. Pins are placed on M4 and M5, one
track apart. Synthesis uses the ABC area script. The core is sized for 40%
utilization, except where section 7.1 gives another figure.

Timing is repaired after placement and after the clock tree, but not after
global route (``SKIP_INCREMENTAL_REPAIR``). That repair reroutes every net
that it touches at once. In ``jl2_mshr`` it spent over 30 minutes in its
hold pass, and in ``jl2_victim_buf`` it stopped the flow with GRT-0183
(heap underflow during 3D maze routing). Hold violations that only the
global-route parasitics show are therefore left in the block (section 7.4).

The tiles are placed by ``syn/tile_place.tcl``, which the flow reads before
its macro placer (``MACRO_PLACEMENT_TCL``), so the macro placer finds every
tile placed and has nothing to do. On the 32 tiles of ``jl2_data_ctrl`` the
macro placer had run for about 100 minutes without a result. Every signal
pin of a register-file tile is on its left edge, on M4. The script stands
the tiles in columns, two columns back to back (R0 and MY) with 0.5 um
between them, so the pins of each column face a channel of standard cells.
The pairs are spread evenly across the core and centred in its height.
Tiles are taken in the order of their names, so the tiles of one RAM fill
one column pair where its tile count allows. A column holds three tiles by
default (``JL2_TILE_COLUMN``). In ``jl2_data_ctrl`` a column holds four, so
each bank (two rows of four tiles) fills one pair. In ``jl2_snoop`` a column
holds four, because in columns of three the 24 tiles left channels of only
12 um.

A tile obstructs M1 to M4 over its whole area. With the block routed on M5
and below, only vertical wires (M5) can cross a tile, so a column of tiles
is a wall for horizontal wires, which must pass at its ends. The tile
placement and the core size of each block are chosen with this in mind.

``jl2_tag_array`` had failed global route with 659 overflows on M2 to M5
with the macro placer's tile placement at 20% utilization. With each tag
copy (three tiles) in one column of a single pair, it routes with no
overflow and 5.2% of the routing resources used. The two columns of
33.6 um tiles need a core 1.5 times as tall as it is wide at 20%.
``jl2_snoop`` at 40% still had 294 overflows after 20 of the 30 extra
passes of global route, at the ends of its tile columns, and
``jl2_data_ctrl`` at 40% had 10,646 after five passes, nearly all of them
horizontal wires across its four tile pairs. Both were stopped and run
again at 25% utilization, ``jl2_data_ctrl`` with its pins on the top and
bottom edges only (``PLACE_PINS_ARGS``), so that the wires to its pins run
along the channels. Neither the clock, the SDC nor the routing layers were
changed.

7.3 Top
-------

The flow's slang frontend keeps the parameters of a black-box instance,
and a block's Liberty cell has none, so the flow cannot read ``jl2_top``
from the RTL with its units as blocks. ``make pnr`` therefore first writes
``jl2_top`` as a netlist of its unit instances and the nets between them
(``syn/top_shell.tcl``, Yosys with the units as black boxes and their
parameters removed), and the flow reads that netlist as the top.

With two corners set, the flow writes each block's timing models as
``<block>_WC.lib`` and ``<block>_BC.lib``, but its ``BLOCKS`` mode adds only
``<block>_typ.lib`` to the libraries, which is never written.
``syn/config.mk`` therefore replaces the additional libraries of the top by
the WC models, which synthesis reads to keep the blocks as black boxes, and
puts each block's WC model into ``WC_LIB_FILES`` and its BC model into
``BC_LIB_FILES``. The models that the flow writes with both corners loaded
cannot be used for BC: in the BC model of ``jl2_regs`` the clock to ``irq``
arc was 226 ps, nearly the 228 ps of the WC model, where the routed block
times the same path at 112 ps at BC and a model written with BC alone loaded
gives 109 ps. After the flow's abstract, ``make pnr`` therefore writes each
block's two models again, each from an OpenROAD session with only its own
corner loaded (``syn/block_model.tcl``), and ``syn/report.py`` fails a block
whose models were not written so. Setup between blocks is timed at WC on the WC models and
hold at BC on the BC models. Each model depends on its block's LEF, which the
flow's block rule makes, so the top's own flow hardens a block that is
missing. That rule makes the LEF together with ``<block>_typ.lib`` and runs
again while the latter is missing, so after each block run the name is
linked to the WC model. The blocks are placed by the macro placer with a 10 um halo, which
leaves channels for the nets between them, and the power grid is the
platform's grid for a top with blocks (M5 and M6 stripes).

The register-file Liberty views have one corner (section 2), so a tile has
the same delays in the BC model of its block as in the WC model. A block
output driven from a tile through logic alone therefore has its hold time
checked at BC with a slow-corner tile delay. Tile outputs should be
registered in flops before they leave a block (review row T5). The outputs
that leave a block straight from a tile, found in the RTL and listed by
``syn/pnr_timing.tcl`` for every hardened block, are given below.

============== ========================== =====================================
Block          Outputs                    Logic after the tile
============== ========================== =====================================
jl2_tag_array  ``core_rd_row[151:0]``,    None (one row of three tiles per
               ``snp_rd_row[151:0]``      copy)
jl2_data_ctrl  ``rd_data0[255:0]``,       Row select, bank-pair select and
               ``rd_data1[255:0]``        write-forward select
jl2_mshr       ``fill_rd_data[511:0]``    None (one row of six tiles per beat)
jl2_req_pipe   none                       The replay-queue data is merged into
                                          the P5 data register
============== ========================== =====================================

``jl2_req_pipe`` passes tile data of other blocks on in the same cycle:
``core_rsp_data``, ``core_rsp2_data``, ``vb_data`` and ``snp_data`` are
selected from ``dc_rd_data0`` and ``dc_rd_data1`` of ``jl2_data_ctrl``, and
``dc_wr_data`` is ``mshr_fill_rd_data`` of ``jl2_mshr``. These paths run
through three blocks from a tile in one cycle. The list was read from the
RTL of commit d7e4256.

7.4 Results
-----------

The second attempt hardened every block by ``make pnr-block-<unit>`` with
``FLOW_CORES=1`` (``jl2_req_pipe`` with 2), on the RTL of commit 5b38002,
with the settings of sections 7.1 and 7.2. The runs shared three processor
cores, with two to nine blocks at a time, on a machine shared with other
work. ``jl2_regs``, whose RTL has not changed since the first attempt, was
run again and gave the same figures. The top was not run, because it needs
every block and most blocks had not finished when the attempt ended. No
figure of the top and no path between blocks has been measured, so the BC
hold slack of the tile outputs of review row T5 at the top is not known.

The figures of the finished blocks, printed by ``make pnr-report``, are
listed below.

========================= ============= ============= =============
Figure                    jl2_regs      jl2_inv_queue jl2_tag_array
========================= ============= ============= =============
Setup slack, WC           +556.4 ps     +949.5 ps     +1,548.0 ps
Hold slack, WC            +84.7 ps      +68.5 ps      +28.0 ps
Setup slack, BC           +870.9 ps     +1,040.5 ps   +1,665.6 ps
Hold slack, BC            +45.6 ps      +46.5 ps      -1.8 ps
Total negative slack      0 ps          0 ps          -9.7 ps (hold,
                                                      BC)
Core area                 207.1 um2     1,056.8 um2   8,507.8 um2
Utilization               49.6%         44.8%         21.7%
Standard cells            961           3,893         3,420
Macros                    0             0             6
Power, WC                 0.072 mW      0.456 mW      12.500 mW
Power, BC                 0.114 mW      0.718 mW      12.600 mW
Router DRC violations     0             0             0
Tile outputs              none          none          ``core_rd_row``,
                                                      ``snp_rd_row``
Result                    met           met           missed (hold,
                                                      BC)
========================= ============= ============= =============

``jl2_tag_array`` misses hold at BC by 1.8 ps from ``snp_rd_set[0]`` to
the read address of a snoop tag tile. The input has its minimum delay of
40 ps, and the tile Liberty has one corner, so the hold check of the tile
at BC uses its slow-corner value (section 2). The block went through
repair after global route, which the later runs skip.

The other blocks reached the steps below when the attempt ended. A block
that was stopped and run again is listed with the reason and the step at
which its last run stood.

============== =============================== ==================================
Block          Last step done                  State
============== =============================== ==================================
jl2_core_if    Global route                    Stopped in detailed route, 3,761
                                               violations after the first pass
jl2_fabric_if  Global route                    Stopped in detailed route, 1,920
                                               violations after the first pass
jl2_snoop      Global route, no overflow       Global route at 40% stopped with
                                               294 overflows after 20 passes.
                                               Run again at 25% from the
                                               floorplan, routed after six
                                               passes, stopped in detailed route
jl2_victim_buf Global route, no overflow       Hold repair after global route
                                               stopped with GRT-0183. Run again
                                               from global route without that
                                               repair, stopped in detailed route
jl2_mshr       Clock tree                      Global route without overflow,
                                               then over 30 minutes in hold
                                               repair. Run again from global
                                               route without that repair,
                                               stopped in it
jl2_req_pipe   Clock tree                      Global route without overflow,
                                               stopped in setup repair after it
jl2_data_ctrl  Pin placement                   Global route at 40% stopped with
                                               10,646 overflows after five
                                               passes. Run again at 25%,
                                               stopped in global placement
jl2_top        .                               Not started, needs every block
============== =============================== ==================================

Near the end of the attempt the blocks that could not finish were stopped,
so that the three nearest to the end of detailed route had the processor
cores to themselves, and of those only ``jl2_inv_queue`` finished. The 25%
setting of ``jl2_snoop`` is therefore shown to work through global route
only, and the settings of ``jl2_data_ctrl`` have not been tried beyond
placement.

Timing misses seen before detailed route are listed below. None has been
fixed in this attempt. Setup slack is given at WC and hold slack as the
worst of both corners.

============== ====================== ==========================================
Block          Slack                  Where
============== ====================== ==========================================
jl2_req_pipe   -241.3 ps after the    Paths that enter and leave the block in
               clock tree, -277.8 ps  one cycle (``core_rsp_reserve``), which
               after setup repair     carry both port budgets (833 ps each).
                                      They need a change of the RTL.
jl2_mshr       -98.0 ps after global  Write addresses of the far tile pair of
               route (+23.3 ps after  the fill buffer. A tile placement that
               the clock tree)        keeps both pairs near the address logic
                                      was not tried.
jl2_victim_buf Hold -31.5 ps after    Tile write data, left by the run without
               global route           repair after global route
jl2_snoop      Hold -14.2 ps after    Left by the run without repair after
               global route           global route
============== ====================== ==========================================

7.5 Run time and memory
-----------------------

``make pnr`` records the wall-clock time and peak memory of each block run
(``/usr/bin/time``), and ``syn/report.py`` adds the CPU time and peak memory
that the flow logs for every step. The wall-clock times measured here are
no guide to another machine, because the runs got a small share of the
processors (often a third of a core each). The expected time on a machine
with two free cores is derived from the CPU time of each step instead. A
step that kept more than one core busy here is counted at half its CPU
time, and every other step at its full CPU time. Nearly every step used
less than one core here, so the estimate is close to the total CPU time.

The measured and expected figures are listed below. The CPU time covers the
steps that ended in the last run of each block. Steps of stopped runs that
were run again are not included, and neither is a step that was still
running, so the expected times of unfinished blocks are lower bounds.

============== =========== =========== ============= ====================
Block          Wall clock  CPU, steps  Largest step  Two cores, expected
                           ended       memory
============== =========== =========== ============= ====================
jl2_regs       12.0 min    8.0 min     0.9 GB        8 min
jl2_inv_queue  79.0 min    40.5 min    3.2 GB        40 min
jl2_tag_array  102.9 min   42.8 min    2.9 GB        43 min
jl2_core_if    127 min     17.3 min    0.6 GB        over 17 min
jl2_fabric_if  79 min      15.1 min    0.6 GB        over 15 min
jl2_victim_buf 50 min      19.3 min    0.7 GB        over 19 min
jl2_snoop      76 min      25.8 min    0.8 GB        over 26 min
jl2_mshr       34 min      13.4 min    0.6 GB        over 13 min
jl2_req_pipe   148 min     49.1 min    0.9 GB        over 49 min
jl2_data_ctrl  42 min      6.0 min     0.6 GB        over 6 min
============== =========== =========== ============= ====================

The wall-clock time is that of the last run of each block, from its start
to its end or to the moment it was stopped. The largest steps were the
detailed routes (2.9 GB in ``jl2_tag_array``, 3.2 GB in ``jl2_inv_queue``).
The memory of all block runs together, sampled every 30 seconds, peaked at
9.9 GB.

8 MSHR file area
================

``make synth-unit-mshr`` synthesizes ``jl2_mshr`` alone with the layout
parameters (CAPACITY=32768, WAYS=4, MSHRS=16) from ``syn/config.mk`` and the
ABC area script, and prints its cells, flops, area and macros. The 68,423
cells given for 16 MSHRs in section 7.1 were measured while the RAM wrapper
kept arrays of up to 4096 bits in flops, so the fill buffer was then two
arrays of 4096 flops. It is now 12 ``fakeregfile_32x46`` tiles.

8.1 Where the cells went
------------------------

The flow flattens the unit before mapping, so the split by logic below
comes from a separate Yosys run of the same RTL that keeps the hierarchy
(``read_slang --keep-hierarchy``, ``synth``, and the flow's ABC area script
on each module). That run maps 31,592 cells against the 25,398 of the
flattened flow, so its figures give the shares, not exact counts. The
largest parts of the file before the change are listed below.

========================================= ======= ================================
Logic                                     Cells   Change
========================================= ======= ================================
Entries (16 × ``jl2_mshr_entry``)         18,800  Line compares moved out
Grant-data and response line compares     6,900   One compare per link, on the
                                                  entry named by ``txn``
Request, CompAck and install line reads   1,100   CompAck bypass line from a
                                                  register, the rest kept
Line-loss report line, priority select    1,204   Register of the P2 line
P2 lookup compare (16 × 42 bits)          1,200   Kept
Queue checks (3 × ``jl2_iq_match``)       2,784   Kept
Fill write staging (256 bits)             640     Enable removed
========================================= ======= ================================

The line compares are part of the entry figure, about 430 cells in each
entry. Each line read is about 1,100 cells. There were four, and there are
now five, because the grant-data and response links each read the line of
their entry for the one compare. The lookup compare is scaled from a run
that compared 8 of its 42 bits, and the staging figure is the difference
in the flattened flow.

After the change the same run maps 21,604 cells in all, 659 in each entry
and 7,850 in the logic of ``jl2_mshr`` itself (9,588 before). A standalone
entry maps to 1,095 cells before the change and 648 after.
The P2 lookup, the queue checks and the three candidate line reads remain
as the largest parts outside the entries. The LR hold count (7 bits) and
the install age (4 bits) stay in every entry, because more than one entry
can hold or age at a time.

8.2 Results
-----------

The unit was synthesized by ``make synth-unit-mshr`` before the change and
after each of its two steps, with the figures below.

============================================ ======== ====== ============ ======
RTL                                          Cells    Flops  Area         Macros
============================================ ======== ====== ============ ======
Before (commit d7e4256)                      25,398   2,150  4,054.6 um2  12
Shared line compares, P3 line register       20,999   2,192  3,632.1 um2  12
Fill write staging without enable            20,357   2,192  3,576.2 um2  12
============================================ ======== ====== ============ ======

The unit's netlist after both steps was timed at the slow corner with
``syn/synth_timing.tcl`` through the flow's ``run`` target, as ``make
synth`` does for whole builds, against the port budgets of section 3. Its
worst setup slack is +372.6 ps, on the path from ``alloc_idx`` through the
CompAck bypass select to ``ack_line`` (depth 22), with no negative slack.

9 Request pipeline area
=======================

``make synth-unit-req_pipe`` synthesizes ``jl2_req_pipe`` alone from
``syn/config.mk`` with the layout parameters (CAPACITY=32768, WAYS=4, every
other parameter at its default, so MSHRS=16) and the ABC area script, and
prints its cells, flops, area and macros. Its netlist and logs are written
to ``build/syn/unit_req_pipe``. To find where the cells go, the unit was
also synthesized once with its module boundaries kept (the flow's
``SYNTH_HIERARCHICAL=1``). Boundaries stop optimization across modules, so
that run maps to 46,973 cells against 44,276 flattened.

The cells of each module in that run, on the RTL of commit d7e4256, are
listed below with the flops of the flattened netlist and the largest cones
found in them.

============== ====== ===== ==================================================
Module         Cells  Flops Largest cones
============== ====== ===== ==================================================
jl2_replay_q   14,672 1,810 Two compares of every entry line (42 bits), one
                            against the P1 line and one against the P3 line.
                            Entry fields with their write enables. Issue
                            read of 73 bits from 16 entries
jl2_req_data   10,010 1,089 Forwarding of two 256-bit beats, byte merge,
                            AMO insert and response beat selects, each a
                            256- or 512-bit mux with its select buffers
jl2_req_pipe   5,130  963   Three reads of one bit from the 256-bit age
(own logic)                 matrix, P3 registers and line copies, tag row
                            forwarding
jl2_amo_alu    5,004  0     Two 64-bit Kogge-Stone adders (add and
                            subtract) and a 256-bit lane insert
jl2_req_decide 3,368  0     Seven copies of the 152-bit tag row, one per
                            row edit of the decision, and their priority
                            mux
jl2_req_book   3,321  612   A copy of every CLEAN pin line (8 x 42 flops)
                            and its compare against the P2 line
jl2_req_lookup 3,051  0     Victim-buffer and invalidation-queue line
                            compares
jl2_plru       2,408  410   PLRU array of 128 x 3 flops and its read mux
============== ====== ===== ==================================================

About 1,100 of the flattened cells are buffers between ports that carry
the same net, and the ports of the unit keep them: the fill data goes from
``mshr_fill_rd_data`` to ``dc_wr_data`` (512), and ``vb_data`` and
``snp_data`` carry one line (512).

The cones were cut in two steps, each measured by ``make
synth-unit-req_pipe``. None of them changes a port or the cycle in which
anything happens at one.

==== ============================================================ ==========
Step Change                                                       Cells
==== ============================================================ ==========
0    RTL of commit d7e4256                                        44,276
1    The pinned line of a CLEAN is read from the victim buffer,   39,053
     which holds it while the slot is pinned, and one compare per
     slot serves both the victim and the pin match. The P3 line
     compare of the replay queue is carried from its P1 compare,
     corrected by the line relations that the pipeline already
     has. The tag row is edited once from a way and a state. The
     replay queue picks its free slot with ``jl2_low_pick``, and
     the book no longer clears the CLEAN flag at retire
2    One adder serves the AMO add and compares. AMO results pass  37,262
     the byte merge of stores as data and strobes. Fill data
     enters the P4 beats, so the response reuses the merge beat.
     One column of the age matrix, at the P3 slot, serves the
     three age checks. Replay entries drop the two address bits
     below the word
==== ============================================================ ==========

After step 2 the unit has 4,552 flops, 5,310.8 um2 and 7 macros
(``fakeregfile_32x46``), against 4,888 flops and 6,107.1 um2 before.
Bound assertions check that each change is invisible: the carried replay
compare equals a direct one (``jl2_replay_q_chk``), a pinned victim slot is
busy and keeps the pinned line, and fill data at P4 never meets a merge,
victim data or snoop data (``jl2_req_pipe_chk``).

``make synth-layout`` on the RTL of commit b020188, which holds both steps,
mapped the layout build to 178,587 cells, 23,684 flops, 35,661.9 um2 and 57
macros, with a worst setup slack of +606.8 ps at WC and no negative slack.
The worst endpoints are still the APB read from ``s_apb_paddr`` to
``s_apb_prdata`` (depth 11). The default build was not synthesized on
that RTL.
=======
``make pnr`` records the wall-clock time and peak memory of each block run
(``/usr/bin/time``), and ``syn/report.py`` adds the CPU time and peak memory
that the flow logs for every step. The wall-clock times measured here are
no guide to another machine, because the runs got a small share of the
processors. The expected time on a machine with two free cores is derived
from the CPU time of each step instead. A step that kept more than one core
busy here is counted at half its CPU time, and every other step at its full
CPU time. Most steps were starved here and used less than one core, so the
estimate is close to the total CPU time and is an upper bound.

The measured and expected figures are listed below.

============== ========== ========== ================ ====================
Block          Wall clock CPU, steps Largest step     Two cores, expected
                          ended      memory
============== ========== ========== ================ ====================
jl2_regs       66.4 min   9.9 min    1.4 GB           10 min
jl2_fabric_if  106 min    16.6 min   0.6 GB           over 17 min
jl2_inv_queue  106 min    8.8 min    0.4 GB           over 9 min
jl2_tag_array  106 min    11.2 min   0.4 GB           over 11 min
jl2_data_ctrl  105 min    4.3 min    0.6 GB           over 4 min
============== ========== ========== ================ ====================

The wall-clock time of a stopped block runs to the moment it was stopped,
and its CPU time and memory cover only the steps that ended. The peak memory
of the whole ``jl2_regs`` run was 1.4 GB (``/usr/bin/time``). The expected times of
the stopped blocks are lower bounds.

Before the blocks were finished, the top flow was checked on a test top
holding ``jl2_regs`` alone, through synthesis and floorplan. The block
instance was mapped to the block's Liberty cell, each corner read its own
model, and the port delays of the top were given from the clock pin of the
block.

10 Line buffer area
===================

The victim line data and the snoop data slots were moved from flops into
register-file tiles. The cell counts before and after, measured by
``make synth-unit-victim_buf`` and ``make synth-unit-snoop``, are listed
below. The SNOOP_DEPTH=2 figures were measured by the same target with
``PARAMS_unit_snoop`` set to the laid-out parameters, while the flop limit
was still 1024 bits, so both slot arrays and the data head were flops.

=============================== ========== ========== ======= ======
Unit                            Cells      Cells      Flops   Macros
                                before     after      after   after
=============================== ========== ========== ======= ======
jl2_victim_buf                  32,655     11,169     1,563   12
jl2_snoop                       40,212     11,198     1,299   24
jl2_snoop, SNOOP_DEPTH=2        13,251     20,978     3,923   0
=============================== ========== ========== ======= ======

The SNOOP_DEPTH=2 figure before the change is the one of the previous layout
run.

The response queue of ``jl2_core_if`` moved from flops into two halves of
six ``fakeregfile_32x46`` tiles each. The unit's figures before and after,
as printed by ``make synth-unit-core_if``, are listed below.

============== ======= ====== ========== ======
RTL            Cells   Flops  Area (um2) Macros
============== ======= ====== ========== ======
Queue in flops 17,074  3,186  2,516.0    0
Queue in tiles 9,586   1,325  2,201.7    12
============== ======= ====== ========== ======

The area counts the tiles at their Liberty area (82.4 um2 each).
