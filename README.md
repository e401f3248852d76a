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
| `make gate` | the netlist of `make synth` from X in Icarus through reset, and three top-level tests on it in Verilator (outside CI) |

`.ci/run` installs what it needs and runs lint, elab, test, coverage,
mutants and formal. The test command is `make test`. On a clean clone of
revision 3261afc on 8 cores it took 58.1 minutes, beside three layout runs of
three cores each and, for its first 25 minutes, a synthesis and gate-level
run:

| stage | time | load average at its end |
|---|---|---|
| lint | 4 s | 9.7 |
| elab | 6 s | 9.8 |
| test | 1,758 s | 15.1 |
| coverage | 11 s | 14.3 |
| mutants | 1,429 s | 15.0 |
| formal | 273 s | 11.0 |

It ended with 360 checks passed and none failed. The 21 listed known issues
among the tests failed as listed.

## Features

Everything below is built and exercised by `make test`.

- APB4 register file with the full register map, interrupts and error
  capture. Submission ring fetch in batches of up to eight descriptors, each
  inside one 4 KiB page, and an in-order completion ring with a phase bit that
  is never overrun. Descriptor reads do not count against quiescence.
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
  trailers with a body CRC, lockstep programs, erase-ahead. The next stripe
  is launched into the lanes during the running stripe's array time and
  started 6 cycles after its last status, withdrawn and dealt again after a
  spare retry and dropped after a fault.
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
| payload throughput, four lanes | >= 600 MB/s | 625.0 MB/s (8 seeds, 629.9 on the two with a 2,048-byte group-commit window) | `make test` (`top_perf_throughput_4*`) |
| payload throughput, one lane | >= 170 MB/s | 193.0 MB/s (9 seeds, 194.5 on the seven without a group-commit window) | `make test` (`top_perf_throughput_1*`) |
| loaded barrier latency, four lanes | <= 3,932 cycles | 3,765 over 88 barriers on 8 seeds (3,469 over the 66 without a group-commit window, 3,491 over 30 with barriers in pairs) | `make test` (`top_perf_throughput_4*`, `top_loaded_clustered_4_*`) |
| loaded barrier latency, one lane | <= 3,932 cycles | 5,334 over 90 barriers on 9 seeds, one over the target on seed 113, 3,759 over the 80 of the other eight seeds (3,654 over the 20 with a 2,048-byte group-commit window, 3,681 over 20 with barriers in pairs) | `make test` (`top_perf_throughput_1*`, `top_loaded_clustered_1_*`) |
| idle barrier latency, every lane count | <= 2,062 cycles | 1,999 (5 seeds) | `make test` (`top_perf_barrier_idle*`) |
| scan rate, clean four-lane 2 MiB log | >= 720 MB/s | 743.8 MB/s of page reads from the first read (5 seeds); 701.2 MB/s of log from the scan command to its completion in the scanner unit test, below the target (see the known issues) | `make test` (`top_perf_scan*`, `scanner_scan_rate*`) |
| line and branch coverage, total | >= 90% | 99.3% lines, 99.5% branches, every file at 90% or more | `make coverage` |
| setup slack at 96 MHz, slow corner, before placement | >= 0 | +2.940 ns | `make synth` |
| setup slack at 96 MHz, slow corner, after global placement | >= 0 | -1.590 ns, 689 failing endpoints in the dealer, fetch DMA and scanner (+0.030 ns after `repair_timing`, for reference) | `make synth` |
| cells, flops and macros, full size | | 174,690 cells, 37,524 flops, 11 macros | `make synth` |

The loaded-latency tests keep the throughput load running past the 1 ms
throughput window until each seed has completed its set count of durable
barriers (nine at four lanes, eight at one). Barriers that complete after the
load stops are held to the same target and counted in the table. The rows of
`make test` and `make coverage` were read from the run of `.ci/run` on
revision 3261afc, and the rows of `make synth` from its run on the same
revision.

`make formal` runs these proofs, each with a cover task that reaches the
antecedents of its properties:

| unit | properties | proof |
|---|---|---|
| sequencer, barrier tracker | no LSN issued twice or skipped, issue order, no completion before its commit is programmed | k-induction at depth 8, reset in any cycle |
| stripe dealer, one to four lanes | byte k to lane k mod N, pad bytes, nothing lost, lane count changing between stripes, a stripe dealt ahead sends nothing before its release, a withdrawn pass leaves nothing queued or owed, a stripe dealt again from its first beat | k-induction at depth 2 |
| rings | no unconsumed completion entry overwritten, phase bit once per lap, completions in acceptance order, every ring size, descriptor reads of 1 to 8 entries inside one 4 KiB page | k-induction at depth 8, reset and ring moves in any cycle |
| space manager, one and two lanes of 20 log blocks | no erase of log, no program before erase, no program or erase of a retired block, head never past the checkpoint's segment, one epoch step per wrap | k-induction at depth 4, reset in any cycle |
| fetch DMA, two IDs | bursts of at most 256 bytes inside 4 KiB, AR held, every beat to the framer once and in order, no reorder entry overwritten before it is drained | bounded, 9 cycles |
| replay DMA | AWLEN + 1 beats with WLAST on the last, no burst across 4 KiB, AW and W held, completion after every earlier write response | bounded, 11 cycles |

The space manager's bounded `wrap` task (20 cycles on a ring of 17 blocks)
looks for a checkpoint written for the block that the head enters, in the
cycle it enters it. The proof found that the manager took such a checkpoint
as the head's own lap, so the whole ring counted as free and the erase-ahead
erased log. The checkpoint now counts as a lap behind. The proof's environment
takes only a valid offer, so the take that the space manager accepts in the
cycle after an erase fault (for a stripe started as the fault was decided) is
checked by simulation alone (`space_mgr_take_fault_race`). The fetch and replay
proofs by k-induction did not close (see the known issues). Every property is
also a concurrent assertion that the unit testbenches run in Verilator.

The planted-fault table (deliberate test bugs, applied to copies only) holds
77 rows: 25 of the first draw, 24 of a second draw that takes one control and
one datapath line from each of twelve units the first draw missed, 13 placed
by hand for the proofs, 6 placed by hand in the logic of stripes launched
ahead (a control and a datapath line in each of the stripe writer, dealer and
lane engine) and 9 placed by hand in the fixes of the RTL review findings. In
the last `make mutants` run 71 rows were caught by their test or proof and 6
proved equivalent (M08, M17, M43, M45 and M46 by miter, M30 by eqy). No row
is waived.

The idle-latency tests also report three cases that need a second program
time (see the known issues), up to 3,967 cycles.

Layout (`make pnr`) runs unit by unit at full size, because the whole block
(174,690 cells) is about four times what one run takes, and reduced sizes
would shrink the very tables and buffers whose timing matters. The scanner is
laid out as its four parts. The ports are timed against the clock at one of
the unit's own registers rather than at the clock port. The macros of
`rfdr_staging` and `rfdr_scan_report` are placed by hand with their ports off
the edges the macros line. The staging macros stand in pairs whose pin edges
face a 180 um channel, because pins facing a 40 um gap left global routing
with an overflow of 99, and the unit is placed without the routability mode of
global placement, which held it for over 50 minutes.

The top-level assembly of the units is not laid out. It needs a floorplan of
unit blocks with their macros and a top-level route of the wide buses between
them, and no run of the whole block fits the time a layout run may take here.
Before that assembly, the block's area is the sum of its units: 5.82 mm2 of
cells and macros after synthesis (`make synth` of revision 3261afc), of which
the eleven macros are 2.40 mm2.

Results of `make pnr`, each run with two or three cores beside two other
layout runs, the simulations and CI (load average 6 to 25). The RTL of each
unit is the same at its revision as in the present tree. The wall time is the
flow's own, from synthesis to the last report.

