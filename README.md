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
| `make test` | every test in `dv/tests.list`, ends with `N passed, N failed` |
| `make formal` | the SymbiYosys proofs in `dv/formal/` |
| `make mutants` | the planted-fault table `dv/mutants.tsv` |
| `make coverage` | line and branch coverage of the RTL over all tests |
| `make model` | the Murphi protocol models (needs rumur, outside CI) |
| `make synth` | Yosys and OpenSTA on IHP SG13G2 at 96 MHz (outside CI) |

`.ci/run` installs what it needs and runs lint, elab, test, mutants and
formal. The test command is `make test`.

## Features

Everything below is built and exercised by `make test`.

- APB4 register file with the full register map, interrupts and error
  capture. Submission ring fetch in batches of up to eight descriptors and an
  in-order completion ring with a phase bit that is never overrun.
- Appends of 0 to 65,535 bytes from 16 streams, LSNs in submission order,
  reserved types rejected, payload read errors kept with an abort marker.
- AXI4 fetch with eight bursts in flight on IDs 0-7, out-of-order return and a
  2 KiB reorder buffer on two-port macros. AXI4 replay writes with long
  bursts.
- Header SEC-DED (Hsiao 64,56) and CRC-32 (zlib) at 8 bytes a cycle, a 64 KiB
  staging ring on eight single-port macros.
- Striping over one to four lanes with pad and fill, SEC-DED protected
  trailers with a body CRC, lockstep programs, erase-ahead.
- Durable and lazy barriers, 16 in flight, group commit, completion in issue
  order.
- Program-fail retry into up to two spares, bad-block table, media fault.
- Redo scan with header and trailer correction, spare probes, gap list with
  causes, generation continuation across power cycles, durable tail.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| payload throughput, four lanes | >= 600 MB/s | 606.0 MB/s | `make test` (`top_perf_throughput_4`) |
| payload throughput, one lane | >= 170 MB/s | 197.7 MB/s | `make test` (`top_perf_throughput_1`) |
| loaded barrier latency, four lanes | <= 3,932 cycles | worst 3,152 | `make test` (`top_perf_throughput_4`) |
| loaded barrier latency, one lane | <= 3,932 cycles | worst 3,439 | `make test` (`top_perf_throughput_1`) |
| idle barrier latency, every lane count | <= 2,062 cycles | worst 1,998 | `make test` (`top_perf_barrier_idle`) |
| scan rate, clean four-lane 2 MiB log | >= 720 MB/s | 772.4 MB/s | `make test` (`top_perf_scan`) |
| setup slack at 96 MHz, slow corner, before placement | >= 0 | +1.72 ns | `make synth` |
| cells, full size | | 179,765 | `make synth` |

Each figure is one seed and one measurement window. The idle-latency test
also reports, without holding them to the target, records larger than the room
left in a stripe, which need two program times (about 3,960 cycles), as the
specification states.

## Known issues

Open faults, unmet or unmeasured figures and features that are not complete.
No test in `dv/tests.list` is failing at present, so `dv/known_issues.list`
is empty.

- The full-size design is 179,765 cells (`make synth`), far above 40,000, so
  a layout must run at reduced sizes or unit by unit; the scanner alone is
  about 57,000 cells. Most of the area is flop-based FIFOs and tables holding
  wide data, and the bad-block table's spare search. Timing at 96 MHz passes
  in `make synth` with +1.72 ns of setup slack after buffering, but that
  figure has no wire delay: a trial global placement outside the flow gave
  -2.5 ns, with the worst paths in the sequencer's dispatch, the rings' batch
  arithmetic, the scanner's parse-to-destripe ready and the replay DMA's
  write address input. Those paths still need a pipeline stage before layout.
- The framer's latency from the last payload beat to the record being staged
  is 10 to 14 cycles, not one fixed figure.
- An abort marker is sequenced when the fetch error is known, so a durable
  barrier issued before that point does not make the marker durable. The
  specification states this. The append's READ_ERROR completion still reports
  the failure.
- Media fault, spare exhaustion, erase fail, log full and checkpoint refusal
  are tested only in the unit testbenches of the stripe writer and the space
  manager, not at the top level. Read failures on a lane are never injected.
- A mode command issued in media fault while the framer is still writing
  records sequenced before the fault can break the stripe writer's report
  sequence (found by reasoning, no test).
- The scanner does not probe the spares for a stripe whose units are all
  erased or stale unless a remap was already adopted there, so a remapped unit
  behind an erased page, with every other unit erased too, is missed.
- The lane engine has no testbench of its own. It is exercised through the
  stripe writer testbench and the top level.
- Builds with fewer than four lanes are not tested, and stream positions
  cross 2^32 only in the unit testbenches.
- The four-lane throughput margin is small (606.0 against 600 MB/s); the fetch
  DMA's eight 256-byte slots bound it.
- The replay DMA lets a multi-burst command of one client hold the splitter
  while that client has no response room, which stalls the other client.
- The fetch DMA assumes the host bus is reset with the block: read data for a
  burst issued before a reset would land in a reorder slot after it.
- `make coverage` is not part of CI, because it runs every test a second
  time, and its figure against the 90% line and branch target has not been
  taken on the final RTL.
- The stripe dealer's proof holds the lane count constant within a run and
  assumes the writer's formulas for the body length, and the sequencer and
  tracker proofs assume a single reset at the start.
- Six of the 30 planted faults of `dv/mutants.tsv` survive their tests and
  are listed in `dv/known_issues.list`, so `make mutants` reports them
  without failing. M26 is proved equivalent by eqy, M30 by identical
  optimized netlists, and M08 and M17 by SymbiYosys induction checks rather
  than eqy. M09 (a spurious gap offered right after reset) needs a new check
  and M23 (a stale lane whose spare probe fails) needs a new scanner test.
  The mutant run took 60 minutes on a loaded machine, mostly building the
  framer testbench.
- Line and branch coverage over all tests (`make coverage`, on the RTL of
  14:20) is 95.5% and 98.5% in total, but `rfdr_crc32.sv` (28.6% of lines,
  its table-building functions run only at elaboration) and
  `rfdr_scan_ctrl.sv` (86.6% of branches) are below 90%, and 15 of the 58
  cover bins are never hit (BAD_MODE, MEDIA_ERROR and WRITE_ERROR
  completions, erase fail and host write error injection, dropped-unit,
  corrupted-record and media-fault-drop gaps at the top level).
- A failed program whose trailer survived with a bad body: the scanner probes
  the spares on a body CRC failure, but no directed test builds that image
  yet. A media fault followed by a mode command and a later scan is tested
  only in the scanner's own testbench.
- Directed top-level tests are still missing for a cover that ends within
  24 bytes of a stripe end, and for a durable barrier that meets a full
  staging ring with an erase pending and is released by a checkpoint write
  (the model run and the space manager testbench cover the rule).
