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
8 cores it took 21.5 minutes: lint 7 s, elab 12 s, test 800 s, coverage
11 s, mutants 360 s and formal 97 s (a `make synth` ran beside it).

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
| payload throughput, four lanes | >= 600 MB/s | 635.9 MB/s (6 seeds) | `make test` (`top_perf_throughput_4*`) |
| payload throughput, one lane | >= 170 MB/s | 194.5 MB/s (7 seeds) | `make test` (`top_perf_throughput_1*`) |
| loaded barrier latency, four lanes | <= 3,932 cycles | 3,845 | `make test` (`top_perf_throughput_4*`) |
| loaded barrier latency, one lane | <= 3,932 cycles | 3,751 | `make test` (`top_perf_throughput_1*`) |
| idle barrier latency, every lane count | <= 2,062 cycles | 1,998 (5 seeds) | `make test` (`top_perf_barrier_idle*`) |
| scan rate, clean four-lane 2 MiB log | >= 720 MB/s | 752.1 MB/s (5 seeds) | `make test` (`top_perf_scan*`) |
| line and branch coverage, total | >= 90% | 98.9% lines, 99.0% branches, every file >= 92% | `make coverage` |
| setup slack at 96 MHz, slow corner, before placement | >= 0 | +1.971 ns | `make synth` |
| setup slack at 96 MHz, slow corner, after global placement | >= 0 | -15.830 ns, 4,620 failing endpoints | `make synth` |
| cells, flops and macros, full size | | 160,622 cells, 33,500 flops, 11 macros | `make synth` |

`make formal` proves the sequencer and the barrier tracker by k-induction at
depth 8 with a reset allowed in any cycle (covers to depth 16 and 24), and the
stripe dealer at one to four lanes by k-induction at depth 2 with the lane
count changing between stripes (covers to depth 32). `make mutants` catches
26 of the 30 planted faults with their tests and proves M30 equivalent. The
other three are known issues.

The idle-latency test also reports three cases that need a second program
time (see the known issues), up to 3,972 cycles.

Layout (`make pnr`) runs unit by unit at full size, because the whole block
is about four times what one run takes, and reduced sizes would shrink the
very tables and buffers whose timing matters. The scanner is laid out as its
four parts. Only one unit has finished, on an earlier revision of the fetch
DMA (before its shared reorder ring and stray-response handling):

| unit | cells | area | macros | slow setup / hold | fast setup / hold | routing |
|---|---|---|---|---|---|---|
| `rfdr_fetch_dma` | 10,735 | 0.188 mm2 | 2 | +2.541 / -0.114 ns | +5.350 / +0.004 ns | all nets routed, 0 DRC |

## Known issues

Open faults, unmet or unmeasured figures and features that are not complete.
Failing tests, surviving planted faults and cover bins never hit are listed
with their reasons in `dv/known_issues.list`, which CI reports without
failing.

- The barrier whose cover ends within 12 bytes of a stripe end
  (`top_barrier_stripe_end`) takes two program times plus 36 to 49 cycles
  against the architecture's two program times plus 30, because each stripe
  costs about 20 cycles of turnaround (release to launch, the lane prefill,
  status to release). The same turnaround leaves a small margin for a loaded
  barrier whose cover is staged just after its stripe opens behind a full
  stripe (3,954 to 3,964 cycles seen in traces, not on a registered seed).
  Dealing the next stripe during the current one's array time would remove
  it, which changes the lockstep rule and the dealer proof.
- Idle barriers that need a second program time, measured by
  `top_perf_barrier_idle` and not held to the one-program target: a record
  that leaves no room for its commit in its stripe (up to 3,972 cycles), a
  record larger than the room left behind a partly filled stripe (up to
  3,358), and a record larger than a stripe (up to 3,955).
- Found by reasoning, no test: two durable barriers within two stripes of
  each other can take up to three program times, because stripes closed by a
  commit are counted as bytes in the staging window; and at one lane a cover
  of 4,041 to 4,052 payload bytes that starts a stripe leaves no room for its
  commit, so a barrier right after it under load takes about three program
  times.
- The scanner unit test's scan-rate check now fails: its lane model never
  overlaps page reads with array time, and the spare probes at the erased end
  of the log add about 18,500 cycles, so it reads at 708.7 MB/s. The check
  runs as its own tests (`scanner_scan_rate*`), and the other scanner unit
  tests skip it. `top_perf_scan`, with the flash model of the
  specification, reads at 752.1 MB/s or more.
- Three planted faults survive without an equivalence proof: M08, M17 and
  M26. Each is argued equivalent, but eqy with induction or PDR did not
  close, and only two rows of the table may be waived. M30 is proved
  equivalent by `dv/equiv/M30.eqy` within `make mutants`.
- Four cover bins of the gap cause crossed with the closed flag are never
  hit. Two cannot be reached by the specification's rules (a closed stale
  epoch, an open dropped-at-media-fault entry), and two need logs that no
  test builds.
- Timing after a global placement of the whole design fails at 96 MHz
  (`make synth`): -15.830 ns worst setup slack, 4,620 failing endpoints, and
  31,660 slew, load and fanout violations that `repair_design` left. The two
  worst paths have a single stage of 7.6 ns and 12.9 ns, nets left unbuffered
  across the die: the stripe writer's book (`rec_aligned_q` to `stop_q`) and
  the de-striper's line register into the staging address. Behind them come
  the framer (-4.9 ns, packing position into the CRC state), the barrier
  tracker (-4.5 ns, head pointer to the completion register), the APB read
  path of the bad-block table (-6.3 ns to `apb_rsp_o`), the sequencer
  (-2.5 ns, stripe room update) and the replay DMA (-2.0 ns). Before
  placement the slack is +1.971 ns. The paths that a trial placement of an
  earlier revision showed as worst (sequencer dispatch, the rings' batch
  arithmetic, the scanner's parse-to-destripe ready, the replay DMA's write
  address) were registered or split, and none of them is among the worst now.
- Layout: only `rfdr_fetch_dma` has been through `make pnr` (an earlier
  revision, one attempt). It routes with no DRC violation and meets setup
  at both corners, but misses hold at the slow corner by 0.114 ns. The other
  14 runs have not been made.
- Gate level: the reset check from X in Icarus passed on the netlist of
  `make synth`. One top-level test on the netlist has not been run to the
  end.
- Stream byte positions cross 2^32 only in the unit testbenches. At the top
  level it takes 4 GiB of logging, about 690 million cycles. LSNs cross 2^32
  at the top level (`top_lsn_wrap_cut_*`).
- With eight table entries and 16 spares per lane, the bad-block table runs
  out before the spare pool, so `top_spare_exhausted` exhausts the table, not
  the pool. The pool is emptied in the stripe writer and lane engine tests.
- The framer's latency from the last payload beat to the record being staged
  is 10 to 14 cycles, not one fixed figure.
- An abort marker is sequenced when the fetch error is known, so a durable
  barrier issued before that point does not make the marker durable. The
  specification states this. The append's READ_ERROR completion still reports
  the failure.
- The unit testbenches repeat the port maps of their units, and the stray
  response handling of the two DMAs is written twice. The DMA testbenches
  share one harness.