| unit | revision | cells | cell area | macros | core utilization | slow setup / hold | fast setup / hold | routed nets | DRC | wall time | result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `rfdr_replay_dma` | 195be7c | 10,009 | 0.173 mm2 | 0 | 30% | +4.132 / +0.419 ns | +6.055 / +0.181 ns | 10,155 | 0 | 2.92 h | passes every check |
| `rfdr_staging` | 195be7c | 8,416 | 0.122 mm2 | 8 (2.11 mm2) | 30% | +0.900 / +0.389 ns | +5.495 / +0.173 ns | 9,778 | 0 | 3.21 h | passes every check |
| `rfdr_scan_report` | 195be7c | 2,784 | 0.038 mm2 | 1 | 20% | +2.387 / +0.421 ns | +3.593 / +0.183 ns | 3,217 | 0 | 0.39 h, and 52 minutes paused while CI ran | passes every check |
| `rfdr_lane_engine` | 4f7424d | 6,238 | 0.117 mm2 | 0 | 30% | +3.588 / +0.429 ns | +5.824 / +0.182 ns | 6,532 | 0 | 0.70 h | passes every check |
| `rfdr_regs` | e3709ad | 3,135 | 0.052 mm2 | 0 | 30% | +3.166 / +0.412 ns | +5.667 / +0.172 ns | 3,500 | 0 | 0.18 h | passes every check |
| `rfdr_framer` | 4f7424d | 26,137 | 0.431 mm2 | 0 | 30% | +2.512 / +0.411 ns | +5.399 / +0.164 ns | 26,204 | 0 | 2.15 h | passes every check |
| `rfdr_fetch_dma` | 3261afc | 13,961 | 0.251 mm2 | 2 | 30% | +0.860 / +0.437 ns | +5.589 / +0.182 ns | 14,145 | 0 | 0.44 h | passes every check |
| `rfdr_stripe_writer` | 5182f6e | 35,832 | 0.621 mm2 | 0 | 30% | +2.613 / +0.413 ns | +5.429 / +0.176 ns | 36,058 | 0 | 2.01 h | passes every check |
| `rfdr_space_mgr` | e3709ad | 19,011 | 0.280 mm2 | 0 | 30% | +2.930 / +0.393 ns | +5.564 / +0.171 ns | 19,292 | 0 | 2.18 h | passes every check |
| `rfdr_sequencer` | 37ce354 | 13,795 | 0.234 mm2 | 0 | 30% | +2.801 / +0.410 ns | +5.524 / +0.173 ns | 14,025 | 0 | 0.35 h | passes every check |
| `rfdr_scan_ctrl` | cb51b29 | 11,985 | 0.206 mm2 | 0 | 30% | +2.751 / +0.399 ns | +3.770 / +0.166 ns | 12,412 | 0 | 0.38 h | passes every check |
| `rfdr_barrier_tracker` | 37ce354 | 12,205 | 0.193 mm2 | 0 | 30% | +2.786 / +0.468 ns | +5.528 / +0.194 ns | 12,367 | 0 | 0.48 h | passes every check |

`rfdr_staging` had failed hold at the slow corner by 0.093 ns, because the
hold repair before routing estimated its macros' data pins 0.59 ns faster
than the routed design. Hold into the macros' clock pins is now repaired
against 0.7 ns more than the other registers (`syn/pnr/hold.tcl`), and
sign-off takes that margin away again. The core rails also stop at the core
edge, because rails extended to the ring left Metal3 spacing violations under
the ring in `rfdr_rings`. `rfdr_rings` passed every check on revision 195be7c
(+2.863 ns slow setup), before its descriptor batches were cut at the 4 KiB
page, and has no result on its present RTL. `rfdr_scan_parse` and
`rfdr_scan_destripe` have no `make pnr` result either (see the known issues).

`make gate` passed on the netlist of `make synth` of revision 3261afc: the reset
from X in Icarus with every control output known, and `top_smoke_one_append`
(an append and a durable barrier), `top_power_cut_basic` (a power cut and its
scan) and `top_program_fail_l1` (a program fail and its retry) in Verilator,
each checked by the testbench's reference model and scoreboard as at RTL. The
run took 11 minutes, after a synthesis of 12 minutes.

## Known issues

Open faults, unmet or unmeasured figures and features that are not complete.
Failing tests, surviving planted faults and cover bins never hit are listed
with their reasons in `dv/known_issues.list`, which CI reports without
failing.

