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
8 cores it took 36 minutes: lint 10 s, elab 15 s, test 1,564 s, coverage
13 s, mutants 443 s and formal 131 s, with a `make synth`, a gate-level run
and fifteen layout runs beside it (load average 18 to 38). That run predates
the space manager proof, whose six tasks alone took 230 s of `make formal`
on a machine with a load average of about 25.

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
| payload throughput, four lanes | >= 600 MB/s | 625.1 MB/s (6 seeds) | `make test` (`top_perf_throughput_4*`) |
| payload throughput, one lane | >= 170 MB/s | 194.5 MB/s (7 seeds) | `make test` (`top_perf_throughput_1*`) |
| loaded barrier latency, four lanes | <= 3,932 cycles | 3,485 (3,526 with barriers in pairs) | `make test` (`top_perf_throughput_4*`, `top_loaded_clustered_4_*`) |
| loaded barrier latency, one lane | <= 3,932 cycles | 3,752 (3,714 with barriers in pairs) | `make test` (`top_perf_throughput_1*`, `top_loaded_clustered_1_*`) |
| idle barrier latency, every lane count | <= 2,062 cycles | 2,004 (5 seeds) | `make test` (`top_perf_barrier_idle*`) |
| scan rate, clean four-lane 2 MiB log | >= 720 MB/s | 743.8 MB/s (5 seeds) | `make test` (`top_perf_scan*`) |
| line and branch coverage, total | >= 90% | 99.4% lines, 99.3% branches, every file >= 91% | `make coverage` |
| setup slack at 96 MHz, slow corner, before placement | >= 0 | +2.940 ns | `make synth` |
| setup slack at 96 MHz, slow corner, after global placement | >= 0 | -0.847 ns, 8 failing endpoints (+0.079 ns after `repair_timing`, for reference) | `make synth` |
| cells, flops and macros, full size | | 175,606 cells, 36,179 flops, 11 macros | `make synth` |

`make formal` proves the sequencer and the barrier tracker by k-induction at
depth 8 with a reset allowed in any cycle (covers to depth 16 and 24), the
stripe dealer at one to four lanes by k-induction at depth 2 with the lane
count changing between stripes (covers to depth 32), and the space manager's
erase, program, bad-block, checkpoint segment and epoch rules at one lane of
20 log blocks by k-induction at depth 4 with a reset allowed in any cycle
(covers to depth 16, and 18 on a ring of 17 blocks). Its bounded `wrap` task
keeps a checkpoint written for the block that the head enters in the cycle it
enters it, which erased log before the fix it found.

The planted-fault table holds 29 rows (five left it when timing changes
removed their lines). `make mutants` catches 22 with their tests, proves M30
equivalent with eqy, and proves M08 and M17 equivalent by k-induction at
depth 1 on a miter of the unchanged and the mutated module that
`dv/miter.py` builds at run time, with the registers the mutation touches
related by `dv/equiv/<row>.sv`. No row is waived. The four rows of the space
manager proof (M71 to M74) name its `bmc` task as their test, which
`make mutants` does not run yet. Planted by hand in a copy of `rtl/`, each
makes that task fail with a counterexample.

The idle-latency tests also report three cases that need a second program
time (see the known issues), up to 3,986 cycles.

Layout (`make pnr`) runs unit by unit at full size, because the whole block
is about four times what one run takes, and reduced sizes would shrink the
very tables and buffers whose timing matters. The scanner is laid out as its
four parts. The ports are now timed against the clock at one of the unit's
own registers rather than at the clock port, which took `rfdr_staging`
through clock tree synthesis, and the macros of `rfdr_staging` and
`rfdr_scan_report` are placed by hand with their ports off the edges the
macros line. The first `rfdr_scan_report` run stopped in global routing with
an overflow of 2,969, with 375 of its 550 ports between the macro and the
core edge.

Every unit was started on the present flow, on a machine loaded by fifteen
runs at once and the other builds. No run had finished detailed routing when
these results were taken, so no unit has a `make pnr` result on the present
RTL. The flow's own worst figures after global routing (estimated
parasitics, both corners, not the sign-off check) were as below. A present
revision has the logic of the final RTL; an intermediate one lacks the later
sequencer or scan parser changes.

