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
mutants and formal. The test command is `make test`. Its last complete run,
on a clean clone of revision 3261afc on 8 cores beside three layout runs,
took 58.1 minutes (test 1,758 s, mutants 1,429 s, formal 273 s) and passed.
On revision a934e9b its test stage took 1,697 s beside a synthesis, a gate
run and a layout run. That stage failed seven tests whose set-up wrote
NEXT_LSN or HEAD within the hold that the register rules now put after a CTRL
or CKPT_BLOCK write, and the coverage stage found the trailer check at 86.1%
of lines. The present tree waits for STATUS.QUIESCED in those set-ups and
selects the trailer check's own block in one place. The affected tests were
run again on it, but no complete run of `.ci/run` was made on it here. CI has
not been timed alone.

## Features

Everything below is built and exercised by `make test`.

- APB4 register file with the full register map, interrupts and error
  capture. Submission ring fetch in batches of up to eight descriptors, each
  inside one 4 KiB page, and an in-order completion ring with a phase bit that
  is never overrun. Writes that need a quiesced log (NEXT_LSN, HEAD,
  BBT_SPARE, and ring moves with CTRL.ENABLE clear) are judged on the state
  of their own cycle, so nothing starts between the decision and the write.
  Descriptor reads count against them but not against mode and scan
  commands.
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
  block, bad-block table, media fault and a new generation after it, whose
  start names the later of the last record programmed and the last NEXT_LSN
  write. A mode command whose generation passes over the checkpoint waits for
  a checkpoint write.
