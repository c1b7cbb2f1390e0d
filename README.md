# Jinju-L2

Jinju-L2 is a private, non-blocking, MOESI-coherent L2 cache for one core of a
many-core RISC-V die. The core's L1 and load-store unit sit above it on a
valid/ready request port, and a directory home node sits below it on four
credited fabric channels. It is written in Verilog-2005 for ASAP7 at 360 MHz
on one clock.

```
   core (L1 / LSU)                          APB   irq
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
```

## Features

- 256 KiB, 8 ways, 64-byte lines by default; capacity 64 KiB to 1 MiB, 4 to 16
  ways, 4 to 32 MSHRs, invalidation queue 0 to 8 entries, set by parameters.
- MOESI states. A snoop-read of an M line leaves it O and supplies the data
  without a memory write. Only eviction, CLEAN and INVAL write a line back.
- Six-stage request pipeline with one 32-byte hit access per cycle, replay
  queue, tree pseudo-LRU, coalescing data write buffer, 64-bit AMO ALU and one
  LR reservation.
- 16 MSHRs with secondary-miss merging and store-after-ReadShared upgrade, each
  allocated with its way and victim slot reserved.
- 8-entry victim buffer that answers snoops for lines in transit, Writeback as
  a data pull after WbAck.
- Snoop engine on a duplicate snoop tag copy, with an 8-entry snoop queue and
  an early-acknowledge invalidation queue with fence marks.
- Four credited fabric channels (request, snoop, response, data) in six links.
- Line-loss notice port to the L1, APB register block with error capture and
  an interrupt, C register header in `include/jl2_regs.h`.

The specification is in `doc/interface.rst` (ports, messages, registers,
ordering rules) and `doc/architecture.rst` (the design). The review results
are in `doc/design_review.rst`, the verification plan and its results in
`doc/verification.rst`, and the synthesis and layout flow in
`doc/implementation.rst`.

## Make targets

The targets below are run from the repository root. CI runs `.ci/run`, which
installs what is missing and then runs `make lint`, `make test`,
`make elab` and `make mutants`. The test command is `make test`, which
prints one closing line "N passed, N failed". `make mutants` prints one
line per row of its table and a count line of its own.

| Target | What it does | Where it runs |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on five builds (default, small, large, layout, formal) | CI |
| `make test` | Builds ten L2 testbench configurations (nine L2 builds and the system build `hnsys` over the RTL home node), the home's four testbench builds and its two unit tests with Verilator, and runs every listed test on fixed seeds, with assertions on | CI |
| `make elab` | Yosys reads the design and fails on latches, logic loops, undriven or multiply driven nets | CI |
| `make mutants` | Writes every deliberate test bug of `dv/mutants/mutants.tsv` into one copy of the RTL, where `+MUTANT=<id>` selects the row at run time, builds the copy once per configuration and runs each row's test, failing when a row differs from its recorded result | CI |
| `make regress` | Long random seeds of every `dv/tests/*_long.list` | outside CI |
| `make model` | Murphi protocol and pipeline models with rumur, each run within five minutes, and the home node models of `model/hn_model.mk` when present | outside CI |
| `make formal` | SymbiYosys proofs of the four properties on two caches of two sets, two ways and two MSHRs, then BMC from reset, covers and home rules (`make formal-<job>` runs one job of `dv/formal/jl2_fv.sby`) | outside CI |
| `make eqy` | eqy equivalence proofs of the mutant rows listed in `dv/formal/eqy/rows.list`, after a planted control that must be found different | outside CI |
| `make miter` | Reset-convergence proofs of mutant rows on `jl2_top` of the formal build (`dv/formal/miter/rows.list`) | outside CI |
| `make formal-book` | k-induction and PDR proof of the MSHR book invariant of `jl2_req_book` | outside CI |
| `make coverage` | Line, branch and functional coverage over the `make test` lists | outside CI |
| `make synth` | OpenROAD flow synthesis and OpenSTA timing at the slow corner, default and layout builds (`make synth-paths` groups the worst paths by unit, `make tile-paths` lists the register-file tile paths with and without their slow-corner derate, `make synth-unit-<unit>` synthesizes one unit of the layout build alone) | outside CI |
| `make synth-budgets` | Synthesizes the layout build with its units kept, times the nets between units and writes the unit port budgets `syn/jl2_unit_budgets.sdc` | outside CI |
| `make pnr` | Placement and routing of the 32 KiB, 4-way build unit by unit: each of the ten units instanced by `jl2_top` laid out as a design of its own (see below); `make pnr-report` prints the figures of every unit | outside CI |
| `make gls` | Reset and read tests of the synthesized layout netlist from unknown state in Icarus | outside CI |