| unit | revision | setup / hold after global routing |
|---|---|---|
| `rfdr_regs` | present | +2.705 / +0.205 ns |
| `rfdr_rings` | present | +2.166 / +0.200 ns |
| `rfdr_replay_dma` | present | +3.877 / +0.200 ns |
| `rfdr_fetch_dma` | present | +0.339 / +0.201 ns |
| `rfdr_lane_engine` | present | +3.579 / +0.201 ns |
| `rfdr_framer` | present | +1.816 / +0.204 ns |
| `rfdr_stripe_writer` | present | +2.101 / +0.201 ns |
| `rfdr_scan_ctrl` | present | +2.331 / +0.200 ns |
| `rfdr_scan_destripe` | present | +3.561 / +0.200 ns |
| `rfdr_scan_report` | present, second attempt | +2.633 / +0.207 ns |
| `rfdr_sequencer` | intermediate | +2.209 / +0.200 ns |
| `rfdr_space_mgr` | present | +1.465 / +0.204 ns |
| `rfdr_staging` | present, both attempts | first in global routing, second in placement |
| `rfdr_scan_parse` | intermediate | +2.474 / +0.203 ns |
| `rfdr_barrier_tracker` | none | stopped, its RTL changed during the run |

Four units passed every check of `make pnr` (all nets routed, no router DRC
violation, no negative setup or hold slack at either corner) in an earlier
run, on the revision before the timing changes and with the ports timed
against the ideal clock:

| unit | cells | area | macros | slow setup / hold | fast setup / hold | routing | wall time |
|---|---|---|---|---|---|---|---|
| `rfdr_regs` | 2,900 | 0.047 mm2 | 0 | +0.603 / +0.280 ns | +2.761 / +0.193 ns | 3,267 nets, 0 DRC | 0.8 h |
| `rfdr_lane_engine` | 5,438 | 0.095 mm2 | 0 | +3.061 / +0.317 ns | +3.730 / +0.193 ns | 5,772 nets, 0 DRC | 2.0 h |
| `rfdr_replay_dma` | 9,825 | 0.172 mm2 | 0 | +3.486 / +0.311 ns | +6.324 / +0.180 ns | 9,967 nets, 0 DRC | 4.0 h |
| `rfdr_rings` | 14,682 | 0.281 mm2 | 0 | +2.010 / +0.450 ns | +5.250 / +0.193 ns | 15,214 nets, 0 DRC | 4.1 h |

`make gate` passed on the netlist of `make synth` of an intermediate revision
of the present changes (the lane engine, dealer, framer and first scanner and
sequencer changes, without the later scanner, sequencer and barrier tracker
changes): the reset from X in Icarus with every control output known, and
the top-level test `smoke_one_append` on seed 1 in Verilator.

## Known issues

Open faults, unmet or unmeasured figures and features that are not complete.
Failing tests, surviving planted faults and cover bins never hit are listed
with their reasons in `dv/known_issues.list`, which CI reports without
failing.

- The barrier whose cover ends within 12 bytes of a stripe end
  (`top_barrier_stripe_end`) takes two program times plus up to 54 cycles
  (3,986 cycles) against the architecture's two program times plus 30,
  because each stripe costs about 20 cycles of turnaround (release to launch,
  the lane prefill, status to release). The same turnaround can put a loaded
  barrier whose cover is staged just after its stripe window opens about 30
  cycles over the target; no registered seed reaches it since commit stripes
  count in the staging window. Dealing the next stripe during the current
  one's array time would remove it, which changes the lockstep rule and the
  dealer proof.
- At one lane, a durable barrier right behind a record of 4,041 to 4,052
  payload bytes that starts its stripe leaves no room for the commit, so the
  commit's stripe is programmed after the cover's
  (`top_loaded_full_unit_1_*`, every seed, up to 5,446 cycles against
  3,932). Two programs in series take at least about 3,975 cycles, so the
  target cannot be met while such a cover starts its stripe. Such records lie
  within the stated load.
