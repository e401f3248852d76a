# Roughy-FDR

Roughy-FDR is a write-ahead log controller for a crash-protected flight data
recorder. It fetches records from host memory over AXI, gives each one a log
sequence number (LSN), frames it with a SEC-DED protected header and a CRC-32,
stages it in a 64 KiB on-chip ring and stripes the log over one to four NAND
lanes in 4 KiB program units. Durable barriers complete once a commit record
that covers them is programmed on every lane. After a power cut the redo
scanner reads the log back, checks it and replays the valid records to host
memory in LSN order, with a list of the gaps it found.

```
            APB4                      AXI4 (64-bit)
             |                          |      ^
        +----v-----+   descriptors  +---v------+---+
        | regs and |<-------------->| fetch DMA    |  replay DMA
        |  rings   |--------+       +------+-------+      ^
        +----------+        |              | payload      | records, gaps,
                       +----v------+  +----v---+          | completions
                       | sequencer |->| framer |          |
                       +----+------+  +----+---+          |
               barriers     |              | lines   +----+----+
        +-------------------v--+      +----v-----+   | scanner |
        |   barrier tracker    |<-----| staging  |<->|         |
        +----------------------+      +----+-----+   +----+----+
                                           |              ^
        +---------------+           +------v-------+      |
        | space manager |---------->| stripe writer|      |
        +-------+-------+           +------+-------+      |
                |   erase, remap           | units        | pages
             +--v--------------------------v--------------+--+
             |           lane engines 0..3 (flash channels)  |
             +-----------------------------------------------+
```

## Documents

- `doc/interface.rst`: ports, registers, descriptors, completions, the log
  format, error cases, reset and the scan. The reference for verification.
- `doc/architecture.rst`: units, stream positions, pipelines and budgets.
- `doc/design_review.rst`: the review of the plan and the tests that cover
  each finding.
- `doc/verification.rst`: the test plan.
- `sw/rfdr_regs.h`: the register header.