`make pnr` lays out the 32 KiB, 4-way build (CAPACITY=32768, WAYS=4, every
other parameter at its default) unit by unit. At about 123,000 cells the
build is more than a 24 GB machine lays out flat, and the requirements allow
a design past 40,000 cells to be laid out unit by unit from one
configuration and SDC. Each of the ten units instanced by `jl2_top` is
therefore placed and routed as a design of its own in the stock flow, at the
parameters that `jl2_top` passes it, with its register-file macros, every
routing layer of the platform and its own core size (`syn/jl2_<unit>/config.mk`,
which includes `syn/config.mk`). Every unit reads the one SDC
(`syn/jl2_top.sdc`). At every port between two units it takes the maximum
delay from `syn/jl2_unit_budgets.sdc`, which `make synth-budgets` generates
so that the output delay of the driving unit and the input delay of every
unit it drives add up to one cycle. The two unit runs of a boundary
therefore together check the whole path across it. For hold, a unit output
that drives another unit is held for the receiver's 40 ps minimum input
delay. Ports of `jl2_top` keep
fixed budgets of 833 ps. The register-file tiles have typical Liberty views
only, and the SDC scales their late delays and setup checks by 1.5 for the
slow corner. Paths between units are also timed whole by `make synth` of
the full top. `doc/implementation.rst` section 7 describes the flow and
lists the paths that run from a unit input to a unit output without a flop.

## Measured results

This is release 1.2, whose L2 and home RTL is that of commit 5ba99eb.
Every target below is the requirement's figure. The misses are listed
under known issues. A result measured on an older RTL names that RTL and
says that it was not run again on this release's.

The performance figures below were measured by the tests of `make test`
named in each row, run by `.ci/run` on the tree of 5ba99eb.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Load hit, first beat after acceptance | at most 5 cycles | 5 cycles | `load_hit_latency` |
| Sequential 64-byte read misses, 80-cycle home | at least 11 bytes per cycle | 11.25 bytes per cycle | `miss_bw` |
| Hit rate (loads, full stores, 8-byte stores, stores to E) | one access per cycle | 1.000 per cycle each | `hit_rate` |
| Snoop answered after acceptance, all MSHRs busy | at most 20 cycles | 9 (16 MSHRs), 8 (4), 9 (32) | `snoop_bound` on one, small, large |
| The same, fills returned back to back under a snoop burst | at most 20 cycles | 9 (16 MSHRs), 9 (32) | `snoop_bound +FILL_STORM` on one, large |
| The same, Upgrade grants and fills released together under a snoop burst | at most 20 cycles | 9 (32 MSHRs, 320 snoops, 128 installs) | `snoop_bound +UPGRADE_STORM` on large |

The line and beat buffers of the victim buffer, the snoop engine and the
core response queue are register-file tiles. Each unit of the layout build
(CAPACITY=32768, WAYS=4, every other parameter at its default) was
synthesized alone by `make synth-unit-<unit>` on the RTL of release 1.1,
with the figures below. `jl2_req_pipe` and `jl2_core_if` differ in this
release's RTL and were not synthesized alone on it. The cells before are
those of the RTL of commit d7e4256 for `jl2_req_pipe`, `jl2_mshr` and
`jl2_victim_buf`, and of release 1.0 for the others, and
`doc/implementation.rst` sections 8 to 10 describe the changes.

| Unit | Cells before | Cells after | Flops after | Macros after |
|---|---|---|---|---|
| `jl2_req_pipe` | 44,276 | 37,262 | 4,552 | 7 |
| `jl2_mshr` | 25,398 | 20,357 | 2,192 | 12 |
| `jl2_snoop` | 40,212 | 11,198 | 1,299 | 24 |
| `jl2_victim_buf` | 32,655 | 11,169 | 1,563 | 12 |
| `jl2_core_if` | 17,074 | 9,586 | 1,325 | 12 |
| `jl2_data_ctrl` | 30,400 | unchanged | | 32 |

The timing figures were measured by `make synth` at the slow corner (WC)
against 2,778 ps, before placement. The rows of 5ba99eb are this release's
RTL, and the others are kept for comparison.

