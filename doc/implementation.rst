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
pnr       CAPACITY=32768 WAYS=4, ten units (section 7)   ``make pnr``
========= ============================================== =======================

The layout build synthesizes to about 123,000 cells, more than the flow
places and routes flat in the 24 GB of one machine. ``make pnr`` therefore
lays out each unit as a design of its own, as section 7 describes.

2 Register-file macros
======================

``jl2_sram_1r1w`` keeps arrays of up to 384 bits (``JL2_FLOP_RAM_BITS``) as
flops and builds larger ones from the ASAP7 register-file macros ``fakeregfile_128x64``,
``fakeregfile_64x64`` and ``fakeregfile_32x46``. Synthesis treats the macros
as black boxes. Their LEF and Liberty views come from the platform through
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``, and their GDS is allowed to be
empty (``GDS_ALLOW_EMPTY``). The Liberty views are characterised at the
typical corner only (``tt_1.0_25.0``, 0.7 V, 25 C), so both analysis corners
read them and the SDC corrects their slow-corner timing (section 3). The
models in ``rtl/ram/sim`` are used only in simulation.

3 Constraints
=============

One clock, ``clk``, has a period of 2778 ps (360 MHz). At a port of
``jl2_top`` every neighbour is assumed to launch and capture on flops and to
use 30% of the cycle for its own logic and wire, which leaves the design 70%
of the cycle from an input to a flop and from a flop to an output. The same
SDC serves ``jl2_top`` and every unit laid out by ``make pnr``. A port
between two units takes its maximum delay from the generated budget file
``syn/jl2_unit_budgets.sdc`` instead, as section 7.3 describes.

Input and output delays are given from the clock pin of one register of the
design (``-reference_pin``). Before clock-tree synthesis that pin has an ideal
arrival and the delays are those of the table. Afterwards they include the
insertion delay of the tree, which a neighbour's flops see too. Delays given
from the ideal clock would leave every input short of hold by the insertion
delay (57 ps at BC and 114 ps at WC in ``jl2_fabric_if``) and every output
short of it in setup.

The port budgets are listed below. Every port but ``clk`` has its own
minimum and maximum delay.

====================== ========== ==============================================
Constraint             Value      Ports
====================== ========== ==============================================
Input delay, maximum   833 ps     Inputs of ``jl2_top`` but ``clk``, and unit
                                  inputs driven from them
Input delay, maximum   generated  Unit inputs driven by another unit
Input delay, minimum   40 ps      All inputs but ``clk``
Output delay, maximum  833 ps     Outputs of ``jl2_top``, and unit outputs that
                                  drive them
Output delay, maximum  generated  Unit outputs that drive another unit
Output delay, minimum  -20 ps     Outputs of ``jl2_top``, and unit outputs that
                                  drive them, not reached from a tile
Output delay, minimum  -40 ps     Unit outputs that drive another unit, not
                                  reached from a tile
Output delay, minimum  -140 ps    Outputs reached from a register-file tile
                                  through logic alone
Driving cell           BUFx2      All inputs but ``clk``
Load                   4.0 fF     All outputs
====================== ========== ==============================================

The register-file views give a tile the typical timing at both corners: a
clock to data delay of 218 ps and a setup time of 50 ps. The platform's
``DFFHQNx1`` clock to ``QN`` is 1.41 to 1.58 times as long in the SS library
as in the TT one (1.48 at 20 ps input slew and 2.9 fF), and about 0.72 times
as long in the FF one. The SDC therefore scales the late cell delays and
setup checks of every tile by 1.5 (``set_timing_derate -late`` on the tile
Liberty cells), so a tile read is timed at 327 ps and a tile setup at 75 ps.
Early delays keep the typical view, so hold at BC is not eased. The late
factor also applies to setup at BC, where it is only pessimistic. OpenSTA
has no derate per corner, so the tile hold checks keep their typical 50 ps
in the SDC. The routed timing of a unit (``syn/pnr_timing.tcl``) takes its
WC hold figures last, with the tile hold checks scaled by 1.5 as well.

For hold, an output driven from a tile without a flop is checked at BC with
the typical 218 ps, while at the FF corner the tile can be about 61 ps
faster. Such an output therefore has 120 ps of extra hold margin, given as a
lower minimum output delay. The SDC finds these outputs itself by tracing
the fan-out of every tile output pin to the ports, so the same file serves
every unit and the top (review row T5, section 7.4).

