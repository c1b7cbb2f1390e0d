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
are in `doc/design_review.rst` and the verification plan in
`doc/verification.rst`.

## Make targets

The targets below are run from the repository root. CI runs `.ci/run`, which
installs what is missing and then runs `make lint`, `make test` and
`make elab`. The test command is `make test`. On an 8-core machine with no
other load, `.ci/run` took 6 minutes 11 seconds from a clean clone, and
`make test` ran 125 tests with none failing.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on five builds (default, small, large, layout, formal) |
| `make test` | Builds six testbench configurations with Verilator and runs every test on fixed seeds, with assertions on; prints "N passed, N failed" |
| `make elab` | Yosys reads the design and fails on latches, logic loops, undriven or multiply driven nets |
| `make model` | Runs the Murphi protocol and pipeline models with rumur (outside CI) |
| `make mutants` | Applies each deliberate test bug of `dv/mutants/mutants.tsv` to a copy and runs its test (outside CI) |

## Measured results

The figures below were measured by `make test`, by the test named in each row.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Load hit, first beat after acceptance | at most 5 cycles | 5 cycles | `load_hit_latency` |
| Sequential 64-byte read misses, 80-cycle home | at least 11 bytes per cycle | 11.25 bytes per cycle | `miss_bw` |
| Hit rate (loads, full stores, 8-byte stores to distinct lines of one bank, stores to E) | one access per cycle | 1.000 per cycle each | `hit_rate` |
| Snoop answered after acceptance, 16 MSHRs busy | at most 20 cycles | 9 cycles | `snoop_bound` |

## Known issues

- The reference model merges byte-masked stores exactly only on lines that a
  single cache writes, so the random multi-cache test uses whole-word strobes
  on shared lines.
- The stale-read allowance of the reference model for a queued invalidation is
  1024 cycles, a testbench bound, not a figure of the specification.
- `make synth` and `make pnr` are not written yet, so the 360 MHz clock is not
  measured. `make pnr` is to run the 32 KiB, 4-way build (CAPACITY=32768,
  WAYS=4), which `make lint` already checks. Three paths are likely too long and were found by reading only:
  the AMO result forwarded from P5 into the P4 merge and the response port
  register, the P2 victim choice (tag compare, reserved-way mask, PLRU walk,
  victim mux), and the core request pins through decode and P0 grant into the
  response-slot counters.
- `s_core_req_ready` and `s_core_rsp_valid` are gated by `rst_n` so that they
  are low in the first reset cycle. Ready therefore also depends on the reset
  input, not on registered state alone.
- A request waiting for a free way of its set is woken by any MSHR retire or
  victim-slot free, not only by one of its set, which costs replay slots.
- The SymbiYosys proofs of the four properties (single ownership, no dirty data
  dropped or written back twice, no message for a queued line, MSHR retire
  bound) are not written. The properties run only as bound SVA in Verilator.
- The coverage target (90% of lines and branches) is not written.
- Mutants are not run in CI. The table `dv/mutants/mutants.tsv` holds 30
  deliberate test bugs. With `make mutants`, 17 are killed, 8 survive and 5
  have not been run. The 8 survivors still need tests that catch them, or a
  proof that they are equivalent.
- `jl2_req_pipe.v` (1,300 lines, most of them ports, declarations and
  instance wiring), `jl2_snoop.v` and `jl2_fabric_if.v` pass the 600-line
  guide for one file.
