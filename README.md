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
| `make synth` | Yosys and OpenSTA on IHP SG13G2 at 96 MHz, timed before and after a global placement (outside CI) |
| `make pnr` | the OpenROAD flow, unit by unit, from `syn/pnr/config.mk` and `syn/rfdr.sdc` (outside CI) |
| `make gate` | the netlist of `make synth` from X in Icarus through reset, and three top-level tests on it in Verilator (outside CI) |

`.ci/run` installs what it needs and runs lint, elab, test, coverage,
mutants and formal. The test command is `make test`. On a clean clone of
revision 1718e63 on eight cores, beside layout and synthesis runs at low
priority, its lint, elab, test and coverage stages passed in 26 minutes. Its
mutants and formal stages were still running when this was written. The
sequencer proof, whose unit changed most, passes on that revision.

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
  exact record, completion in issue order.
- Program-fail retry into up to two spares, erase-fail remap, bad-block
  table, media fault and a new generation after it. A mode command whose
  generation passes the checkpoint waits for a checkpoint write.
- A HEAD write ends the generation. Records staged while no generation is
  open (after reset or such a write) wait, and the next mode command opens a
  generation for them before its own. A NEXT_LSN write above the value read
  is refused once the open generation has programmed a stripe, and one below
  it ends the generation.
- Redo scan with header and trailer correction, spare probes whose adopted
  spare serves the later pages of its block, even those read ahead, lanes judged
  again when a spare changes lane 0's lane count or epoch, gap list with
  causes, generation continuation across power cycles. The reads at a clean
  log end are queued ahead and held in the flash until the scan takes or
  drops them.
- Builds with fewer than four lanes (`top_l2_*` run a two-lane build).

## Measured results

Each figure is the worst over the registered seeds of its test. The rows of
`make test` and `make coverage` come from their run in `.ci/run` on revision
1718e63, the present RTL, where 356 tests passed, none failed and the 19
listed known issues failed on their named checks alone.

| figure | target | measured, worst | make target |
|---|---|---|---|
| payload throughput, four lanes | >= 600 MB/s | 619.0 MB/s (8 seeds) | `make test` (`top_perf_throughput_4*`) |
| payload throughput, one lane | >= 170 MB/s | 193.0 MB/s (9 seeds) | `make test` (`top_perf_throughput_1*`) |
| loaded barrier latency, four lanes | <= 3,932 cycles | 3,748 (13 seeds) | `make test` (`top_perf_throughput_4*`, `top_loaded_clustered_4_*`) |
| loaded barrier latency, one lane | <= 3,932 cycles | 5,334 on seed 113, 3,718 on the other 13 seeds | `make test` (`top_perf_throughput_1*`, `top_loaded_clustered_1_*`) |
| idle barrier latency | <= 2,062 cycles | 1,999 (5 seeds) | `make test` (`top_perf_barrier_idle*`) |
| scan rate, clean four-lane 2 MiB log, from the scan command to its completion | >= 720 MB/s | 715.4 MB/s (5 seeds), missed | `make test` (`top_perf_scan_user*`) |
| the same in the scanner unit test | >= 720 MB/s | 724.7 MB/s (2 seeds) | `make test` (`scanner_scan_rate*`) |
| scan page reads from the first read to the last | | 768.2 MB/s (5 seeds) | `make test` (`top_perf_scan*`) |
| line and branch coverage, total | >= 90% | 99.4% lines, 99.4% branches, every file at 90% or more | `make coverage` |
| setup slack at 96 MHz, slow corner, before placement | >= 0 | +2.482 ns | `make synth` (1718e63) |
| the same after a global placement and repair_design, earlier RTL | >= 0 | -0.925 ns, 78 endpoints, missed (scan control 54, register file 24); on ec2d513 recovery +0.948 ns and removal +3.418 ns | `make synth` (6c8e7aa, ec2d513) |
| cells, flops, macros and area after synthesis | | 187,236 cells, 38,964 flops, 11 macros, 6.01 mm2 | `make synth` (1718e63) |

`make gate` passed on the netlist of `make synth` of revision ba2c9ac: the
reset from X in Icarus with every control output known, and
`top_smoke_one_append` (an append and a durable barrier), `top_power_cut_basic`
(a power cut and its scan) and `top_program_fail_l1` (a program fail and its
retry) in Verilator, each checked by the reference model and scoreboard as at
RTL. The present RTL adds the scan lane's registered beat tag and the
sequencer's empty-dispatch flop to that revision, and its gate-level run has
not been completed.

`make formal` proves the sequencer and barrier tracker, the stripe dealer,
the rings and the space manager by k-induction, and bounds the fetch and
replay DMA proofs (see `doc/verification.rst`). The planted-fault table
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

Rows with no recovery and removal figures (-) come from runs made before the
SDC timed the reset release, and are being run again. The other rows are of
the present RTL.

