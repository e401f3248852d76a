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
- `doc/architecture.rst`: units, pipelines, budgets and the layout flow.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/verification.rst`: the test plan, the proofs and the planted faults.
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
| `make synth` | Yosys and OpenSTA on IHP SG13G2 at 96 MHz, timed before and after a timing-driven global placement (outside CI) |
| `make pnr` | the OpenROAD flow, unit by unit, from `syn/pnr/config.mk` and `syn/rfdr.sdc` (outside CI) |
| `make gate` | the netlist of `make synth` from X in Icarus through reset, and three top-level tests on it in Verilator (outside CI) |

`.ci/run` installs what it needs and runs lint, elab, test, coverage,
mutants and formal. The test command is `make test`. It was run on a clean
clone of revision c56a3d2, the present RTL, on eight cores with nothing else
running, and passed in 61 minutes, over the 50 it should take (`ci:wall_time`):
643 checks passed, none failed.

## Features

Everything below is built and exercised by `make test`.

- APB4 register file with the full register map, interrupts and error
  capture. Submission ring fetch in batches of up to eight descriptors inside
  one 4 KiB page, an in-order completion ring with a phase bit that is never
  overrun. Writes that need a quiesced log (NEXT_LSN, HEAD, BBT_SPARE, and
  ring moves with CTRL.ENABLE clear) are judged on the state of their own
  cycle. HEAD and BBT_SPARE writes also wait for the space manager to be
  idle, in media fault as well. A ring register write is refused from a
  completion's write until 10 cycles after its write response. Stray read
  beats and write responses after a reset leave the log quiesced.
- Appends of 0 to 65,535 bytes from 16 streams, LSNs in submission order,
  reserved types rejected, payload read errors kept with an abort marker.
- AXI4 fetch with eight bursts in flight and out-of-order return into a
  reorder ring on two-port macros. AXI4 replay writes with long bursts.
- Header SEC-DED (Hsiao 64,56) and CRC-32 at 8 bytes a cycle, a 64 KiB
  staging ring on eight single-port macros.
- Striping over one to four lanes with pad and fill, protected trailers,
  lockstep programs, erase-ahead, the next stripe launched during the running
  stripe's array time.
- Durable and lazy barriers, 16 in flight, group commit at the window's
  exact record, completion in issue order. Every fetched append counts as
  waiting for the window, up to a mode or scan command or a barrier held
  for a slot.
- Program-fail retry into up to two spares, erase-fail remap, bad-block
  table, media fault and a new generation after it. A fault before the
  generation's first stripe is programmed takes the head back to its first
  block, where the next generation starts again. Where that page keeps
  failing with no spare left, a HEAD write to the next group of 16 blocks
  moves the log on, and a scan from a checkpoint behind the block passes
  over the failed page to it. A mode command whose
  generation passes the checkpoint waits for a checkpoint write.
- A HEAD write ends the generation. Records staged while no generation is
  open (after reset or such a write) wait, up to a staging window of two
  stripes, and the next mode command opens a generation for them before its
  own. Appends past that window, and a barrier that finds 16 in flight,
  complete at once with NO_GENERATION, so the mode command is always
  reached. Outside media fault, a NEXT_LSN write above the value read is
  refused once the open generation has programmed a stripe, and one below it
  ends the generation.
- Redo scan with header and trailer correction, spare probes whose adopted
  spare serves the later pages of its block, even those read ahead, and whose
  later probes read the next two unused spares above it anywhere in the
  pool, past every spare that a probe found holding its unit or lost,
  lanes judged again
  when a spare changes lane 0's lane count or epoch, gap list with
  causes, generation continuation across power cycles. The reads at a clean
  log end are queued ahead and held in the flash until the scan takes or
  drops them.
- Builds with fewer than four lanes (`top_l2_*` run a two-lane build).

## Measured results

Each figure is the worst over the registered seeds of its test. The rows of
`make test` and `make coverage` come from their run in `.ci/run` on revision
c56a3d2, where 544 tests passed, none failed and the 22
listed known issues failed on their named checks alone.

| figure | target | measured, worst | make target |
|---|---|---|---|
| payload throughput, four lanes | >= 600 MB/s | 623.9 MB/s (8 seeds) | `make test` (`top_perf_throughput_4*`) |
| payload throughput, one lane | >= 170 MB/s | 193.0 MB/s (9 seeds) | `make test` (`top_perf_throughput_1*`) |
| loaded barrier latency, four lanes | <= 3,932 cycles | 3,707 (13 seeds) | `make test` (`top_perf_throughput_4*`, `top_loaded_clustered_4_*`) |
| loaded barrier latency, one lane | <= 3,932 cycles | 5,334 on seed 113, 3,718 on the other 13 seeds | `make test` (`top_perf_throughput_1*`, `top_loaded_clustered_1_*`) |
| idle barrier latency, except the listed misses | <= 2,062 cycles | 1,999 (5 seeds) | `make test` (`top_perf_barrier_idle*`) |
| scan rate, clean four-lane 2 MiB log, from the scan command to its completion | >= 720 MB/s | 715.4 MB/s (5 seeds), missed | `make test` (`top_perf_scan_user*`) |
| the same in the scanner unit test | >= 720 MB/s | 724.7 MB/s (2 seeds) | `make test` (`scanner_scan_rate*`) |
| scan page reads from the first read to the last | | 768.2 MB/s (5 seeds) | `make test` (`top_perf_scan`, `top_perf_scan_s13*`) |
| line and branch coverage, total | >= 90% | 99.5% lines, 99.6% branches, every file at 90% or more | `make coverage` |
| setup slack at 96 MHz, slow corner, before placement | >= 0 | +2.940 ns | `make synth` (faa4914) |
| the same after a timing-driven global placement and repair_design | >= 0 | +0.491 ns; recovery +5.285 ns, removal +0.837 ns | `make synth` (faa4914) |
| cells, flops, macros and area after synthesis | | 193,607 cells, 39,936 flops, 11 macros, 6.10 mm2 | `make synth` (faa4914) |

Revision faa4914 holds the present RTL. Its placement is timing-driven, as
the layout flow's is. With the second placement driven by wire length alone,
the netlist of a64d0c3 (the same RTL) failed by 1.085 ns at 346 endpoints on
paths that had not changed, and the worst path moved by several ns between
revisions.

`make gate` passed on the netlist of `make synth` of revision faa4914: the
reset from X in Icarus with every control output known, and
`top_smoke_one_append` (an append and a durable barrier),
`top_power_cut_basic` (a power cut and its scan) and `top_program_fail_l1` (a
program fail and its retry) in Verilator, each checked by the reference model
and scoreboard as at RTL. Each unit's layout below gives the revision it ran
on.

`make formal` proves the sequencer and barrier tracker, the stripe dealer, the
rings and the space manager by k-induction, and bounds the fetch and replay
DMA proofs (see Formal in the verification plan). The planted-fault table
`dv/mutants.tsv` holds deliberate test bugs, applied to copies only, and
`make mutants` requires every row to be caught or proved equivalent.

## Layout

`make pnr` lays out each unit at full size in the OpenROAD flow on IHP
SG13G2 at 96 MHz, the scanner as its control, de-striper, parser and report
parts. A run passes when every net is routed with no DRC violation and the
setup, hold, recovery and removal slacks are >= 0 at the slow and fast
corners. Each unit is laid out on its own, with the reset synchronizer's
output at its reset port, so its whole reset tree is timed for recovery and
removal. The runs were made three at a time with three cores each, beside
simulations.

The layouts need no ECO or metal-change patch, and the tree holds none.
Every row is of the unit's present RTL. Where a row's revision is older than
the present one, only the packages have changed since, by definitions that
unit does not use.

| unit | revision | cells | cell area | macros | core utilization | slow setup / hold / recovery / removal | fast setup / hold / recovery / removal | routed nets | DRC | wall time |
|---|---|---|---|---|---|---|---|---|---|---|
| `rfdr_fetch_dma` | c507c11 | 13,432 | 0.244 mm2 | 2 | 30% | +2.683 / +0.437 / +4.293 / +1.419 ns | +5.700 / +0.174 / +6.115 / +0.861 ns | 13,604 | 0 | 0.40 h |
| `rfdr_sequencer` | a64d0c3 | 14,687 | 0.249 mm2 | 0 | 30% | +2.499 / +0.341 / +4.137 / +1.501 ns | +5.418 / +0.143 / +6.051 / +0.882 ns | 14,927 | 0 | 0.64 h |
| `rfdr_barrier_tracker` | 98ff603 | 12,202 | 0.193 mm2 | 0 | 30% | +3.029 / +0.431 / +4.465 / +1.566 ns | +5.621 / +0.164 / +6.174 / +0.892 ns | 12,365 | 0 | 0.60 h |
| `rfdr_regs` | f6b5cb1 | 3,615 | 0.063 mm2 | 0 | 30% | +2.064 / +0.445 / +3.776 / +1.053 ns | +3.332 / +0.184 / +5.921 / +0.707 ns | 3,976 | 0 | 0.52 h |
| `rfdr_rings` | dec8bb9 | 14,754 | 0.281 mm2 | 0 | 30% | +2.773 / +0.429 / +4.631 / +1.116 ns | +3.786 / +0.191 / +6.255 / +0.711 ns | 15,293 | 0 | 0.75 h |
| `rfdr_framer` | c507c11 | 26,148 | 0.431 mm2 | 0 | 30% | +2.557 / +0.398 / +4.378 / +1.618 ns | +5.402 / +0.162 / +6.070 / +0.935 ns | 26,223 | 0 | 0.82 h |
| `rfdr_staging` | c507c11 | 8,480 | 0.123 mm2 | 8 | 30% | +0.273 / +0.326 / +5.981 / +1.299 ns | +5.342 / +0.171 / +6.699 / +0.888 ns | 9,846 | 0 | 1.16 h |
| `rfdr_stripe_writer` | a64d0c3 | 33,905 | 0.609 mm2 | 0 | 30% | +2.088 / +0.393 / +4.085 / +1.872 ns | +3.708 / +0.177 / +6.019 / +1.048 ns | 34,136 | 0 | 1.55 h |
| `rfdr_lane_engine` | c507c11 | 6,236 | 0.117 mm2 | 0 | 30% | +4.002 / +0.445 / +4.420 / +1.340 ns | +5.979 / +0.184 / +6.176 / +0.822 ns | 6,526 | 0 | 0.21 h |
| `rfdr_space_mgr` | 8c507ad | 19,594 | 0.287 mm2 | 0 | 30% | +2.006 / +0.431 / +3.449 / +2.047 ns | +3.335 / +0.170 / +5.742 / +1.109 ns | 19,883 | 0 | 2.55 h |
| `rfdr_replay_dma` | c507c11 | 9,390 | 0.167 mm2 | 0 | 30% | +4.091 / +0.409 / +4.547 / +1.403 ns | +6.065 / +0.175 / +6.238 / +0.825 ns | 9,533 | 0 | 0.32 h |
| `rfdr_scan_ctrl` | a64d0c3 | 21,512 | 0.358 mm2 | 0 | 30% | +1.399 / +0.436 / +4.123 / +1.338 ns | +3.076 / +0.185 / +6.029 / +0.853 ns | 21,775 | 0 | 1.37 h |
| `rfdr_scan_destripe` | c507c11 | 22,291 | 0.336 mm2 | 0 | 30% | +3.842 / +0.456 / +5.139 / +1.319 ns | +5.967 / +0.188 / +6.453 / +0.804 ns | 22,539 | 0 | 1.57 h |
| `rfdr_scan_parse` | c507c11 | 12,457 | 0.185 mm2 | 0 | 30% | +2.371 / +0.411 / +4.249 / +1.690 ns | +3.450 / +0.173 / +6.111 / +0.949 ns | 12,604 | 0 | 1.18 h |
| `rfdr_scan_report` | c507c11 | 2,783 | 0.038 mm2 | 1 | 20% | +1.546 / +0.418 / +5.129 / +1.402 ns | +3.278 / +0.176 / +6.451 / +0.821 ns | 3,216 | 0 | 0.15 h |

The top-level assembly of the units is not laid out. It needs a floorplan of
unit blocks with their macros and a top-level route of the wide buses between
them, and the whole block (193,607 cells) is over four times what one layout
run can take here. Before that assembly the block's area is the sum of its
units after synthesis, 6.10 mm2 of cells and macros, of which the eleven
macros are 2.40 mm2 (`make synth`, faa4914). The four scan lanes, which the
scanner holds beside its four parts, are in no layout run.

## Known issues

Failing tests, unmet figures, surviving planted faults and cover bins never
hit are listed with their reasons in `dv/known_issues.list`, which CI
reports without failing. The main ones:

- The scan rate as firmware sees it is 715.4 MB/s against 720.
- Some barriers that need a second program time miss the latency targets:
  at one lane behind a record that fills its stripe (up to 5,400 cycles), a
  cover staged just as its stripe opens or ending a few bytes into the next
  stripe (up to 3,952), and idle barriers behind a record with no room for
  its commit (up to 3,968).
- A block whose erase failed ahead of the log is lost from a scan where its
  spare's page reads lost at the page at which an earlier block moved to the
  next spare, because the probe of the earlier block then counts that spare
  as used (`scan:later_spare_lost`). Two more limits of the spare probes and
  the generation search, found by reasoning, are listed beside it.
- Erases longer than one block's program time fall behind a sustained load
  (`top_perf_segments_4`, 506.0 MB/s).
- The four scan lanes and the top-level assembly of the units are in no
  layout run.
- The fetch and replay DMA proofs are bounded only.
- `.ci/run` takes 61 minutes on eight cores against 50 (`ci:wall_time`).