- Redo scan with header and trailer correction, spare probes of every unit
  that does not continue the log (lanes 1 to 3 judged again when a spare
  changes lane 0's lane count or epoch), gap list with causes, generation
  continuation across power cycles, durable tail.
- Builds with fewer than four lanes (`top_l2_*` run a two-lane build).

## Measured results

Each figure is the worst over the registered seeds of its test (five or more
per figure), from `make test` of the final tree.

| figure | target | measured, worst | make target |
|---|---|---|---|
| payload throughput, four lanes | >= 600 MB/s | 619.0 MB/s (8 seeds, 629.9 on the two with a 2,048-byte group-commit window) | `make test` (`top_perf_throughput_4*`) |
| payload throughput, one lane | >= 170 MB/s | 193.0 MB/s (9 seeds, 194.5 on the seven without a group-commit window) | `make test` (`top_perf_throughput_1*`) |
| loaded barrier latency, four lanes | <= 3,932 cycles | 3,765 on 8 seeds | `make test` (`top_perf_throughput_4*`, `top_loaded_clustered_4_*`) |
| loaded barrier latency, one lane | <= 3,932 cycles | 5,334 on seed 113, one barrier over the target, 3,718 on the other eight seeds | `make test` (`top_perf_throughput_1*`, `top_loaded_clustered_1_*`) |
| idle barrier latency, every lane count | <= 2,062 cycles | 1,999 (5 seeds) | `make test` (`top_perf_barrier_idle*`) |
| scan rate, clean four-lane 2 MiB log | >= 720 MB/s | of log bytes from the scan descriptor to its completion, as firmware sees it: 698.1 MB/s (5 seeds), below the target; the same in the scanner unit test, 706.7 MB/s (2 seeds); of page reads from the first read: 749.6 MB/s (5 seeds) | `make test` (`top_perf_scan_user*`, `scanner_scan_rate*`, `top_perf_scan*`) |
| line and branch coverage, total | >= 90% | 99.3% lines, 99.5% branches, every file at 90% or more | `make coverage` |
| setup slack at 96 MHz, slow corner, before placement | >= 0 | +2.675 ns | `make synth` |
| setup slack at 96 MHz, slow corner, after global placement | >= 0 | -0.412 ns, 63 failing endpoints in the register file, scanner, replay DMA, stripe writer and sequencer (+0.001 ns after `repair_timing`, for reference) | `make synth` |
| cells, flops and macros, full size | | 178,951 cells, 37,607 flops, 11 macros | `make synth` |

The loaded-latency tests keep the throughput load running past the 1 ms
throughput window until each seed has completed its set count of durable
barriers (nine at four lanes, eight at one). Barriers that complete after the
load stops are held to the same target and counted in the table. The rows of
`make test` were read from the test stage of `.ci/run` on revision a934e9b
(the RTL of the present tree but for a refactor of the trailer check's own
block select), the coverage row from the run of `.ci/run` on revision
3261afc, and the rows of `make synth` from its run on revision 11d4482, whose
RTL is that of a934e9b.

`make formal` runs these proofs, each with a cover task that reaches the
antecedents of its properties:

| unit | properties | proof |
|---|---|---|
| sequencer, barrier tracker | no LSN issued twice or skipped, issue order, no completion before its commit is programmed, a barrier held in the sequencer's handoff register at a media fault completes with the fault, none held around a mode command | k-induction at depth 8, reset in any cycle |
| stripe dealer, one to four lanes | byte k to lane k mod N, pad bytes, nothing lost, lane count changing between stripes, a stripe dealt ahead sends nothing before its release, a withdrawn pass leaves nothing queued or owed, a stripe dealt again from its first beat | k-induction at depth 2 |
| rings | no unconsumed completion entry overwritten, phase bit once per lap, completions in acceptance order, every ring size, descriptor reads of 1 to 8 entries inside one 4 KiB page, no ring moved while a descriptor or completion of it is in flight (`rule` task) | k-induction at depth 8, reset and ring moves in any cycle |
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
90 rows: 25 of the first draw, 24 of a second draw that takes one control and
one datapath line from each of twelve units the first draw missed, 13 placed
by hand for the proofs, 6 placed by hand in the logic of stripes launched
ahead, 7 in the fixes of earlier RTL review findings and 15 in the fixes of
the register, mode, placement, generation-start and scanner findings (M105 to
M119). Two rows left the table with the stripe writer lines they were placed
on. In the last complete `make mutants` run (revision 3261afc) every row was
caught by its test or proof or proved equivalent (M08, M17, M43, M45 and M46
by miter, M30 by eqy). The rows of the files changed since were run on their
branches before the merge: all were caught but M110 (a mode command decided
without the sequencer's own idle flag), which the sequencer proof leaves
undecided and which is listed, and the fetch DMA and dealer rows M35, M36,
M45, M46, M92, M93 and M102, which were not run on the new RTL there.

The idle-latency tests also report three cases that need a second program
time (see the known issues), up to 3,967 cycles.

Layout (`make pnr`) runs unit by unit at full size, because the whole block
(178,951 cells) is about four times what one run takes, and reduced sizes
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
Before that assembly, the block's area is the sum of its units: 5.85 mm2 of
cells and macros after synthesis (`make synth` of revision 11d4482), of which
the eleven macros are 2.40 mm2.

Results of `make pnr`, each run with two or three cores beside two other
layout runs, the simulations and CI (load average 6 to 25). The wall time is
the flow's own, from synthesis to the last report. Six units have new RTL
since their run, so their rows are results of that revision only, and those
units have no result on the present RTL.

| unit | revision | cells | cell area | macros | core utilization | slow setup / hold | fast setup / hold | routed nets | DRC | wall time | result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `rfdr_replay_dma` | 195be7c | 10,009 | 0.173 mm2 | 0 | 30% | +4.132 / +0.419 ns | +6.055 / +0.181 ns | 10,155 | 0 | 2.92 h | passes every check |
| `rfdr_staging` | 195be7c | 8,416 | 0.122 mm2 | 8 (2.11 mm2) | 30% | +0.900 / +0.389 ns | +5.495 / +0.173 ns | 9,778 | 0 | 3.21 h | passes every check |
| `rfdr_scan_report` | 195be7c | 2,784 | 0.038 mm2 | 1 | 20% | +2.387 / +0.421 ns | +3.593 / +0.183 ns | 3,217 | 0 | 0.39 h, and 52 minutes paused while CI ran | passes every check |
| `rfdr_lane_engine` | 4f7424d | 6,238 | 0.117 mm2 | 0 | 30% | +3.588 / +0.429 ns | +5.824 / +0.182 ns | 6,532 | 0 | 0.70 h | passes every check |
| `rfdr_regs` | e3709ad | 3,135 | 0.052 mm2 | 0 | 30% | +3.166 / +0.412 ns | +5.667 / +0.172 ns | 3,500 | 0 | 0.18 h | passed every check, RTL changed since |
| `rfdr_framer` | 4f7424d | 26,137 | 0.431 mm2 | 0 | 30% | +2.512 / +0.411 ns | +5.399 / +0.164 ns | 26,204 | 0 | 2.15 h | passes every check |
| `rfdr_fetch_dma` | 3261afc | 13,961 | 0.251 mm2 | 2 | 30% | +0.860 / +0.437 ns | +5.589 / +0.182 ns | 14,145 | 0 | 0.44 h | passed every check, RTL changed since |
| `rfdr_stripe_writer` | 5182f6e | 35,832 | 0.621 mm2 | 0 | 30% | +2.613 / +0.413 ns | +5.429 / +0.176 ns | 36,058 | 0 | 2.01 h | passed every check, RTL changed since |
| `rfdr_space_mgr` | e3709ad | 19,011 | 0.280 mm2 | 0 | 30% | +2.930 / +0.393 ns | +5.564 / +0.171 ns | 19,292 | 0 | 2.18 h | passed every check, RTL changed since |
| `rfdr_sequencer` | 37ce354 | 13,795 | 0.234 mm2 | 0 | 30% | +2.801 / +0.410 ns | +5.524 / +0.173 ns | 14,025 | 0 | 0.35 h | passed every check, RTL changed since |
| `rfdr_scan_ctrl` | cb51b29 | 11,985 | 0.206 mm2 | 0 | 30% | +2.751 / +0.399 ns | +3.770 / +0.166 ns | 12,412 | 0 | 0.38 h | passed every check, RTL changed since |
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

`make gate` passed on the netlist of `make synth` of revision 11d4482: the reset
from X in Icarus with every control output known, and `top_smoke_one_append`
(an append and a durable barrier), `top_power_cut_basic` (a power cut and its
scan) and `top_program_fail_l1` (a program fail and its retry) in Verilator,
each checked by the testbench's reference model and scoreboard as at RTL. The
Verilator tests ran with the testbench of revision a934e9b on that netlist,
and the synthesis took 21 minutes.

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
- The scan rate as firmware sees it misses the target: 698.1 MB/s of log
  from the scan descriptor to its completion (`top_perf_scan_user*`) and
  706.7 MB/s in the scanner unit test (`scanner_scan_rate*`), against 720.
  Stripe reads now go out one stripe ahead of the free staging slots, but the
  nine reads at the log's erased end (the erased stripe, the next stripe,
  page 0 of the next segment and their spare probes) are still read one
  after another, each waiting for the check of the page before it.
- The four-lane throughput of seed 104 fell from 627.5 MB/s to 619.0 MB/s
  with the merged register, mode and scanner changes. It is above the 600
  MB/s target but below the 625.0 MB/s that the tree gave before them, and
  the cause has not been traced.
- `top_cq_move_sweep` fails. A CQ_SIZE write set up one cycle before a
  completion's write response is accepted, because the rings count a
  completion as written at its last data beat, while the test holds it owed
  until the write response. The specification does not say which ends the
  completion's flight.
- The fetch and replay DMA proofs are bounded (9 and 11 cycles after reset).
  k-induction with the relations it needs (stream counters against the ring
  pointers, every ring flag against the beat its slot holds, the bursts
  waiting in each queue) did not finish within five minutes a task, so no
  unbounded result is claimed. The fetch proof runs with two IDs, and its
  reorder-ring rule is far from a ring wrap at that depth. The unit
  testbenches check the same rules on every beat, burst and response.
- The architecture's erase-time limit t_e <= F (2k - 1) / k^2 holds only for
  the first segment after an idle log. Under a sustained load each lane
  erases the k blocks of the next segment one after another while k blocks
  are programmed, so the limit is one block's program time, 125,824 cycles,
  which the specification now states. `top_perf_segments_4` (a 188,000-cycle
  erase, inside the first limit only) reads 506.0 MB/s against 600.
- Found by reasoning and listed in `dv/known_issues.list`, not run: a second
  spare request of a lane while its first waits out a firmware table write,
  and a BBT_SPARE write in media fault, where the log counts as quiesced and
  the write is accepted although a lane may still be getting a spare.
- The planted fault M110 (a mode command decided without the sequencer's own
  idle flag) survives the sequencer proof as undecided: the induction fails
  and the base case of depth 8 does not reach the case.
- `top_gen_fault_lsn_after_corrupt` resumes behind a header broken on reads
  only, inside a generation that a mode command opened without a HEAD write.
  The reference checker cannot place that generation's first stripe, so the
  test checks the scans as read and the scoreboard, not the stored image.
- Two cover bins of the gap cause crossed with the closed flag cannot be
  reached by the specification's rules (a closed stale epoch, an open
  dropped-at-media-fault entry) and are listed.