``make tile-paths`` (``syn/tile_paths.tcl``) reports the worst tile paths of
each synthesized build with the derate and again without it, and prints the
worst of each kind in full to its log. The tile paths of the layout build
are listed below.

========================================= ============ ============ ==========
Path, check and corner                    Derated      Typical      Tile arc
========================================= ============ ============ ==========
Tile read of ``jl2_data_ctrl`` to a P4    +1,060.7 ps  +1,169.7 ps  327 / 218
beat flop of ``jl2_req_pipe``, setup WC                             ps
Victim line register to a tile read       +1,150.4 ps  +1,175.4 ps  75 / 50 ps
address of ``jl2_victim_buf``, setup WC                             setup
Fill buffer tile of ``jl2_mshr`` to a     +198.0 ps    +198.0 ps    218 ps
data tile of ``jl2_data_ctrl``, hold BC
========================================= ============ ============ ==========

In the default build the worst tile read meets setup at WC with +1,088.5 ps
(+1,197.5 ps typical), the worst tile write with +1,031.6 ps (+1,056.6 ps),
and the worst hold from a tile at BC has +211.7 ps either way. No tile path
of either build fails.

The analysis corners are listed below.

====== ================================ =============================
Corner Libraries                        Use
====== ================================ =============================
WC     RVT SS, 0.63 V, 100 C            Synthesis, setup
BC     RVT FF, 0.77 V, 0 C              Hold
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

``make synth`` with the tile derate of section 3, on the RTL of commit
1ce8413, mapped the layout build to 123,002 cells (15,198 flops,
32,264.5 um2, 105 macros) with a worst setup slack of +550.4 ps at WC, and
the default build to 156,515 cells (15,357 flops, 107,284.9 um2, 367
macros) with +567.9 ps, both without negative slack. In both the worst path
is still the APB read from ``s_apb_paddr`` to ``s_apb_prdata`` (depth 12),
which passes no tile, so the derate leaves the worst slack unchanged.

On the RTL of commit 5ba99eb, which holds every valid, credit and irq
output low in reset and moves the SC decision of ``jl2_req_decide``, the
layout build mapped to 122,744 cells (15,198 flops, 32,228.9 um2, 105
macros) with +516.5 ps and the default build to 156,045 cells (15,357
flops, 107,287.8 um2, 367 macros) with +572.2 ps, both without negative
slack and with the same worst path.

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

7.1 Units
---------

``make pnr`` lays out the layout build (32 KiB, 4 ways, every other
parameter at its default) unit by unit. ``jl2_top`` of that build
synthesizes to about 123,000 cells, and a flat layout of 60,000 cells on
ASAP7 already takes 18 GB, so the build is more than a 24 GB machine lays
out flat. The requirements allow a design past 40,000 cells to be laid out
unit by unit from one configuration and SDC. Each of the ten units
instanced by ``jl2_top`` is therefore placed and routed as a design of its
own in the stock flow, with its register-file tiles inside it. The top is
not assembled.

A unit's configuration, ``syn/jl2_<unit>/config.mk``, names the unit,
includes the shared ``syn/config.mk`` and adds the unit's own core size and
tile columns where it needs them. Every unit reads the one SDC,
``syn/jl2_top.sdc``. A unit gets the parameters that ``jl2_top`` passes it,
at the values of the layout build: those of CAPACITY=32768 and WAYS=4 that
it takes, and the defaults, which equal those of ``jl2_top``, for the rest.

The units and their own settings are listed below.

============== =================== ========================= ==========================
Unit           Parameters set      Tiles                     Own settings
============== =================== ========================= ==========================
jl2_data_ctrl  CAPACITY, WAYS      32 ``fakeregfile_128x64`` Columns of four, 25%
                                                             utilization, pins on the
                                                             top and bottom edges
jl2_mshr       CAPACITY, WAYS      12 ``fakeregfile_32x46``  .
jl2_snoop      CAPACITY, WAYS      24 ``fakeregfile_32x46``  Columns of four, 25%
                                                             utilization
