Verification plan
=================

The block is verified at the top level against one transaction-level
reference model, and the hardest units also have testbenches of their own.
The reference model and the top-level tests were written from the interface
specification without reading the RTL bodies. Expected values come from
the reference model, from zlib's ``crc32`` through DPI-C, or from independent
implementations in the unit testbenches, never from the design.

Every test runs in Verilator 5.052 with assertions on, from a random initial
state (``+verilator+rand+reset+2``) on a fixed seed, with a cycle watchdog. A
test passes only if it exits normally and prints ``TEST PASSED``. The tests are
listed in ``dv/tests.list``. A test that fails on a known cause is listed in
``dv/known_issues.list`` with its reason and the checks that its entry waives
(``check=perf:barrier_latency``, for example). The top-level testbench prints
the error count of every named check ahead of its verdict, and a listed test
counts as a known issue only while it passes, or while every one of its errors
comes from its waived checks and each of those checks fails. Any other error,
an assertion, a crash or a time-out fails the suite.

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
       read and write errors, AXI rule checks, and optionally a bus that
       is not reset with the block (bursts issued before a reset finish
       after it, and the quiet time after the reset is checked)
   * - flash lane
     - ``dv/tb/rfdr_flash_lane.svh``
     - channel protocol and timing contract, sparse pages, page-order and
       reprogram checks, program and erase failures, a failed program that
       keeps its trailer over a damaged body, read bit flips, power cut that
       tears in-flight programs and erases, and optionally response timing
       away from the contract (see below)
   * - drivers
     - ``dv/tb/rfdr_apb_driver.svh``, ``dv/tb/rfdr_ring_driver.svh``
     - APB4 accesses and the firmware calls ``fdr_mode``, ``fdr_append``,
       ``fdr_barrier`` and ``fdr_scan`` through the rings
   * - reference model
     - ``dv/tb/rfdr_ref_pkg.sv``
     - records, SEC-DED, CRC, stripes, units and trailers at every lane
       count, completion and barrier prediction, the group-commit rule, media
       image checks, exact scan prediction for any image and bad-block table,
       the four invariants
   * - scoreboard and monitors
     - ``dv/tb/rfdr_scoreboard.svh``, ``dv/tb/rfdr_monitors.svh``
     - completion matching, barrier order, throughput, barrier latency and
       scan rate against their targets
   * - tests
     - ``dv/tb/rfdr_tests*.svh``, ``dv/tb/rfdr_ref_tests.svh``
     - directed and random top-level tests, selected by ``+test=``

The testbench builds the block with four lanes. ``dv/tb/rfdr_tb_top_l2.f``
builds it with ``Cfg.Lanes`` of two (``RFDR_TB_LANES``) for the
``top_l2_*`` tests.

The host memory and flash lane models require the block's valid and ready
outputs to be low while ``rst_ni`` is low and at the first three rising edges
after it rises, which the reset synchronizer still holds in reset. The APB
driver requires the same of ``pready``.

Media check
~~~~~~~~~~~

At each scan and at the end of a test the reference model walks the stored
flash image with the specification's scan and holds each generation found
against the mode command that made it, record by record and unit byte by
unit byte. A commit record must take at least one durable barrier of its
generation that no earlier commit took. A barrier whose cover is the commit's
LSN field may have been sequenced after that commit, so it is taken only
where the commit has no other. A durable completion must come after the
commit that covers it has been programmed on all active lanes.

A record corrupted on reads only (``top_corrupt_resume_*``) stays whole in
the stored image, so the stored walk finds the abandoned records behind it
and never reaches the generation that firmware resumed behind the last record
recovered. The stored image is then walked twice. The first walk is held
against the generations before the resume, and the second starts at the
resumed generation's first stripe, the first multiple of 16 blocks at or
after the HEAD that firmware wrote, and is held against the generations from
there on.

A NEXT_LSN write below the value read ends the generation in the model too,
and the records behind it open a generation whose start names the written
value minus one. Unless that is the last LSN on the media, a walk from the
generation before stops at that start, so the image is walked twice in the
same way. With no HEAD written, the second
walk starts at the first multiple of 16 blocks at or after the page behind
the last stripe of the first walk. ``top_next_lsn_*`` scan the log from both
starts, and each scan is held against the generations it reaches.

Media faults
~~~~~~~~~~~~

The cycle at which the block enters media fault cannot be predicted from the
ports, so a test that provokes one opens a window in which every append and
barrier may complete either as usual or with MEDIA_ERROR. The scoreboard and
the reference model require the MEDIA_ERROR appends to form a suffix of the
window in submission order, and the MEDIA_ERROR barriers a suffix in issue
order, with results of zero for appends and the cover LSN for barriers. Once
every command of the window has completed, the faulted appends are taken out
of the log, NEXT_LSN must equal the next LSN so found, and later commands
must complete with MEDIA_ERROR until the next mode command. The start of the
generation after the fault must name the later of the last record programmed
in full and the last accepted NEXT_LSN write minus one. The model takes the
record from the walk of the stored image, as the last record of the faulted
generation found there, and the write from the test. Where the walk does not
reach the faulted generation and records followed its start or the write, the
name is only required not to lie before the last acknowledged durable record.
The scan must list the LSNs in between as a closed dropped-at-media-fault
entry. A durable barrier that completes after the fault and whose cover lies
before it makes no record of the faulted generation durable, because the
fault has already decided which of them reached the media.

Mode command behind a held barrier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A barrier is held in the sequencer only while the barrier tracker is full.
It then waits at the head of the sequencer's input with the commands behind
it, and is handed over in the cycle after a slot frees. From the ports that
happens when the tracker is full of barriers whose completions cannot be
written, so the
``top_fault_mode_handoff_*`` tests (at one, two and four lanes) and
``top_l2_fault_mode_handoff`` run with a completion ring of two entries.
Every bad-block entry of lane 0 is loaded first with a log block that the
test never reaches, so the first program fail is a media fault.

Each round logs three records behind a durable barrier and aims a program
fail at the records that follow (``fail_from_lsn``). With the completion ring
no longer read, one to three appends and a run of durable barriers are posted
behind one doorbell. Once STATUS.MEDIA_FAULT reads set, the remaining
barriers and a mode command follow behind a second doorbell, and the ring is
then read one entry every 600 cycles. Each entry read makes room for one more
completion, so the barriers enter the tracker one at a time, and the last of
them waits at the head of the sequencer with the mode command behind it for
one such step. The five rounds post 15, 18, 20, 22 and 24 barriers, of which 0,
0, 0, 3 and 6 after the fault. There are only five because each round leaves
two closed entries in the gap list, which holds 16.

.. list-table::
   :header-rows: 1

   * - Check
     - Expected
   * - every barrier of a round
     - MEDIA_ERROR with its cover, in issue order
   * - the mode command
     - OK with the previous mode, STATUS.MEDIA_FAULT clear afterwards
   * - NEXT_LSN after the round
     - the next LSN that the completions give
   * - the scenario
     - in at least one round STATUS.MEDIA_FAULT still reads set 600 cycles
       after the mode command is posted and clears while barriers of the
       round have no completion, otherwise the test fails with the scenario
       not reached
   * - scan after a power cut in the last generation
     - reaches the generation of every round, whose start names the last LSN
       programmed before the round's fault, with a closed
       dropped-at-media-fault entry for the LSNs between

Stripes in series
~~~~~~~~~~~~~~~~~

The ``top_series_*`` tests meet a stripe with a fault while the stripe behind
it is staged, which is where a stripe launched ahead must be withdrawn or
dropped. A steady load keeps the lanes programming back to back. It is either
free, appends of 256 bytes to 4 KiB with an occasional durable barrier, or
fitted, groups of appends that each fill one stripe below its end and are
closed by a durable barrier, so that every stripe holds exactly one group.

A program fail is aimed at a stripe by its records rather than by its page.
The flash lane model fails the next programs whose trailer names a given last
LSN or a later one (``fail_from_lsn`` and ``fail_times``), and it keeps every
failed program with its data and the cycle of its status. Each test checks
that the fault met a stripe with the next one staged, and fails with the
scenario not reached otherwise. Under the fitted load the next stripe counts as staged 40 cycles
after its group's cover has completed, because the commit and end-of-burst
records follow the cover at once. Under the free load every host record that
ends in the next stripe must have completed before the fail. The record that
runs on from there into the stripe after it is not seen, because its CRC
cannot be staged while the failed stripe is unprogrammed.

The erase tests under the free load (``top_series_erase_l1``,
``top_series_erase_l4`` and ``top_series_erase_long_l4``) require two stripes
started on lane 0 during the erase of the failing block. At four lanes the
free load stages a full stripe only every 2,000 to 2,500 cycles, so two
starts within a 4,800-cycle erase depend on the phase of the load. The erase
of a block starts when the head enters the block before it, so from page 32
of the block two before the failing one the load closes each stripe with a
durable barrier behind one record of 256 to 1,024 bytes. The queue of short
stripes keeps the lanes programming back to back while the erase runs.

``+tail=`` sets the lane model's time from the last write beat of a program to
its status. The spare, held-stripe and lane-change tests use 2,000 cycles
instead of 942 at four lanes and 1,500 at three, because at the host's rate
with 10% backpressure a four-lane stripe takes about 2,260 cycles to stage,
longer than a program.

