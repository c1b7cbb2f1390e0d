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
installs what is missing and then runs `make lint`, `make test`, `make elab`
and `make mutants`. The test command is `make test`, which prints one closing
line "N passed, N failed".

| Target | What it does | Where it runs |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on five builds (default, small, large, layout, formal) | CI |
| `make test` | Builds nine testbench configurations with Verilator and runs every listed test on fixed seeds, with assertions on | CI |
| `make elab` | Yosys reads the design and fails on latches, logic loops, undriven or multiply driven nets | CI |
| `make mutants` | Applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy and runs its test, failing when a row differs from its recorded result | CI |
| `make regress` | Long random seeds of every `dv/tests/*_long.list` | outside CI |
| `make model` | Murphi protocol and pipeline models with rumur | outside CI |
| `make formal` | SymbiYosys proofs of the four properties on two caches of two sets, two ways and two MSHRs | outside CI |
| `make eqy` | eqy equivalence proofs of the mutant rows listed in `dv/formal/eqy/rows.list`, after a planted control that must be found different | outside CI |
| `make miter` | Reset-convergence proofs of mutant rows on `jl2_top` of the formal build (`dv/formal/miter/rows.list`) | outside CI |
| `make formal-book` | k-induction and PDR proof of the MSHR book invariant that makes mutant row 23 unobservable | outside CI |
| `make coverage` | Line, branch and functional coverage over the `make test` lists | outside CI |
| `make synth` | OpenROAD flow synthesis and OpenSTA timing at the slow corner, default and layout builds (`make synth-paths` groups the worst paths by unit) | outside CI |
| `make pnr` | Placement and routing of the 32 KiB, 4-way build unit by unit (see below); `make pnr-report` prints the step each unit reached | outside CI |
| `make gls` | Reset and read tests of the synthesized layout netlist from unknown state in Icarus | outside CI |

`make pnr` lays out the 32 KiB, 4-way build (CAPACITY=32768, WAYS=4) with
the register-file macros, from the same flow configuration (`syn/config.mk`)
and SDC (`syn/jl2_top.sdc`) as `make synth`. That build synthesizes to about
185,000 cells, past what the flow lays out whole on one machine, so each of
the ten units instanced by `jl2_top` is laid out as its own top, with its
RAM macros inside it. `jl2_mshr` and `jl2_req_pipe` run with MSHRS=4 and
`jl2_snoop` with SNOOP_DEPTH=2, the smallest tested sizes, to stay near
40,000 cells. `doc/implementation.rst` section 7 gives the partition.

## Measured results

This is release 1.0. Every target below is the requirement's figure. The
misses are listed under known issues.

The performance figures below were measured by `make test`, by the test
named in each row.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Load hit, first beat after acceptance | at most 5 cycles | 5 cycles | `load_hit_latency` |
| Sequential 64-byte read misses, 80-cycle home | at least 11 bytes per cycle | 11.25 bytes per cycle | `miss_bw` |
| Hit rate (loads, full stores, 8-byte stores, stores to E) | one access per cycle | 1.000 per cycle each | `hit_rate` |
| Snoop answered after acceptance, all MSHRs busy | at most 20 cycles | 9 (16 MSHRs), 8 (4), 9 (32) | `snoop_bound` on one, small, large |

The timing figures were measured by `make synth` at the slow corner (WC)
against 2,778 ps, before placement. The default build ran on the RTL of
commit fbc8660. The layout build was run again with `make synth-layout` on
the RTL of this release, which adds the reset of the inbound message fields
of `jl2_fabric_in`, the shared free-entry pick of `jl2_req_decide` and the
removal of the LR hold count from `jl2_req_book`.

| Build | RTL | Cells | Flops | Macros | Worst setup slack | TNS |
|---|---|---|---|---|---|---|
| default (256 KiB, 8 ways) | fbc8660 | 214,897 | 24,186 | 319 | +551.6 ps | 0 |
| layout (32 KiB, 4 ways) | fbc8660 | 181,459 | 24,027 | 57 | +558.4 ps | 0 |
| layout (32 KiB, 4 ways) | this release | 181,546 | 24,020 | 57 | +505.7 ps | 0 |

The worst paths of both builds are the combinational APB read from
`s_apb_paddr` to `s_apb_prdata`. The worst path from a register is the P3
valid flag to the data-bank write address, +1,071.9 ps in the default build
(`make synth-paths`).