jl2_victim_buf none                12 ``fakeregfile_32x46``  .
jl2_fabric_if  CAPACITY, WAYS      none                      .
jl2_inv_queue  none                none                      .
jl2_regs       CAPACITY, WAYS      none                      .
jl2_tag_array  CAPACITY, WAYS      6 ``fakeregfile_128x64``  20% utilization, core 1.5
                                                             times as tall as wide
jl2_req_pipe   CAPACITY, WAYS      7 ``fakeregfile_32x46``   .
jl2_core_if    none                12 ``fakeregfile_32x46``  .
============== =================== ========================= ==========================

``make pnr`` runs the units in the order of the table and then prints the
figures of every unit through ``syn/report.py``. ``make -jN pnr`` runs N
units at once, ``make pnr-unit-<unit>`` runs one, and ``FLOW_CORES`` sets
the threads of each run. All runs work in ``build/syn/pnr``, and the flow
redoes a step only when its inputs changed. A unit is first synthesized and
its paths from inputs to outputs are listed (section 7.3). It is then
placed, routed and timed at both corners from its extracted parasitics
(``syn/pnr_timing.tcl``).

``make pnr-report`` prints, for every unit, the step reached, the setup and
hold slack at WC and BC, the router DRC count, the core area and
utilization, the standard cells, macros and power, the outputs driven from
a tile and the paths from inputs to outputs. It fails when a unit is
missing or unfinished, misses timing or has a router DRC violation, or when
a report or a line that it reads is missing. ``make pnr`` fails likewise.

7.2 Flow settings
-----------------

Every unit is routed on M2 to M7, the layers that the platform allows, with
the platform's power grid. Synthesis uses the ABC area script, and the core
is sized for 40% utilization unless section 7.1 gives another figure. Pins
are placed one track apart, because the units with 256-bit data ports would
otherwise need a die far larger than their cells.

Timing is repaired after placement, after the clock tree and after global
route. Hold is repaired to 10 ps past zero (``HOLD_SLACK_MARGIN``), because
the routed wires differ from the global-route estimate that the last repair
sees. No setting is made against the GRT-0183 crash (a heap underflow in
the 3D maze routing of an incremental global route). It is known only from
``jl2_victim_buf`` with routing held to M5, and no unit routed on M2 to M7
has met it (section 7.5).

The tiles are placed by ``syn/tile_place.tcl``, which the flow reads in
place of its macro placer (``MACRO_PLACEMENT_TCL``), because the macro
placer gives no result for the 32 tiles of ``jl2_data_ctrl`` within about
100 minutes. Every signal pin of a tile is on its left edge, on M4. The script
stands the tiles in columns, two columns back to back (R0 and MY) with
0.5 um between them, so the pins of each column face a channel of standard
cells. The pairs are spread evenly across the core and centred in its
height. Tiles are taken in the order of their names, so the tiles of one RAM
fill one column pair where its tile count allows. A column holds three tiles
unless section 7.1 gives another count (``JL2_TILE_COLUMN``).

A tile obstructs M1 to M4 over its whole area, so wires on those layers pass
a column of tiles only at its ends. The larger cores of ``jl2_data_ctrl``,
``jl2_snoop`` and ``jl2_tag_array`` were sized with routing held to M5,
where ``jl2_data_ctrl`` at 40% had over 10,000 global-route overflows,
``jl2_snoop`` 294, and the six tiles of ``jl2_tag_array`` did not fit its
die. They were not sized again for M2 to M7.

7.3 Paths between units
-----------------------

``make synth`` times the whole ``jl2_top`` of the layout and default builds
at WC, flattened, so every path that crosses units is timed whole against
2,778 ps before placement (section 5). In ``make pnr`` each unit is timed on
its own, and at every port to another unit it gets a share of the cycle
taken from the timing of the flat top. The output delay of the driving unit
and the input delay of every unit that it drives add up to the period, so
the two unit runs on either side of a boundary together check the whole
cycle, also where a path passes a unit without a flop.