The ``top_series_held_*`` and ``top_series_lane_change_idle_*`` tests go
further and require a stripe held in the lanes. A monitor on every lane's
flash port records each program command and program status. A held command
starts within about five cycles of the last status before it, and a stripe
that is launched only after that status needs 20 or more, so a stripe counts as
held when its command follows the previous status by 8 cycles or less on every
active lane. The held stripe behind the running one cannot be seen at the
ports before it starts. A fault therefore counts as meeting a held stripe when
the running stripe was itself held and the stripe behind it was staged before
the fault, because the lanes then take the next command (Stripes in series in
the microarchitecture). A test that does not reach this fails with the
scenario not reached.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Expected
   * - ``top_series_held_spare_*``
     - program fail that takes a spare, once or on both spares
     - The stripe ahead starts on every lane no earlier than the status of the
       passing retry and within 8 cycles of it, at the next page of the spare
       on the failing lane and of its own block on the others, and the scan
       finds it whole.
   * - ``top_series_held_drop_*``
     - program fail with no bad-block entry left
     - No lane takes a program command after the fail's status, HEAD is the
       location after the failed stripe, and the new generation and the scan
       follow as in the media fault tests.
   * - ``top_series_held_erase_fault_*``
     - erase-ahead fail with the table full, its status brought into the
       array time of a held stripe once two stripes have started during the
       erase (a shorter erase of that block would give the same). The erase
       time is 12,000 cycles instead of the testbench's 4,800, so that two
       stripes fit in it at four lanes.
     - No lane takes a program command after the erase status, and HEAD is
       the location after the last programmed stripe.
   * - ``top_series_held_cut_*``
     - power cut in the array time of a held stripe
     - The scan ends at the cover of the last group whose barrier completed
       before the cut, or at the cut stripe's last record where the tear
       kept every unit of it.
   * - ``top_series_lane_change_idle_*``
     - three mode commands with another lane count, each posted as soon as
       STATUS.QUIESCED reads set behind a series of held stripes
     - Each generation starts at page 0 of the first 16-block boundary at or
       after the head on exactly its own lanes, and one scan reads every
       generation.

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
       ``top_reset_mid_traffic*``, ``top_program_fail*``,
       ``top_power_cut_erase*``, ``top_power_cut_retry*``,
       ``top_media_fault_*``, ``top_spare_exhausted*``, ``top_lsn_wrap_cut_*``,
       ``top_l2_power_cut``
   * - The scan recovers nothing past the first gap.
     - the same, ``top_flip_header_two_*``, ``top_flip_trailer_two_*``,
       ``top_scan_read_fail*``, ``top_lsn_wrap_stale``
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
   * - 48 failing 8-byte host beats among the payload buffers under random
       traffic, then a power cut at a random cycle (two lanes) or just after
       a barrier's completion (four lanes) and a scan
     - ``top_power_cut_rderr_l2``, ``top_power_cut_rderr_l4``
   * - mode or scan while not quiesced, mode changes
     - ``top_mode_not_quiesced``
   * - durable and lazy barriers interleaved with appends under backpressure
     - ``top_barrier_order*``, ``sequencer_tracker*``
   * - first commit of a 1,024-byte group-commit window under a run of
       appends, a one-lane record that ends short of a commit from an
       empty stripe too and is placed without a close
     - ``sequencer_placement``
   * - every record that ends 0 to 11 bytes short of a whole number of
       stripes at one to four lanes (396 sizes from 4,041 to 65,012 payload
       bytes), placed from an empty stripe and behind a 100-byte record
       without a close, records of two or more whole stripes behind one that
       leaves 5 bytes, and records that cross two or more stripe ends and
       would end 0, 5 or 11 bytes short only behind a 100-byte record, which
       start a new stripe
     - ``sequencer_placement``
   * - reset in mid-traffic, APB access in the first cycle after reset
     - ``top_reset_mid_traffic*``, ``top_regs_reset``, ``regs_map*``
   * - low pulses of ``rst_ni`` that begin and end between two rising
       edges, late in the low phase, across its middle, over most of it and
       in the high phase, on a quiesced running log: every output low from
       the pulse to the third edge after it, the first access waiting at
       most three cycles, every register at its reset value, then a scan,
       NEXT_LSN and HEAD writes, a mode command and durable barriers
     - ``top_reset_pulse*``
   * - reset in mid-burst with a host bus that keeps its bursts: no address
       and both response readies high for 1,024 cycles, stray beats and
       responses discarded with ERR_CODE 3 and their ID, no interrupt, APB
       access in the first cycle after reset
     - ``top_reset_mid_burst_*``
   * - reset of the block alone with a write response pending and at least
       two read bursts open in mid-traffic, or two replay writes open while a
       scan replays: no valid or ready output at the two edges after
       ``rst_ni`` rises, a first APB write set up in the first cycle out of
       reset that takes a wait state and lands, and the firmware set-up and a
       scan posted inside the quiet time. The scan is checked, and after the
       mid-traffic reset the log is resumed, extended and scanned again
     - ``top_reset_first_access_s1``, ``top_reset_first_access_s2``,
       ``top_reset_during_scan_s1``, ``top_reset_during_scan_s2``
   * - reset for 3 cycles with 96 payload read beats open at 400 cycles of
       host latency, or with replay write responses open during a scan, on
       a host bus that answers them in the quiet time: STATUS reads 0x01 and
       a BBT_SPARE write is accepted in every round of a read and a write
       about every 25 cycles
     - ``top_stray_quiesced_read``, ``top_stray_quiesced_read_s2``,
       ``top_stray_quiesced_replay``, ``top_stray_quiesced_replay_s2``
   * - stray responses late in the quiet time at one to four lanes: a
       descriptor batch at 700 to 940 cycles of host latency, replay
       responses of a cut scan, payload reads, and two resets in a row with
       strays after each release, some beats and responses with SLVERR or
       DECERR (the first stray among them where it decides ERR_CODE). STATUS,
       IRQ_STATUS and ``irq_o`` stay at their reset values, BBT_SPARE, HEAD,
       NEXT_LSN and ring base writes are accepted and read back, no flash
       command is issued, ERR_CODE is 3 with the first stray's ID, and no
       descriptor or write error is raised. Resume writes and the doorbell of
       a mode command and appends, or of a scan, come inside the quiet time.
       The cut scan writes nothing more, and the logs are scanned against the
       reference model
     - ``top_reset_stray_desc_*``, ``top_reset_replay_resume_*``,
       ``top_reset_twice_stray_*``, ``top_reset_first_doorbell_*``
   * - register map, reset values, W1C, PSLVERR, PREADY in reset
     - ``regs_map*``, ``top_regs_reset``
   * - the offsets, bits and codes of the software register header against
       the testbench's register package, with every mapped offset named in
       the header
     - ``regs_header``
   * - STATUS at its reset value and NEXT_LSN and HEAD writes accepted in the
       first access after reset, STATUS in accesses started one to six
       cycles after the release
     - ``top_first_access``
   * - read sampled and write landed in the setup phase, a hardware set
       meeting a clear there, ring restart flags only for a new base or size
     - ``regs_map*``
   * - NEXT_LSN, HEAD, BBT_SPARE and CQ_BASE writes and STATUS reads at every
       distance from 2 to 10 cycles after a CKPT_BLOCK, SQ_TAIL or CTRL
       write (refused up to 3), the same writes with one idle flag (each unit, the completion
       side and the descriptor side of the rings) low in a single cycle from
       2 cycles after to 10 cycles before the setup phase, the quiescence
       that mode and scan commands see after each of those writes, ring
       moves refused while enabled or while the rings hold anything, also in
       media fault, and accepted while other units are busy. In media fault,
       HEAD and BBT_SPARE writes with the space manager's flag low in a
       single cycle from 2 cycles after to 2 cycles before the setup phase,
       refused only when it is low in the setup phase, and NEXT_LSN writes
       accepted throughout
     - ``regs_map*``
   * - a CQ_BASE write at every cycle from 4 before a completion is offered
       to well after its second beat, with the write port taking the entry at
       once or after a wait, the verdict against the completion's stay in the
       block up to the edge that takes its write response, and the entry
       checked in the ring that was current when it was taken
     - ``regs_ring_move``, ``regs_ring_move_s2``
   * - a CQ_SIZE write set up in each cycle from 6 before to 14 after the edge
       at which the rings take a completion's write response, with the setup
       phase 16 cycles after the entry's second beat, the verdict against the
       same rule, both verdicts reached, and the entry checked in the ring it
       was taken for
     - ``regs_ring_move_answer*``
   * - power cuts at every lane count under random traffic, lanes at
       different points of one stripe, just after a barrier's completion
     - ``top_power_cut_l1_*`` to ``top_power_cut_l4_*``,
       ``top_power_cut_ack_l1`` to ``top_power_cut_ack_l4``,
       ``top_power_cut_basic*``
   * - a power cut while one lane still programs a page of a stripe that
       another lane has finished, with program statuses from 1 cycle to
       twice the usual tail after the last write beat and command ready
       withheld in 20% of the cycles, at two, three and four lanes
     - ``top_power_cut_skew_l2``, ``top_power_cut_skew_l3``,
       ``top_power_cut_skew_l4``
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
   * - program fail on a unit and both its spares under traffic: media
       fault, MEDIA_ERROR for pending and new barriers and new appends,
       staging dropped, interrupt and status, then a mode command, a new
       generation, a power cut and a scan over both generations with the
       dropped-at-media-fault entry
     - ``top_media_fault_*``, ``top_l2_media_fault``, ``stripe_writer_faults*``
   * - a mode command in media fault while records sequenced before the
       fault may still be framed
     - ``top_media_fault_early``, ``top_media_fault_early_s2``,
       ``stripe_writer_fault_mode*``, ``sequencer_fault_mode_queued``
   * - a barrier in flight at a media fault whose cover's append completion
       is held by a full completion ring until after a mode command has
       cleared the fault (a durable barrier with its commit placed, one
       with no commit yet, and a lazy one)
     - ``sequencer_fault_mode_pending`` (all three), ``top_fault_mode_held``
       (the first, at the top level)
   * - a mode command held for records that wait for a generation, with the
       lane count that MODE reads, when a media fault arrives before those
       records are programmed: it is carried out as a mode command, which
       clears the fault, also where the fault arrives from two cycles before
       the adoption is decided to three cycles after it
     - ``sequencer_fault_mode_held``, ``sequencer_fault_adopt_sweep`` (unit
       level)
   * - records and barriers that wait for a generation after reset or after
       a HEAD write, at one and four lanes, and the mode command that opens
       one for them held while its first or second stripe fails on one lane
       until the lane's bad-block entries or the unit's two spares run out.
       The mode command completes OK with the previous mode and clears the
       fault, every barrier still waiting completes MEDIA_ERROR, one made
       durable in the first stripe completes OK, and STATUS, the interrupts,
       MODE, EPOCH, NEXT_LSN, HEAD and the table read as the specification
       gives. The mode command's own generation starts again at the faulted
       block after a fault on the first stripe and at the next group of 16
       blocks after one on the second, names the last record programmed in
       full where there is one and is followed by a scan after a power cut
     - ``top_fault_wait_reset_l1``, ``top_fault_wait_head_l4``,
       ``top_fault_wait_reset_to_l4``
   * - the same mode command held with STATUS.LOG_FULL by a checkpoint
       between the head and the group of 16 blocks where the generation
       starts, with nothing programmed or erased over that span, NEXT_LSN
       and HEAD writes refused, a checkpoint moved on within the span
       holding it still and one moved onto the head block releasing it. The
       records are then logged, or their generation meets the media fault
       above on its first or second stripe, and a scan from the checkpoint
       recovers every acknowledged record
     - ``top_fault_wait_ckpt_l2``, ``top_fault_wait_ckpt_fault_l4``,
       ``top_fault_wait_ckpt_later_l4``
   * - the generation started again at the faulted block after a fault on
       its first stripe, where the failed page fails again and its lane has
       no spare or entry left. It faults on its first stripe too, its
       barriers and the appends posted in the fault complete MEDIA_ERROR,
       the table is unchanged and HEAD reads page 0 of the block again. A
       HEAD write in media fault to the next group of 16 blocks and a mode
       command resume logging there, followed by a power cut, the table as
       the block left it and a scan from the checkpoint, also with the
       checkpoint moved onto the stuck block before the HEAD write. A scan
       from a checkpoint behind the stuck block passes over its failed page
       and recovers the generation behind the HEAD write
     - ``top_fault_wait_reset_stuck_l1``,
       ``top_fault_wait_ckpt_fault_stuck_l4``,
       ``top_fault_wait_ckpt_fault_stuck_ckpt_l4``
   * - the same stuck first page at 16/0 on lane 0, a middle lane or the
       last lane of one to four lanes, with one table entry left, the
       generation started again there and HEAD written as 32/0, 20/0 or
       16/5 (HEAD then reads 32/0 after the mode command), the scan with the
       table loaded or with none, two stuck blocks in a row with the
       generation at 48, the HEAD write right after the first fault, and a
       generation behind the ring end or reached after an erase fault.
       Every acknowledged record is recovered, with the dropped LSNs listed
       closed. A power cut during the first program of a generation at
       16/0 behind a clean end leaves the result as it was
     - ``top_fault_stuck_*``, ``top_scan_reach_stuck*``,
       ``top_scan_reach_torn_erase_*``
   * - a generation whose first stripe fails on one active lane at block 16
       after a generation at block 0, at one, two and four lanes, with the
       two spares that the unit takes failing too: the barrier completes
       MEDIA_ERROR, HEAD reads block 16, page 0 in the fault and after the
       next mode command, whose generation starts there and takes four
       appends with durable barriers, and a scan from the checkpoint after a
       power cut recovers every acknowledged record with the dropped LSN
       listed closed. Also with the erase of block 16 failing with the table
       full before any stripe starts, and with the fault on the second
       stripe, where HEAD stays past the failed stripe and the next
       generation starts 16 blocks on
     - ``top_fault_first_*``
   * - the head return at unit level: a program fault and an erase fault
       (also with a take in the cycle after it) before the first stripe is
       programmed, each followed by a HEAD write or a mode command, and
       faults after the first stripe is programmed, against a head model in
       the testbench
     - ``space_mgr_head_return`` (unit level)
   * - a mode command in media fault behind more barriers than the tracker
       holds, the last of them held at the head of the sequencer, at one,
       two and four lanes
     - ``top_fault_mode_handoff_l1``, ``top_fault_mode_handoff_l2``,
       ``top_fault_mode_handoff_l4``, ``top_l2_fault_mode_handoff``
   * - NEXT_LSN written after a media fault that dropped records, before and
       after the mode command, and after an erase fault on an idle log that
       dropped none: the written value minus one is named
     - ``stripe_writer_lsn_in_fault``, ``stripe_writer_lsn_after_mode``,
       ``stripe_writer_lsn_idle_fault*`` (unit level only)
   * - NEXT_LSN written on a quiesced log before a media fault whose first
       failing stripe leaves no full program after the write, alone and with
       a second write in the fault: the later write is named
     - ``stripe_writer_lsn_before_fault``, ``stripe_writer_lsn_around_fault``
       (unit level only)
   * - NEXT_LSN written after the mode command that follows a media fault,
       1 to 200 below the last LSN programmed plus one, as after a scan that
       recovered less than was programmed: the written value minus one is
       named
     - ``stripe_writer_lsn_after_scan`` (unit level only)
   * - NEXT_LSN written on an idle log two or three cycles before an erase
       fault, with an append sequenced in the cycle after the write and
       dropped at the fault: the written value minus one is named
     - ``stripe_writer_lsn_append_fault_2``,
       ``stripe_writer_lsn_append_fault_3`` (unit level only)
   * - bad-block table exhausted by repeated program fails in one lane,
       the table saved over APB and loaded before the scan (with eight
       entries and 16 spares per lane the table runs out before the spare
       pool, so the pool itself cannot be emptied)
     - ``top_spare_exhausted``, ``top_spare_exhausted_s2``;
       ``space_mgr_ring*`` for an erase fail with no entry left (unit level
       only)
   * - spare pool of one lane emptied by earlier retries in that lane
     - ``stripe_writer_spare_pool*`` (unit level only)
   * - reset while a unit is replayed or programmed on its spare
     - ``stripe_writer_reset_retry*``, ``top_program_fail*``
   * - lane engine alone: units of every body length with fill and trailer
       against an independent encoder, retries on one and two spares, both
       spares failed, an empty pool, read-back by logical and physical
       address, erases beside programs, reset in mid-unit, ``prog_go``
       before and after the first beat
     - ``lane_engine_units*``
   * - lane engine alone with every flash channel stream held back at
       random in a quarter of the cycles, with and without reset in
       mid-unit: no write beat lost, repeated or changed while stalled, and
       no cycle without a beat inside a unit other than the stalled ones
     - ``lane_engine_stall*``
   * - the staging port ready 70% of the time at random, at four lanes and
       at three: no lane queue runs dry inside a unit
     - ``stripe_writer_stall``, ``stripe_writer_stall_three*``
   * - lane engine alone with the next command taken while a program runs,
       in bursts of one to five units on consecutive pages of a block: each
       program command matches the next unit sent at its remapped location,
       none comes before its ``prog_go``, ``prog_ready`` is high exactly
       while no command is held, a held unit behind a retry lands in the
       spare, no beat is taken in the two cycles from a replay request, and
       the next program command follows the last status within five cycles
       when its go and first beat are waiting
     - ``lane_engine_ahead*``
   * - ``prog_drop`` of a held unit before and after its go, in the cycle
       it is taken and in the cycle it would start, and with no unit held,
       also under channel stalls and reset: a dropped unit is never
       programmed or reported
     - ``lane_engine_ahead_drops*``, ``lane_engine_ahead_stall_reset*``
   * - a held command handed to the lane 150 cycles, one cycle before, in
       and one cycle after the cycle its running program's failing status is
       taken: the held unit is programmed at the block the spare table gives
       after the spare is entered
     - ``lane_engine_hold_fail_*``
   * - stripe writer with stripes dealt ahead of the running one: the stripe
       ahead withdrawn for every replay and dealt again from its first beat,
       and dropped with ``prog_drop`` when a fail with no spare left ends the
       running stripe. With the spare pool emptied by earlier retries, the
       failing unit's status is held until the stripe behind it has been
       dealt and held, so the drop does not depend on the run's timing.
     - ``stripe_writer_ahead*`` (the held status in ``stripe_writer_ahead_s2``)
   * - an erase fault while a stripe is held ahead of a running one: the
       running stripe is programmed, the stripe ahead is dropped without
       taking its location, and no stripe is taken until the mode command
     - ``stripe_writer_erase_fault*``, ``top_series_held_erase_fault_*``
   * - a stripe started in the cycle an erase fault is decided: its take of
       the withdrawn offer is accepted a cycle later and moves the head. The
       same erase fault, with the table full, is also raised with every offer
       taken as it comes
     - ``space_mgr_take_fault_race``, ``space_mgr_take_fault`` (unit level
       only)
   * - erase fail: the block remapped whole to a spare that is erased
       before use, BAD_BLOCK, the table entry read back over APB
     - ``top_erase_fail_*``, ``space_mgr_ring*``
   * - an erase fail on the replacing spare
     - ``space_mgr_ring*`` (unit level only)
   * - a firmware table write that takes or frees the lowest spare, met by
       a program fail or an erase fail from the pulse's cycle to three
       cycles after it: the written entry is kept, and the allocation takes
       the lowest spare not in the table with that entry
     - ``space_mgr_bbt_race`` (unit level only)
   * - after an erase fault on a lane with no entry left, the erase of the
       same block on a second lane fails and still takes a spare, and a
       table write judged on the idle flag is set up from 3 cycles before to
       2 cycles after that remap and refused, then accepted once the spare
       is erased. A table write set up from 4 cycles before to 2 cycles after
       the remap of a spare request is refused from the request to its
       answer and accepted otherwise, and one set up from 3 cycles before to
       2 cycles after the erase-ahead's conversion of a partial entry is
       refused. Every table is read back against a reference table in the
       testbench
     - ``space_mgr_bbt_fault`` (unit level only)
   * - a failed program whose trailer survives over a bad body, the retry
       passing in the spare, a power cut before the table is saved
     - ``top_program_fail_trailer``, ``top_program_fail_trailer_s2``
   * - unsaved remaps along the spares of one block: program fails at a
       page of block 0 and at a later page of each spare it takes, two or
       three in a row or with the first also failing in the first spare,
       with no table or with the lane's first spare held by a loaded entry,
       on lane 0 or another lane. Each image is scanned as written, then
       with a correctable header flip on a later page of each spare and on
       the first page that the spare took, where no spare passes its body
       CRC
     - ``top_scan_spare_chain_*``, ``top_l2_scan_spare_chain*``,
       ``top_scan_spare_third_*``, ``top_scan_spare_twice_*``
   * - chains of unsaved remaps that pass the fourth unused spare of a lane
       (pages 3, 5 and 7 into spares 240, 242 and 244, pages 2, 5 and 8, a
       block remapped whole by a loaded entry whose chain goes on to 241,
       243, 245 and 247, and chains around spares that the table holds), on
       one lane or on every lane at one to four lanes, every record recovered
       as the reference scanner gives
     - ``scanner_spare_chain`` (unit level)
   * - spares that a probe reads and leaves taken with no table loaded: a
       program fail at 0/60 and again in 240 with block 0 going on in 241,
       then one at 1/3 and again in 242 with block 1 going on in 243, a unit
       lost at 4/3 with both spares failed and block 16 of the next
       generation going on in 242, and a spare holding a later block's unit
       after an erase-ahead fail, which stays unused. One lane of one or
       four, every record that the stored log holds is recovered
     - ``scanner_spare_lost_mark``, ``scanner_spare_lost_unused``,
       ``scanner_spare_other_block`` (unit level)
   * - the search for a generation past page 0 of a generation start that
       failed on one lane, in block 16 and in the spare of the lane's last
       table entry, at one, two and four lanes beside the other lanes'
       decodable start units, and at 16 and 32 before the generation at 48
       behind an erased end or a torn tail that it closes. A torn page 0
       behind a clean log end leaves the result as it is without it
     - ``scanner_gen_failed_start``, ``scanner_gen_failed_twice``,
       ``scanner_gen_torn_page0`` (unit level)
   * - a clean log of 45 records per lane from block 30, page 0, written to
       the lanes with a remap chain on one or two lanes that climbs past the
       fourth unused spare (pages 3, 5 and 7 into 240, 242 and 244, pages 2,
       5 and 8, five moves to 247 and images that reach 248 and 250), around
       spares that a loaded table holds, and with failed pages that keep
       their trailer over a damaged body, scanned from 30/0 with no table
       or with the loaded one. Also chains that the block leaves itself
       when each later move also fails in the first spare tried. Every
       record is recovered and replayed as written
     - ``top_scan_spare_climb_*``, ``top_l2_scan_spare_climb``,
       ``top_scan_spare_double_*``
   * - unsaved remaps of two blocks of one lane, each past a spare whose
       program failed, at one, two and four lanes and p0 and p1 over their
       ranges, with failed pages as junk or keeping their trailer over a
       damaged body, with both spares of a unit failing and a media fault
       before the next generation's remap, and after an erase chain. The
       probes of the second block skip the failed spares and every record
       is recovered
     - ``top_scan_spare_junk_blocks_l1``, ``top_scan_spare_junk_blocks_lane_l4``,
       ``top_scan_junk_spares_*``, ``top_scan_junk_kept_*``,
       ``top_scan_junk_fault_*``, ``top_scan_junk_erase_*``
   * - a later block's erase fail that moves it whole to spare X ahead of the
       log, while an earlier block's page moves to X+1, with X at that page
       holding the later block's unit or erased: X stays unused and the later
       block is found in it. Where X's page is lost instead (the later
       block's program failed there, or the power cut tore it) the later
       block is lost, a listed known issue
     - ``top_scan_junk_guard_*``, ``top_scan_reach_later_spare_*``
   * - an unsaved program-fail remap at page 1 to 4 of block 0 on lane 0,
       scanned with no table: the failed page junk, it and every later
       lane-0 page of the block in the lane's first spare and erased in the
       block, and a correctable header flip in lane 0's unit of the next
       page, whose body CRC then fails. Each scan recovers all 40 records
       with no gap
     - ``top_scan_spare_flip_l1`` to ``_l4``, ``top_l2_scan_spare_flip``
   * - an erase-fail remap of block 1 on lane 0 with the log running into
       the spare, scanned with no table, first whole from its start and then
       cut 12, 8, 5, 4, 3, 2 and 1 pages into the spare and scanned from four
       pages before the block: every cut gives a clean end at the cut with no
       gap
     - ``top_scan_spare_end_l1`` to ``_l4``, ``top_l2_scan_spare_end``
   * - a scan whose first record is corrupted, by a bad payload bit or by two
       flipped header bits, in the generation's first stripe and in a later
       stripe that starts with a host record: one corrupted-record gap from
       and to that record's LSN
     - ``top_scan_first_corrupt_l1`` to ``_l4``, ``top_l2_scan_first_corrupt``
   * - unsaved program-fail remaps on two lanes of one block with
       correctable header flips beside them, slow uneven reads and held
       replay writes; erase-fail spares on other lanes than 0 cut 1 to 10
       pages in; a corrupted first record in five kinds of first stripe;
       two generations whose gaps are closed by the second's start and
       followed by an open gap. Each report equals the reference scanner's
     - ``top_scan_two_lane_spares_*``, ``top_scan_spare_end_slow_l4``,
       ``top_l2_scan_spare_end_slow``, ``top_scan_first_record_*``,
       ``top_scan_gap_chain_*``
   * - log full at the checkpoint's segment with the staging ring full and
       a durable barrier waiting, released by a checkpoint write, a second
       checkpoint write during the erase, refused writes (backward and past
       the head)
     - ``top_log_full``, ``space_mgr_ring*``
   * - a mode command whose generation passes over the checkpoint: no
       completion, STATUS.LOG_FULL and no erase below the generation's start
       until a checkpoint write onto the head block, then the completion and
       the log from the new start
     - ``top_mode_ckpt_jump_s1``, ``top_mode_ckpt_jump_s2``
   * - a mode command held 3,000 cycles by the space manager with an append
       and a barrier behind it: no record, payload command, barrier or
       completion while it waits, and its completion with the previous mode
       after the wait
     - ``sequencer_tracker*`` (unit level)
   * - ``mode_busy`` from the cycle after a mode command, high while the
       generation passes over the checkpoint and low with only the
       checkpoint in its first segment
     - ``space_mgr_ring*`` (unit level)
   * - a new NEXT_LSN reaching the space manager in each of the 13 cycles
       from a mode command and from the request for a generation for waiting
       records, and in each cycle of an erase of a generation that has taken
       stripes: the placed generation opens as soon as without the pulse and
       its first location carries the generation start and its epoch, and
       the running one ends with the erase under way finished and no other
       started
     - ``space_mgr_lsn_end`` (unit level only), ``make formal`` (space
       manager)
   * - the space manager's idle flag low in the three cycles before every
       erase request and the two before every table change, also where a
       checkpoint write releases the erase
     - ``space_mgr_ring*``, ``make formal`` (space manager)
   * - mode commands with a lane count or segment size out of range
     - ``top_bad_mode``, ``top_bad_mode_s2``, ``top_l2_bad_mode``
   * - host write error in the scan's replay: the scan runs to its end,
       WRITE_ERROR, ERR_CODE and ERR_ADDR
     - ``top_scan_write_error``, ``top_scan_write_error_s2``
   * - uncorrectable trailer word: dropped unit at the top level
     - ``top_flip_trailer_two_*``
   * - page reads that fail during a scan (status fail, the data unusable)
       on one lane and on several: the units are lost and classified as
       dropped units or a torn tail
     - ``top_scan_read_fail``, ``top_scan_read_fail_s2``,
       ``top_scan_read_fail_several``
   * - durable barrier whose cover ends within 24 bytes of a stripe end, at
       every lane count, against two program times plus 30 cycles
     - ``top_barrier_stripe_end``
   * - a gap after the last host record of a generation, closed by the
       start of the next generation: a lost unit (failed page read or
       uncorrectable trailer word) of a stripe that holds only a commit, and
       a commit or end-of-burst record with an uncorrectable header or a bad
       CRC, each followed by a mode command and a scan over both generations
     - ``top_gap_closed_*``
   * - power cut during an erase-ahead and during a program retry
     - ``top_power_cut_erase``, ``top_power_cut_erase_s2``,
       ``top_power_cut_retry``, ``top_power_cut_retry_s2``
   * - faults that meet a stripe while the next one is staged: a program
       fail that takes a spare, two fails on one stripe, a fail on the
       stripe right after a retried one, a program fail with no bad-block
       entry left, an erase-ahead fail with and without an entry left, each
       fault that ends in media fault followed by a mode command, more
       records, a power cut and a scan over both generations, a power cut
       in a stripe's array time, and a durable barrier whose commit lies in
       the stripe after its cover's with a fail on the cover's stripe
     - ``top_series_*``
   * - the same faults meeting a stripe held in the lanes behind the running
       one: a program fail that takes a spare, with the held stripe started
       behind the retry at its place in the spare, a fail with no entry left
       and an erase-ahead fail with the table full that drop it, a power cut
       whose scan ends at the last durable record, and lane-count changes
       posted as soon as the log is quiesced
     - ``top_series_held_*``, ``top_series_lane_change_idle_*`` (each fails
       if no stripe is held in its case)
   * - a barrier's completion after those of the appends it covers, with
       slow payload reads, slow completion writes and a small completion
       ring (checked on every barrier of every test)
     - ``top_cover_order_*``
   * - LSNs crossing 2^32 under traffic with a power cut, reached through
       NEXT_LSN
     - ``top_lsn_wrap_cut_*``, ``top_lsn_wrap_stale``
   * - a build with two lanes
     - ``top_l2_*``
   * - 178-byte burst over three lanes with two pad bytes, zero-length
       records, every burst length mod N, records spanning stripes, close
       before a record that does not fit
     - ``stripe_writer_*``
   * - the padding example of the requirements at the top level: a 178-byte
       burst over three lanes gives 60-byte units, the header bytes dealt
       byte k to lane k mod 3, two zero pad bytes in the last group and fill
       bytes of 0xFF after it, no second stripe after the one durable
       barrier, and the record read back by a scan
     - ``top_pad_three_lanes``
   * - out-of-order read return, unaligned addresses, 256 bytes at offset 4,
       4 KiB crossings, read errors, reset in mid-burst with the slave's
       bursts returned after it as stray beats, requests in the first cycle
       after reset, no address in the quiet time, idle while only descriptor
       reads are in flight
     - ``fetch_dma*``
   * - replay writes, write errors and their addresses, response order,
       stray responses after a reset, commands in the first cycle after
       reset, completions beside a scan client whose responses are held
     - ``replay_dma*``
   * - CRC against zlib over lengths 0 to 65,535 at every alignment, SEC-DED
       against an independent encoder
     - ``framer_random*``, ``ref_model_selftest``
   * - staging port arbitration and read latency
     - ``staging_random*``
   * - ring fetch in batches, completion writes with the phase bit,
       round-robin service of the completion sources, the rings' idle flags
       in every cycle against the completions, write responses and
       descriptors that the stand-ins hold, and at most 16 entries awaiting
       a response while the responses are held back
     - ``rings_traffic*``, ``rings_page_*``
   * - descriptor reads of rings of 4, 32, 256 and 32,768 entries placed
       across 4 KiB pages, each read checked to stay in its page
     - ``rings_page_*``
   * - segment ring, erase-ahead, checkpoint, bad-block table, generation
       placement
     - ``space_mgr_ring*``
   * - scan of clean, torn, dropped, corrupted and stale images, generation
       continuation
     - ``scanner*``, ``top_power_cut_twice_*``
   * - unsaved remaps behind units that are erased, stale, or whose trailer
       survived a wrong body, a stale lane whose probes find nothing, no gap
       offered between reset and the first scan
     - ``scanner``, ``scanner_s2``, ``scanner_s3``, ``scanner_spare_alone``
   * - a replay write answered with an error after the parser's last write,
       a stale stripe whose lane 0 holds an older lap with fewer lanes, and
       lane 0 taken from a spare with another lane count than its first read
     - ``scanner_write_error_late``, ``scanner_stale_fewer_lanes``,
       ``scanner_spare_lane_count``
   * - lane 0 taken from a spare whose reference differs from its first
       read: an older lap of one lane, the unit in the second spare, a lane
       of the same stripe dropped and probed against the spare's lane count,
       and a generation start of a newer epoch over a four-lane older lap
     - ``scanner_spare_reference``
   * - scan reads issued a stripe ahead of the free staging slots while slow
       host writes keep every slot full, so that lane 0 holds a page for its
       slot, with a dropped unit whose probes queue behind such reads (the
       test fails if no page is held)
     - ``scanner_held_reads``
   * - FIFO, skid buffer and RAM wrappers, also against the PDK's macro
       models
     - ``common_*``
   * - flash responses away from the lane model's timing on every lane, at
       each lane count, while logging and in the scan that follows
     - ``top_flash_timing_l1`` to ``top_flash_timing_l4``
   * - replay writes held back so hard that read data waits on the lanes
       (at least 1,024 cycles a lane), at one and four lanes
     - ``top_scan_backpressure_l1``, ``top_scan_backpressure_l4``
   * - a generation at each lane count in random order and a fifth at
       another, each with bursts whose stripes end at every residue of 32
       bytes (96 at three lanes), read back by one scan
     - ``top_lane_change_lines_*``
   * - the same bursts posted without waiting for their barriers, and with a
       group-commit window of 0 bytes no host record between a durable
       barrier's cover and its commit
     - ``top_lane_change_queued``
   * - durable barriers behind records that end 0, 1, 12, 13, 16 and 32
       bytes before their stripe end, idle and under the throughput load,
       at one and four lanes
     - ``top_barrier_room_*``
   * - idle durable barriers whose commit must end in the stripe where the
       cover ends: posted 300 cycles after a cover that follows a failed
       payload read in one doorbell, at each lane count and behind eight
       appends at one lane, and right behind a record that leaves no room
       for its commit after a partly filled one-lane stripe
     - ``top_commit_abort_*``, ``top_commit_behind_partial_l1``
   * - a 1,000-byte group-commit window with eight appends queued behind a
       durable barrier, at one and four lanes, the commit following the
       record that brings the stream bytes sequenced after the barrier to
       the window
     - ``top_commit_window_l1``, ``top_commit_window_l4``
   * - a durable barrier behind 16 barriers whose completions are held, with
       eight appends queued behind it: no append is placed until a
       completion is taken, and the commit follows the record that brings
       the bytes sequenced after the barrier to a 1,000-byte window
     - ``sequencer_held_barrier``
   * - the commit of a durable barrier whose window is reached by an append
       behind a lazy barrier, a reserved-type append or a bad opcode of the
       same burst, and commits placed at once where a mode or scan command or
       a barrier held by 16 in flight stands before the next append, against
       a walk of the Barriers rule in the testbench
     - ``sequencer_commit_ahead*`` (unit level)
   * - a durable barrier that waits because 16 barriers are in flight, slow programs keeping
       the first of them in flight, with appends queued behind it whose first records reach
       the group-commit window exactly or pass it by up to 40 bytes, behind lazy barriers and
       behind durable ones still without a commit, at one and four lanes. Its commit follows
       the record that the reference model's group-commit rule names, and no append behind it
       completes before the first barrier
     - ``top_commit_window_held_*``
   * - idle durable barriers behind abort markers and behind lazy barriers
       with partly filled stripes at one to four lanes: within 2,062 cycles
       where the commit fits the cover's stripe, else within the listed
       figure of its kind. Group-commit windows swept at one and four lanes
       with records sized to reach them exactly, one byte short or one over,
       and mixed with further barriers in one descriptor burst, against the
       reference model's group-commit rule
     - ``top_commit_abort_more_*``, ``top_commit_lazy_more*``,
       ``top_commit_window_sweep_*``, ``top_commit_window_mixed_*``
   * - a durable barrier whose group-commit window is reached by an append
       behind later lazy and durable barriers of the same descriptor batch,
       at one and four lanes, and batches in which a mode or scan command
       (refused with NOT_QUIESCED) or a 17th barrier while 16 are in flight
       stands right behind the barrier or behind an append, a lazy barrier
       and a second append. The batch is read in one burst, and the commit
       follows the record that the reference model's group-commit rule
       names, with no append counted as waiting behind the cut. Every
       command completes
     - ``top_commit_wait_*``
   * - ring writes with CTRL.ENABLE set, then with CTRL.ENABLE at 0 a CQ_BASE
       or CQ_SIZE write set up in each cycle from 12 before to 14 after the
       write response of a durable barrier's completion, refused up to 10
       cycles after the response handshake, each completion
       checked for its ring, slot and phase and each refused write for an
       unchanged ring
     - ``top_cq_move_sweep``
   * - BBT_SPARE writes back to back from 24 cycles before a program fail's
       status to 24 cycles after the retry's command, on each of four lanes,
       and the table read back against the spare allocations of the bad-block
       rules
     - ``top_bbt_write_sweep``
   * - a media fault from a failed erase of block 0 on lane 0, which has no
       entry left, while lane 1's erase of the block fails 1,000 cycles later
       and takes a spare. BBT_SPARE writes go back to back from 24 cycles
       before lane 1's failed status to 24 cycles after its spare's erase
       command, in two generations that cover the even and odd offsets,
       and each is judged against the reference bad-block table of the
       testbench, as is a write once the spare is erased. The table is read
       back against that reference in media fault and after a generation
       with passing erases
     - ``top_bbt_fault_sweep``
   * - the same media fault, with HEAD writes back to back from 24 cycles
       before lane 1's failed erase status to 24 cycles after its spare's
       erase command, in a generation on block 0 whose writes move the head
       to block 64 and one on block 64 whose writes move it back, so that the
       two cover the even and odd offsets. Each write, and one after the
       spare is erased, is judged against the reference bad-block table of
       the testbench, and the table is read back against it after each
       generation. A third generation with passing erases takes 24 records
       on block 0, which lane 1 holds in its first spare, and after a power
       cut the table is loaded from the reference and the log is scanned
     - ``top_head_fault_sweep``
   * - lane 0 of a stripe in its first spare through a remap that was never
       saved, over an older lap of another lane count in its own block, cut
       and scanned at one, two and four lanes
     - ``top_spare_lane_count_l1``, ``top_spare_lane_count_l2``,
       ``top_spare_lane_count_l4``
   * - a HEAD write 2 to 12 cycles after the checkpoint write that releases
       a refused, failing erase on a full and quiesced log
     - ``top_head_erase_release``
   * - the previous-generation LSN after a media fault and a scan, with
       NEXT_LSN written before the fault, after the scan, or after a scan
       that stopped at a corrupted record
     - ``top_gen_fault_lsn_before``, ``top_gen_fault_lsn_after``,
       ``top_gen_fault_lsn_after_corrupt``
   * - four appends and a durable barrier before the first mode command
       after reset, which logs them in the first generation 20,000 cycles
       later, then a power cut and a scan
     - ``top_gen_staged_before_mode``, ``top_gen_staged_before_mode_s2``
   * - the sequencer with no generation open, at one to four lanes: of eleven
       appends, the two that end past the staging window complete with
       NO_GENERATION and an empty one between them is placed, the 17th of 17
       durable barriers completes with NO_GENERATION and the other 16
       complete, and of eight appends each followed by a durable barrier,
       whose commits close a stripe each, every append after the second
       completes with NO_GENERATION. The mode command behind each case is
       accepted
     - ``sequencer_no_generation`` (unit level)
   * - two to six appends that wait for a generation with no durable barrier
       among them, from reset at one lane, after a HEAD write at four lanes
       with the mode command in their doorbell, and after a HEAD write at two
       lanes with a lazy barrier right ahead of the mode command. The mode
       command must complete OK within 60,000 cycles, an append and a durable
       barrier behind it must complete, the log must then be quiesced, and a
       power cut and a scan must recover every record
     - ``top_hold_no_barrier_reset_l1``, ``top_hold_no_barrier_head_l4``,
       ``top_hold_no_barrier_lazy_l2``
   * - a HEAD write of the value it reads, or a NEXT_LSN write 2 to 1,000
       above it, in a running generation at one to four lanes, then appends
       and a durable barrier. The barrier completes, or where the write ends
       the generation the next mode command, with the same lane count or
       another, is accepted and logs the records that wait. A NEXT_LSN write
       may be refused instead. A power cut and a scan then recover every
       acknowledged record
     - ``top_gen_head_write_l1`` to ``_l4``, ``top_gen_head_write_l2_to_l4``,
       ``top_gen_head_write_l4_to_l1``, ``top_gen_next_lsn_l1`` to ``_l4``
   * - a NEXT_LSN write above the value read in the APB transfer right after
       a HEAD write that ended the generation: accepted
     - ``top_gen_head_then_lsn_l1``, ``top_gen_head_then_lsn_l4``
   * - HEAD and NEXT_LSN writes in one quiesced window, in either order, with
       NEXT_LSN above, equal or below: a write above is refused only while
       the generation runs. Records staged at two to four lanes with a
       group-commit window, from a HEAD write or from reset, then a mode
       command with another lane count, window and segment size. Power cut
       while records wait or after the mode command that logs them. Series
       of HEAD writes with NEXT_LSN writes of the value read, an append past
       the window (NO_GENERATION) and refused writes and scans while records
       wait. Every acknowledged record is recovered by the scans
     - ``top_gen_pair_*``, ``top_gen_staged_lanes``,
       ``top_gen_staged_reset_lanes``, ``top_gen_cut_waiting``,
       ``top_gen_cut_mode``, ``top_gen_head_series``
   * - a NEXT_LSN write in a running generation once a stripe of it is
       programmed: 1 below the value read, 2 or more below it, 0, above it
       and equal to it. A barrier right after an accepted write must have
       no cover, and one after the refused write above keeps it. After a
       write below, each append behind it must complete, as OK or as
       NO_GENERATION, and their durable barriers (one, 16 filling the
       barrier slots, or 17) wait with no unit programmed, except the 17th,
       which must complete NO_GENERATION at once with no cover. Two appends
       behind the 17th must complete too. The next mode command, with the
       same lane count or another, must log the records that were staged
       and complete after the barriers. A write above must be refused and
       one equal to it accepted, with logging going on. After more logging,
       a power cut and a scan from the first generation, which stops at the
       write's generation because its start names the written value minus
       one, that generation is scanned from its own first block and must
       recover exactly the staged records. The window counts a stripe that
       an end-of-burst record closed early as whole, which the testbench
       does not follow, and the Mode section does not fix whether the block
       closes a stripe ahead of a record that does not fit. An append must
       therefore be refused when its record, packed
       behind the staged records with no alignment, would end more than two
       whole stripes past the last stripe programmed, and staged when it
       ends at least 12 bytes before the end of the first stripe with no
       durable barrier posted since the write. Between the two either
       outcome is accepted
     - ``top_next_lsn_one_l1``, ``_l4``, ``top_next_lsn_many_l1``, ``_l4``,
       ``top_next_lsn_zero_l1``, ``_l4``, ``top_next_lsn_many_l4_to_l1``,
       ``top_l2_next_lsn_many``, ``top_next_lsn_slots_l1``, ``_l4``,
       ``top_next_lsn_slots_full_l1``, ``_l4``,
       ``top_next_lsn_above_l1``, ``_l4``, ``top_next_lsn_equal_l1``,
       ``_l4``
   * - a NEXT_LSN write in media fault while the erase-ahead of the next
       segment is under way, 1 below the value read or the last LSN on the
       media plus one, then a mode command, logging, a power cut and the
       same two scans
     - ``top_next_lsn_fault_one_l1``, ``_l4``,
       ``top_next_lsn_fault_recovered_l1``, ``_l4``