| Build | RTL | Cells | Flops | Macros | Area | Worst setup slack | TNS |
|---|---|---|---|---|---|---|---|
| layout (32 KiB, 4 ways) | 5ba99eb, tiles derated at WC | 122,744 | 15,198 | 105 | 32,228.9 um2 | +516.5 ps | 0 |
| layout (32 KiB, 4 ways) | 1ce8413, tiles derated at WC | 123,002 | 15,198 | 105 | 32,264.5 um2 | +550.4 ps | 0 |
| layout (32 KiB, 4 ways) | 5b38002 | 122,873 | 15,193 | 105 | 32,163.0 um2 | +512.3 ps | 0 |
| layout (32 KiB, 4 ways) | c4caed6 | 181,546 | 24,020 | 57 | | +505.7 ps | 0 |
| default (256 KiB, 8 ways) | 5ba99eb, tiles derated at WC | 156,045 | 15,357 | 367 | 107,287.8 um2 | +572.2 ps | 0 |
| default (256 KiB, 8 ways) | 1ce8413, tiles derated at WC | 156,515 | 15,357 | 367 | 107,284.9 um2 | +567.9 ps | 0 |
| default (256 KiB, 8 ways) | 5b38002 | 156,204 | 15,352 | 367 | 107,205.3 um2 | +523.5 ps | 0 |
| default (256 KiB, 8 ways) | fbc8660 | 214,897 | 24,186 | 319 | | +551.6 ps | 0 |

The worst path of both builds is the combinational APB read from
`s_apb_paddr` to `s_apb_prdata`.

`make pnr` was run unit by unit (`make pnr-unit-<unit>`, up to three units
at a time with two or three threads each) on the RTL and budgets of this
release and the SDC of commit 8d75494, in which a unit output that drives
another unit holds for the receiver's 40 ps minimum input delay and the WC
hold figures scale the tile hold checks by 1.5. Each unit was read by
`syn/report.py pnr` as it ended. Four units are routed with no router DRC
violation and meet setup and hold at WC and BC. `jl2_req_pipe` is routed
with no DRC violation but misses setup at WC by 102.3 ps (TNS -474.7 ps) on
the path from `dc_rd_data1[33]` to `snp_data[289]`, which passes it without
a flop. Detailed route of `jl2_tag_array` and `jl2_core_if` was ended by the
machine running out of memory, `jl2_mshr` and `jl2_snoop` were stopped
unfinished, and `jl2_data_ctrl` was stopped in its first pass of detailed
route at 14.9 GB, so `make pnr-report` fails. The run time of
`jl2_victim_buf` counts only the run resumed at detailed route.

| Unit | State | Setup slack WC / BC | Hold slack WC / BC | Core area, utilization | Cells | Macros | Power WC |
|---|---|---|---|---|---|---|---|
| `jl2_data_ctrl` | detailed route unfinished | | | | | | |
| `jl2_mshr` | detailed route unfinished | | | | | | |
| `jl2_snoop` | placement unfinished | | | | | | |
| `jl2_victim_buf` | routed, 0 DRC | +11.3 ps / +87.1 ps | +10.1 ps / +9.4 ps | 6,799.3 um2, 44.1% | 15,485 | 12 | 27.0 mW |
| `jl2_fabric_if` | routed, 0 DRC | +84.5 ps / +166.4 ps | +28.2 ps / +24.8 ps | 2,299.4 um2, 48.7% | 9,078 | 0 | 2.15 mW |
| `jl2_inv_queue` | routed, 0 DRC | +38.3 ps / +142.9 ps | +69.1 ps / +25.4 ps | 1,056.8 um2, 45.1% | 3,899 | 0 | 0.469 mW |
| `jl2_regs` | routed, 0 DRC | +485.9 ps / +622.2 ps | +89.8 ps / +49.1 ps | 208.6 um2, 48.9% | 950 | 0 | 0.068 mW |
| `jl2_tag_array` | detailed route unfinished | +32.0 ps at WC after global route | | | | | |
| `jl2_req_pipe` | routed, 0 DRC, setup missed at WC | -102.3 ps / +19.9 ps | +22.1 ps / +8.9 ps | 13,807.2 um2, 43.8% | 43,960 | 7 | 20.5 mW |
| `jl2_core_if` | detailed route unfinished | +47.8 ps at WC after global route | | | | | |

Other runs, each with its target:

| Run | Result |
|---|---|
| `make test` | 344 runs on the tree of 5ba99eb, run by `.ci/run` on a clean clone under `taskset -c 0,1`: 343 passed, 1 failed (`tiny/rand_2c +IQ_LOAD`, listed). The L2's ten builds gave 253 passed and the listed failure, among them the 15 system runs of `hnsys`, the home's testbench 84 passed and its unit tests 6 passed, in 1,777 s. On the tree of 05fe3a5, which has this release's RTL and adds `clean_pin_victim`, the same run gave 351 runs, 351 passed (L2 259, home testbench 86, home unit tests 6), in 1,370 s |
| `make model` (`HN_MODEL_THREADS=2`) | the five home node runs and four rumur runs pass with no error and no deadlock, each on two threads and within five minutes: `protocol_line` (3 caches, 1 line, 3 open at once, 72,964 states, 6 s), `protocol_pair` (2 caches, 2 lines, 2 open, 324,993 states, 33 s), `protocol_three` (3 caches, 2 lines, 1 open, 2 queue entries, 1,127,695 states, 202 s) and `pipeline` (1 replay slot, 187,520 states, 75 s). Every protocol run has split acknowledgements, store at grant and the fence model on. `protocol_three` leaves out two or more transactions open at once, and `pipeline` a second core request in the replay queue. The home node figures are in `doc/hn/models.rst` |
| `make formal` (each job run alone with `make formal-<job>`, at most three at once) | RTL of ee65a8f, not run on this release's RTL. "No message for a queued line" proved by k-induction at depth 6 (`queued_step`, 132 s, base case in `all_bmc`). Single ownership, dirty data once and the MSHR retire bound are not proved, only bounded at depth 27 from reset (`open_bmc`, abc bmc3, time-out at 3,600 s). The harness invariants and home rules are bounded at depth 25 from reset (`all_bmc`, every assertion and invariant, abc bmc3, time-out at 3,600 s), and the home rules alone at depth 18 (`home_bmc`, time-out at 540 s). Seven of the nine covers are reached, and the M grant to cache 1 and the memory write are not reached in 31 steps (`reach`, time-out at 3,600 s). `make formal-sim` passes ten seeds. The induction and pdr jobs of the four properties, `open_pdr`, `base_bmc` and the step jobs of the three open properties were not run |
| bound SVA | each of the four properties runs as a bound assertion in `make test`, and each was seen failing on a broken copy of the RTL of 63a90af, listed in `doc/verification.rst` section 6. The broken copies were not made again on this release's RTL |
| `make formal-book` | RTL of b020188, not run on this release's RTL: the MSHR book invariant of `jl2_req_book` passes k-induction (depth 12) and abc pdr |
| `make miter` | mutant row 153 proved by reset convergence on the tree of f7985b6, which has this release's RTL (all 1,361 registers equal two cycles after reset, 827 s of solver time, `dv/formal/miter/run.sh 153`), formal build only, and its control line told apart. Row 153 carries the fault of lost row 24 |
| `make coverage` (one, two, four, small, tiny, iq1; `COV_CONFIGS`) | L2 RTL of ee65a8f, not run on this release's RTL, with one, two and four run on the tree of bbbed11 and small, tiny and iq1 on that of 7835e48: 99.0% of RTL lines (2,263 of 2,287), 98.2% of branches (886 of 902), 127 of 132 covergroup bins, from the data of `make coverage COV_CONFIGS=<build>` for each build merged by `verilator_coverage` and `dv/coverage/report.py --target 90`. Each build alone reached 95.6% to 97.2% of lines and 92.5% to 94.5% of branches. 195 of 196 runs passed, and the other is the listed known failure `tiny/rand_2c +IQ_LOAD`. The system build hnsys is left out, and the builds not measured and the bins not reached are listed under known issues. `err_upg_lost` raises and checks UPG_LOST, and it fails on a copy whose `jl2_mshr_entry.v` line 302 ignores the lost flag. Commands, reasons and exclusions in `doc/verification.rst` section 11.2 |
| `make regress` (rand, maint and fence lists) | RTL of bbbed11, not run on this release's RTL. Of the 38 runs left without a result on 75c7e38 (`REGRESS_LIST`, `REGRESS_JOBS=3`), the nine `+IQ_LOAD` runs of iq1, sets4k and sets64 passed, 0 failed, and the other 29 (21 fence runs at 10,000 iterations, the `+IQ_LOAD` runs of two and tiny) were not run, because their builds and runs did not fit in the time on the shared host. Of the other 144 runs, the 30 `rand_long` runs of iq1 (101 to 105), sets4k (101 to 120) and sets64 (101 to 105) passed, 0 failed, and the remaining 114 were not run on this RTL. On the RTL of 75c7e38 those 144 all passed. See `doc/verification.rst` section 11.4 |
| `make eqy` | tree of 26c902f, not run on this release's RTL: the planted control is found different, and row 26 differs in four of five builds (`dv/formal/eqy/run.sh 26`). `dv/formal/eqy/rows.list` holds no row. The target uses eqy's sby strategy, because the sat strategy passes every partition that holds a register (`doc/verification.rst` section 11.5) |
| `make gls` | reset and read tests passed on the layout netlist of the RTL of 5ba99eb (`make synth-layout` then `make gls`, 122,744 cells). The read test compares 32 beats of 8 lines, 8 requests and 8 CompAcks, with no wrong beat. The reset test finds no control output high or unknown in any reset cycle and no unknown control output in 2,265 cycles, and reads 18 registers right |
| `make miter-plru` | mutant row 26 proved unobservable on `jl2_plru` alone by abc pdr at 4 sets of 4 ways, 8 of 8 and 16 of 4, under an assumption argued in `doc/verification.rst` and not proved. The 128-set layout size was undecided at the abc pdr time-out after 8,402 s (`MITER_TIMEOUT=8400 dv/formal/miter/plru.sh 128:4`), its control failing as expected |
| `make mutants` | 82 deliberate test bugs. `.ci/run` on a clean clone of 5ba99eb under `taskset -c 0,1` ran the 81 rows of that time in 864 s with every row as recorded: 69 killed, 3 survived (26, 47 and 156, listed below), 1 equivalent (153, proved by `make miter`) and 8 lost and not run (3, 11, 14, 23, 24, 39, 40, 97). No line does the job of lost rows 11 and 23, row 153 carries the fault of row 24, and rows 156 to 160 put the faults of lost rows 3, 14, 39, 40 and 97 on the lines that do their jobs. Row 141 is killed by the directed test `tiny/park_reissue_order`. Row 161, added afterwards, is killed by `one/clean_pin_victim`, run on its own by `dv/mutants/run.sh 161` and in `.ci/run` on a clean clone of 05fe3a5 (667 s for the whole table, 70 killed and every other row as recorded). On a clean clone of 858e2a4, which has this release's RTL, `make mutants` under `taskset -c 0,1` took 1,009 s of wall time and 1,702 s of processor time from an empty compiler cache. The earlier runs are listed in `doc/verification.rst` section 11.5 |