``make synth-budgets`` synthesizes the layout build with its ten units kept
as modules (``build/syn/budgets``) and times every net between two units at
WC with the tile derate (``syn/unit_boundaries.tcl``). ``syn/unit_budgets.py``
then takes the worst path through the driving pin of each net, with its
arrival A and slack S, and places the port at A × T / (T − S) in the cycle
of period T. The worst path is so stretched to the whole cycle, and every
unit along it keeps its own part of the path plus a share of the slack in
proportion to that part, also a unit that the path passes without a flop.
The point is held at least 100 ps, or half the slack where that is less,
inside both ends of the window A to A + S, so a port driven straight from a
flop, or into one, still leaves room for the wire to the pin. The driving
unit gets T minus that point as its maximum output delay and every receiving
unit the point as its maximum input delay, bit by bit. A unit port
that is also a port of ``jl2_top``, or that no timed path passes, keeps the
budget of section 3. For hold, the driving unit must keep its output for the
40 ps minimum input delay that its receivers assume, so every unit output
that drives another unit has a minimum output delay of -40 ps (-140 ps when
a tile reaches it). The result is written to ``syn/jl2_unit_budgets.sdc``,
which ``syn/jl2_top.sdc`` reads for the unit named by ``current_design``.
The file must be generated again when a unit boundary or its timing
changes.

The budgets of the layout build on the RTL of commit c210f40 give 7,897
driving bits and 9,482 receiving bits their own delays. The worst boundaries
are listed below, one row per bus, with the grant of the invalidation queue
as the last row.

============== ======================== ============== ========================= ========== ========== =========== ==========
Driving unit   Output                   Receiving unit Input                     Arrival    Slack      Output      Input
                                                                                                       delay       delay
============== ======================== ============== ========================= ========== ========== =========== ==========
jl2_mshr       ``ack_queued``           jl2_fabric_if  ``mshr_ack_queued``       1,056.7 ps +834.3 ps  1,267.7 ps  1,510.3 ps
jl2_fabric_if  ``mshr_ack_sent``        jl2_mshr       ``ack_sent``              1,292.7 ps +834.3 ps  930.4 ps    1,847.6 ps
jl2_mshr       ``retire_idx``           jl2_req_pipe   ``mshr_retire_idx``       100.6 ps   +834.3 ps  2,577.4 ps  200.6 ps
jl2_req_pipe   ``mshr_tgt_park_valid``  jl2_mshr       ``tgt_park_valid``        470.6 ps   +834.3 ps  2,105.4 ps  672.6 ps
jl2_mshr       ``ack_valid``            jl2_fabric_if  ``mshr_ack_valid``        1,039.4 ps +862.8 ps  1,270.3 ps  1,507.7 ps
jl2_core_if    ``creq_next_valid``      jl2_req_pipe   ``core_creq_next_valid``  1,331.7 ps +877.5 ps  831.4 ps    1,946.6 ps
jl2_mshr       ``inst_idx``             jl2_req_pipe   ``mshr_inst_idx``         94.1 ps    +896.5 ps  2,583.9 ps  194.1 ps
jl2_mshr       ``inst_prim_op``         jl2_req_pipe   ``mshr_inst_prim_op``     442.1 ps   +896.5 ps  2,125.2 ps  652.8 ps
jl2_mshr       ``inst_prim_valid``      jl2_req_pipe   ``mshr_inst_prim_valid``  492.6 ps   +912.4 ps  2,044.5 ps  733.5 ps
jl2_mshr       ``inst_prim_size64``     jl2_req_pipe   ``mshr_inst_prim_size64`` 479.9 ps   +912.6 ps  2,063.3 ps  714.7 ps
jl2_core_if    ``creq_valid``           jl2_req_pipe   ``core_creq_valid``       1,305.6 ps +933.9 ps  811.2 ps    1,966.8 ps
jl2_mshr       ``inst_valid``           jl2_req_pipe   ``mshr_inst_valid``       454.1 ps   +940.1 ps  2,091.6 ps  686.4 ps
jl2_req_pipe   ``mshr_inst_done_valid`` jl2_mshr       ``inst_done_valid``       332.9 ps   +941.4 ps  2,274.5 ps  503.5 ps
jl2_req_pipe   ``iq_apply_grant``       jl2_inv_queue  ``iq_apply_grant``        1,616.7 ps +986.7 ps  274.6 ps    2,503.4 ps
============== ======================== ============== ========================= ========== ========== =========== ==========