LSNs are carried past 2^32 by writing NEXT_LSN while the log is quiesced.
Stream byte positions cannot be set from the ports: HEAD and NEXT_LSN are the
only positions software writes, and the trailers show byte offsets only
within one stripe. Carrying a stream byte position past 2^32 takes 4 GiB of
logging, about 690 million cycles at the throughput target, which no test in
CI can run, so that case is not covered at the top level.

Figures
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Test
   * - payload throughput, four and one lanes
     - ``top_perf_throughput_4*``, ``top_perf_throughput_1*``
   * - payload throughput, four lanes, over a window that erases a whole
       segment
     - ``top_perf_segments_4_erase_1ms`` (96,000-cycle erase),
       ``top_perf_segments_4`` (188,000-cycle erase, a listed known issue)
   * - barrier latency, idle log, every lane count and record size
     - ``top_perf_barrier_idle*``, ``top_barrier_room_idle_*``,
       ``top_commit_abort_*``, ``top_commit_behind_partial_l1``
   * - barrier latency under the throughput load
     - ``top_perf_throughput_4*``, ``top_perf_throughput_1*``,
       ``top_loaded_*``, ``top_barrier_room_loaded_*``
   * - scan rate of a clean four-lane 2 MiB log
     - ``top_perf_scan_user*`` (log bytes from the scan command to the
       scan's completion), ``top_perf_scan*`` (bytes read over the time from
       the first read), ``scanner_scan_rate*`` (log bytes over the whole
       scan, unit lane model)