- At three and four lanes the barrier whose cover ends 1 to 8 bytes before
  a stripe end (`top_barrier_stripe_end`) takes two program times plus up to
  36 cycles (3,968 cycles at three lanes, 3,967 at four) against the
  architecture's two program times plus 30 (3,962). At one and two lanes the
  worst is 3,961 cycles. The next stripe is launched 6 cycles after the last
  status of the one before it, so two stripes in series take 1,972 cycles
  from launch to launch. The excess is the prefill of eight beats that three
  and four lanes wait for, because a shorter prefill let a lane queue run dry
  inside a unit when staging was withheld (`stripe_writer_stall`,
  `stripe_writer_stall_three*`).
- A loaded barrier whose cover is staged just after its stripe window opens
  still misses the target at one lane (`top_loaded_turnaround_1_*`, up to
  3,950 cycles against 3,932). The cover's stripe is launched 5 or 6 cycles
  before the cover is staged, and the commit's stripe follows it after one
  program time and 6 cycles, so the barrier completes two program times and
  15 to 18 cycles after the cover is staged.
- A loaded durable barrier posted after its cover was placed, where the cover
  ends 1 to 4 bytes into the next stripe, takes up to 3,952 cycles against
  3,932. The stripe is closed before a cover that does not fit only while
  the barrier follows the cover in the input queue, so here the cover's CRC
  waits for the next stripe and holds back the stripe ahead of it. At four
  lanes the lanes then stand idle for 278 to 577 cycles
  (`top_loaded_turnaround_4_*`, which also fail because they never reach the
  case above).
- One barrier of `top_perf_throughput_1_s113` takes 5,334 cycles against
  3,932. It is the full-unit case below, reached by the uniform load. The
  cover has 4,048 payload bytes, starts its one-lane stripe and ends 4 bytes
  before the stripe end, so the commit ends in the next stripe. The stripe
  ahead is programmed 1,374 cycles after the cover is staged, and the cover's
  stripe and the commit's stripe are then programmed one after the other.
- At one lane, a durable barrier right behind a record of 4,041 to 4,052
  payload bytes that starts its stripe leaves no room for the commit, so the
  commit's stripe is programmed after the cover's
  (`top_loaded_full_unit_1_*`, every seed, up to 5,399 cycles against
  3,932). The barrier completes 3,953 cycles or more after the cover's stripe
  is launched, so the target cannot be met while such a cover starts its
  stripe. Such records lie within the stated load.
- Idle barriers that need a second program time, measured by
  `top_perf_barrier_idle` and `top_barrier_room_idle_*_near` and not held to
  the one-program target: a record that leaves no room for its commit in its
  stripe (up to 3,967 cycles), a record larger than the room left behind a
  partly filled stripe (up to 3,631), and a record larger than a stripe (up
  to 3,939).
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
- `top_series_erase_l4` asks for two stripes started in series within one
  4,800-cycle erase on its seed. With stripes launched ahead the load stages
  them 2,000 to 2,500 cycles apart, so only one starts there and the test
  reports that its case is not reached. `top_series_erase_long_l4` runs the
  same case with a 9,600-cycle erase and reaches it.
- The fetch and replay DMA proofs are bounded (9 and 11 cycles after reset).
  k-induction with the relations it needs (stream counters against the ring
  pointers, every ring flag against the beat its slot holds, the bursts
  waiting in each queue) did not finish within five minutes a task, so no
  unbounded result is claimed. The fetch proof runs with two IDs, and its
  reorder-ring rule is far from a ring wrap at that depth. The unit
  testbenches check the same rules on every beat, burst and response.
- The scanner takes the lane count of a stripe from lane 0's first read, and
  checks lanes 1 to 3 against it in the same pass. When lane 0's first read
  is an older lap with fewer lanes and its unit is found in a spare (an
  unsaved remap), the other lanes are never checked again against the
  spare's lane count, so the log ends there with a gap
  (`scanner_spare_lane_count`). A fix makes the other lanes wait for lane 0's
  probes, which adds probe rounds at every log end, and has not been made.