``jl2_req_pipe`` decides the grant of the invalidation queue
(``iq_apply_grant``) in the cycle that its inputs from ``jl2_mshr``,
``jl2_core_if`` and ``jl2_data_ctrl`` arrive. Its budgets leave
``jl2_req_pipe`` 2,503.4 ps and ``jl2_inv_queue`` 274.6 ps for the few gates
into its flops.

Paths from a unit input to a unit output without a flop are found on the
synthesized netlist of every unit by ``syn/comb_paths.tcl`` (OpenSTA, fan-out
of every input traced to the outputs) and written to ``jl2_comb_paths.rpt``
beside the flow's reports, with their slack against the budgets of both
ports. The paths of the layout build are listed below, one row per output
bus, with every input bus that reaches it. The delay is the longest logic
delay at WC from the input port. The paths from ``rst_n`` to the valid,
credit and irq outputs come from the runs of section 7.5, on this release's
RTL (commit 12d4a9e). The other paths were measured by the synthesis step of
``make pnr-unit-<unit>`` on the RTL of commit 5a065fd and, for
``jl2_req_pipe`` and ``jl2_core_if``, on that of commit ee65a8f, and were
not measured again on this release's RTL.

============== ======================== ============================================ ==========
Unit           Output                   Inputs                                       Delay
============== ======================== ============================================ ==========
jl2_mshr       ``ack_line``             ``alloc_idx``, ``tgt_park_idx``,             739.4 ps
                                        ``tgt_park_valid``, ``tgt_park_join``,
                                        ``alloc_valid``, ``tgt_done_idx``,
                                        ``tgt_done_valid``, ``inst_done_idx``,
                                        ``inst_done_valid``
jl2_mshr       ``ack_queued``           ``alloc_idx``, ``tgt_park_idx``,             676.1 ps
                                        ``tgt_park_join``, ``alloc_valid``,
                                        ``tgt_park_valid``, ``tgt_done_valid``,
                                        ``tgt_done_idx``, ``inst_done_idx``,
                                        ``inst_done_valid``, ``iq_line_flat``,
                                        ``iq_valid_vec``
jl2_mshr       ``ack_txn``              ``alloc_idx``, ``tgt_park_idx``,             679.5 ps
                                        ``tgt_park_valid``, ``tgt_park_join``,
                                        ``alloc_valid``, ``tgt_done_idx``,
                                        ``tgt_done_valid``, ``inst_done_idx``,
                                        ``inst_done_valid``
jl2_mshr       ``ack_valid``            ``alloc_idx``, ``alloc_valid``,              570.5 ps
                                        ``tgt_park_valid``, ``tgt_park_idx``,
                                        ``tgt_park_join``, ``tgt_done_idx``,
                                        ``tgt_done_valid``, ``inst_done_idx``,
                                        ``inst_done_valid``
jl2_mshr       ``lk_drain``             ``lk_line``                                  470.8 ps
jl2_mshr       ``lk_hit``               ``lk_line``                                  519.1 ps
jl2_mshr       ``lk_idx``               ``lk_line``                                  496.9 ps
jl2_mshr       ``req_line``             ``alloc_valid``, ``alloc_line``              387.6 ps
jl2_mshr       ``req_op``               ``alloc_valid``, ``alloc_kind``              373.1 ps
jl2_mshr       ``req_queued``           ``alloc_valid``, ``iq_line_flat``,           386.1 ps
                                        ``iq_valid_vec``
jl2_mshr       ``req_retain``           ``alloc_valid``, ``alloc_kind``              370.4 ps
jl2_mshr       ``req_txn``              ``alloc_valid``, ``alloc_idx``               386.1 ps
jl2_mshr       ``req_valid``            ``alloc_valid``                              380.0 ps
jl2_mshr       ``rsv_ways``             ``rsv_set``                                  550.8 ps
jl2_snoop      ``iq_push_valid``        ``tag_snp_rd_row``, ``iq_line_flat``,        404.0 ps
                                        ``iq_valid_vec``, ``tag_wr_row``,
                                        ``tag_wr_set``, ``tag_wr_en``, ``iq_full``