``top_perf_scan_user*`` write the log of ``top_perf_scan*`` on the same seeds
(24 and 131 to 134).
They count the log as the pages of its stripes found by the stored walk
(4,096 bytes on each of four lanes) and time the scan from the cycle its
descriptor is posted to the cycle its completion lands in host memory.

Each figure is measured on five seeds or more, and the worst seed is the one
reported. The exceptions are ``scanner_scan_rate*``, with two seeds, and the
segment tests, with one seed each. The segment tests measure over 560,000
cycles with 512 KiB segments, require the erase time to lie within the
first-segment bound of the architecture, and fail with the scenario not
reached unless lane 0 erases a whole segment in the window.

The idle-latency test also measures, without holding them to the target, a
record that leaves no room for its commit in its stripe, a record larger than
the room left behind a partly filled stripe and a record larger than a
stripe. Each of them needs a second program time, and they are listed
as known issues with their figures.

The barriers of ``top_commit_abort_*`` and ``top_commit_behind_partial_l1``
can reach the block after their cover is staged or behind other stripes, so
each is timed from the latest of the cover's completion, the last beat of
the read of the barrier's own descriptor and the last program of a full
stripe ahead of the cover. A cover that crosses a stripe end, that leaves no
room for its commit in any stripe, or that follows a stripe closed ahead of
a record with no room for a commit is held to two program times plus 30
cycles instead of the target.

