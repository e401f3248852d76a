Verification plan
=================

The block is verified at the top level against one transaction-level
reference model, and the hardest units also have testbenches of their own.
The reference model and the top-level tests were written from
``doc/interface.rst`` without reading the RTL bodies. Expected values come from
the reference model, from zlib's ``crc32`` through DPI-C, or from independent
implementations in the unit testbenches, never from the design.

Every test runs in Verilator 5.052 with assertions on, from a random initial
state (``+verilator+rand+reset+2``) on a fixed seed, with a cycle watchdog. A
test passes only if it exits normally and prints ``TEST PASSED``. The tests are
listed in ``dv/tests.list``, and ``dv/known_issues.list`` names the ones that
fail on a known cause.

Environment
-----------

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Role
   * - testbench top
     - ``dv/tb/rfdr_tb_top.sv``
     - clock, reset, the DUT and the models, test selection by ``+test=``
   * - host memory
     - ``dv/tb/rfdr_host_mem.svh``
     - AXI4 slave, sparse memory, configurable latency, out-of-order read
       return across IDs, random backpressure on every channel, injected
       read and write errors, AXI rule checks
   * - flash lane
     - ``dv/tb/rfdr_flash_lane.svh``
     - channel protocol and timing contract, sparse pages, page-order and
       reprogram checks, program and erase failures, read bit flips, power
       cut that tears in-flight programs and erases
   * - drivers
     - ``dv/tb/rfdr_apb_driver.svh``, ``dv/tb/rfdr_ring_driver.svh``
     - APB4 accesses and the firmware calls ``fdr_mode``, ``fdr_append``,
       ``fdr_barrier`` and ``fdr_scan`` through the rings
   * - reference model
     - ``dv/tb/rfdr_ref_pkg.sv``
     - records, SEC-DED, CRC, stripes, units and trailers at every lane
       count, completion and barrier prediction, media image checks, exact
       scan prediction for any image, the four invariants
   * - scoreboard and monitors
     - ``dv/tb/rfdr_scoreboard.svh``, ``dv/tb/rfdr_monitors.svh``
     - completion matching, barrier order, throughput, barrier latency and
       scan rate against their targets

Invariants
----------

The reference model checks these at the end of every top-level test that
scans.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Tests
   * - After a power cut at any cycle the scan recovers every record covered
       by an acknowledged durable barrier, bit-exact and in LSN order.
     - ``top_power_cut_*``, ``top_power_cut_ack_*``, ``top_power_cut_twice_*``,
       ``top_reset_mid_traffic*``, ``top_program_fail*``
   * - The scan recovers nothing past the first gap.
     - the same, ``top_flip_header_two_*``, ``top_lsn_wrap_stale``
   * - No LSN is issued twice or skipped.
     - every top-level test (completion check); the sequencer proof
   * - Barriers complete in issue order.
     - every top-level test with barriers; the barrier tracker proof;
       ``make model``

Features and cases
------------------

.. list-table::
   :header-rows: 1

   * - Feature or case
     - Tests
   * - one append end to end through one lane and back through the scan
     - ``top_smoke_one_append``
   * - appends of 0, 1, 178, 4096 and 65,535 bytes from all 16 streams, one
       and four lanes
     - ``top_appends_sizes``
   * - reserved types, unknown opcode
     - ``top_reserved_type``, ``top_bad_opcode``
   * - completion ring full
     - ``top_cq_full``
   * - descriptor read error
     - ``top_desc_read_error``
   * - payload read error in mid-record, record and abort marker in the scan
     - ``top_payload_read_error*``, ``framer_random*``
   * - mode or scan while not quiesced, mode changes
     - ``top_mode_not_quiesced``
   * - durable and lazy barriers interleaved with appends under backpressure
     - ``top_barrier_order*``, ``sequencer_tracker*``
   * - reset in mid-traffic, APB access in the first cycle after reset
     - ``top_reset_mid_traffic*``, ``top_regs_reset``, ``regs_map*``
   * - register map, reset values, W1C, PSLVERR, PREADY in reset
     - ``regs_map*``, ``top_regs_reset``
   * - power cuts at every lane count under random traffic, lanes at
       different points of one stripe, just after a barrier's completion
     - ``top_power_cut_l1_*`` to ``top_power_cut_l4_*``,
       ``top_power_cut_ack_l1`` to ``top_power_cut_ack_l4``,
       ``top_power_cut_basic*``
   * - two power cuts with a resume between them
     - ``top_power_cut_twice_*``
   * - LSN wrap with an epoch advance beside a stale segment with valid CRCs
     - ``top_lsn_wrap_stale``
   * - single header bit flip corrected, double flip treated as a gap,
       single flip in a trailer word
     - ``top_flip_header_one_*``, ``top_flip_header_two_*``,
       ``top_flip_trailer_*``, ``scanner*``
   * - program fail and retry into a spare, fail on the first spare and pass
       on the second, power cut before firmware saves the table
     - ``top_program_fail*``, ``stripe_writer_faults*``
   * - spare pool exhausted, media fault, a mode command after it
     - ``stripe_writer_faults*`` (unit level only)
   * - erase fail, log full released by a checkpoint write
     - ``space_mgr_ring*`` (unit level only)
   * - 178-byte burst over three lanes with two pad bytes, zero-length
       records, every burst length mod N, records spanning stripes, close
       before a record that does not fit
     - ``stripe_writer_*``
   * - out-of-order read return, unaligned addresses, 256 bytes at offset 4,
       4 KiB crossings, read errors, reset in mid-burst
     - ``fetch_dma*``
   * - replay writes, write errors, response order
     - ``replay_dma*``
   * - CRC against zlib over lengths 0 to 65,535 at every alignment, SEC-DED
       against an independent encoder
     - ``framer_random*``, ``ref_model_selftest``
   * - staging port arbitration and read latency
     - ``staging_random*``
   * - ring fetch in batches, completion writes with the phase bit
     - ``rings_traffic*``
   * - segment ring, erase-ahead, checkpoint, bad-block table, generation
       placement
     - ``space_mgr_ring*``
   * - scan of clean, torn, dropped, corrupted and stale images, generation
       continuation
     - ``scanner*``, ``top_power_cut_twice_*``
   * - FIFO, skid buffer and RAM wrappers, also against the PDK's macro
       models
     - ``common_*``

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
   * - payload throughput, four and one lanes
     - ``top_perf_throughput_4*``, ``top_perf_throughput_1*``
   * - barrier latency, idle log, every lane count and record size
     - ``top_perf_barrier_idle*``
   * - barrier latency under the throughput load
     - ``top_perf_throughput_4*``, ``top_perf_throughput_1*``
   * - scan rate of a clean four-lane 2 MiB log
     - ``top_perf_scan*``