## Known issues

- `make pnr` is not finished on this release's RTL, budgets and SDC, after
  two attempts. `jl2_victim_buf`, `jl2_fabric_if`, `jl2_inv_queue` and
  `jl2_regs` meet timing at both corners with no DRC violation.
  `jl2_req_pipe` is routed but misses setup at WC by 102.3 ps (best figure,
  TNS -474.7 ps) on the tile read data it passes from `dc_rd_data1` to
  `snp_data` without a flop, where both of its port budgets come from the
  worst arrival at each port. Detailed route of `jl2_data_ctrl` needs about
  15 GB (peak of `jl2_req_pipe` 13.3 GB) and did not finish beside other
  units on a 24 GB machine. `jl2_mshr`,
  `jl2_snoop`, `jl2_tag_array` and `jl2_core_if` have no routed result
  with the minimum output delay of 40 ps between units. Each must be run
  alone or in pairs that fit the memory. The unit results show the whole
  design meets 360 MHz only once every unit meets its budgets. A path that
  passes a unit without a flop is budgeted from the worst arrival at each
  of its ports, which is pessimistic where the worst path into the input
  is not the one that reaches the output. Nets of constant value between
  units keep the fixed budgets of 833 ps.
- SymbiYosys proves one of the four properties on the RTL of ee65a8f (no
  message for a queued line, k-induction at depth 6), and `make formal` was
  not run on this release's RTL. Single ownership, dirty data once and the
  MSHR retire bound are only bounded, with no failure to depth 27 from
  reset, and `make formal` fails. Their induction was not run, because the
  invariants it lacks (valid encodings of the MSHR, victim and snoop
  entries, the inbound queues of `jl2_fabric_in` against the home's phases,
  the lookup and pipeline stages against the books, and the retire counter
  against the MSHR phases) are not yet written. Within 31 steps the covers
  reach no M grant to cache 1 and no memory write, and dirty snoop data
  appears first at step 27, one step past the bound of `open_bmc`, so the
  bounded runs check very little traffic of dirty lines. The retire bound
  counts 133 cycles, so its bounded result checks nothing beyond the
  counter. Every smtbmc run slows down sharply past step 20 (`home_bmc`
  reached 18 steps in 540 s), which is why the deep jobs use abc bmc3.
- The pipeline run of `make model` has one replay slot, because with two
  it took 431 s, past the five-minute limit of a model run. It leaves out a
  second core request while one is parked or in P1 to P3, so the LOAD,
  STORE, LOAD case of review row M2 is checked only by the directed test
  `model_store_between_loads`.
- The Murphi run at three caches and two lines (`protocol_three` of
  `make model`) has every feature on but allows one open transaction at a
  time. At two, with the features split over two runs (split
  acknowledgements with store at grant, and the fence model alone),
  neither finished within five minutes. The first, run by hand as
  `doc/verification.rst` section 5 describes, had 5.2 million states and
  0.35 million queued after 1,592 s (522 s of CPU time) when it was
  stopped.
  Two or more transactions open at once are checked with three caches on
  one line (`protocol_line`) and with two caches on two lines
  (`protocol_pair`), but not with three caches on two lines.
- `jl2_dirty_chk` waits at most 4,096 cycles with both outbound credits
  free for the handoff of dirty data, a testbench bound.
- The T2 and T4 cases are each reached at one timing per sweep of their
  tests (`tile_wb_both_beats`: a held fill released one cycle before the
  stores, T2 count 8 on build one; `tile_snoop_slots`: offset 3, T4 count
  2). Both tests fail when their count is 0, so a change of pipeline
  latency fails them rather than letting them pass unexercised, and both
  run on build one only.