The layout units reached the steps below (RTL of commit 35d1fae), as
printed by `syn/report.py`, the script of `make pnr-report`. Three units are
routed with no DRC violation and meet setup and hold at both corners. The
others have no sign-off figure (slack after routing at both corners, power,
router DRC count).

| Unit | Last step done | Setup slack WC / BC | Hold slack WC / BC | Power WC | DRC |
|---|---|---|---|---|---|
| `jl2_inv_queue` | GDS | +802.1 / +966.8 ps | +67.1 / +50.9 ps | 0.463 mW | 0 |
| `jl2_tag_array` (6 macros) | GDS | +1,474.5 / +1,577.8 ps | +40.8 / +8.9 ps | 12.500 mW | 0 |
| `jl2_fabric_if` | GDS | +232.9 / +695.4 ps | +27.2 / +32.0 ps | 2.310 mW | 0 |
| `jl2_mshr` (MSHRS=4) | clock tree | -0.004 ps | +43.5 ps | | |
| `jl2_req_pipe` (MSHRS=4) | floorplan | -78.8 ps | -2.8 ps | | |
| `jl2_data_ctrl` | floorplan | +646.6 ps | +18.3 ps | | |
| `jl2_snoop`, `jl2_victim_buf`, `jl2_core_if`, `jl2_regs` | synthesis | | | | |

Other runs, each with its target:

| Run | Result |
|---|---|
| `make test` | 221 tests on nine builds, 220 passed, 1 failed (`tiny/rand_2c +IQ_LOAD`, listed in `dv/tests/known_failures.txt`), in `.ci/run` on a clean clone of aa86204 |
| `make model` | four rumur runs pass with no error and no deadlock: protocol at three caches and two lines with two open transactions (4,418,602 states), one line, a pair, and the pipeline (2,941,384 states) |
| `make formal` | "no message for a queued line" proved by k-induction (depth 6); single ownership and dirty data once bounded to depth 23, the MSHR retire bound to depth 34 (induction undecided, abc pdr without result in 1,200 s); five harness invariants hold to depth 22 |
| `make formal-book`, `make miter` | mutant row 23 proved unobservable by an invariant of the MSHR book (k-induction depth 12 and abc pdr both pass), row 24 proved by reset convergence (all 880 registers equal two cycles after reset); both on the formal build only |
| `make coverage` (one, two, small, tiny; RTL of 35d1fae) | 99.1% of RTL lines, 97.8% of branches, 126 of 132 cover bins; the lines not reached and their reasons are in `doc/verification.rst` |
| `make regress` (rand and maint lists) | 117 runs passed, 0 failed: 105 long seeds of the random multi-cache tests over six builds and 12 long maintenance runs, on the builds of a clean clone of f87da75; the fence list was not run |
| further random seeds | 120 seeds not in any list (rand_4c 301 to 340 on four and 301 to 320 on sets64; rand_2c 301 to 320 on small, sets4k and tiny; 3,000 operations each) run by `dv/tb/run_tests.sh`, the runner of `make test`, on the RTL of fbc8660: 120 passed; of `fence_long.list` only its two lines on build two ran (10,000 iterations each, passed) |
| `make eqy` | the planted control is found different; the earlier results for rows 24 and 26 were false passes of eqy's sat strategy and are withdrawn (the target now uses the sby strategy); row 26 differs in four of five builds |
| `make gls` | reset and read tests pass on the layout netlist of this release's RTL (reset: every control output known, 18 of 18 register reads right; read: 8 misses, 8 stores, 32 beats compared); each test failed on broken copies of the netlist (a response data bit tied, a read flop tied, resets removed) |
| `make mutants` | 66 deliberate test bugs: 56 killed, 4 survive (26, 47, 92, 96), 2 proved equivalent (23, 24), 4 lost their lines (3, 14, 39, 40); the 60 live rows ran in `.ci/run` of aa86204, each as recorded |

## Known issues

- `make pnr` has completed three of ten units (`jl2_inv_queue`,
  `jl2_tag_array` and `jl2_fabric_if`, all met; `jl2_fabric_if` on the RTL
  before its queue match moved into `jl2_iq_match` and before its inbound
  fields were reset). `jl2_mshr` reached the clock tree, two units the
  floorplan, and four units were synthesized only, because the runs shared
  an overloaded machine. This is the second layout attempt. Routing, DRC,
  power and sign-off slack of the other seven units are not measured.