## Use

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall`, slang and Verible format check on `rtl/rfdr.f` (waivers in `rtl/lint.vlt`) |
| `make elab` | Yosys reads the design and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every test in `dv/tests.list`, each testbench built once with line and cover-point coverage; prints the slowest tests and ends with `N passed, N failed` |
| `make coverage` | reads the coverage of the last `make test` and requires 90% of lines and branches per RTL file and in total, and every cover bin hit or listed |
| `make mutants` | the planted-fault table `dv/mutants.tsv` (deliberate test bugs, applied to copies only), each row rebuilding only its own testbench |
| `make formal` | every task of the SymbiYosys proofs in `dv/formal/` |
| `make model` | the Murphi protocol models (needs rumur, outside CI) |
| `make synth` | Yosys and OpenSTA on IHP SG13G2 at 96 MHz, timed before and after a global placement (outside CI) |
| `make pnr` | the OpenROAD flow, unit by unit, from `syn/pnr/config.mk` and `syn/rfdr.sdc` (outside CI) |
| `make gate` | the netlist of `make synth` from X in Icarus through reset, and one top-level test on it (outside CI) |

`.ci/run` installs what it needs and runs lint, elab, test, coverage,
mutants and formal. The test command is `make test`. On a clean clone on
8 cores it took 34 minutes: lint 13 s, elab 17 s, test 1,333 s, coverage
12 s, mutants 547 s and formal 135 s, with a `make synth` and three layout
runs beside it (load average 6 to 12).

## Features

Everything below is built and exercised by `make test`.

- APB4 register file with the full register map, interrupts and error
  capture. Submission ring fetch in batches of up to eight descriptors and an
  in-order completion ring with a phase bit that is never overrun.
- Appends of 0 to 65,535 bytes from 16 streams, LSNs in submission order,
  reserved types rejected, payload read errors kept with an abort marker.
- AXI4 fetch with eight bursts of up to 32 beats in flight on IDs 0-7,
  out-of-order return into a 256-beat reorder ring on two-port macros, an ID
  freed at its last beat. AXI4 replay writes with long bursts and one splitter
  per client. Read beats and write responses of bursts cut short by a reset
  are taken and dropped as stray responses.
- Header SEC-DED (Hsiao 64,56) and CRC-32 (zlib) at 8 bytes a cycle, a 64 KiB
  staging ring on eight single-port macros.
- Striping over one to four lanes with pad and fill, SEC-DED protected
  trailers with a body CRC, lockstep programs, erase-ahead.
- Durable and lazy barriers, 16 in flight, group commit, completion in issue
  order, staging admission counted in stripes so a loaded barrier waits for
  at most two programs.
- Program-fail retry into up to two spares, erase-fail remap of a whole
  block, bad-block table, media fault and a new generation after it.
- Redo scan with header and trailer correction, spare probes of every unit
  that does not continue the log, gap list with causes, generation
  continuation across power cycles, durable tail.
- Builds with fewer than four lanes (`top_l2_*` run a two-lane build).

## Measured results

Each figure is the worst over the registered seeds of its test (five or more
per figure), from `make test` of the final tree.

| figure | target | measured, worst | make target |
|---|---|---|---|
| payload throughput, four lanes | >= 600 MB/s | 639.4 MB/s (6 seeds) | `make test` (`top_perf_throughput_4*`) |
| payload throughput, one lane | >= 170 MB/s | 194.5 MB/s (7 seeds) | `make test` (`top_perf_throughput_1*`) |
| loaded barrier latency, four lanes | <= 3,932 cycles | 3,838 | `make test` (`top_perf_throughput_4*`) |
| loaded barrier latency, one lane | <= 3,932 cycles | 3,751 | `make test` (`top_perf_throughput_1*`) |
| idle barrier latency, every lane count | <= 2,062 cycles | 2,003 (5 seeds) | `make test` (`top_perf_barrier_idle*`) |
| scan rate, clean four-lane 2 MiB log | >= 720 MB/s | 745.9 MB/s (5 seeds) | `make test` (`top_perf_scan*`) |
| line and branch coverage, total | >= 90% | 99.4% lines, 99.3% branches, every file >= 91% | `make coverage` |
| setup slack at 96 MHz, slow corner, before placement | >= 0 | +2.940 ns | `make synth` |
| setup slack at 96 MHz, slow corner, after global placement | >= 0 | -2.451 ns, 560 failing endpoints (+0.006 ns after `repair_timing`, for reference) | `make synth` |
| cells, flops and macros, full size | | 173,966 cells, 35,891 flops, 11 macros | `make synth` |

`make formal` proves the sequencer and the barrier tracker by k-induction at
depth 8 with a reset allowed in any cycle (covers to depth 16 and 24), and the
stripe dealer at one to four lanes by k-induction at depth 2 with the lane
count changing between stripes (covers to depth 32). The planted-fault table
holds 27 rows (three left it when the timing changes removed their lines).
`make mutants` catches 23 with their tests, proves M30 equivalent with eqy,
and proves M08, M17 and M26 equivalent by k-induction at depth 1 on a miter of
the unchanged and the mutated module that `dv/miter.py` builds at run time,
with the registers the mutation touches related by `dv/equiv/<row>.sv`. No
row is waived.

The idle-latency test also reports three cases that need a second program
time (see the known issues), up to 3,974 cycles.

Layout (`make pnr`) runs unit by unit at full size, because the whole block
is about four times what one run takes, and reduced sizes would shrink the
very tables and buffers whose timing matters. The scanner is laid out as its
four parts. Four units have passed every check of `make pnr` (all nets routed,
no router DRC violation, no negative setup or hold slack at either corner),
all on the revision before the present timing changes:

| unit | cells | area | macros | slow setup / hold | fast setup / hold | routing | wall time |
|---|---|---|---|---|---|---|---|
| `rfdr_regs` | 2,900 | 0.047 mm2 | 0 | +0.603 / +0.280 ns | +2.761 / +0.193 ns | 3,267 nets, 0 DRC | 0.8 h |
| `rfdr_lane_engine` | 5,438 | 0.095 mm2 | 0 | +3.061 / +0.317 ns | +3.730 / +0.193 ns | 5,772 nets, 0 DRC | 2.0 h |
| `rfdr_replay_dma` | 9,825 | 0.172 mm2 | 0 | +3.486 / +0.311 ns | +6.324 / +0.180 ns | 9,967 nets, 0 DRC | 4.0 h |
| `rfdr_rings` | 14,682 | 0.281 mm2 | 0 | +2.010 / +0.450 ns | +5.250 / +0.193 ns | 15,214 nets, 0 DRC | 4.1 h |

The other units have no result from the present flow (see the known issues).
`make gate` passed on the netlist of `make synth` of that same earlier
revision: the reset from X in Icarus, and the top-level test
`smoke_one_append` on seeds 1 to 4 in Verilator.

## Known issues

Open faults, unmet or unmeasured figures and features that are not complete.
Failing tests, surviving planted faults and cover bins never hit are listed
with their reasons in `dv/known_issues.list`, which CI reports without
failing.

- The barrier whose cover ends within 12 bytes of a stripe end
  (`top_barrier_stripe_end`) takes two program times plus up to 52 cycles
  (3,984 cycles) against the architecture's two program times plus 30,
  because each stripe costs about 20 cycles of turnaround (release to launch,
  the lane prefill, status to release). The same turnaround leaves a small
  margin for a loaded barrier whose cover is staged just after its stripe
  opens behind a full stripe. Dealing the next stripe during the current
  one's array time would remove it, which changes the lockstep rule and the
  dealer proof.
- Loaded durable barriers over the 3,932-cycle target, kept in the suite as
  failing tests: a barrier whose cover is staged within two stripes of the
  previous barrier's commit (`top_loaded_clustered_*`, up to 4,414 cycles at
  four lanes and 5,073 at one lane, on three of ten seeds), and at one lane a
  barrier right behind a record of 4,041 to 4,052 payload bytes that starts
  its stripe and leaves no room for the commit (`top_loaded_full_unit_1_*`,
  every seed, up to 5,443 cycles). Both loads keep the requirement's rate of
  one durable barrier per 256 KiB.
- Idle barriers that need a second program time, measured by
  `top_perf_barrier_idle` and not held to the one-program target: a record
  that leaves no room for its commit in its stripe (up to 3,974 cycles), a
  record larger than the room left behind a partly filled stripe (up to
  3,424), and a record larger than a stripe (up to 3,958).
- The scanner unit test's scan-rate check fails: its lane model never
  overlaps page reads with array time, and the spare probes at the erased end
  of the log add about 18,500 cycles, so it reads at 703.4 MB/s. The check
  runs as its own tests (`scanner_scan_rate*`), and the other scanner unit
  tests skip it. `top_perf_scan`, with the flash model of the
  specification, reads at 745.9 MB/s or more.
- Two cover bins of the gap cause crossed with the closed flag cannot be
  reached by the specification's rules (a closed stale epoch, an open
  dropped-at-media-fault entry) and are listed.
- Timing after a global placement of the whole design fails at 96 MHz by
  2.451 ns with 560 failing endpoints (`make synth`, after `repair_design`).
  The same placement after `repair_timing`, which the layout flow also runs,
  meets timing with +0.006 ns; the check stays on the stricter figure. The
  failing paths: the lane engines' read beat from `flash_rsp_i` into `wr_q`
  (-2.451 ns, 10 stages behind the 3.125 ns input budget), the scanner's lane
  queue into the issue unit's `block_q` (-1.207 ns) and the stripe dealer's
  lane count into its line queue (-0.434 ns, 440 endpoints). `make synth`
  now gives every tie load its own tie cell and buffers the ports before
  placing, as the layout flow does. The earlier -15.830 ns came from one tie
  cell driving 25,508 constant loads, whose slew was carried through every
  gate with a tied input. The register file, rings, space manager, both
  DMAs, framer, barrier tracker, sequencer and staging buffer now pass with
  no failing endpoint. The scan parser's CRC step (+0.38 ns) and the stripe
  writer (+0.96 ns) meet timing alone (`make synth TOP=<unit>`) but short of
  the 1 ns margin kept for the whole design.
- Layout: only `rfdr_regs`, `rfdr_lane_engine`, `rfdr_replay_dma` and
  `rfdr_rings` pass `make pnr`, on the revision before the present timing
  changes. `rfdr_staging` stops in clock tree synthesis: its request inputs
  miss hold by up to 1.278 ns and need more hold buffers than the resizer
  allows, because the SDC launches inputs from an ideal clock while the
  unit's 2.7 mm core has about 1.9 ns of clock tree. The ports need a virtual
  clock whose latency stands for the neighbouring units' tree.
  `rfdr_space_mgr` was still routing when these results were taken.
  `rfdr_fetch_dma`, `rfdr_sequencer` and `rfdr_barrier_tracker` stopped in
  clock tree synthesis at a 0.4 ns hold margin on every register, since
  replaced by extra margin on the SRAM macros' clock pins alone (an earlier
  fetch DMA run missed hold by 0.114 ns at a macro). `rfdr_framer`,
  `rfdr_stripe_writer` and the four scanner parts were not started. Runs
  take 0.8 to 4.1 hours each on a loaded machine, mostly pin access and
  detailed routing, so no unit has had a run with the present RTL.
- Stream byte positions cross 2^32 only in the unit testbenches. At the top
  level it takes 4 GiB of logging, about 690 million cycles. LSNs cross 2^32
  at the top level (`top_lsn_wrap_cut_*`).
- With eight table entries and 16 spares per lane, the bad-block table runs
  out before the spare pool, so `top_spare_exhausted` exhausts the table, not
  the pool. The pool is emptied in the stripe writer and lane engine tests.
- The framer's latency from the last payload beat to the record being staged
  is not one fixed figure (10 to 14 cycles when last measured, before the
  framer's present pipeline).
- An abort marker is sequenced when the fetch error is known, so a durable
  barrier issued before that point does not make the marker durable. The
  specification states this. The append's READ_ERROR completion still reports
  the failure.
- The register file, rings and space manager testbenches connect their units
  by name with `.*`. The other unit testbenches still repeat their port maps;
  the DMA testbenches keep theirs because renaming their signals changes
  Verilator's random stimulus and loses a rare case in `replay_dma_seed2`.
  The stray-response handling of the two DMAs is written twice, and the DMA
  testbenches share one harness.