- Mutant 26 (the PLRU clearing walk counts down) survives
  `plru_reset_victim`, because an install writes every tree bit on its
  way's path. `make miter-plru` proves it unobservable on `jl2_plru` at up
  to 16 sets, assuming that every valid, eligible way at a victim choice
  has been installed since reset. That assumption follows from the tag
  clearing walk and the install logic, but is not proved, and the proof at
  the layout build's 128 sets did not finish. `make miter` cannot prove the
  row, because the PLRU rows of the two copies differ until written.
- Mutant 47 survives, because it only lets a hit that meets a CLEAN's
  install op in the same cycle be answered before the Writeback data
  leaves, which the interface specification allows (section 6.3).
- Mutant 153 is proved equivalent only with the formal build's parameters,
  because the other builds are too large for `make miter`.
- Mutant 156 (the wrap compare of `jl2_rr_pick` inverted) survives. The
  compare is used only while no entry is pending, so the mutant parks an
  idle picker of the MSHR file or the victim buffer on entry 0 instead of
  moving it on, and changes which of several pending entries is served
  first after an idle cycle. The interface specification leaves that order
  free (sections 5.5 and 8), and the run at the ports changes, so the row
  can be neither killed by a test of the specification nor proved
  equivalent.
- Three mutant rows survive (26, 47 and 156), one more than the two waived
  survivors that the requirements allow in a block's mutant table. Rows 47
  and 156 change only orders that the interface specification leaves free.
  Row 26 has the proof of `make miter-plru` on `jl2_plru` alone, at up to 16
  sets and under the unproved assumption above, and no test.
- In mutant rows 90, 91, 94, 95 and 160 a bound checker stops the run before
  the test's own check, so those checks were seen failing only with
  `+verilator+error+limit+1000`.
- `fence_snoop` kills mutant 31 through the order of the line-loss notice
  and a load that finds its line still queued. With the mutant no load
  returned stale data, because the apply still won the pipeline slot.
- `tiny/rand_2c +IQ_LOAD` reaches its target of 3 queued lines only on
  some random paths, because the tiny build holds only four lines (listed
  in `dv/tests/known_failures.txt`). With the same RTL, seed 1 peaked at 2
  entries and failed on the test program of commit 0258735, and peaks at 3 and
  passes since `clean_pin_victim` was added, because a new test moves the
  random path of the others. The `+IQ_LOAD` mode makes no partial stores.
- `review_upgrade_owner_evict` (review row M3) has failed only with a
  testbench home that grants E to an O requester, never on lost dirty
  data, because the cache keeps M for an Upgrade from O on every path
  tried. `review_upgrade_way` (review row R8) has not been run against a
  broken copy.
- `fence_mp_nofence` cannot show reordering at IQ_DEPTH 1, because a single
  entry fills the queue and is promoted above core requests.
- The interface specification (section 7.1) does not say whether a partly
  filled invalidation queue should drain sooner than a single entry. The
  design promotes only on a full queue, a waiting FENCE, a waiting message
  or 64 cycles of age, and the tests assume nothing else.
- `make coverage` was measured on six of the nine builds (one, two,
  four, small, tiny and iq1) on the RTL of ee65a8f, not on this release's.
  The builds large, sets64 and sets4k were not measured, and the cover
  properties c_hold, c_hold_push and c_both_beats_merge were not reached.
  In every build with two or more caches the covergroups read the sampled
  variables of cache 0 whichever cache samples (Verilator 5.052), so only
  the 96 of 132 bins of build one are sound.
- `make regress` was not run on this release's RTL. Of the 38 regression
  runs left unfinished on the RTL of 75c7e38, only the nine `+IQ_LOAD`
  runs of iq1, sets4k and sets64 were run on the RTL of bbbed11. The 21
  fence runs at 10,000 iterations and the `+IQ_LOAD` runs of two and tiny
  have no result on either. Of the other 144 runs, 30 random runs of iq1,
  sets4k and sets64 passed on bbbed11 and 114 were last run on the RTL of
  75c7e38 (see measured results).
- An LR merged behind another request's miss gets no CompAck hold, so its
  SC can fail when another cache writes the line (specified behaviour).
- The reference model is stricter than the interface specification (section
  8) when an SC or LR of another line is accepted between an LR and its SC.
  The model takes the reservation from the last LR in acceptance order and
  clears it at every SC, so an SC that succeeds after an LR of line A that
  waits for its miss and an SC of line B in the same set, performed first
  as requests to different lines may be, is reported as a success without a
  reservation. The specification allows either outcome there. No listed
  test makes that sequence. A probe test outside the suite did, on builds
  one, two and tiny.