- Timing after a global placement of the whole design fails at 96 MHz by
  0.412 ns with 63 failing endpoints (`make synth` of revision 11d4482, after
  `repair_design`). The dealer and the fetch DMA, which held 681 of the 689
  failing endpoints of revision 3261afc, now pass with their pad mask, free
  ID, drain head and write addresses registered. The paths that fail now are
  the register file's read data from the APB address (-0.412 ns, 9 endpoints),
  the scanner's trailer check from its probe state (-0.355 ns), the replay
  DMA's quiet count into its jump queue (-0.328 ns, 48 endpoints, RTL
  unchanged), the stripe book's seal queue into the stripe writer (-0.177 ns)
  and the sequencer's input queue into its head register through the new
  size modulo the stripe (-0.050 ns). The same placement after
  `repair_timing`, for reference only, meets timing with +0.001 ns. A withdraw
  registered once per load group in the dealer has not been made.
- `repair_design` now runs a second pass after placement and leaves no slew,
  load or fanout violation (36 after its first pass, slew on the staging and
  fetch DMA macro inputs in the free whole-block placement). ABC buffers to
  the library's fanout limit of 8.
- Layout: of the fifteen units that `make pnr` names, six pass every check on
  their present RTL (`rfdr_replay_dma`, `rfdr_staging`, `rfdr_scan_report`,
  `rfdr_lane_engine`, `rfdr_framer` and `rfdr_barrier_tracker`). The fetch
  DMA, stripe writer, space manager, sequencer, scan control, register file
  and rings have new RTL and must be laid out again. `rfdr_scan_parse` and
  `rfdr_scan_destripe`, whose RTL is unchanged, were stopped in detailed
  routing after 2.8 hours each on three cores beside CI and the other runs,
  and no unit has failed a complete attempt.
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
- The register file, rings and space manager testbenches connect their units
  by name with `.*`. The other unit testbenches still repeat their port maps;
  the DMA testbenches keep theirs because renaming their signals changes
  Verilator's random stimulus and loses a rare case in `replay_dma_seed2`.
  The stray-response handling of the two DMAs is written twice, and the DMA
  testbenches share one harness.