The throughput tests place a durable barrier after every 256 KiB of payload.
The ``top_loaded_*`` tests run the same load at the same rate of barriers,
but place them where the staging window is weakest, and hold every barrier
from the end of the warm-up on to the loaded target. The requirements give
the barrier rate and not the spacing, so both patterns count as the stated
load.

.. list-table::
   :header-rows: 1

   * - Test
     - Lanes
     - Barrier placement
   * - ``top_loaded_clustered_4_*``, ``top_loaded_clustered_1_*``
     - 4, 1
     - in pairs every 512 KiB, the second barrier 1 to 2C - 4,108 stream
       bytes after the first, so that its cover ends within two stripes of
       the first barrier's commit
   * - ``top_loaded_full_unit_1_*``
     - 1
     - every 256 KiB, right behind a record of 4,041 to 4,052 payload bytes,
       which starts its stripe and leaves no room for the commit in it

The throughput and ``top_loaded_*`` tests print every loaded barrier over the
target together with its cover as found on the media. The line gives the
cover's payload length, the byte at which the cover starts in its stripe, the
byte after its CRC in the stripe where it ends, the time the barrier was
posted and the stripe in which the first commit after the cover ends. A second
line gives the launch (the first program command on any lane) and the last
program status of each stripe from the one ahead of the cover's stripe to the
commit's stripe. All times are in cycles from the cover's completion, which
is posted once its CRC is staged, so a barrier posted before that has a
negative time.