- Idle barriers that need a second program time, measured by
  `top_perf_barrier_idle` and `top_barrier_room_idle_*_near` and not held to
  the one-program target: a record that leaves no room for its commit in its
  stripe (up to 3,986 cycles), a record larger than the room left behind a
  partly filled stripe (up to 3,426), and a record larger than a stripe (up
  to 3,960).
- The scanner unit test's scan-rate check fails at 701.2 MB/s of log. Its
  lane model has the read timing of the specification, a page every 1,966
  cycles per lane, and each lane reads nine pages past the log's 128 stripes
  at its erased end, so the reads alone allow at most 747 MB/s of log. The
  check counts only the log's bytes and times from the scan command. The
  check runs as its own tests (`scanner_scan_rate*`), and the other scanner
  unit tests skip it. `top_perf_scan`, which counts every page read and times
  from the first read, reads at 743.8 MB/s or more.
- Found by reading the code, not by a run: the register file accepts a HEAD
  write on quiescence sampled two cycles earlier, so a checkpoint write that
  releases a refused erase on a full, quiesced log can start an erase step in
  the cycle the HEAD write lands. The erase pointer then moves during the
  step, and if that erase fails, the spare is entered for the new head block
  instead of the failed one. The space manager proof asks for the idle output
  in the cycle of the write and does not reach this window.
- Two cover bins of the gap cause crossed with the closed flag cannot be
  reached by the specification's rules (a closed stale epoch, an open
  dropped-at-media-fault entry) and are listed.
- Timing after a global placement of the whole design fails at 96 MHz by
  0.847 ns with 8 failing endpoints (`make synth`, after `repair_design`).
  Every one is a start load of the stripe dealer (`gate_q`, `lanes_q`,
  `mask_q`, `need_mask_q`) behind the stripe writer's `deal_start_q`, whose
  fanout `repair_design` buffers as a chain of ten `sg13g2_buf_1` cells. The
  same placement after `repair_timing`, which the layout flow also runs,
  meets timing with +0.079 ns; the check stays on the stricter figure. The
  timing changes in the lane engines (write queue with a registered ready,
  status taken at the port), the dealer, the scanner (registered lane
  readiness and quiet flag, parser step split), the framer and the sequencer
  took the figure from -2.451 ns with 560 failing endpoints to -0.355 ns with
  14 on an intermediate revision and -0.847 ns with 8 on the final one. The
  scanner's parser (+0.079 ns) and the sequencer's position sums (+0.099 ns)
  passed with little margin. The parser's CRC step has since been split so
  that its register needs no byte count select, and the de-striper sends its
  groups through a one-hot word pointer. Timed alone after a global placement
  (`make synth TOP=<unit>`), the parser now keeps +1.306 ns against +0.730 ns
  before, and the de-striper +2.836 ns against +0.910 ns. The whole design has
  not been placed again since these changes. Replicating the dealer's start
  register, or loading the dealer's pass registers from their own copy of the
  launch, is the next step and has not been timed.
- Layout: no unit has finished `make pnr` on the present RTL. Fifteen runs
  started together on a loaded machine were still in global or detailed
  routing when these results were taken, and the barrier tracker's run was
  stopped because its RTL changed. After global routing every unit with a
  figure has positive setup and hold slack (estimated parasitics). The
  passing runs of `rfdr_regs`, `rfdr_lane_engine`, `rfdr_replay_dma` and
  `rfdr_rings` are on the revision before the timing changes, with the ports
  timed against the ideal clock. `make gate` ran on an intermediate
  revision's netlist, not on the final one.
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
- Moving the completion ring (a new CQ_BASE or CQ_SIZE) while a completion
  is between the rings' queue and its host write sends that entry to the old
  ring, at its old slot and phase. With the base unchanged and a larger size
  the slot lies in the new ring, where a phase of 1 reads as a new entry. The
  specification gives no rule for moving the ring. The completion ring proof
  checks such an entry for its order only, and the rings unit test moves the
  ring only after every completion is written.
- The register file, rings and space manager testbenches connect their units
  by name with `.*`. The other unit testbenches still repeat their port maps;
  the DMA testbenches keep theirs because renaming their signals changes
  Verilator's random stimulus and loses a rare case in `replay_dma_seed2`.
  The stray-response handling of the two DMAs is written twice, and the DMA
  testbenches share one harness.
