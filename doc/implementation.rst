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
pnr       CAPACITY=32768 WAYS=4 MSHRS=4 IQ_DEPTH=0       ``make pnr``
          VICTIMS=2 SNOOP_DEPTH=2 PADDR_WIDTH=32
========= ============================================== =======================

The layout build synthesizes to about 229,000 cells, which is more than the
flow places and routes within the run time and memory of one machine.
``make pnr`` therefore lays out the same capacity and ways with the queues
at their smallest tested sizes, and it maps that netlist with the ABC area
script to shorten synthesis. Timing is repaired by the flow after placement.

2 Register-file macros
======================

``jl2_sram_1r1w`` keeps arrays of up to 1024 bits (``JL2_FLOP_RAM_BITS``) as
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
cycle for its own logic and wire. The SDC has no timing exception.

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
on the RTL of commit 2ad5991, which registers the P3 address in one copy per
consumer group.

============================ ================ ================
Figure                       default          layout
============================ ================ ================
Cells                        215,842          184,536
Flops                        24,168           24,009
Area                         111,276.1 um2    36,248.3 um2
Macros                       319              57
Worst setup slack, WC        +629.6 ps        +593.7 ps
Total negative slack, WC     0 ps             0 ps
============================ ================ ================

Both builds meet the clock before placement. In both, the worst endpoints
are the combinational APB read path from ``s_apb_paddr`` to ``s_apb_prdata``
(depth 8 to 11), which has 1112 ps between the two external delays. The
macro counts include the MSHR fill buffers, which are register-file tiles
since the flop limit of ``jl2_sram_1r1w`` is 1024 bits, and in the default
build the PLRU array (4 tiles).

The RTL before the P3 address copies (commit 35d1fae) missed the clock in
the default build by 1740.2 ps (TNS -10,750,445 ps). All 3000 worst
endpoints of that build started at ``p3_addr_reg[7]`` to ``[10]`` in
``jl2_req_pipe``, a flop output with 258 loads and 2160 ps of delay before
any buffer. The layout build of that RTL met the clock with +572.9 ps.

``make pnr`` has not yet completed a run, so the layout figures (slack at
both corners, core area, utilization, power and router DRC count) are not
yet measured.

6 Gate-level reset check
========================

``make gls`` simulates the synthesized layout netlist in Icarus with the
platform cell models (``*RVT*.v`` and ``empty.v``) and the register-file
models of ``rtl/ram/sim``. Every flop and macro starts at X, the inputs sit
at their idle values and ``rst_n`` is held low for 8 cycles. The check
passes when, after the first reset edge, every valid, ready and credit
output, ``s_apb_pready`` and ``irq`` are low during reset, when all twelve
control outputs stay known for 2000 cycles after reset, and when
``s_core_req_ready`` rises and inbound credits are returned.

The check passed on the layout netlist of the RTL before the request
pipeline split and has not been rerun on the current RTL. ``s_core_req_ready``
rose 128 cycles after reset, at the end of the tag walk, and inbound credits
were returned in 32 cycles. The check has not yet been seen to fail on a deliberately broken
netlist, and no top-level test of ``dv/`` has been run on the netlist.