jl2_snoop      ``tag_snp_rd_en``        ``snp_in_valid``                             257.4 ps
jl2_snoop      ``tag_snp_rd_set``       ``snp_in_valid``, ``snp_in_line``            276.1 ps
jl2_snoop      ``vb_snp_idx``           ``vb_line_flat``, ``vb_valid_vec``,          409.0 ps
                                        ``vb_state_flat``
jl2_snoop      ``vb_snp_valid``         ``vb_line_flat``, ``vb_state_flat``,         455.1 ps
                                        ``vb_valid_vec``, ``iq_line_flat``,
                                        ``tag_snp_rd_row``, ``iq_valid_vec``,
                                        ``vb_data_vld_vec``
jl2_fabric_if  ``m_dat_valid``          ``rst_n``                                    195.9 ps
jl2_fabric_if  ``m_req_valid``          ``rst_n``                                    195.9 ps
jl2_fabric_if  ``m_rsp_valid``          ``rst_n``                                    195.9 ps
jl2_fabric_if  ``mshr_ack_blocked``     ``mshr_ack_queued``, ``mshr_ack_valid``      66.3 ps
jl2_fabric_if  ``mshr_ack_sent``        ``mshr_ack_valid``, ``mshr_ack_queued``,     113.0 ps
                                        ``snp_rsp_valid``
jl2_fabric_if  ``mshr_req_blocked``     ``mshr_req_queued``, ``mshr_req_valid``      68.4 ps
jl2_fabric_if  ``mshr_req_sent``        ``vb_req_line``, ``iq_line_flat``,           440.4 ps
                                        ``iq_valid_vec``, ``mshr_req_valid``,
                                        ``mshr_req_queued``, ``vb_req_valid``
jl2_fabric_if  ``snp_dat_sent``         ``vb_dat_line``, ``iq_line_flat``,           461.3 ps
                                        ``iq_valid_vec``, ``snp_dat_valid``,
                                        ``vb_dat_valid``
jl2_fabric_if  ``snp_rsp_sent``         ``mshr_ack_valid``, ``mshr_ack_queued``,     238.2 ps
                                        ``snp_rsp_valid``
jl2_fabric_if  ``vb_dat_sent``          ``vb_dat_line``, ``iq_line_flat``,           493.2 ps
                                        ``iq_valid_vec``, ``snp_dat_valid``,
                                        ``vb_dat_valid``
jl2_fabric_if  ``vb_req_blocked``       ``vb_req_line``, ``iq_line_flat``,           332.1 ps
                                        ``iq_valid_vec``, ``vb_req_valid``
jl2_fabric_if  ``vb_req_sent``          ``vb_req_line``, ``iq_line_flat``,           425.9 ps
                                        ``iq_valid_vec``, ``mshr_req_valid``,
                                        ``vb_req_valid``, ``mshr_req_queued``
jl2_fabric_if  ``s_dat_crd``            ``rst_n``                                    190.5 ps
jl2_fabric_if  ``s_rsp_crd``            ``rst_n``                                    190.5 ps
jl2_fabric_if  ``s_snp_crd``            ``rst_n``                                    190.5 ps
jl2_inv_queue  ``iq_apply_urgent``      ``fence_wait``, ``msg_wait``                 115.4 ps
jl2_regs       ``irq``                  ``rst_n``                                    96.1 ps
jl2_regs       ``s_apb_prdata``         ``s_apb_paddr``, ``rst_n``,                  367.5 ps
                                        ``s_apb_penable``, ``s_apb_psel``,
                                        ``victim_busy``, ``mshr_busy``,
                                        ``snoop_busy``, ``outstanding``,
                                        ``iq_count``, ``s_apb_pwrite``,
                                        ``cfg_node_id``, ``init_done``
jl2_regs       ``s_apb_pready``         ``rst_n``                                    41.8 ps
jl2_regs       ``s_apb_pslverr``        ``s_apb_paddr``, ``rst_n``,                  294.0 ps
                                        ``s_apb_penable``, ``s_apb_psel``
