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
| `make coverage` | Line, branch and functional coverage over the `make test` lists | outside CI |
| `make synth` | OpenROAD flow synthesis and OpenSTA timing at the slow corner, default and layout builds | outside CI |
| `make pnr` | Placement and routing of the 32 KiB, 4-way build (see below) | outside CI |
| `make gls` | Reset of the synthesized layout netlist from unknown state in Icarus | outside CI |

`make pnr` runs a 32 KiB, 4-way build (CAPACITY=32768, WAYS=4) with the
register-file macros, from the same flow configuration (`syn/config.mk`) and
SDC (`syn/jl2_top.sdc`) as `make synth`. Because that build synthesizes to
228,617 cells, `make pnr` also sets MSHRS=4, IQ_DEPTH=0, VICTIMS=2,
SNOOP_DEPTH=2 and PADDR_WIDTH=32 (109,874 cells), as described in
`doc/implementation.rst`.

## Measured results

The performance figures below were measured by `make test`, by the test
named in each row.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Load hit, first beat after acceptance | at most 5 cycles | 5 cycles | `load_hit_latency` |
| Sequential 64-byte read misses, 80-cycle home | at least 11 bytes per cycle | 11.25 bytes per cycle | `miss_bw` |
| Hit rate (loads, full stores, 8-byte stores, stores to E) | one access per cycle | 1.000 per cycle each | `hit_rate` |
| Snoop answered after acceptance, all MSHRs busy | at most 20 cycles | 9 (16 MSHRs), 8 (4), 9 (32) | `snoop_bound` on one, small, large |

The timing figures were measured by `make synth` at the slow corner (WC)
against 2,778 ps, before placement, on the RTL before the request pipeline,
snoop and fabric splits of this release. The split RTL has not been
synthesized.

| Build | Cells | Flops | Macros | Worst setup slack | TNS |
|---|---|---|---|---|---|
| default (256 KiB, 8 ways) | 280,102 | 36,280 | 303 | -1,760.3 ps | -10,891,942 ps |
| layout (32 KiB, 4 ways) | 228,617 | 32,582 | 45 | +681.8 ps | 0 |

Every failing endpoint of the default build starts at `p3_addr_reg[10:7]` of
the request pipeline, which drives the write address of every tag tile
through eight cells. With the flow's `repair_design` buffering (run by hand,
not part of `make synth`) the same netlist times at +571.0 ps.

Other runs, each with its target:

| Run | Result |
|---|---|
| `make test` | 189 tests on nine builds, 182 passed, 7 failed, all 7 listed in `dv/tests/known_failures.txt`; 11 minutes 13 seconds on 8 cores |
| `make model` | four rumur runs pass with no error and no deadlock: protocol at three caches and two lines with two open transactions (4,418,602 states), one line, a pair, and the pipeline (2,941,384 states) |
| `make formal` | "no message for a queued line" proved by k-induction; single ownership, dirty data once and the MSHR retire bound bounded to depths 20, 23 and 28 |
| `make coverage` (one and small builds, earlier RTL) | 95.8% of RTL lines, 92.1% of branches, 91 of 132 cover bins |
| `make regress` | 105 long random seeds over six builds passed (run list by list, before this release's RTL changes) |
| `make gls` | the layout netlist (RTL before the splits) leaves reset with every control output known |
| `make mutants` | 52 deliberate test bugs: 36 killed, 14 survive (listed below), 2 lost their lines |

## Known issues

- `err_mshr_targets` fails: requests merged behind an MSHR that ends in a
  protocol error start a new miss and are answered OKAY, where the
  specification answers every merged target with ERROR.
- `fence_mp_nofence` (builds two, iq1, small) and `fence_mp` seed 2 stall a
  core request of cache 1 when the second writer-reader pair starts. It is
  not yet known whether the test's hold of the home's snoops or the design
  causes the stall.
- Mutant 31 (a FENCE that does not wait for its marked entries) survives
  `fence_mp`, because the marked entries are applied urgently ahead of the
  later load in every run, so the wait is not seen at the ports.
- The loaded-queue mode of the random tests (`+IQ_LOAD`) peaks at 4 of 8
  entries and does not fill the invalidation queue yet.
- `maint_rand` seed 1 (build four) fails two checks because its settle wait
  can take another eviction message for the INVAL's own EvictClean, a flaw of
  the test's rule. `maint_cross` has not been rerun since its memory check
  was limited to SnpShared crossings.
- The aged-install test reaches about 0.6 snoop ops per cycle, because eight
  snoop credits cannot keep a stream at every cycle from the ports.
- No test raises the UPG_LOST error.
- Mutants 10, 15, 19, 21, 23, 24, 25, 26, 29, 31, 39, 40, 44 and 47 of
  `dv/mutants/mutants.tsv` survive their tests. None has a new test or an
  equivalence proof yet. The reason for each is in `doc/verification.rst`.
- The default build misses 2,778 ps before placement by 1,760 ps on the fanout
  of `p3_addr_reg`. The request pipeline after its restructuring has not been
  synthesized.
- `make pnr` has not completed a run. Its floorplan of the reduced build
  (core area 63,771.9 um2 at 40% utilization) was reached, and placement was
  stopped for lack of time and memory. The 32 KiB, 4-way build with default
  queues (228,617 cells) is past what the flow lays out on one machine in
  hours.
- The MSHR fill buffers (2 x 4,096 bits) are kept in flops because arrays of
  up to 4,096 bits stay flops in the RAM wrapper.
- SymbiYosys proves one of the four properties. The other three end as
  bounded checks because the invariants for induction are not written, and
  abc pdr does not run on the harness (the AIGER export stops on x bits).
- The three-cache, two-line Murphi run allows at most two open transactions,
  and the protocol and pipeline runs take longer than five minutes on a
  loaded machine (520 s and 746 s of CPU time).
- Coverage was measured on the one and small builds and on RTL before this
  release. A full `make coverage` has not been run.
- The reference model merges byte-masked stores exactly only on lines that a
  single cache writes, so the random multi-cache test uses whole-word strobes
  on shared lines. Its stale-read allowance for a queued invalidation is
  1024 cycles, a testbench bound.
- `s_core_req_ready` and `s_core_rsp_valid` are gated by `rst_n` so that they
  are low in the first reset cycle, because no synchronously reset register
  is low in that cycle.
- `jl2_req_pipe.v` is 1,261 lines, most of them ports and instance wiring
  (589 lines of logic).
- `.ci/run` took 29 minutes 46 seconds from a clean clone on an 8-core
  machine (`make test` about 11 minutes, `make mutants` about 19), against an
  aim of ten minutes.