- The reference model allows a stale read only while the reading cache
  holds a queued invalidation for the line and until a FENCE accepted in
  that window has responded. Without `+IQ_LOAD` no stale read is allowed
  in any run, so only the loaded-queue mode exercises the window.
- Every valid, ready, credit and irq output of both blocks is gated by
  `rst_n` so that it is low in the first reset cycle, because no
  synchronously reset register is low in that cycle. The gate makes a path
  from the `rst_n` input to each of those outputs, listed among the unit
  paths without a flop (`doc/implementation.rst` section 7.3).
- The reset tests make no core or fabric access in the first cycle after a
  reset ends. The core driver presents its first request in the second
  cycle, and the first credit of the home model arrives in the third. The
  APB read that completes in that cycle is not checked for its value, no
  APB write is made in or just after a reset, and the walk timing
  (`s_core_req_ready` in cycle SETS + 2) is taken from the design by the
  driver rather than checked against the specification. An output is
  tested in the first cycle of a reset only when it was high in the cycle
  before, which over ten seeds happened for `m_core_inv_valid` at 1 to 4
  of 160 resets per build.
- The layout flow extracts one set of wire parasitics, so WC and BC use the
  same wire resistance and capacitance.
- Small arrays of the small and formal builds (two rows) map to tiles under
  the flop limit of 384 bits, where flops would be smaller. Those builds
  are simulated and proved only.
- `.ci/run` takes 45 to 80 minutes on two processors, well over the aim of
  ten minutes. On a clean clone of 3252bdc with an empty HOME under
  `taskset -c 0,1`, with layout runs on the other six processors and the
  machine short of memory, it passed in 4,896 s (lint 28 s, test 3,233 s
  with 345 passed and the listed failure, elab 31 s, mutants 1,604 s with
  every row as recorded). The same run on 5ba99eb with a lighter load took
  2,674 s, and on 05fe3a5, with the other processors almost idle, 2,067 s
  (lint 13 s, test 1,370 s, elab 14 s, mutants 667 s). Compiling is most
  of the time (`doc/verification.rst` section 10.3).

## Home node

The repository holds a second block, the directory home node with a snoop
filter (`jl2_hn_top`, prefix `jl2_hn_`). It sits below the Jinju-L2 caches
on the mesh, serves the requests of one address slice with the L2's message
set, lists the holders of each line in an inclusive snoop filter, snoops
only the listed caches and reads and writes memory through an AXI4 manager.
It has its own documents, file lists, testbench and make targets, and
builds and tests without the L2 RTL. Only the system test of `make test`
runs L2 instances over it.

| Document | Contents |
|---|---|
| `doc/hn/interface.rst` | Parameters, ports, messages, transaction table, ordering, errors, registers and cycle budgets |
| `doc/hn/architecture.rst` | Units, pipeline H0 to H3, trackers and buffers |
| `doc/hn/design_review.rst` | Review rows H1 to H12 and HM1 to HM4, each with its fix and test |
| `doc/hn/models.rst` | Murphi models of the protocol and pipeline, and what they leave out |
| `doc/hn/verification.rst` | Testbench, reference model, test lists and results |
| `include/jl2_hn_regs.h` | C register header |

The RTL is listed in `rtl/hn/jl2_hn_rtl.f` (synthesis) and
`rtl/hn/jl2_hn_sim.f` (with the SRAM and register-file models). The home's
targets are below. `make lint`, `make test` and `make elab` run the first
four of them in CI beside the L2's.

| Target | What it does | Where it runs |
|---|---|---|
| `make hn-lint` | Verilator `-Wall` and slang on five builds (default, small, middle, large, layout) | CI |
| `make hn-elab` | Yosys on the same five builds, failing on latches, loops, undriven or multiply driven nets | CI |
| `make hn-unit` | Unit tests of `jl2_hn_req_q` and `jl2_hn_tracker`, three seeds each | CI |
| `make hn-tb` | The home's testbench on four builds: directed, review, error, Murphi counterexample, random and budget tests | CI |
| `make hn-model` | Murphi protocol and pipeline models of the home (also run by `make model`) | outside CI |
| `make hn-synth` | OpenROAD flow synthesis and OpenSTA timing at the slow corner, default and layout builds | outside CI |

The system test is the L2 testbench build `hnsys` (four `jl2_top`
instances over the RTL home, `dv/tests/hn_system.list`), part of
`make test`.

### Home node results

The home's figures below were measured on this release's RTL of
`rtl/hn/` unless a row names another, each by the target named.