jl2_req_pipe   ``core_rsp2_data``       ``dc_rd_data0``, ``dc_rd_data1``             217.0 ps
jl2_req_pipe   ``core_rsp_data``        ``dc_rd_data0``, ``dc_rd_data1``             248.2 ps
jl2_req_pipe   ``dc_wr_data``           ``mshr_fill_rd_data``                        41.5 ps
jl2_req_pipe   ``iq_apply_grant``       ``mshr_inst_prim_op``, ``core_rsp_free``,    1,133.2 ps
                                        ``mshr_drain_vec``, ``mshr_free_vec``,
                                        ``dc_wb_hold``, ``mshr_inst_prim_size64``,
                                        ``vb_free_vec``, ``mshr_inst_prim_valid``,
                                        ``mshr_inst_valid``, ``mshr_inst_kind``,
                                        ``core_creq_next_op``, ``snp_op_valid``,
                                        ``core_creq_op``, ``core_creq_next_size``,
                                        ``mshr_inst_aged``, ``core_creq_size``,
                                        ``core_creq_next_valid``,
                                        ``core_creq_valid``, ``iq_apply_valid``,
                                        ``iq_apply_urgent``
jl2_req_pipe   ``iq_drop_line``         ``iq_line_flat``, ``iq_valid_vec``           538.1 ps
jl2_req_pipe   ``iq_drop_valid``        ``iq_line_flat``, ``iq_valid_vec``           488.4 ps
jl2_req_pipe   ``mshr_inst_grant``      ``dc_wb_hold``, ``mshr_inst_prim_op``,       386.7 ps
                                        ``core_rsp_free``,
                                        ``mshr_inst_prim_size64``,
                                        ``mshr_inst_prim_valid``,
                                        ``mshr_inst_kind``, ``snp_op_valid``,
                                        ``mshr_inst_valid``, ``mshr_inst_aged``
jl2_req_pipe   ``mshr_tgt_park_valid``  ``mshr_retire_idx``, ``mshr_retire_valid``   301.6 ps
jl2_req_pipe   ``snp_data``             ``dc_rd_data0``, ``dc_rd_data1``             162.0 ps
jl2_req_pipe   ``snp_op_grant``         ``dc_wb_hold``, ``mshr_inst_prim_op``,       451.4 ps
                                        ``core_rsp_free``,
                                        ``mshr_inst_prim_size64``,
                                        ``mshr_inst_prim_valid``,
                                        ``mshr_inst_kind``, ``mshr_inst_valid``,
                                        ``snp_op_valid``, ``mshr_inst_aged``
jl2_req_pipe   ``vb_alloc_valid``       ``iq_line_flat``, ``iq_valid_vec``           476.3 ps
jl2_req_pipe   ``vb_data``              ``dc_rd_data0``, ``dc_rd_data1``             207.8 ps
jl2_core_if    ``creq_addr``            ``s_core_req_addr``                          145.0 ps
jl2_core_if    ``creq_amo``             ``s_core_req_amo``                           88.4 ps
jl2_core_if    ``creq_id``              ``s_core_req_id``                            57.8 ps
jl2_core_if    ``creq_next_addr``       ``s_core_req_addr``                          259.4 ps
jl2_core_if    ``creq_next_amo``        ``s_core_req_amo``                           149.2 ps
jl2_core_if    ``creq_next_id``         ``s_core_req_id``                            144.8 ps
jl2_core_if    ``creq_next_op``         ``s_core_req_op``                            163.8 ps
jl2_core_if    ``creq_next_size``       ``s_core_req_size``                          163.0 ps
jl2_core_if    ``creq_next_valid``      ``s_core_req_wstrb``, ``s_core_req_size``,   457.1 ps
                                        ``s_core_req_addr``, ``s_core_req_op``,
                                        ``s_core_req_amo``, ``rst_n``,
                                        ``s_core_req_valid``
jl2_core_if    ``creq_next_wdata``      ``s_core_req_wdata``                         144.8 ps
jl2_core_if    ``creq_next_wstrb``      ``s_core_req_op``, ``s_core_req_addr``,      399.7 ps
                                        ``s_core_req_size``, ``s_core_req_wstrb``
jl2_core_if    ``creq_op``              ``s_core_req_op``                            129.9 ps
jl2_core_if    ``creq_size``            ``s_core_req_size``                          93.0 ps
jl2_core_if    ``creq_valid``           ``s_core_req_wstrb``, ``s_core_req_size``,   387.7 ps
                                        ``rst_n``, ``s_core_req_addr``,
                                        ``s_core_req_op``, ``s_core_req_valid``,
                                        ``s_core_req_amo``