- Paths that cross units are timed only as two halves, each within its port
  budget, because the layout is done unit by unit. `jl2_mshr` misses setup
  by 0.004 ps after the clock tree at `ack_line[32]`, because output delays
  are given from the ideal clock.
- `jl2_req_pipe` is laid out at 41,483 cells, slightly past 40,000, and is
  not split further.
- The default build has not been synthesized on this release's RTL (last
  run on fbc8660); the layout build has. The broken-netlist runs of
  `make gls` used the netlists of 2ad5991 and fbc8660.
- The two RAM write-address selects (tag walk and data bank write row),
  which drive 40 and 64 tiles, are left for the flow to buffer after
  placement.
- SymbiYosys proves one of the four properties. Single ownership, dirty data
  once and the retire bound end as bounded checks (depths 23, 23, 34) after
  the second attempt, because their inductions need invariants over the
  request pipeline and MSHR phases that the harness does not name. "Dirty
  data once" has no bound SVA in Verilator.
- Mutant 26 (the PLRU clearing walk counts down, so only the first and last
  sets are cleared) survives. No test checks a victim choice against an
  uncleared PLRU row, and it is not known whether any port can show it.
- Mutant 47 survives, because it only lets a hit that meets a CLEAN's
  install op in the same cycle be answered before the Writeback data
  leaves, which the interface specification allows (section 6.3).
- Mutant 92 (row 91's change, killed by `maint_pinned_miss` and
  `maint_pinned_install`) survives `maint_pinned`, where the tag pin holds
  the request.
- Mutant 96 (every install beats a waiting snoop op) survives
  `large/snoop_bound` at 14 cycles against the limit of 20, so no row
  shows the snoop bound check failing. `fence_mp` has no killed row of its
  own either (row 31 is killed by `fence_snoop`).
- Mutants 23 and 24 are proved equivalent only with the formal build's
  parameters, because the other builds are too large for `make formal-book`
  and `make miter`.
- `make eqy` proved rows 24 and 26 "equivalent" in the last release. Those
  were false passes of eqy's sat strategy, which passes any partition that
  holds a register. The target now uses the sby strategy and first checks a
  planted difference, and the earlier claims are withdrawn.
- In mutant rows 90, 91, 94, 95 and 97 a bound checker stops the run before
  the test's own check, so those checks were seen failing only with
  `+verilator+error+limit+1000`.
- `fence_snoop` kills mutant 31 through the order of the line-loss notice
  and a load that finds its line still queued. With the mutant no load
  returned stale data, because the apply still won the pipeline slot. The
  test does not require a queued entry at a FENCE on IQ_DEPTH 1, because
  there the single entry fills the queue and is promoted.
- `tiny/rand_2c +IQ_LOAD` peaks at 2 queue entries (a listed known
  failure), because the tiny build holds only four lines.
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
- `make regress` was last run without `fence_long.list`; of that list only
  the two lines of build two ran. `ram_tiles` on large and sets4k runs only
  in `make regress`, and the PLRU tiles are checked only by `way_plru` on
  one set.
- Coverage was measured on four of the nine builds, on RTL before this
  release's last changes.
- An LR merged behind another request's miss gets no CompAck hold, so its
  SC can fail when another cache writes the line (specified behaviour).
- The three-cache, two-line Murphi run allows at most two open
  transactions, and the protocol and pipeline runs take longer than five
  minutes on a loaded machine (520 s and 746 s of CPU time).
- The reference model merges byte-masked stores exactly only on lines that a
  single cache writes, so the random multi-cache test uses whole-word strobes
  on shared lines. Its stale-read allowance for a queued invalidation is
  1024 cycles, a testbench bound.
- `s_core_req_ready` and `s_core_rsp_valid` are gated by `rst_n` so that they
  are low in the first reset cycle, because no synchronously reset register
  is low in that cycle.
- `jl2_req_pipe.v` is 1,335 lines, most of them ports and instance
  wiring. `jl2_replay_q.v` still picks its free slot with a loop of its own
  rather than `jl2_low_pick`.
- `.ci/run` on a clean clone of aa86204 took 2,235 s on an idle 8-core
  machine: `make lint` 43 s, `make test` 824 s, `make elab` 27 s and
  `make mutants` 1,341 s. Lint, test and elab take about 15 minutes against
  an aim of ten, because the nine testbench builds need about 4,100 s of
  compiling from a clean clone.