Each figure is measured on five seeds, and the worst seed is the one
reported. The idle-latency test also measures, without holding them to the
target, a record that leaves no room for its commit in its stripe, a record
larger than the room left behind a partly filled stripe and a record larger
than a stripe. Each of them needs a second program time, and they are listed
as known issues with their figures.

Design review
-------------

``doc/design_review.rst`` names the test or run that covers each finding.
The protocol model counterexamples are covered by ``make model`` and, for the
checkpoint at the head of a full ring, by ``space_mgr_ring``.

Formal
------

``make formal`` runs SymbiYosys on the sequencer (no LSN issued twice or
skipped, commit and end-of-burst placement, admission), the barrier tracker
(issue order, no completion before its commit is programmed) and the stripe
writer's dealer (byte k to lane k mod N, pad bytes, every lane sends G
beats, no stall while staging and the lanes are ready). The sequencer and
barrier tracker properties are also written as concurrent SVA in the units.
Their harnesses assert reset in the first cycle and leave it free after
that, so a reset may come at any cycle, and a cover shows a completion after
such a reset. Both are proved by k-induction of depth 8, and their covers
run to depths 16 (sequencer) and 24 (barrier tracker).
The dealer's byte mapping is checked in simulation by the stripe writer
testbench against its own reference instead. The dealer proof holds the lane
count constant within a run and assumes the writer's formulas for G and the
line count.

Coverage
--------

``make coverage`` gathers Verilator line and branch coverage of the RTL over
every test and reports it per file against 90%. Exclusions are listed with
their reasons in ``dv/coverage_exclusions.list``.

The cover points of this plan are covergroups of the top-level testbench,
collected with ``--coverage-user``. They are sampled from what the
environment sees at the block's ports, never from RTL internals.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Sampled in
   * - mode_lanes
     - 1 to 4 lanes
     - scoreboard, accepted mode command
   * - append_length
     - 0, 1-7, 8-255, 256-4095, 4096, 4097-65534, 65535
     - scoreboard, append submitted
   * - host_alignment
     - payload address bits [2:0]
     - scoreboard, append submitted
   * - completion_status
     - every completion status code
     - scoreboard, completion
   * - barrier_kind
     - durable, lazy
     - scoreboard, barrier submitted
   * - barriers_in_flight
     - 16 or more pending
     - scoreboard, barrier submitted
   * - completion_ring_full
     - ring full
     - completion monitor
   * - gap_cause, gap_closed, gap_cause_closed
     - causes 1 to 5, crossed with closed
     - scoreboard, scan gap list
   * - power_cut
     - program in flight, erase in flight, lanes idle
     - environment, power cut
   * - injected_fault
     - program fail, erase fail, header single flip, header double flip,
       trailer flip, host read error, host write error
     - lane models, host memory model, bit-flip test

Mutants
-------

``dv/mutants.tsv`` holds 30 deliberate one-line faults, drawn once with
``shuf`` across the units, half in control logic. Each is applied to a copy of
the RTL and run against the test named in its row by ``make mutants``.