jl2_core_if    ``creq_wdata``           ``s_core_req_wdata``                         88.0 ps
jl2_core_if    ``creq_wstrb``           ``s_core_req_op``, ``s_core_req_addr``,      379.9 ps
                                        ``s_core_req_size``, ``s_core_req_wstrb``
jl2_core_if    ``m_core_inv_valid``     ``rst_n``                                    142.4 ps
jl2_core_if    ``s_core_req_ready``     ``rst_n``                                    85.7 ps
jl2_core_if    ``s_core_rsp_valid``     ``rst_n``                                    132.9 ps
============== ======================== ============================================ ==========

``jl2_data_ctrl``, ``jl2_victim_buf`` and ``jl2_tag_array`` have no such
path.


7.4 Register-file outputs
-------------------------

The register-file Liberty views are typical (section 2), so an output that a
tile drives through logic alone is hold-checked at BC with the typical tile
delay. Such outputs are not registered. A flop on the read data of
``jl2_data_ctrl`` would add a cycle to the load hit, which is at its
5-cycle limit. Instead every such output is hold-checked with 120 ps of
extra margin, which covers the tile's corner spread (section 3). The SDC
finds the outputs itself, and ``syn/comb_paths.tcl`` and
``syn/pnr_timing.tcl`` list them for every unit. They are listed below, as
found on the synthesized units.

============== ============================================== ==========================
Unit           Outputs                                        Logic after the tile
============== ============================================== ==========================
jl2_data_ctrl  ``rd_data0[255:0]``, ``rd_data1[255:0]``       Row, bank-pair and
                                                              write-forward selects
jl2_mshr       ``fill_rd_data[511:0]``                        None
jl2_tag_array  ``core_rd_row[151:0]``, ``snp_rd_row[151:0]``  None
============== ============================================== ==========================

``jl2_req_pipe`` passes tile data of other units on in the same cycle
(``dc_rd_data0`` and ``dc_rd_data1`` to ``core_rsp_data``,
``core_rsp2_data``, ``vb_data`` and ``snp_data``, ``mshr_fill_rd_data`` to
``dc_wr_data``). Those inputs keep the 40 ps minimum delay of a flop, which
is earlier than any tile output, so their hold checks are conservative. In
``make synth`` the outputs of ``jl2_top`` that a tile reaches through logic
get the same margin.

The margin is part of the minimum output delay, so a routed unit that meets
hold at BC meets it (section 7.5).

7.5 Results
-----------

The units were laid out by ``make pnr-unit-<unit>`` on the RTL and budgets
of this release with the SDC of commit 8d75494, up to three at a time, and
each was read by ``syn/report.py pnr`` as it ended. The figures and the
state of every unit are in the README. ``jl2_victim_buf``, ``jl2_fabric_if``,
``jl2_inv_queue`` and ``jl2_regs`` meet setup and hold at both corners with
no router DRC violation. ``jl2_req_pipe`` is routed with no violation and
misses setup at WC by 102.3 ps on the tile read data that it passes from
``dc_rd_data1`` to ``snp_data`` without a flop. The other units have no
routed result with this SDC.

7.6 Run time and memory
-----------------------

``make pnr-unit-<unit>`` records the wall-clock time and peak memory of each
flow run (``/usr/bin/time``), and ``syn/report.py`` adds the CPU time and
peak memory that the flow logs for every step. Detailed route is the step
that sets the memory: about 15 GB in ``jl2_data_ctrl`` within its first
pass, 13.3 GB in ``jl2_req_pipe``, 7.9 GB in ``jl2_mshr`` and ``jl2_snoop``
and 5.3 GB in ``jl2_victim_buf``. On a 24 GB machine ``jl2_data_ctrl`` must
run alone, and ``jl2_req_pipe`` beside small units only. ``jl2_req_pipe``
took 144.4 min with three threads.

8 MSHR file area
================

``make synth-unit-mshr`` synthesizes ``jl2_mshr`` alone with the layout
parameters (CAPACITY=32768, WAYS=4, MSHRS=16) from ``syn/config.mk`` and the
ABC area script, and prints its cells, flops, area and macros. An earlier
count of 68,423 cells for 16 MSHRs was measured while the RAM wrapper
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
