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
     - ``scanner_spare_lane_count``, ``scanner_spare_reference``
   * - A clean four-lane 2 MiB log scans at 701.2 MB/s against 720, because
       each stripe read waits for a free staging slot before its array time
       starts, and the probes at the end of the log are read one after the
       other.
     - medium
     - A read can go out one stripe ahead of the free slots once the stripe
       in its slot has its verdict, and its lanes hold the page in the flash
       until the slot is freed. The scan now takes 284,866 cycles (706.7
       MB/s) on seed 1 and 284,353 (708.0 MB/s) on seed 2. The probes at the
       end are still read one after the other, so the target is not met.
     - ``scanner_held_reads``; ``scanner_scan_rate`` and
       ``scanner_scan_rate_s2`` remain listed known issues
   * - The trailer check's state reached the write side of the lane read
       queues in one cycle, through the decode of the probe step into the
       probe valids and the issue unit's choice between probes and stripe
       reads (-0.12 ns after global placement).
     - medium
     - The probe valids are the push flops themselves, and a flop that is
       set while any probe waits makes the issue unit's choice.
     - ``scanner*`` for the behaviour, with an assertion that the flag
       matches the push flops; ``make synth`` was not run on this change
