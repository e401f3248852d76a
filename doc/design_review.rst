Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row gives a case that failed, its severity,
the fix now in the design, and the test or run that covers it. A second
reading of the plan added the cases near the end of the table, and cases found
later in reviews of the RTL follow them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A 65,535-byte append cannot be staged when its header is written after
       the payload, because its first stripe waits for bytes that never get
       space. Smaller records near a stripe end hang the same way.
     - high
     - The header is built at sequencing and written first. A failed payload
       fetch keeps the bytes received, zeros for the failed beats, a matching
       CRC, and an abort marker naming the LSN.
     - ``top_appends_sizes`` (65,535-byte appends at one and four lanes), ``top_payload_read_error*``, ``top_power_cut_rderr_*``
   * - An append still in the sequencer's input when the next barrier is
       dispatched takes a later LSN than the barrier's cover, so the barrier
       completes before the append is programmed.
     - high
     - The sequencer is the one in-order point and gives each barrier the
       LSN of the last append sequenced before it.
     - ``top_barrier_order*``, ``sequencer_tracker*``, ``top_power_cut_ack_*``
   * - Under load the group-commit window pushes the commit into the stripe
       after the cover, about 4,500 cycles against a 3,932-cycle bound.
     - high
     - The commit is placed at the earliest of window full, no append
       waiting, or the next append leaving fewer than 24 bytes of the open
       stripe, and it is followed at once by an end-of-burst record.
     - loaded latency in ``top_perf_throughput_4`` and ``top_perf_throughput_1``; the directed case of a cover within 24 bytes of a stripe end at every lane count in ``top_barrier_stripe_end``, a listed known issue at three and four lanes (up to 36 cycles over two program times, against 30)
   * - At one lane the host runs about 15 units ahead of the media, so a
       loaded barrier waits about 16 program times.
     - high
     - Staging is capped at the end of the second stripe that is not yet
       programmed, counted in stripes so that short flushed stripes do not
       bring in a third. Placement and payload fetch are capped at two
       stripes of bytes.
     - ``top_perf_throughput_1*`` (loaded latency at one lane)
   * - A 256-byte burst from an address that is not 8-byte aligned takes 33
       beats and overwrites the next reorder slot, storing wrong bytes under
       a valid CRC.
     - high
     - A burst is at most 32 beats counted from its first beat, and it takes
       reorder space by its beat count.
     - ``fetch_dma*`` (256 bytes at offset 4 in every seed)
   * - A segment of two blocks erased one block after another stalls programs
       when the erase takes 2 ms, dropping four lanes to about 520 MB/s.
     - medium
     - The specification states the limit t_e <= F / k, one block's program
       time, which the lane model's default erase time meets. The limit
       t_e <= F (2k - 1) / k^2 first given holds only for the first segment
       after an idle log.
     - ``top_perf_segments_4_erase_1ms`` (a window across segments at the
       default erase time), ``top_perf_segments_4`` (an erase inside the first
       limit and outside the second, a listed known issue)
   * - With the ring full, the checkpoint write that would free space is
       refused because the log is not quiesced, and a durable barrier never
       completes.
     - high
     - Checkpoint writes are accepted at any time, forward only and never
       past the head, and a refused erase is retried after each one.
     - ``make model`` (deadlock found with the old rule, none with the fix), ``space_mgr_ring*``, ``top_log_full`` (staging full, a durable barrier waiting, released by a checkpoint write)
   * - In media fault the staging ring never empties, so a mode command is
       refused forever and later barriers never complete.
     - high
     - In media fault every barrier and new append completes with a media
       error, staging is dropped and the log counts as quiesced.
     - ``top_media_fault_*``, ``top_media_fault_early``,
       ``top_spare_exhausted``, ``top_l2_media_fault``,
       ``stripe_writer_faults*``, ``stripe_writer_spare_pool*``,
       ``stripe_writer_fault_mode*``, ``sequencer_fault_mode_pending`` and
       ``top_fault_mode_held`` (barriers held across the mode command)
   * - A single header bit flip fails the whole unit's CRC, becomes a
       dropped-unit gap and loses every acknowledged record after it.
     - high
     - Trailer words carry their own SEC-DED, the body CRC only classifies,
       and records are judged by their own header code and CRC.
     - ``top_flip_header_one_*``, ``top_flip_header_two_*``, ``top_flip_trailer_*``
   * - The scanner probes one spare while the writer may use two, so an
       unsaved second remap loses the lane from that page on.
     - high
     - The scanner probes the lane's next two unused spares in the writer's
       order.
     - ``top_program_fail_twice``, ``scanner*``
   * - After a power cut and a scan, logging cannot resume so that a later
       scan sees both generations.
     - high
     - A mode command starts a generation at a segment boundary with a
       generation-start flag and the previous generation's last LSN, and the
       scanner continues at a generation start that names its last
       recovered LSN.
     - ``top_power_cut_twice_*``
   * - On an idle log a record that crosses the end of the open stripe needs
       two programs, so its barrier takes two program times.
     - high
     - On an idle log the open stripe is closed before a record that does not
       fit in it. A record larger than a stripe still needs one program time
       per stripe, which the specification states.
     - ``top_perf_barrier_idle``
   * - Scan replay writes need about 93% of the write channel, so any
       backpressure makes the scan target unreachable.
     - medium
     - The scan rate is measured without host backpressure, and the replay
       DMA writes long bursts with the address issued ahead and eight or
       more writes outstanding.
     - ``top_perf_scan``
   * - A mode command erases the head segment, which can hold records whose
       durable barriers have completed, and a change of segment size can
       make the new head segment overlap the checkpoint's data.
     - high
     - The head and checkpoint are kept as block addresses, and a new
       generation starts at the first segment boundary at or after the head
       that holds no programmed page. The segment size is recorded in every
       trailer.
     - ``top_power_cut_twice_*``, ``space_mgr_ring*``
   * - A corrupted record left by one power cut ends the next scan there, so
       a later generation that continues from the last good LSN is never
       read.
     - high
     - After any first fault the scanner looks for a generation start that
       names its last recovered LSN and continues there.
     - ``scanner_gen_resume``
   * - A failed program whose trailer survived is read instead of the good
       copy in the spare, and its bad body ends the scan at a gap.
     - high
     - The scanner also probes the spares when a unit's body CRC fails and
       uses a spare whose unit continues the log and passes its body CRC.
     - ``top_program_fail_trailer``
   * - After a media fault the new generation names NEXT_LSN minus one as
       the previous last LSN, which the scanner never recovered, so the new
       generation is unreachable.
     - high
     - The generation start names the last LSN actually programmed, and the
       LSNs lost in the fault are listed as a closed entry, not a gap.
     - ``top_media_fault_*``, ``top_spare_exhausted`` (closed
       dropped-at-media-fault entry in a scan over both generations),
       ``scanner*``, ``stripe_writer_faults*``,
       ``stripe_writer_fault_mode*`` and ``stripe_writer_lsn_*`` (previous
       last LSN in the trailers, with NEXT_LSN written before or after the
       mode command)
   * - Under load a durable barrier whose commit lands behind a long record
       in a stripe that cannot be flushed misses two program times.
     - high
     - The end-of-burst record follows the commit at once. The open stripe
       is closed before a cover that would spill into the next stripe when a
       durable barrier follows it in the sequencer's input queue, and no
       host record is placed to end where its commit cannot follow.
     - ``top_perf_throughput_4*``, ``top_perf_throughput_1*``
   * - A checkpoint written at the head of a full ring blocks the erase the
       head is waiting for, and the log never resumes.
     - high
     - A segment holding the checkpoint is erased when the checkpoint equals
       the head.
     - ``make model``, ``space_mgr_ring*``, ``top_log_full`` (the
       checkpoint written on the head block of a full ring releases it)
   * - A registered commit request stays high for a cycle after its commit
       and places a second commit that covers nothing.
     - medium
     - The tracker computes the request after the pulse's bindings, and the
       sequencer ignores the request in the cycle after a commit.
     - ``make model``, ``make formal`` (barrier tracker)
   * - After a reset of the block alone, read data of a burst issued before
       the reset lands in the reorder buffer of a burst issued after it.
     - high
     - For 1,024 cycles after reset no address is issued, and a read beat or
       write response of no outstanding burst is dropped and reported as a
       stray response.
     - ``fetch_dma*``, ``replay_dma*`` (the slave keeps its bursts across
       the reset)
   * - A multi-burst replay command of one client holds the burst splitter
       while that client has no room for another response, so the other
       client stalls.
     - medium
     - Each client has its own splitter, and the write address goes to a
       client with room.
     - ``replay_dma*`` (scan responses held while completions go on)
   * - A spare allocated in the cycle after a firmware write to the
       bad-block table can take the spare that the write has just entered,
       so two entries of a lane name one spare block.
     - high
     - A lane makes no allocation in the two cycles after the pulse of a
       firmware write, until its spare list shows the write. A spare request
       or an erase fail that meets them waits.
     - ``space_mgr_bbt_race``
   * - Right after reset STATUS reads 0 and a NEXT_LSN or HEAD write ends in
       PSLVERR and is dropped, so firmware that restores both at once after a
       reset leaves them unchanged.
     - medium
     - The quiesced flag of the register file and the idle flags of the
       barrier tracker, sequencer and space manager reset to 1, which is
       their value with nothing in flight.
     - ``top_first_access``
   * - A replay write answered with an error after the result block has
       begun reaches the completion as WRITE_ERROR, while result word 0
       still reads OK.
     - medium
     - The scanner starts the result block only once every replay write has
       its response.
     - ``scanner_write_error_late``
   * - A stale stripe whose lane 0 holds an older lap with fewer lanes than
       the stripe before it is taken as lost after lane 0's spare probes
       fail, because the lane count then comes from the erased spare.
     - medium
     - The trailer check keeps the lane count and epoch of lane 0's first
       read unless a spare is taken for lane 0.
     - ``scanner_stale_fewer_lanes``, and for a spare taken for lane 0 with
       another lane count ``scanner_spare_lane_count``
   * - A descriptor batch that starts fewer than eight entries before a 4 KiB
       boundary is read in one burst across it (SQ_BASE 0x1000_0F80, SQ_SIZE
       5), which the AXI protocol forbids.
     - high
     - A batch also ends at the page end, whose room the rings take from
       address bits [11:5], so a descriptor read never needs a split.
     - ``rings_page_*``, ``make formal`` (rings), ``top_desc_batch_page``
       (no burst across 4 KiB)
   * - A mode or scan command decided while the next descriptor batch is
       still being read completes NOT_QUIESCED, and a NEXT_LSN or HEAD write
       in that window ends in PSLVERR, because the fetch DMA counts its
       descriptor reads as work in flight. Firmware that posts a mode command
       and appends behind it in one doorbell has the command refused.
     - medium
     - The fetch DMA's idle flag covers payload reads only, so descriptor
       reads no longer hold STATUS.QUIESCED low.
     - ``top_desc_batch_page`` (mode command at the head of a batch while the
       next batch is read), ``fetch_dma*`` (idle held low only by payload
       reads), ``make formal`` (fetch DMA)
   * - A mode command whose new generation passes over the checkpoint
       completes at once (head at 2/5, checkpoint at block 8, generation at
       block 16), and only the generation waits in the space manager, so
       firmware takes the log as started while it waits for a checkpoint
       write.
     - medium
     - The sequencer keeps the mode command in its head register until the
       space manager drops ``mode_busy``, then writes the completion. The
       commands behind it wait with it.
     - ``top_mode_ckpt_jump_s1``, ``top_mode_ckpt_jump_s2``,
       ``sequencer_tracker*``, ``space_mgr_ring*``
   * - A record that crosses three or more stripe ends and would end in the
       last 11 bytes of a stripe only behind another record is placed
       without a close (at one lane, a 100-byte record and then one of
       16,127 payload bytes), because the sequencer compared the record's end
       with three stripe ends only. Its commit then goes into the next
       stripe. Such records exist at every lane count.
     - medium
     - The record's size is taken modulo the stripe as it enters the head
       register, so every stripe end is covered.
     - ``sequencer_placement``
   * - The space manager reports idle in the cycle of a checkpoint write that
       releases a refused erase and in the cycle after it, in the cycle the
       head moves into a block whose segment needs an erase, and while a
       spare request is pending. A HEAD or BBT_SPARE write accepted on that
       flag lands beside the erase step or the allocation.
     - medium
     - The idle flag drops from the cycle of such an event and while a spare
       request is pending, so it is low whenever an erase step, a conversion
       or an allocation can start within two cycles.
     - ``space_mgr_ring*`` (idle flag against every erase request and table
       change), ``make formal`` (space manager)
   * - Mode and scan commands are decided on the register file's quiesced
       flag, which is a cycle late, so an erase step released in the
       cycle before the decision can start in the cycle of the command.
     - low
     - The sequencer takes the register file's quiet window together with a
       quiesced flag formed from the idle flags of the decision's own cycle.
     - no test builds the race of the erase step. The top-level tests listed
       in the verification plan for mode commands run with the change. In
       media fault the quiesced flag is set whatever the units hold, so the
       sequencer's own idle flag is then the only idle term that holds a mode
       command back. A decision without that flag fails
       ``sequencer_fault_mode_queued``, where records still wait for the
       framer when the mode command arrives (planted fault M110)
   * - The barrier tracker proof leaves the media fault free and counts a
       barrier as pending only from its arrival, so it does not show that a
       barrier held in the sequencer's handoff register while a fault starts
       reaches the tracker with its fault.
     - low
     - None in the RTL. The tracker proof counts a barrier as pending from
       its first offer and lets the fault fall only with no barrier held, and
       the sequencer proof shows that none is held around a mode command.
     - ``make formal`` (barrier tracker and sequencer),
       ``top_fault_mode_handoff_l1``, ``top_fault_mode_handoff_l2``,
       ``top_fault_mode_handoff_l4`` and ``top_l2_fault_mode_handoff`` (a
       mode command in media fault behind a barrier held at the head of the
       sequencer, against the sequencer's assertion at the top level)
   * - A HEAD or NEXT_LSN write is judged on the units' idle flags as they
       stood about two cycles earlier, so a CKPT_BLOCK write that releases a
       refused erase on a full, quiesced log can start an erase step in the
       cycle the HEAD write lands, and an erase fail in that step enters the
       spare for the new head block.
     - high
     - Every quiesced-only write or command needs all idle flags idle for 8
       cycles, and a CKPT_BLOCK, SQ_TAIL or CTRL write holds the log busy from
       its own setup phase until the flags show what it started. Register
       writes also need the flags idle in the setup phase itself.
     - ``regs_map*`` (each distance after a CKPT_BLOCK, SQ_TAIL or CTRL
       write, one busy cycle of each flag around the write), the top-level
       assertion that such a write lands with every unit idle,
       ``top_head_erase_release`` (HEAD writes 2 to 12 cycles after a
       CKPT_BLOCK write that releases an erase that fails)
   * - A completion loaded before a move of the completion ring is written
       to the old ring at its old slot and phase, which with an unchanged
       base and a larger size lies in the new ring.
     - medium
     - SQ_BASE, SQ_SIZE, CQ_BASE and CQ_SIZE are written only while
       CTRL.ENABLE is 0 and the rings have been idle for 8 cycles. The rings
       report a completion from its offer until its write response is taken
       and a descriptor from its read request to its hand-over.
     - ``regs_ring_move*``, ``rings_traffic*`` (idle flags against the
       stand-ins), ``make formal`` (rings, rule tasks),
       ``top_cq_move_sweep``
   * - A firmware write to a bad-block table entry that an allocation or a
       conversion changes in the same few cycles replaces the block's entry,
       so the remap is lost.
     - medium
     - BBT_SPARE is written only while the log is quiesced, and the space
       manager and the lane engines report busy from before an allocation
       or conversion until it has landed.
     - ``regs_map*`` (write refused with the space manager busy in any of
       the 8 cycles before it, accepted once idle), ``top_bbt_write_sweep``,
       and in media fault ``space_mgr_bbt_fault`` and ``top_bbt_fault_sweep``
       (the BBT_SPARE row for media fault further down)
   * - After a global placement of the whole block, ``sg13g2_buf_1`` cells
       that ABC put behind registers drive 10 loads against the cell
       library's fanout limit of 8, and ``repair_design`` leaves them.
     - low
     - ABC buffers to the library's limit (``buffer -N 8``) in
       ``make synth``.
     - ``make synth`` (no fanout violation in ``rules_by_unit.txt`` before
       or after placement)
   * - After a media fault that dropped records, NEXT_LSN writes up to the
       new generation's first stripe were kept out of its generation start,
       which named the last LSN programmed. Firmware that resumes after a
       scan that recovered less than was programmed writes NEXT_LSN as the
       last recovered LSN plus one, and a later scan, which recovers the
       same records, finds no generation start naming its last recovered
       LSN and never reads the new generation.
     - high
     - The previous last LSN is the later of the last record programmed in
       full and the last accepted NEXT_LSN write, in or out of a fault. A
       record dropped at the fault changes nothing.
     - ``stripe_writer_lsn_after_scan``, ``stripe_writer_lsn_in_fault``,
       ``stripe_writer_lsn_around_fault``, ``top_gen_fault_lsn_before``,
       ``top_gen_fault_lsn_after``, ``top_gen_fault_lsn_after_corrupt``
   * - A NEXT_LSN write accepted on a quiesced log two or three cycles before
       a media fault, with an append sequenced and dropped in between, left
       the generation start naming the written value minus one, where the
       Mode rule of the time asked for the last LSN programmed before the
       write.
     - medium
     - Under the rule above the write is the later event and is named. The
       stripe writer loads every accepted write.
     - ``stripe_writer_lsn_append_fault_2``,
       ``stripe_writer_lsn_append_fault_3``,
       ``stripe_writer_lsn_before_fault``
   * - Lane 0 of a stripe is found in its first spare (an unsaved remap)
       while its own block holds an older lap of two lanes. Lanes 1 to 3
       stay judged against the older lap, so lane 1 fails and the log ends
       at 60/2 with a gap, where the reference model recovers it to 60/7
       (seed 8). A spare with another epoch or generation start than lane
       0's first read fails in the same way.
     - high
     - While lane 0 is being probed, the trailer check judges the other
       lanes against its first read and holds their spare adoptions. When a
       spare moves lane 0's lane count, epoch or generation start, every
       lane already judged is read again from its own page where a probe
       overwrote it, and the next pass judges it against the spare.
     - ``scanner_spare_lane_count``, ``scanner_spare_reference``,
       ``top_spare_lane_count_l1``, ``_l2`` and ``_l4``
   * - A clean four-lane 2 MiB log scans at 701.2 MB/s against 720, because
       each stripe read waits for a free staging slot before its array time
       starts, and the probes at the end of the log are read one after the
       other.
     - medium
     - A read can go out one stripe ahead of the free slots once the stripe
       in its slot has its verdict, and its lanes hold the page in the flash
       until the slot is freed. With this change alone the scan took 284,866
       cycles (706.7 MB/s) on seed 1 and 284,353 (708.0 MB/s) on seed 2,
       because the probes at the end of the log were still read one after
       the other. The next row removes that wait.
     - ``scanner_held_reads``, and for the rate ``scanner_scan_rate`` and
       ``scanner_scan_rate_s2`` as given in the next row
   * - After the steps above a clean four-lane 2 MiB log still scanned at
       706.7 MB/s (seed 1) and 708.0 MB/s (seed 2) against 720, and at 698.1
       to 700.3 MB/s as firmware sees it. The nine reads per lane at the
       erased end of the log each waited for the check of the page before
       them, about 3,136 cycles apart against 1,966.
     - medium
     - A lane whose unit reads erased queues the six reads that a clean end
       takes next behind its first probe, held in the flash. The
       controller's next read of the lane takes the oldest held read when
       the two are the same and drops every held read otherwise, so the
       pages judged and the results do not change. The scan takes 277,809
       cycles (724.7 MB/s) on seed 1 and 277,298 (726.0 MB/s) on seed 2.
       As firmware sees it the scan reads 715.4 to 717.8 MB/s over five
       seeds, so the target is still missed at the top level.
     - ``scanner_scan_rate`` and ``scanner_scan_rate_s2`` (the scanner
       alone), and ``top_perf_scan_user`` and ``top_perf_scan_user_s131`` to
       ``top_perf_scan_user_s134``, which remain listed known issues.
       Dropped reads occur in ``scanner``, ``scanner_s2``, ``scanner_s3``,
       ``scanner_gen_resume``, ``scanner_random_faults``,
       ``scanner_spare_alone`` and ``scanner_spare_reference``
   * - The trailer check's path from its probe state to the registered lane
       checks failed by -0.355 ns after a global placement of the whole
       design, because the probe state chose the reference ahead of the
       lane compares.
     - medium
     - Every lane is compared with both references, and the probe state
       only picks one of the two results. The path has 7.431 ns of slack
       before placement in the scan control alone (``make synth
       TOP=rfdr_scan_ctrl``), against 6.693 ns before the change.
     - ``scanner*`` and the planted faults of the trailer check; the
       whole-design ``make synth`` on 0d709a9, where no scanner endpoint fails
       after placement (worst +1.285 ns)
   * - The trailer check's state reached the write side of the lane read
       queues in one cycle, through the decode of the probe step into the
       probe valids and the issue unit's choice between probes and stripe
       reads (-0.12 ns after global placement).
     - medium
     - The probe valids are the push flops themselves, and a flop that is
       set while any probe waits makes the issue unit's choice.
     - ``scanner*`` for the behaviour, with an assertion that the flag
       matches the push flops; the whole-design ``make synth`` on 0d709a9,
       where no scanner endpoint fails after placement
   * - With CTRL.ENABLE at 0, a CQ_SIZE write set up one cycle before the
       write response of a completion entry was accepted and moved the ring
       while the entry was not yet in host memory, because the rings counted
       a completion as written at its last beat.
     - medium
     - The rings count an entry from its last beat until the replay DMA
       passes on its write response, 2 cycles after the handshake, and the
       completion side reads busy until then. At most 16 entries wait for a
       response. A ring write is refused up to 10 cycles after the handshake.
     - ``regs_ring_move_answer`` and ``regs_ring_move_answer_s2`` (a CQ_SIZE
       write set up in each cycle around the response), ``regs_ring_move``,
       ``regs_ring_move_s2``, ``rings_traffic*``, ``make formal`` (rings,
       rule tasks), ``top_cq_move_sweep`` (writes from 12 cycles before to 14
       after the response of a durable barrier's completion)
   * - The APB read data register was loaded through one select over the
       whole register map, decoded from the address port in the setup
       phase, and missed the clock by 0.412 ns on 9 bits after the global
       placement of the whole block (``make synth``).
     - medium
     - The setup phase registers the word at ``paddr[4:2]`` in each of the
       four groups of eight offsets, with the group bits and a hit flag, and
       the access phase picks the group. No wait state is added. In
       ``make synth TOP=rfdr_regs`` the worst path from the APB request into
       the read data flops went from +5.332 to +5.753 ns before placement
       and from +2.920 to +3.847 ns after it.
     - ``regs_map*``, ``regs_ring_move*``, ``top_first_access``,
       ``top_regs_reset``, with an assertion that ``prdata`` equals the
       register selected over the whole map in the setup phase;
       ``make synth`` of the whole block (+2.414 ns from the APB request
       into the read data flops after placement, with other units still
       failing)
   * - The replay DMA's compare of the quiet count reached the jump queues'
       storage through the address pick, the splitter's free flag and the
       command take, and missed the clock by 0.328 ns on 48 endpoints after
       the global placement of the whole block (``make synth``).
     - medium
     - The quiet flag is a flop loaded a cycle ahead from the count, and the
       jump and pending queues write ahead. In
       ``make synth TOP=rfdr_replay_dma`` the worst path from the quiet
       logic into the jump queues went from +6.206 to +6.780 ns before
       placement and from +3.515 to +4.055 ns after it, and only the queues'
       pointers and counts remain behind it.
     - ``replay_dma*`` and the replay DMA proof, with an assertion that the
       flag matches the count; ``make synth`` of the whole block (+3.824 ns
       into the jump queues after placement, with other units still failing)
   * - In media fault the log counts as quiesced, so a BBT_SPARE write is
       accepted while the erase of another lane is still under way. That
       erase can fail after the fault is raised and take a spare, and a
       write to the entry that the remap fills, with its pulse in the cycle
       of the remap or the cycle after it, replaces the remap's entry. The
       lane then erases and programs a spare that the table no longer names.
       After a program fail the erase-ahead goes on and can remap or convert
       an entry in the same way.
     - medium
     - A BBT_SPARE write also needs the space manager's idle flag in its
       setup phase, in media fault as well. The flag is low while a lane
       erases or waits for a spare and while the erase-ahead can start an
       erase.
     - ``regs_map*`` (BBT_SPARE refused in media fault with the flag low in
       the setup phase only), ``space_mgr_bbt_fault`` (both cycles of the
       race after an erase fault, and the same race outside a fault for a
       spare request and for a conversion),
       ``top_bbt_fault_sweep`` (writes around lane 1's remap after lane 0's
       erase fault, against the testbench's reference table), the space
       manager proof (table write property). No test builds the program fail
       case, in which the erase-ahead goes on in media fault
   * - After a global placement of the whole block, the head of the stripe
       book's seal queue reached the stripe writer's three-lane product
       registers through the read select and the two products of the valid
       count (-0.177 ns).
     - medium
     - The product halves are formed before the seal queue, one pair from
       the end-of-burst count and one from the capacity, and the close picks
       a pair. They are queued with the stripe, so the product registers load
       straight from the queue's head. With the stripe writer placed alone
       (``make synth TOP=rfdr_stripe_writer``) that path went from +0.778 ns
       to +7.666 ns, and the worst path into the queue went from +3.351 ns
       to +2.825 ns.
     - ``stripe_writer*``, with assertions that the queued products are
       those of the stripe's valid count; the whole-design ``make synth`` on
       0d709a9, where no stripe writer endpoint fails after placement
   * - After a global placement of the whole block, the head of the
       sequencer's input queue reached the head register through the size
       modulo the stripe (-0.050 ns).
     - medium
     - The whole units and the bytes past them are worked out as the
       descriptor enters the input queue and are queued with it, and only
       the pick for the lane count and one short sum follow the queue. With
       the sequencer placed alone (``make synth TOP=rfdr_sequencer``) the
       worst path into the stripe tail of the head register went from
       -0.124 ns to +5.534 ns. The worst path from the descriptor port into
       the queue, timed with the port's input delay of 30% of the period,
       went from +4.413 ns to +1.778 ns.
     - ``sequencer*``, the sequencer proof, with an invariant that every
       queued part belongs to its descriptor; the whole-design
       ``make synth`` on 0d709a9, where the path from the submission ring's
       read pointer into the input queue meets setup by 0.114 ns after
       placement, a margin that moves between revisions (a listed known
       issue)
   * - The dealer's withdraw came from one register that drove the staging
       reads, the line queue, the pass counters, the window and the lane
       FIFOs across the placed block. Its paths failed by 1.84 ns after a
       global placement of the whole block on an earlier revision and moved
       by more than 1 ns between revisions.
     - medium
     - The withdraw is registered once in the stripe writer and once for
       each of three load groups of the dealer, as the start is. With the
       stripe writer placed alone the worst path from a withdraw register
       went from +4.926 ns to +6.055 ns.
     - ``stripe_writer*``, the dealer proof; the whole-design
       ``make synth`` on 0d709a9, where no stripe writer endpoint fails after
       placement
   * - In media fault a HEAD write is accepted while the erase of another
       lane is still under way. The write moves the erase pointer, and when
       that erase fails the remap records the new pointer as its log block
       instead of the block that failed, so the lane's table names the wrong
       block.
     - medium
     - A HEAD write also needs the space manager's idle flag in its setup
       phase, in media fault as well, as a BBT_SPARE write does. NEXT_LSN
       does not, because it changes no state of the space manager.
     - ``regs_map*`` (HEAD refused in media fault with the flag low in the
       setup phase only), ``top_head_fault_sweep`` (writes around lane 1's
       remap after lane 0's erase fault, the table and a scan after a power
       cut against the testbench's reference), the register file's
       assertion that a HEAD write follows the flag
   * - Appends staged before the first mode command after reset, or after a
       HEAD write, count as work in flight, so the log never quiesces and
       the mode command that would open a generation for them completes
       NOT_QUIESCED. Logging stops until a reset, which drops records whose
       appends have completed.
     - high
     - A valid mode command that meets records waiting for a generation waits
       instead. It opens a generation for them, placed as a mode command
       places one, and completes once they are programmed and the log is
       quiesced, adopting that generation where the lane count is unchanged.
     - ``top_gen_staged_before_mode*``, ``top_gen_head_write_*``,
       ``space_mgr_ring``, ``sequencer_tracker``, the space manager and
       sequencer proofs
   * - A NEXT_LSN write above the present value in a running generation gives
       the next append the written LSN with no mark in the log, so the scan
       after a power cut stops at the jump and loses every record behind it,
       acknowledged ones included.
     - high
     - Once a stripe of the generation is programmed, outside media fault, a
       write above the value read is refused with ``pslverr`` and one below
       it ends the generation.
     - ``top_gen_next_lsn_l1`` to ``_l4``
   * - With no saved table, stripe reads issued ahead of a probe that adopts
       a spare are judged from the table's block, and a spare whose unit
       continues the log but fails its body CRC is never used, so one
       correctable header flip after an unsaved program-fail remap ends the
       log early, and the report after an erase-fail remap depends on how
       far the reads ran ahead.
     - high
     - A spare used for a page serves every later page of that block on that
       lane, and a page read ahead from the block is read again from the
       spare. Where no spare passes its CRC, the unit read first is used if
       it continues the log, else the first spare that does.
     - ``top_scan_spare_flip_*``, ``top_scan_spare_end_*``,
       ``top_l2_scan_spare_*``, ``scanner_spare_read_ahead``,
       ``scanner_spare_erase_fail``, ``scanner_spare_crc_only``
   * - A corrupted first record with nothing recovered gives a gap that starts
       after it, or runs backwards, because the first missing LSN is taken
       from the stripe being parsed.
     - medium
     - While no record has been recovered, every gap starts at the first LSN
       field of the first stripe that continued the log.
     - ``top_scan_first_corrupt_*``, ``top_l2_scan_first_corrupt``,
       ``scanner_first_record``, ``scanner_random_faults``
   * - An idle durable barrier after an abort marker, or behind a partly
       filled stripe closed ahead of a record that cannot share any stripe
       with its commit, has its commit pushed into a later stripe and takes
       one or two extra program times.
     - medium
     - A bare end-of-burst record follows a marker only where the marker is
       alone in the open stripe and no durable barrier waits, and a record
       with no room for its commit in any stripe is placed behind the open
       stripe on an idle log.
     - ``top_commit_abort_idle_l1`` to ``_l4``, ``top_commit_abort_burst_l1``,
       ``top_commit_behind_partial_l1``, ``sequencer*``
   * - The group-commit window is overrun by one record, because the window
       fill and the commit request lag the sequencer by three registers.
     - low
     - While a durable barrier waits, the dispatch holds two cycles after each
       placement until the request has caught up.
     - ``top_commit_window_l1``, ``top_commit_window_l4``, ``sequencer*``
   * - Read beats and write responses that arrive after a reset lower the
       DMAs' idle flags, so STATUS.QUIESCED drops and BBT_SPARE writes are
       refused while they arrive.
     - medium
     - Each DMA's idle flag is a flop loaded from its own state and the
       requests taken, and a returned beat or response is left out.
     - ``top_stray_quiesced_*``, ``fetch_dma*``, ``replay_dma*``, the DMA
       proofs
   * - The reset release is timed nowhere: the false path from ``rst_ni``
       also removed the recovery and removal checks of every unit laid out
       alone, where that port is the synchronized reset, and the placed
       whole-design timing switched those checks off.
     - medium
     - The false path applies only where the top is ``rfdr_top``. Unit layouts
       and the placed ``make synth`` run time recovery and removal, and the
       layout sign-off fails on a negative figure.
     - ``make pnr``, ``make synth``
   * - With recovery timed, the placed whole design failed it by 0.220 ns.
       The one synchronizer flop drove the reset pins of 39,482 flops
       through a thirteen-stage buffer tree that spanned the block.
     - medium
     - The synchronizer's last stage is one flop for each unit, kept apart
       in synthesis, and all of them sample the second of two shared flops,
       so that no copy samples a flop that can go metastable. Every unit is
       released on the third rising edge after ``rst_ni`` rises, as
       Registers states.
     - ``make synth``, ``make gate``, ``top_reset_*``,
       ``top_regs_reset``, ``top_stray_quiesced_*``
   * - After a global placement of the whole design a scan lane's count of
       held reads reached the beat pointer's tag registers through the hold
       decision, the beat ready and the tag compare (-0.922 ns).
     - medium
     - The page advance at the last beat leaves the hold decision out,
       because the first beat of the page already waited for it, and an
       assertion checks that the advance equals the last beat's handshake.
     - ``scanner*``, ``top_scan_*``, ``top_perf_scan*``; ``make synth`` on
       0d709a9, where no scanner endpoint fails after placement
   * - A mode command that met records waiting for a generation, with no
       durable barrier among them, waited for good, because nothing closed
       the open stripe that held them, and the commands behind it waited
       too.
     - high
     - The held mode command closes that stripe with an end-of-burst record
       where no durable barrier waits for a commit, and Mode states it.
     - ``top_hold_*``, ``sequencer_no_generation``
   * - A held mode command adopted its generation in media fault and
       completed OK with the fault still set, and one decided the cycle
       before a fault did the same.
     - medium
     - Adoption needs no media fault, and an adoption's completion that
       meets a fault is dropped and decided again as a mode command, which
       clears the fault. An assertion checks that a held command completes
       only by adoption.
     - ``sequencer_fault_mode_held``, ``sequencer_fault_adopt_sweep``,
       ``top_fault_wait_*``
   * - A NEXT_LSN write above the value read was refused in the APB transfer
       right after a HEAD write, because the generation read as used until
       the HEAD write had landed.
     - low
     - The generation reads as unused from the cycle the HEAD write lands.
     - ``top_gen_head_then_lsn_l1``, ``top_gen_head_then_lsn_l4``
   * - After a global placement of the whole design the register file failed
       setup on 68 endpoints. The completion ring's idle flag reached the
       table, checkpoint and doorbell registers through the quiescence terms
       and the shared write enable (-0.861 ns), although no rule refuses a
       write to them, and the NEXT_LSN compare tested the difference for zero
       after its whole carry chain (-0.316 ns, 25 stages).
     - medium
     - Registers that no rule refuses load on any write. The ring registers
       and the NEXT_LSN, HEAD and BBT_SPARE pulses take the terms of their own
       rule, and an assertion checks them against the refusal. The compare
       takes the sign from a 31-bit compare of the low bits and the zero test
       from an equality. In ``make synth TOP=rfdr_regs`` after placement the
       worst path from ``cpl_idle_i`` went from +1.522 to +3.876 ns and the
       one from the APB write data to the NEXT_LSN pulses from +0.300 to
       +3.356 ns.
     - ``regs_map*``, ``regs_ring_move*``, ``top_gen_next_lsn_*``,
       ``top_gen_head_write_*``, ``top_stray_quiesced_*``; ``make synth`` of
       the whole design on 0d709a9, where no register file endpoint fails
       (worst +0.485 ns)