| Run | Result |
|---|---|
| `make hn-tb` | 84 runs on four builds (default, small, middle, large), run by `make test` of `.ci/run` on the tree of 5ba99eb: 84 passed, 0 failed. `reset_outputs_low` checks every valid, ready and credit output, `s_apb_pready` and `irq` in every reset cycle under traffic, the first included. Each review row H1 to H12, each Murphi counterexample (P1 to P4) and each error type has its test, named in `doc/hn/design_review.rst`. Nine one-rule breaks of copies of the RTL were each failed by their own test at the ports (`doc/hn/verification.rst` section 6.3) |
| `make hn-unit` | `jl2_hn_req_q` and `jl2_hn_tracker` on seeds 1 to 3: 6 passed |
| `make hn-model` | five rumur runs pass with no error and no deadlock, each within five minutes on two threads (909,830 to 1,928,048 states, `doc/hn/models.rst`) |
| `make test` (build `hnsys`) | four caches over the RTL home: `rand_4c` (reset under traffic, about 1,750 loads checked per seed, back-invalidations, UpgradeGrants and WbAcks all seen) and `fence_mp` (2,000 iterations) on seeds 1 and 2, and eleven directed system tests, 15 passed |
| `make hn-synth` | slow corner against 2,778 ps, before placement, on the RTL of 5ba99eb: default build 124,511 cells, 13,995 flops, 40 macros (16 SRAM, 24 register file), 62,222.5 um2, worst setup slack +249.3 ps; layout build (NCACHES=4, SF_ENTRIES=1024, SF_WAYS=4, TRACKERS=8) 81,695 cells, 13,817 flops, 4 SRAM macros, 17,595.2 um2, +521.7 ps, both with TNS 0. The worst path of both runs from the `s_dat` inputs to `m_axi_rready`. On the home RTL of eef189a, without the reset gate of the outputs: 123,534 cells, +264.6 ps and 81,963 cells, +470.6 ps |

The cycle budgets of the home were measured by `make hn-tb` (list
`dv/hn/tests/budget.list`, default build).

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Request rate | one request into H0 per cycle across banks | 32 ARs on 32 consecutive cycles | `budget_req_rate` |
| Request to AR | at most 6 cycles | 6 cycles on all 8 reads | `budget_ar_latency` |
| Grant latency | first grant beat at most 3 cycles after the last data beat and answer | 3 cycles on every grant, also after a sharer 60 cycles late | `budget_grant_latency`, `review_h11` |
| Snoop rate | one snoop per cycle | 63 snoops in 63 cycles, 64 in 64 across eight trackers | `budget_snoop_rate` |
| Read bandwidth, 32 trackers, four caches, 80-cycle memory | at least 18 bytes per cycle | 20.05 before the snoop filter fills, 20.04 with one back-invalidation per read | `budget_read_bw` |

### Home node known issues

- The reservation bound of `review_h3` (21 cycles from the CompAck that
  frees a resource to the holder's first message) is the testbench's own,
  because the specification gives no bound in cycles. It is the pipeline
  model's hold limit of 16 plus the timing of sections 13.5 and 13.6 of the
  specification, and the RTL took at most 12 cycles. With the reservation
  broken, only `review_h3` fails at the ports. Eleven other runs fail only
  through the bound checker.
- `review_h3` builds tracker and way contention only. A shortage of
  back-invalidation entries, and an older request that evicts the
  holder's line while it waits, are reached only by random traffic and
  `model_p3`.
- The broken copies of the home were run on the small and default builds
  only, not on middle and large.
- A copy of the home that takes a CompAck before its tracker has sent the
  grant (the sent-grant term removed from the CompAck match) fails no test
  and no assertion. The caches of the testbench never send a CompAck that
  early, so no test reaches the case. A CompAck from the wrong cache is
  caught only by `err_compack_repeat` and `review_h5`, and a requester kept
  listed after a read error only by `review_h4`.
- The worst path of `make hn-synth` runs from the `s_dat` inputs to
  `m_axi_rready` without a flop. It meets the clock, but the home's port
  budgets for a layout are not yet set.
- A ReadUnique that finds an owner waits for every SnpInv answer before
  its memory read is sent, and the write channel carries one burst at a
  time. Both cost bandwidth only, and the read bandwidth target is met.
- In the system test, `fence_mp` does not see a home that grants E to a
  ReadShared beside sharers without an owner, because its shared reads
  always meet an owner. `rand_4c` catches it. `snoop_bound` does not run
  on the system build.
- The reset check of the system test fails a request open for more than
  2,000 cycles at a reset under traffic, so a message lost in the last
  2,000 cycles before a reset is not seen.
- The home's reset tests drive every mesh and AXI input low while `rst_n`
  is low, so inputs ignored in reset are tested only at power-up. No mesh
  access is made in the first cycle after a reset under traffic
  (`err_no_credit` makes one after a quiet reset), the STATUS read that
  completes in that cycle is not checked for its value, and no assertion
  checks that ARVALID, AWVALID and WVALID stay low in that cycle.