Flash response timing
~~~~~~~~~~~~~~~~~~~~~

The ``top_flash_timing_*`` tests run every lane model outside its timing
contract but within the channel protocol. A read beat is followed by a gap
with a chance of 2%, and in half the draws the gap is 1 or 97 cycles, the
ends of its range. Read data starts 1 to 3,932 cycles after the command. A
read status comes up to 600 cycles after the last beat of its page, so it can
meet the data of the next page, and a program status comes 1 to 1,884 cycles
after the last write beat. Command ready is withheld in 30% of the cycles and
write data ready in 0.5%. On every active lane the test requires both gap
lengths, a page whose data follows the previous page without a gap, a status
valid in a cycle with read data valid, and a withheld write ready.

Barriers near a stripe end
~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``top_barrier_room_*`` tests aim the record before each durable barrier
at a given room before the end of its stripe. On an idle log the record
either starts its stripe or follows up to three others in it. Under the
throughput load it is the record that ends each 256 KiB, fitted within 256 B
to 4 KiB. The load pauses for 400 cycles after each barrier, so that its
commit is placed before the next record and that record starts a stripe, and
a load record that would end in the last 12 bytes of a stripe is drawn again,
because the block may close the stripe ahead of it. The ``near`` tests take
rooms of 0, 1 and 12 bytes and the ``far``
tests rooms of 13, 16 and 32 bytes. The media are walked afterwards. On an
idle log each cover must end at its room or, where the block closed the stripe
ahead of it, start a stripe of its own. Under load an earlier close can move a
cover off its aim, so there every room must be reached at least once, except a
room below 12 bytes where the block closed the stripe ahead of such a cover.
Every barrier is held to the target of its load, and the loaded log is checked
on the media at the end of the test instead of by a scan.

Design review
-------------

The design review names the test or run that covers each finding.
The protocol model counterexamples are covered by ``make model`` and, for the
checkpoint at the head of a full ring, by ``space_mgr_ring``.

Formal
------

``make formal`` runs SymbiYosys on the sequencer (no LSN issued twice or
skipped, commit and end-of-burst placement, admission), the barrier tracker
(issue order, no completion before its commit is programmed, MEDIA_ERROR for a
barrier in flight in any cycle of a media fault), the stripe
writer's dealer (byte k to lane k mod N, pad bytes, every lane sends G
beats, no stall while staging and the lanes are ready, nothing left of a
withdrawn pass), the rings (no unconsumed completion entry overwritten, phase
bit, completion order, descriptor reads inside a 4 KiB page) and the space
manager (erase, program, bad-block, checkpoint segment and
epoch rules). The sequencer and
barrier tracker properties are also written as concurrent SVA in the units.
The sequencer and barrier tracker harnesses assert reset in the first cycle
and leave it free after that, so a reset may come at any cycle, and a cover
shows a completion after such a reset. The tracker harness counts a position
as reached from the cycle of the commit pulse or of the barrier's arrival on,
because the tracker samples the positions into registers.