| unit | revision | cells | cell area | macros | core utilization | slow setup / hold / recovery / removal | fast setup / hold / recovery / removal | routed nets | DRC | wall time |
|---|---|---|---|---|---|---|---|---|---|---|
| `rfdr_fetch_dma` | 690bf4c | 13,680 | 0.247 mm2 | 2 | 30% | +2.916 / +0.417 / - / - ns | +5.692 / +0.169 / - / - ns | 13,852 | 0 | 2.77 h |
| `rfdr_sequencer` | 6c8e7aa | 13,894 | 0.237 mm2 | 0 | 30% | +2.067 / +0.362 / - / - ns | +5.263 / +0.149 / - / - ns | 14,133 | 0 | 0.47 h |
| `rfdr_barrier_tracker` | 4076b7f | 12,205 | 0.193 mm2 | 0 | 30% | +2.786 / +0.468 / - / - ns | +5.528 / +0.194 / - / - ns | 12,367 | 0 | 0.63 h |
| `rfdr_regs` | f6b5cb1 | 3,615 | 0.063 mm2 | 0 | 30% | +2.064 / +0.445 / +3.776 / +1.053 ns | +3.332 / +0.184 / +5.921 / +0.707 ns | 3,976 | 0 | 0.52 h |
| `rfdr_rings` | 4076b7f | 14,510 | 0.278 mm2 | 0 | 30% | +2.253 / +0.421 / - / - ns | +3.750 / +0.184 / - / - ns | 15,050 | 0 | 0.55 h |
| `rfdr_framer` | 4f7424d | 26,137 | 0.431 mm2 | 0 | 30% | +2.512 / +0.411 / - / - ns | +5.399 / +0.164 / - / - ns | 26,204 | 0 | 2.15 h |
| `rfdr_staging` | c507c11 | 8,480 | 0.123 mm2 | 8 | 30% | +0.273 / +0.326 / +5.981 / +1.299 ns | +5.342 / +0.171 / +6.699 / +0.888 ns | 9,846 | 0 | 1.16 h |
| `rfdr_stripe_writer` | 4076b7f | 34,229 | 0.612 mm2 | 0 | 30% | +2.808 / +0.460 / - / - ns | +5.532 / +0.185 / - / - ns | 34,449 | 0 | 1.41 h |
| `rfdr_lane_engine` | 4076b7f | 6,238 | 0.117 mm2 | 0 | 30% | +3.588 / +0.429 / - / - ns | +5.824 / +0.182 / - / - ns | 6,532 | 0 | 0.21 h |
| `rfdr_space_mgr` | 4076b7f | 18,967 | 0.282 mm2 | 0 | 30% | +2.345 / +0.444 / - / - ns | +3.449 / +0.183 / - / - ns | 19,244 | 0 | 1.80 h |
| `rfdr_replay_dma` | 4076b7f | 9,366 | 0.166 mm2 | 0 | 30% | +4.230 / +0.416 / - / - ns | +6.092 / +0.177 / - / - ns | 9,511 | 0 | 0.29 h |
| `rfdr_scan_ctrl` | c507c11 | 16,874 | 0.270 mm2 | 0 | 30% | +1.509 / +0.436 / +4.083 / +1.700 ns | +3.112 / +0.179 / +6.021 / +0.982 ns | 17,264 | 0 | 1.86 h |
| `rfdr_scan_destripe` | 4076b7f | 22,262 | 0.336 mm2 | 0 | 30% | +3.935 / +0.439 / - / - ns | +6.059 / +0.187 / - / - ns | 22,505 | 0 | 1.64 h |
| `rfdr_scan_parse` | c507c11 | 12,457 | 0.185 mm2 | 0 | 30% | +2.371 / +0.411 / +4.249 / +1.690 ns | +3.450 / +0.173 / +6.111 / +0.949 ns | 12,604 | 0 | 1.18 h |
| `rfdr_scan_report` | 4076b7f | 2,784 | 0.038 mm2 | 1 | 20% | +2.387 / +0.421 / - / - ns | +3.593 / +0.183 / - / - ns | 3,217 | 0 | 0.14 h |

The top-level assembly of the units is not laid out. It needs a floorplan of
unit blocks with their macros and a top-level route of the wide buses between
them, and the whole block (185,045 cells) is over four times what one layout
run can take here. Before that assembly the block's area is the sum of its
units after synthesis, 5.97 mm2 of cells and macros, of which the eleven
macros are 2.40 mm2 (`make synth`, 6c8e7aa). The four scan lanes, which the
scanner holds beside its four parts, are in no layout run.

## Known issues

Failing tests, unmet figures, surviving planted faults and cover bins never
hit are listed with their reasons in `dv/known_issues.list`, which CI
reports without failing. The main ones:

- Timing after a global placement of the whole design misses in the scan
  control and the register file's table writes (see the results table).
- No unit is laid out with its reset release timed, and six units are not
  laid out on their present RTL.
- The scan rate as firmware sees it is 715.4 MB/s against 720.
- Some barriers that need a second program time miss the latency targets:
  at one lane behind a record that fills its stripe (up to 5,400 cycles), a
  cover staged just as its stripe opens (up to 3,952), and idle barriers
  behind a record with no room for its commit (up to 3,967).
- Erases longer than one block's program time fall behind a sustained load
  (`top_perf_segments_4`, 506.0 MB/s).
- The fetch and replay DMA proofs are bounded only.