- A mode command whose new generation passes over the checkpoint completes at
  once, and its generation waits in the space manager with STATUS.LOG_FULL
  set until a checkpoint write moves the checkpoint on. The specification
  says the command waits, so `top_mode_ckpt_jump_*` fail. Nothing is erased
  in the blocks passed over, and the log and a later scan are correct.
- The architecture's erase-time limit t_e <= F (2k - 1) / k^2 holds only for
  the first segment after an idle log. Under a sustained load each lane
  erases the k blocks of the next segment one after another while k blocks
  are programmed, so the limit is one block's program time, 125,824 cycles,
  which the specification now states. `top_perf_segments_4` (a 188,000-cycle
  erase, inside the first limit only) reads 506.0 MB/s against 600.
- Found by reasoning and listed in `dv/known_issues.list`, not run: a second
  spare request of a lane while its first waits out a firmware table write,
  a firmware write to a table entry that an allocation or conversion changes
  in the same cycles (the specification gives no rule), and two orders of
  NEXT_LSN writes around a media fault (a scan between the fault and the
  next generation, and a write accepted two or three cycles before the
  fault).
- The microarchitecture says that a host record ends in the last 11 bytes of
  a stripe from an empty stripe as well only at one lane, for 4,041 to 4,052
  payload bytes. It does so whenever the record with its 12 bytes of
  overhead is 0 to 11 bytes short of a whole number of stripes (for example
  8,105 to 8,116 payload bytes at one or two lanes). Only the one-lane case is
  simulated (`sequencer_placement`).
- Two cover bins of the gap cause crossed with the closed flag cannot be
  reached by the specification's rules (a closed stale epoch, an open
  dropped-at-media-fault entry) and are listed.
- Timing after a global placement of the whole design fails at 96 MHz by
  1.590 ns with 689 failing endpoints (`make synth` of revision 3261afc,
  after `repair_design`): 561 in the stripe writer's dealer, from its
  remaining count and withdraw into the lane queues, 120 in the fetch DMA,
  from the busy IDs into the burst splitter, and 8 in the scanner. The same
  placement after `repair_timing`, reported for reference only, meets timing
  with +0.030 ns, and every unit laid out on its own passes (see the layout
  table). The placed figure varies by more than 1 ns from one placement to
  the next: the same check gave -1.837 ns on revision 3facea2, with the
  dealer's withdraw as the worst path, and -0.415 ns on 4f7424d, with the
  fetch DMA's drain pointer as the worst path. A withdraw registered once per
  load group, as the dealer's start is, has not been made.
- The same placed run leaves 138 slew and fanout violations after
  `repair_design` (`rules_by_unit.txt` of `make synth`). 119 are slew in the
  staging unit, on its macros' address and data inputs and the buffers that
  drive them, and 6 on the fetch DMA's reorder macros, whose Liberty limit
  of 0.60 ns the long wires of a free whole-block placement exceed; the
  staging layout places its macros by hand beside their drivers, and the
  fetch DMA layout places its two macros with the flow's macro placer. 6 are
  slew in the scanner. The other 7 are `sg13g2_buf_1` cells that synthesis
  put behind registers with 10 loads against the default fanout limit of 8
  (3 in the space manager, 2 in the dealer's lane queues, 1 each in the
  fetch DMA and sequencer), which `repair_design` did not split, and the set
  changes from one placement to the next.
- Layout: of the fifteen units that `make pnr` names, twelve pass every check
  on their present RTL. `rfdr_scan_parse`, `rfdr_scan_destripe` and
  `rfdr_rings` (whose batches are now cut at the 4 KiB page) were still being
  laid out when the time ran out; the parser and de-striper were started only
  after the units whose RTL the review fixes changed. Each run took 0.2 to
  2.2 hours here.
- CI took 58.1 minutes on 8 cores beside three layout runs, against the 50
  it aims at. It was not timed alone; the run before the review fixes took
  48.9 minutes with a synthesis beside it, and the fixes added 36 tests and
  9 planted faults, so it is likely over 50 minutes alone as well. The test
  stage takes 29 minutes and the planted faults 24.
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