A barrier counts as pending in the tracker proof from the first cycle it is
offered, while it is held in the sequencer's handoff register, so a fault
that starts there must also give it MEDIA_ERROR. The harness holds an offered
barrier unchanged until it is taken and lets the media fault fall only in a
cycle where no barrier is offered and none was held in the cycle before. The
fault falls only in the cycle after a mode command (read from the stripe
writer's code, where nothing else clears it), and the sequencer proof shows
the other half: no barrier waits in the handoff register while a mode command
is dispatched or waits for the space manager, and an offered barrier stays
unchanged until it is taken. Without the harness's condition on the fault the
tracker proof fails in its base case. The sequencer harness lets quiesced rise
with work in flight while the media fault is high, as the register file does.
A cover reaches a durable barrier whose
fault starts while it is held unflagged and has cleared before it completes
with MEDIA_ERROR.

The space manager proof shows that its idle flag is low in any cycle in which
an erase step, a conversion or a spare allocation starts, or one of the two
cycles before an erase step starts. Both are proved by
k-induction of depth 8, and their covers run to depths 16 (sequencer) and 24
(barrier tracker).

The dealer proof takes its sizes from the stripe writer's own sizing unit
(``rfdr_stripe_size``) and proves that they are G = ceil(V / 4N), ceil(4NG /
32) staging lines and ceil(V / N) bytes a unit for every valid count. Each
task fixes the number of lanes built (one to four), and the lane count of
the run may change between passes whenever no pass, read or beat is in
flight, as a mode command on a quiesced log does. Reset may be asserted in
any cycle, and the tracked byte is chosen afresh at each pass. A pass can
start while its lanes still hold beats of the pass before, which leave first,
and a held pass sends nothing before its release. A pass can be withdrawn
once, after which none of its beats reaches a lane, and by the time the dealer
is free again no line of it is queued or owed by staging and its lanes hold
only the older beats. A pass started after a withdraw delivers byte k to lane
k mod N from its first beat. The prove tasks
are complete proofs by k-induction at depth 2 and the cover tasks are bounded
at 32 cycles. In simulation the same properties are concurrent assertions of
``rfdr_stripe_deal_check``, which the stripe writer testbench binds to the
dealer and which checks every byte of every pass rather than one tracked
byte. The sizing relations are also concurrent assertions in
``rfdr_stripe_size``.

The completion ring proof drives ``rfdr_rings`` as the register file does.
CQ_BASE, CQ_SIZE and CQ_HEAD are written at most every other cycle, and the
restart flag is raised in the cycle after a new base or size. Software moves
CQ_HEAD only over entries whose second beat has been taken, and the four
sources hold each offer until it is accepted. Reset and a ring move may come
in any cycle. SQ_BASE and SQ_SIZE restart the submission ring in the same way,
while SQ_TAIL, CTRL.ENABLE and the descriptor read ready are free in every
cycle, and no descriptor beats are returned. The proof shows four
properties. No entry is written while the ring already holds 2^n - 1
unconsumed entries, so an entry that software has not consumed is never
overwritten. Entry i after a reset or a ring move is written at
``CQ_BASE + 16 * (i mod 2^n)`` with the phase bit set on the first lap and
inverted on each later one. Completions are written in the order the rings accepted them,
unchanged and each once, which is checked on one completion chosen freely at
its acceptance. The rings owe no more than acceptance order, because a
barrier's completion is offered only after the completions of the appends it
covers have been accepted (microarchitecture, Stream positions). Every
descriptor read is 1 to 8 entries at an 8-byte aligned address and ends inside
the 4 KiB page it starts in, which are the requests the fetch DMA proof
assumes. The prove
task takes every ring size that CQ_SIZE allows (1 to 32,768 entries) and is a
complete proof by k-induction at depth 8. The cover task is bounded at 24
cycles with rings of up to four entries. It reaches a write that leaves three
of four entries unconsumed, a full ring holding back a queued completion,
phase 0 on the second lap and phase 1 on the third, a tracked completion
behind others, writes after a ring move and after a reset in mid-traffic, and
a CQ_HEAD write with bits set above the ring size. It also reaches an entry of
the old ring written after a move, and a command of the new ring issued while
an entry of the old one is still pending, and a descriptor read cut at a page
end inside the submission ring.

In the prove and cover tasks a ring may move in any cycle, and an entry loaded
before a move is still written to the old ring at its old slot and phase.
Those tasks hold such entries to the acceptance order only, and the slot,
phase and room checks apply to the entries of the current ring. The rule and
rule_cover tasks add the register file's rule for a move, assumed in the
cycle of the write alone: CQ_BASE and CQ_SIZE are written only while
CTRL.ENABLE is 0 and the completion side of the rings is idle, and SQ_BASE
and SQ_SIZE only while it is 0 and the descriptor side is idle. These tasks
also let the write port answer only an entry whose second beat has been taken
and not yet answered. The rule task proves by k-induction at depth 8 that no
entry is then held for an earlier ring, that the queue, the command register,
the write data buffer and the entries awaiting a response are empty when the
completion ring restarts, that no descriptor read is outstanding or held when
the submission ring restarts, and that the completion side reads idle only
with all of them empty. The rule_cover task reaches a move after entries were
written while a source offers the next completion, a move in the cycle after
the last response, a response while a second entry awaits its own, and the
first entry of the moved ring. In simulation the same
properties are concurrent assertions of ``rfdr_rings_check``, which the rings
testbench instantiates and which compares every written entry with the queue
of accepted completions.

The fetch and replay DMA harnesses drive each unit from an AXI slave model
that stalls every channel freely. The fetch slave returns the bursts of
different IDs in any order and answers every ID at or above the harness's
ID count (the descriptor ID among them) with free beats, which the unit must
take or drop without touching the payload. The properties are the AXI rules
of the units (INCR bursts of at most 32 beats inside a 4 KiB page, address
and write data held until taken, payload bursts only on an ID with none in
flight), that a tracked payload beat reaches the framer once, at its place
in the stream, with the data, error and last flag the slave gave for its
address, that its reorder ring entry is neither written nor cleared before
it is drained, that the write burst of a tracked issue number has exactly
AWLEN + 1 beats with WLAST on the last, and that a client's response for a
tracked command follows the write responses of every burst of that command
and the ones before it. The fetch harness also asserts that the registered
lowest free ID, the flag that one is left and the valid flag of the drain
head equal what the busy and beat flags give in every cycle, as the unit's own
concurrent assertions do in simulation. The harnesses reset the slave with the unit and cut
the 1,024-cycle quiet counter to a free value that stays high from reset
until it first falls, because no search reaches past the quiet time. The
fetch harness is built with two IDs, with the full 256-beat ring, and reads
the ring through a model of the two-port macro (``rfdr_ram_2p_watch.sv``)
that keeps only the tracked beat's word and returns a free value for every
other address. The same rules are concurrent assertions of
``rfdr_fetch_dma_check`` and ``rfdr_replay_dma_check``, which the unit
testbenches instantiate, and which check every beat, burst and response
rather than tracked ones. The burst rules of the address channel are one
checker, ``rfdr_axi_burst_check``, which both harnesses and both checkers
instantiate. It asserts them as immediate assertions in the proofs and as
concurrent ones in simulation.

Both DMA proofs are bounded. Their ``bmc`` tasks search the first 9
(fetch) and 11 (replay) cycles after reset for a counterexample, and their
``cover`` tasks reach every antecedent within 13 (fetch) and 9 (replay)
cycles. A proof by k-induction was tried with the relations it needs (the
stream counters against the ring pointers, every ring flag against the beat
its slot holds, the bursts waiting in each queue) and did not finish within
the time a proof may take, so no unbounded result is claimed for these
units.

The space manager proof builds the manager with 20 log blocks of two pages,
two spares and two bad-block entries per lane, and lets each mode command
choose a segment of one, two or four blocks. Its checker
(``rfdr_space_mgr_check``) keeps a shadow of the flash and of the log: the
pages programmed on each lane since their block was last erased, the blocks
that hold log between the checkpoint and the head, and the number of blocks
from the checkpoint block to the head block, which is the ring size once the
head has come a full lap. A program is taken to happen when the stripe writer
takes a location, and an erase step belongs to the block at the erase pointer
when the step starts. The properties are:

.. list-table::
   :header-rows: 1

   * - Rule
     - Checked as
   * - no erase of log
     - an erase step never starts on a block that holds log
   * - no program before an erase
     - a location is never taken while its page is programmed on an active
       lane
   * - no use of a retired block
     - no erase command and no map answer names a block that the bad-block
       table retires, that is a logical block that has an entry (for a
       lookup, from the entry's first page on) or a spare that a later entry
       of the same block replaces with another spare
   * - checkpoint segment
     - a location is taken only while the head, counted from the checkpoint
       block, is short of the checkpoint's segment one lap on
   * - epoch
     - a take moves the epoch by one when it leaves the last log block and
       keeps it otherwise, and the epoch changes without a take only at a
       HEAD write or the start of a generation, to the mode's epoch
   * - spare allocation
     - an allocation takes the lowest spare that no valid entry of the
       lane's table holds, and fails only when the lane's last entry is
       valid or every spare is held
   * - table write
     - no allocation or conversion changes the written lane's table from
       the write's setup phase to the cycle in which the write lands

The harness asserts reset in the first cycle and leaves it free after that.
A lane engine answers an erase only while one is in flight, and a program
fails only on a programmed page of a block that holds log, which the
checkpoint does not pass in the next cycle. Firmware writes well-formed table
entries. A HEAD write or a table write reaches the manager in the cycle after
a cycle in which it was idle, as the register file's pulse follows the setup
phase it judged, so the idle flag may have dropped by then. A new NEXT_LSN
can reach the manager in any cycle, because in media fault the register file
accepts it whatever the manager is doing. A mode command comes while the
manager is idle or, as in media fault, while it is busy with anything but the
placement of an earlier generation. The sequencer completes a mode command
only after ``mode_busy`` has fallen, and asks for a generation for waiting
records only outside media fault. No mode command, HEAD write or table write
comes when a location was taken in the cycle before. Register writes come at
most every second cycle, as APB transfers do. A table write can thus meet a program fail in the harness but not an
erase fail, which ``space_mgr_bbt_race`` covers in simulation.

.. list-table::
   :header-rows: 1

   * - Task
     - Kind
     - Configuration
     - Result
   * - ``prove``
     - k-induction, depth 4
     - one lane
     - complete proof
   * - ``prove_two``
     - k-induction, depth 4
     - two lanes
     - complete proof
   * - ``bmc``
     - bounded, 12 cycles, no strengthening
     - one lane
     - no counterexample, and one for each of M71 to M74 and M96
   * - ``cover``
     - cover, up to 16 cycles
     - one lane
     - every cover reached
   * - ``cover_wrap``
     - cover, up to 18 cycles
     - one lane, ring of 17 blocks
     - every cover reached
   * - ``wrap``
     - bounded, 20 cycles
     - one lane, ring of 17 blocks
     - no counterexample

Both prove tasks use the relation between the manager's registers and the
shadow as the induction strengthening. The ``cover`` task reaches an erase step while log is held,
an erase and a map answer that name a spare, a take after a reset in mid-run,
the first take of a generation, a checkpoint written for the head's block
while log is held, a log full caused by the checkpoint, a spare request
held while the spare list catches up with a table write, a mode command
during an erase step, and a new NEXT_LSN during an erase step of a generation
that has taken a stripe and during a mode command's placement. ``cover_wrap``
reaches a take at the edge of the checkpoint's segment and a wrap with its
epoch step, which the short ring brings within its depth. ``wrap`` looks for
a checkpoint written for the block that the head enters, in the cycle it enters
it, in a run with one reset, no table traffic, lanes that are always ready and
a stripe writer that takes every location. Such a checkpoint counts as a lap
behind the head, because taken as the head's own lap it would leave the whole
ring free and let the erase-ahead erase log. The task finds no erase of log.
In a ``make formal`` run of
this proof alone at two jobs, on a machine with a load average of about 18,
the six tasks took 256 s, and sby reported 40 s (``prove``), 85 s
(``prove_two``), 19 s (``bmc``), 48 s (``cover``), 62 s (``cover_wrap``) and
254 s (``wrap``) of process time. In simulation the same
properties are concurrent assertions of ``rfdr_space_mgr_check``, which the
space manager unit testbench instantiates beside the manager. The spare
allocation and table write rules are checked in the harness only, and in
simulation by assertions of the manager itself.

Coverage
--------

Every testbench is built with Verilator's line and user coverage, so one run of
``make test`` gives both the verdicts and the coverage data. ``make coverage``
merges the data of the passing tests of that run (it runs only tests whose
result is missing or older than their sources) and requires 90% of the lines
and of the branches, in every RTL file and in total. A missing data file, an
unparsed line of the data, a figure below 90% or an exclusion that matches
nothing fails the target. Exclusions are listed with their reasons in
``dv/coverage_exclusions.list``. The CRC table functions of ``rfdr_crc32`` and
``rfdr_scan_crc`` are excluded because they run only at elaboration. The
functions the two share are placed in ``rfdr_crc_pkg``, and Verilator gives
package functions no line points, so that package needs no exclusion.

Every bin of the cover points below must be hit. A bin that no test reaches yet
is listed in ``dv/known_issues.list`` as ``coverage:<bin>`` with its reason, and
is reported without failing the target.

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
       trailer flip, host read error, host write error, lane read fail
     - lane models, host memory model, bit-flip test

Mutants
-------

``dv/mutants.tsv`` holds deliberate one-line faults, drawn with ``shuf`` by
``python3 dv/mutants.py draw`` on a seed that the table records with each
draw. A drawn line takes one of the operators of a fixed list that apply to it
(inverted condition, swapped compare or operator, off-by-one constant, dropped
term or negation, stuck value), again chosen from the seed. The first draw
(seed 1) took 30 lines across the units, half in control logic, and 25 of its
rows remain. The second draw (seed 2, ``--per-file 1``) took one control and
one datapath line in each of twelve units: the barrier tracker, space manager,
fetch and replay DMAs, staging, the sequencer's dispatch and stream, the
stripe dealer and book, the CRC, and the scanner's destripe and report. Each
row is applied to a copy of the RTL and run against the test or proof named in
its row by ``make mutants``. A mutant is killed when its test fails, including
by an RTL assertion or the testbench's cycle watchdog. A build error or a
wall-clock time-out (ten times the test's own run time plus a minute) is no
kill. A mutant that survives its test passes only if a proof in ``dv/equiv/``
shows the mutated copy equivalent to the unchanged RTL, and a proof that
fails, times out or ends undecided fails the run. At most two rows may carry a
waiver, each with its reason. A survivor listed in the known issues as
``mutant:<row>`` is reported with its reason and does not fail the run.

A row can name a proof task instead of a test, as ``formal:<job>:<task>``
(for example ``formal:rfdr_space_mgr:prove``). The mutated copy of ``rtl/``
and ``dv/`` is made as for a test, and ``sby -f <job>.sby <task>`` runs in the
copy's ``dv/formal/`` folder, whose ``.sby`` files read the copy's RTL. The
mutant is killed only when the task ends in FAIL with a failed assertion. PASS,
UNKNOWN (an induction step that fails while the base case holds) or a FAIL from
unreached covers alone leave a survivor. ERROR, a missing status or a
wall-clock time-out is no kill. Each task used must end in PASS on the
unchanged RTL first, and that result is kept in the mutant build folder until a
file of the task changes. Note that a prove task kills a mutant only through
its base case, so its depth bounds the faults it can catch.

Two kinds of proof are kept. An ``.eqy`` file is an eqy script that reads the
unchanged and the mutated RTL. An ``.sv`` file holds the relation for a miter
that ``dv/miter.py`` builds when the proof runs, from the mutated copy that
``make mutants`` has just written, so the proof follows the RTL as it changes.
The miter instantiates the unchanged module and a renamed mutated copy on
shared inputs, holds reset in the first cycle and starts both copies from one
state. Every register of the mutated copy, memory words included, is cut
except the register that the mutated line writes and those that the relation
names. A cut register's readers take the unchanged copy's register, and its
own next value is asserted equal to it. The registers left uncut are tied to
the rest by the relation, which is asserted and proved with the outputs and the
cut registers by k-induction at depth 1 in SymbiYosys with bitwuzla. An
out-of-range read of a memory word reads zero in both copies. No pointer of
the design makes such a read, but an induction step may start from a state
with one. A relation may also assign ``legal``, which is then assumed on every
cycle, to hold the inputs to what the module's callers drive. The proof is then
an equivalence under that contract only.

.. list-table:: Survivors proved equivalent
   :header-rows: 1

   * - Row
     - Fault
     - Proof
     - Argument
   * - M08
     - ``crc_ready_q`` set instead of cleared as a record's payload ends
     - miter, ``crc_ready_q`` related
     - ``crc_ready_q`` is read only ORed with ``crc_wait_q``, which is set in
       the one cycle the two copies differ
   * - M17
     - ``cur_end_q`` resets to all ones
     - miter, ``cur_end_q`` related
     - ``cur_end_q`` is loaded in every idle cycle and is read only outside
       the idle state, where it also sets ``data_ready_q``
   * - M30
     - port A read enable of the two-port RAM tied high
     - eqy, depth 2
     - port A only writes, and its read data is left open
   * - M45
     - the stripe dealer's ``remain_q`` goes to all ones instead of zero when
       a group takes the rest of the pass
     - miter, ``remain_q`` related, inputs held to the pass sizing
     - the stripe writer sizes a pass as ceil(V / 4N) groups, so only the
       last group takes ``remain_q`` that low, and it is loaded again before
       the next pass reads it
   * - M43
     - the sequencer stream's ``first_valid_q`` resets to one
     - miter, ``first_valid_q`` related
     - in the first cycle out of reset the flush ends and the fetch position
       are zero, so either value of the flag loads ``admit_pos_q`` with zero,
       and the flag is loaded from the flush count in that cycle
   * - M46
     - the stripe dealer's lane gates reset to open
     - miter, ``gate_q`` related
     - with no pass active a closed gate opens in the next cycle unless
       ``start_lanes_i`` closes it in both copies, and an open gate shows
       only what the lane queue holds, which is nothing after reset

.. list-table:: Mutant results
   :header-rows: 1

   * - Draw
     - Rows
     - Caught by a test
     - Caught by a proof
     - Equivalent
     - Waived
     - Survivors
   * - 1 (seed 1)
     - 25
     - 22
     - 0
     - 3
     - 0
     - 0
   * - 2 (seed 2)
     - 24
     - 21
     - 0
     - 3
     - 0
     - 0
   * - placed by hand for the proofs
     - 13
     - 0
     - 13
     - 0
     - 0
     - 0

Rows M90 to M95 were placed by hand in the launch-ahead logic, one control and
one datapath fault in each of the stripe writer, the dealer and the lane
engine. The dealer's two rows name ``stripe_writer_ahead``, because the dealer
proof did not catch them: its prove tasks kill only through their base case at
depth 2 and ended UNKNOWN, and its cover tasks check the assertions only on
the traces they find and ended PASS.

Row M96 was placed by hand in the space manager's hold of an allocation
after a firmware table write, and ``space_mgr_bbt_race`` fails with it on the
manager's own assertion that an allocation takes the lowest unused spare.
Row M97 resets the register file's quiet count for register writes to zero
instead of full, the place of the old quiesced flag's reset value. Built by
hand in a copy of the tree, it fails ``top_first_access``, whose STATUS reads
0 in the first access after reset and whose NEXT_LSN and HEAD writes there end
in PSLVERR. Row M98 keeps the barrier tracker's
fault flags from being set, and ``sequencer_fault_mode_pending`` fails with it.

Rows M99 and M100 were placed by hand in the scanner's wait for the replay
responses before the result block and in the trailer check's choice of lane
0's lane count. Each fails its test, built by hand in a copy of the tree and
in ``make mutants``: ``scanner_write_error_late`` reads
result word 0 as OK against WRITE_ERROR, and ``scanner_stale_fewer_lanes``
lists a dropped unit at 60/2 and ends the log at 60/7.

Rows M117 to M119 were placed by hand in the scanner. M117 never judges lanes 1
to 3 of a stripe again after a spare moves lane 0's reference. Built by hand in
a copy of the tree, it fails ``scanner_spare_reference``, which ends the log
at the stripe with the spare in three of its four cases. M118 never holds a
page read ahead of its slot, so a lane writes into a slot that the de-striper
is still reading, and ``scanner_held_reads`` then replays bytes that differ
from the model. M119 clears the trailer check's registered probe flag after
the first cycle of a push, and ``scanner_spare_alone`` fails on the check's
assertion that the flag matches the push flops. M118 and M119 were run in
``dv/mutants.py``.

Row M102 puts the descriptor path back into the fetch DMA's idle flag. Built
by hand in a copy of the tree, it fails ``top_desc_batch_page``, whose mode
command completes NOT_QUIESCED against OK, and ``fetch_dma``, which finds
idle_o low with no payload work in flight.

Rows M115 and M116 were placed by hand in the stripe writer's previous
last LSN. M115 ignores a NEXT_LSN write in media fault, and M116 names NEXT_LSN
minus one in the generation start instead of the later of the last full
program and the last write. Built by hand in a copy of the tree, M115 also
fails ``top_next_lsn_fault_one_l1``, whose generation start then names the
last LSN programmed instead of the written value minus one, while
``top_next_lsn_fault_recovered_l4``, where the two are equal, passes. Rows
M103 and M104, which were placed in the hold of the last programmed LSN after
a fault, left the table with that hold.

Rows M105 to M110 were placed by hand. M105 completes a mode command without
waiting for ``mode_busy`` and fails ``sequencer_tracker``, M106 drops
``mode_busy`` while the generation passes over the checkpoint and fails
``space_mgr_ring``, M107 leaves out the whole-stripe term of the placement
rule and M108 takes four-lane sizes modulo one unit, and both fail
``sequencer_placement``. M109 keeps the space manager's idle flag high in the
cycle after a checkpoint write that releases an erase and fails
``space_mgr_ring``. M110 decides a mode command without the sequencer's own
idle flag. The sequencer proof fails its induction with it but passes its base
case of depth 8 and leaves it UNKNOWN, so the row names
``sequencer_fault_mode_queued``. That test holds two records in the
sequencer's queue to the framer while a media fault starts and a mode command
follows. With M110 the mode command is accepted with the records still
queued, which the testbench reports, and the log never quiesces after it.
``top_fault_mode_handoff_l4`` passes with M110, because a barrier held by a
full tracker waits at the head of the sequencer and not in its handoff
register, and no other top-level test has been run with it. Row M44 was
moved onto the line that replaced it, with the same fault on the size taken
modulo the stripe. A run of rows M10, M22, M31 to M34, M41
to M44, M71 to M74, M96, M98 and M105 to M110 at two jobs took 1,777 s, and
every row but M110 was caught (M43 by its miter). That run came before the
handoff tests.

Rows M111 to M114 were placed by hand in the register rules. M111 stops a
CKPT_BLOCK write from restarting the quiet count, M112 drops the ring move
rule, M113 drops BBT_SPARE from the quiesced-only writes, and M114 lets the
rings report the completion side idle while an entry waits for its beats.
``python3 dv/mutants.py run`` on these rows and the earlier rows of the two
files (M01, M06, M13, M28, M80 to M83 and M101) caught every one: M111 and
M113 fail ``regs_map``, M112 and M114 fail ``regs_ring_move``.

Rows M120 to M122 were placed by hand in the count of completion entries
awaiting a write response. M120 leaves the count out of the idle flag and
fails ``regs_ring_move_answer``. M121 clears the count at any response, and
M122 loads entries with no limit on those awaiting a response. Both fail
``rings_traffic`` on the rings' own assertions. The rule task does not catch
M122, because its base case of depth 8 cannot reach 16 such entries and its
induction then fails, so the row names ``rings_traffic``, whose last phase
holds the responses back. ``python3 dv/mutants.py run`` on these rows and the
other rows of the rings (M01, M06, M13, M80 to M83, M101 and M114) caught
every one.

Row M123 was placed by hand in the register file's refusal of a BBT_SPARE
write while the space manager is busy, and M112 now names the refusal line
that carries that term. ``python3 dv/mutants.py run`` caught M123 with
``top_bbt_fault_sweep``, which stops on the register file's assertion that a
table write follows the space manager's idle flag, and caught M33, M34, M71 to
M74, M96, M106, M109 and M112 with their listed tests and proof task. Built by
hand in a copy of the tree without that assertion and the space manager's
table write assertion, M123 still fails ``top_bbt_fault_sweep``: the writes
accepted every second cycle hold off lane 1's allocation, and no spare is
erased within 20,000 cycles of its failed status.

Row M124 was placed by hand in the register file's list of writes that wait
for the space manager in media fault, and drops HEAD from it. M123 now names
the refusal line that uses that list. ``python3 dv/mutants.py run`` caught
M124 with ``top_head_fault_sweep``, which stops on the register file's
assertion that a HEAD write follows the space manager's idle flag, and caught
M111 to M113 with their listed tests. M124 was not run without the
assertion.

The second draw leaves no survivor. Rows M32 and M44 survived
``sequencer_tracker`` and name ``sequencer_placement``, which was written for
them, and rows M43 and M46 are proved equivalent by their miters. A run of
rows M32 and M44 on their own at two jobs took 108 s, and of rows M43 and M46
81 s. Row M37 names
``replay_dma_seed2``, because its fault passes ``replay_dma``. The second seed
fails with it only on the testbench's check that the stimulus reached every
required case, not on a data mismatch. The first draw's figures are from the
last full ``make mutants``, and the second draw's from
``python3 dv/mutants.py run`` on its own rows at three jobs on a shared,
heavily loaded machine. That run took 1,776 s, and a second run of rows M37
and M45 with their test and proof took 71 s.

``make mutants`` prints each proof's time. The miters took 16 to 25
seconds each in a run at two jobs, the M45 miter 16 seconds at three, and the
M43 and M46 miters 2 and 13 seconds at two.
The M08 and M17 miters were also run with their relations replaced by a
constant true, and the same machinery was run on the killed rows M02, M11, M18
and M20. The M45 miter was run with its relation replaced by a constant true
and, separately, without its input assumption. The M43 and M46 miters were
run with their relations replaced by a constant true and by plain equality of
the mutated register. M43 was also run with each of the four terms of its
reset state left out in turn, and M46 with an empty lane queue in place of its
condition on the pass. The induction fails in every one of these cases.
``python3 dv/miter.py <row>`` runs one miter proof alone, and
``python3 dv/mutants.py run --only <row>`` runs one row.

Rows are located by their old text. When a line has moved, the only line of
the file that holds the old text is taken, and an old text that stands on
several lines fails the run until the row's line column is set again
(``python3 dv/mutants.py locate --update`` rewrites the rows it can place
unambiguously). A row leaves the table only if it no longer builds or its line
is gone, and later draws only add rows.

The mutant run takes the test run's results as its baseline and builds each
mutant's testbench from a copy of the test run's build of it. Verilator writes
every generated file again, and each file that equals the test run's copy gets
the copy's time stamp back, so make compiles only the few files that the fault
changed. A changed makefile compiles everything. Each build and each test run
holds one job slot, and each proof two.

Regression
----------

CI runs ``make lint``, ``make elab``, ``make test``, ``make coverage``,
``make mutants`` and ``make formal`` in that order. ``make test`` builds each
testbench once and prints each test's wall time, the build time of every
testbench and the slowest tests. ``make formal`` runs every task of every
``.sby`` file in ``dv/formal/``, default or not, and each must end in PASS.

Gate level
----------

``make gate`` runs two checks on the netlist written by ``make synth``, with
the SRAM macros' functional models from the PDK. The first, in Icarus with
the PDK's cell models and no timing, starts every flop and macro output
unknown, holds ``rst_ni`` low for three cycles with every input idle, and
requires every handshake output, ``irq_o`` and ``pready`` to be known on
every cycle from the first falling clock edge to 64 cycles after the release.
The second runs ``top_smoke_one_append``, ``top_power_cut_basic`` and
``top_program_fail_l1`` of the top-level testbench in Verilator on the same
netlist, with the cells read from their Liberty functions.
