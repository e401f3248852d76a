Roughy-FDR interface specification
==================================

Roughy-FDR is a write-ahead log controller. Firmware posts descriptors on a
submission ring in host memory. The block fetches the payload of each appended
record over AXI, gives it the next log sequence number (LSN), frames it with a
header and a CRC, stages it in a 64 KiB on-chip ring and programs the staged
log over one to four flash lanes in 4 KiB program units. A durable barrier
completes once a commit record that covers it has been programmed on every
lane. After power-up the redo scanner reads the log back, checks it and
replays the valid records to host memory in LSN order.

This document specifies everything that can be observed at the ports and in
the registers. The formats are also given as types in ``rfdr_pkg``, and the
register offsets in ``sw/rfdr_regs.h``.

Ports
-----

The block has one clock and one reset. The bus and flash channel structs are
type parameters of ``rfdr_top`` whose defaults are the package types named
below.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock, 96 MHz.
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous active-low reset, released synchronously inside.
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 request: ``paddr[11:0]``, ``pprot``, ``psel``, ``penable``,
       ``pwrite``, ``pwdata[31:0]``, ``pstrb[3:0]``.
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - APB4 response: ``prdata[31:0]``, ``pready``, ``pslverr``.
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 master request channels AW, W, AR and the B and R ready signals.
       64-bit data, 32-bit address, 4-bit ID.
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 master response channels B and R and the AW, W and AR ready
       signals.
   * - ``flash_req_o[3:0]``
     - out
     - ``flash_req_t``
     - Flash channel of each lane: command, write data, read data ready,
       status ready.
   * - ``flash_rsp_i[3:0]``
     - in
     - ``flash_rsp_t``
     - Flash channel of each lane: command ready, write data ready, read
       data, status.
   * - ``irq_o``
     - out
     - logic
     - Level interrupt, the OR of the enabled interrupt status bits as
       they were in the cycle before.

AXI use
~~~~~~~

Every burst is INCR with 8-byte beats (``size`` 3). No burst crosses a 4 KiB
boundary or exceeds 32 beats. ``lock``, ``cache``, ``prot`` and ``qos`` are
driven as zero.

.. list-table::
   :header-rows: 1

   * - ID
     - Channel
     - Use
   * - 0-7
     - AR/R
     - Payload bursts, one burst per ID in flight. A payload is split into
       bursts of 32 beats from its first beat, and a burst is cut short only
       at a 4 KiB boundary or at the end of the payload. Read data of
       different IDs may return in any order.
   * - 8
     - AR/R
     - Descriptor reads, up to 8 descriptors (32 beats) per burst.
   * - 9
     - AW/W/B
     - Completion entries (16 bytes each).
   * - 10
     - AW/W/B
     - Scan output: recovered records, result block and gap list.

A read beat with an error response (SLVERR or DECERR) is a host read error. A
write response with an error is a host write error.

Flash channel
~~~~~~~~~~~~~

Each lane has four ready/valid streams. A transfer takes place on a clock edge
at which both valid and ready are high. Once valid is raised, in either
direction, it stays high with its fields unchanged until the transfer, and
valid never waits for ready.

.. list-table::
   :header-rows: 1

   * - Stream
     - Direction
     - Fields
   * - command
     - out
     - ``cmd.op`` (program 0, read 1, erase 2), ``cmd.block[15:0]``
       (physical block), ``cmd.page[7:0]``
   * - write data
     - out
     - ``wr.data[31:0]``, ``wr.last``
   * - read data
     - in
     - ``rd.data[31:0]``, ``rd.last``
   * - status
     - in
     - ``sts.op``, ``sts.fail``

A program is a command followed by exactly 1024 write beats (``last`` on the
1024th) and answered by one status. A read is a command answered by 1024 read
beats and then one status. An erase is a command answered by one status. Beat
``i`` of a page carries page bytes ``4i`` to ``4i+3``, byte ``4i`` in bits 7:0.

A channel runs one program or read at a time and, beside it, one erase of
another block. It accepts the next read command while the previous read is
still sending data (cache read). Statuses return in completion order, and the
``op`` field tells which command a status belongs to.

The lane model that the figures are measured with has this timing contract.

.. list-table::
   :header-rows: 1

   * - Operation
     - Timing
   * - program
     - Status 942 cycles after the last data beat, so 1966 cycles from the
       command when the data arrives one beat a cycle (4096 bytes at
       200 MB/s).
   * - read
     - Data starts 1966 cycles (array time) after the command, one beat a
       cycle while ``rd_ready`` is high. The array time of the next read
       overlaps the data-out of the previous one, so a lane delivers a page
       every 1966 cycles.
   * - erase
     - A model parameter, 96,000 cycles (1 ms) by default.

The block keeps ``wr_valid`` high from the first to the last data beat of a
unit while every active lane takes a beat each cycle, as the lane model does,
so a program takes 1966 cycles. The lanes are fed in step, so a lane that
holds ``wr_ready`` low pauses the others.

Registers
---------

Registers are 32 bits wide at word offsets of a 4 KiB APB window. An access
completes without wait states. ``pready`` is low while the block is in reset,
which lasts until the third rising edge of ``clk_i`` after ``rst_ni`` rises
(the reset synchronizer), so an access started at once after the release
sees at most three wait states. A low pulse of ``rst_ni`` must last at least
1 ns, the minimum reset pulse of the library's flops at a transition of up to
0.6 ns on their reset pins. Such a pulse resets the block wherever it falls in
the clock period, also between two rising edges.
The block acts on a transfer in the cycle before the one that completes it,
which is the setup phase, or the last wait state of an access started in
reset. A write takes effect at the end of that cycle, and a read returns the
register as it is in that cycle. ``pslverr`` is driven from a flop in the
access phase, and ``prdata`` from flops loaded in the setup phase through one
4:1 multiplexer and an AND gate, so a hardware update in the access phase is
seen by the next read.
An access to an unmapped offset, and a write that the register rules below
refuse, completes with ``pslverr`` and changes nothing. Writes to read-only
registers are ignored. ``pstrb`` is ignored (whole words are
written).

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - 0x000
     - ID
     - RO
     - 0x52464452
     -
   * - 0x004
     - CONFIG
     - RO
     - build
     - [2:0] lanes built, [15:8] pages per block, [23:16] barrier slots,
       [31:24] bad-block entries per lane
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] ENABLE: the submission ring is fetched while set. A clear lets a
       fetch under way finish, both bursts of one that the ring end or a
       4 KiB boundary splits, and its descriptors are run.
   * - 0x00C
     - STATUS
     - RO
     - 0x1
     - [0] QUIESCED, [1] MEDIA_FAULT, [2] LOG_FULL, [3] SCANNING,
       [4] SQ_STOPPED
   * - 0x010
     - SQ_BASE
     - RW
     - 0
     - Submission ring base address, bits [4:0] read as zero. Writable only
       while CTRL.ENABLE is 0 and the rings are idle.
   * - 0x014
     - SQ_SIZE
     - RW
     - 0
     - [4:0] log2 of the number of entries (0 to 15). Writable only while
       CTRL.ENABLE is 0 and the rings are idle.
   * - 0x018
     - SQ_TAIL
     - RW
     - 0
     - [15:0] doorbell, the index software writes next
   * - 0x01C
     - SQ_HEAD
     - RO
     - 0
     - [15:0] the index the block fetches next. SQ_TAIL equal to SQ_HEAD
       means empty, so a ring of 2^n entries holds at most 2^n - 1
       descriptors.
   * - 0x020
     - CQ_BASE
     - RW
     - 0
     - Completion ring base address, bits [3:0] read as zero. Writable only
       while CTRL.ENABLE is 0 and the rings are idle.
   * - 0x024
     - CQ_SIZE
     - RW
     - 0
     - [4:0] log2 of the number of entries (0 to 15). Writable only while
       CTRL.ENABLE is 0 and the rings are idle.
   * - 0x028
     - CQ_HEAD
     - RW
     - 0
     - [15:0] doorbell, the index software reads next
   * - 0x02C
     - CQ_TAIL
     - RO
     - 0
     - [15:0] the index the block writes next
   * - 0x030
     - MODE
     - RO
     - 0x01000001
     - [2:0] lanes, [31:16] segment_kib
   * - 0x034
     - GROUP_COMMIT
     - RO
     - 0
     - Group-commit window in bytes
   * - 0x038
     - EPOCH
     - RO
     - 0
     - [15:0] epoch of the head
   * - 0x040
     - NEXT_LSN
     - RW
     - 0
     - LSN of the next appended record. Writable only while quiesced. Once
       a stripe of the open generation has been programmed, and outside
       media fault, a write above the value read (by 32-bit signed
       difference) is refused, and a write below it ends the generation
       (see Mode).
   * - 0x044
     - HEAD
     - RW
     - 0
     - [15:0] block, [23:16] page of the log head. Writable only while
       quiesced and the bad-block table is at rest (see Register rules). A
       write ends the generation (see Mode).
   * - 0x050
     - CKPT_BLOCK
     - RW
     - 0
     - [15:0] checkpoint block. A write submits the checkpoint {block,
       CKPT_LSN, CKPT_EPOCH}, see below.
   * - 0x054
     - CKPT_LSN
     - RW
     - 0
     - A write sets the LSN of the next checkpoint submission. A read
       returns the current checkpoint LSN.
   * - 0x058
     - CKPT_EPOCH
     - RW
     - 0
     - [15:0] as CKPT_LSN, for the epoch
   * - 0x060
     - BBT_INDEX
     - RW
     - 0
     - [3:0] entry, [9:8] lane of the bad-block table window
   * - 0x064
     - BBT_LOGICAL
     - RW
     - 0
     - [15:0] logical block, [23:16] first remapped page, [31] valid. A
       write sets these fields for the next BBT_SPARE write. A read returns
       the selected entry.
   * - 0x068
     - BBT_SPARE
     - RW
     - 0
     - [15:0] spare block. A write stores the selected entry and is
       accepted only while the log is quiesced and the bad-block table is at
       rest (see Register rules). A read returns the selected entry's spare
       block.
   * - 0x070
     - IRQ_STATUS
     - W1C
     - 0
     - One bit per cause, see below
   * - 0x074
     - IRQ_ENABLE
     - RW
     - 0
     - Same layout as IRQ_STATUS
   * - 0x078
     - ERR_CODE
     - RW
     - 0
     - [7:0] first error since cleared: 1 descriptor read error, 2 host
       write error, 3 stray response. Any write clears ERR_CODE and
       ERR_ADDR.
   * - 0x07C
     - ERR_ADDR
     - RO
     - 0
     - Host address of that error, or the AXI ID of a stray response

Interrupt causes
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - COMPLETION
     - A completion entry has been written to the completion ring.
   * - 1
     - DESC_ERROR
     - A descriptor read returned an error. The submission ring stops
       (STATUS.SQ_STOPPED).
   * - 2
     - WRITE_ERROR
     - A host write returned an error.
   * - 3
     - LOG_FULL
     - The log became full (rising edge of STATUS.LOG_FULL).
   * - 4
     - MEDIA_FAULT
     - The block entered media fault (rising edge of STATUS.MEDIA_FAULT).
   * - 5
     - BAD_BLOCK
     - A bad-block table entry was added or changed by the block.
   * - 6
     - CKPT_REFUSED
     - A checkpoint submission was refused.
   * - 7
     - SCAN_DONE
     - A scan completed.

A cause sets its bit at the end of the cycle after its event, so a read sees
it from the second cycle after the event, and ``irq_o`` rises one cycle later.
The event of CKPT_REFUSED is the access phase of the refused CKPT_BLOCK write.
The event of COMPLETION and WRITE_ERROR is the taking of the entry's response,
2 cycles after its handshake on the B channel. When the hardware set and a
software clear of the same bit meet in one cycle (the setup phase of the write
falling in the cycle after the event), the bit stays set.

Register rules
~~~~~~~~~~~~~~

The log is quiesced when no record, barrier, program, erase, scan or host
write is in flight, no completion waits in the block to be written, every
staged byte has been programmed, and all of this has held for the last 8
cycles. A CKPT_BLOCK write can release a refused erase, so the log is not
quiesced in the setup phase of such a write nor in the 3 cycles after it,
whether or not an erase was released. Apart from the descriptor reads below,
a write to any other register starts no work on a quiesced log. In media
fault the log counts as quiesced whatever else holds.

Descriptors do not count for mode and scan commands, so such a command is
accepted while the descriptors posted behind it are read. For STATUS.QUIESCED
and the register writes below they do count. The log is then not quiesced
while a descriptor is being read or waits in the block, nor in the 8 cycles
after that, nor in the setup phase of a write to SQ_TAIL or CTRL and the 3
cycles after it.

STATUS.QUIESCED reads the state on which a write in the same setup phase is
judged. Software quiesces the log by waiting for the completion of a durable
barrier and then for STATUS.QUIESCED.

Mode and scan commands and writes to NEXT_LSN, HEAD and BBT_SPARE are
accepted only while the log is quiesced. Otherwise a command completes with
NOT_QUIESCED and a write completes with ``pslverr``, and nothing changes. The
one exception is a mode command that meets records waiting for a generation,
which waits for them (see Mode).

A BBT_SPARE or HEAD write also needs the bad-block table at rest in its setup
phase. The table is not at rest while a lane waits for a spare after a program
fail, while an erase is under way on any lane, including the erase of a spare
after a failed erase, or while the erase-ahead is ready to start an erase.
Outside media fault a quiesced log always has its table at rest. In media
fault it may not, because an erase on another lane can still fail and take a
spare after the fault is raised, and after a program fail the erase-ahead goes
on with the blocks it has left. HEAD is included because a HEAD write restarts
the erase-ahead at the written block, and a remap after a failed erase takes
its log block from the erase-ahead. STATUS.QUIESCED does not show this
condition. A refused write completes with ``pslverr`` and changes nothing, and
firmware writes it again. A remap that comes after an accepted write takes its
spare and its entry from the table that holds the write, and its log block is
the block whose erase failed. NEXT_LSN has no such condition, because it
changes no state of the erase-ahead or the bad-block table.

A write to SQ_BASE, SQ_SIZE, CQ_BASE or CQ_SIZE is accepted only while
CTRL.ENABLE is 0 and the rings are idle. The rings are idle when no
descriptor or completion has been held in the block in the setup phase of the
write or the 8 cycles before it, and SQ_TAIL and CTRL have not been written in
the 3 cycles before it. The rest of the log need not be quiesced, and media
fault makes no exception. Otherwise the write completes with ``pslverr`` and
changes nothing.

A completion is held in the block until the write response of its entry has
been taken, because the entry is not in host memory before then and a write
error in the response is reported against the entry's address in the ring it
was written to. The block takes a response 2 cycles after its handshake on the
B channel, so a write to any of the four ring registers is refused when its
setup phase comes 10 cycles or fewer after the response handshake of a
completion entry.

A write is judged in its setup phase, and nothing that can start work lands
between that cycle and the write. For example, a HEAD write whose setup phase
comes 2 or 3 cycles after the setup phase of a CKPT_BLOCK write always
completes with ``pslverr``. One that comes later does so when the checkpoint
released an erase, and so does a CQ_BASE write that meets a completion still
waiting for room in the completion ring. A bad-block table write therefore
never meets a change of the table by the block. A ring is never moved while a
descriptor or completion of it is in flight.

A checkpoint submission is accepted at any time if it moves the checkpoint
forward, in ring order from the current checkpoint block, and not past the
head block. Otherwise it is refused (IRQ_STATUS.CKPT_REFUSED) and the
checkpoint is unchanged. An erase that was refused because its segment held
the checkpoint is tried again after every accepted checkpoint write.

The live part of the log runs from the checkpoint block forward to the head.
When the checkpoint block equals the head block, it is empty while the head
is still in the checkpoint's lap, and it is the whole ring once the head has
come a full lap around to the checkpoint block. The head is in the
checkpoint's lap from the moment the checkpoint and the head are on the same
block (after reset, a checkpoint write, a HEAD write or the start of a
generation) until the head leaves that block. A submission is judged in the
access phase of its write, against the head that a HEAD read with its setup
phase in that cycle returns. One accepted for the block that HEAD first shows
in the next cycle leaves the head a full lap ahead of the checkpoint and the
whole ring live. So with the checkpoint on the
head block, a submission for the head block is always accepted, and one for
any other log block is accepted only after the head has come a full lap
around (for example the checkpoint at block 0 and the head wrapped from the
last log block to block 0, page 0).

A descriptor read error stops the submission ring at the failed batch. SQ_HEAD
stays at the first descriptor of that batch. Writing CTRL.ENABLE to 0 and then
to 1 clears STATUS.SQ_STOPPED and fetches the batch again.

When an APB write and a hardware update hit the same register in one cycle,
the hardware update wins. This concerns IRQ_STATUS (see above), CQ_HEAD
against nothing (only software writes it) and the checkpoint, whose hardware
side never writes it.

Descriptors and completions
---------------------------

A descriptor is 32 bytes (eight little-endian words) at ``SQ_BASE + 32 *
index``. Word 0 holds the opcode in bits [7:0], the identifier byte in bits
[15:8] and a 16-bit tag in bits [31:16]. The tag is returned in the
completion, so that ``fdr_barrier`` can return it to its caller.

Descriptors are read in batches of up to eight, each in one burst. A batch
ends at the doorbell, at the end of the ring and at a 4 KiB boundary, so
SQ_BASE needs no alignment beyond 32 bytes.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Fields
   * - 0
     - append
     - identifier {stream[7:4], type[3:0]}; w1[15:0] payload length (0 to
       65,535); w2 payload address
   * - 1
     - durable barrier
     - tag
   * - 2
     - lazy barrier
     - tag
   * - 3
     - mode
     - w1[2:0] lanes (1 to 4), w1[31:16] segment_kib (256, 512, 1024, 2048
       or 4096, that is 1 to 16 blocks); w2 group-commit window in bytes;
       w3[15:0] epoch
   * - 4
     - scan
     - w1[0] 0 = from the checkpoint, 1 = from the position in w5 and w6;
       w2 record destination address; w3 result address; w5[15:0] block,
       w5[23:16] page; w6[15:0] epoch

The destination and result addresses must be 8-byte aligned.

A completion entry is 16 bytes at ``CQ_BASE + 16 * index``.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - result
   * - 1
     - [15:0]
     - tag of the descriptor
   * - 1
     - [23:16]
     - status
   * - 1
     - [27:24]
     - opcode of the descriptor
   * - 1
     - [31]
     - phase: 1 on the first pass over the ring after reset, inverted on
       each wrap
   * - 2, 3
     - [31:0]
     - extra result words

.. list-table::
   :header-rows: 1

   * - Command
     - result
     - word 2
     - word 3
   * - append
     - LSN of the record (0 without one)
     - 0
     - 0
   * - barrier
     - cover LSN (0 without a cover)
     - 0
     - 0
   * - mode
     - previous mode {segment_kib[31:16], lanes[2:0]}, or 0 when refused
       (NOT_QUIESCED, BAD_MODE)
     - previous group-commit window, or 0 when refused
     - previous epoch, or 0 when refused
   * - scan
     - durable tail LSN
     - last recovered LSN
     - [15:0] gap count, [16] durable tail valid, [17] a record was
       recovered

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0x00
     - OK
     -
   * - 0x01
     - RESERVED_TYPE
     - An append with type 0xC to 0xF. It takes no LSN and nothing is
       logged.
   * - 0x02
     - READ_ERROR
     - The payload read of an append failed. The record is logged with the
       bytes received and an abort marker follows it. The LSN is valid.
   * - 0x03
     - MEDIA_ERROR
     - The block is in media fault. An append takes no LSN. A barrier has
       not been made durable.
   * - 0x04
     - NOT_QUIESCED
     - A mode or scan command while the log was not quiesced. Nothing
       changed.
   * - 0x05
     - BAD_MODE
     - A mode command with a lane count outside 1 to the lanes built or a
       segment size other than 1, 2, 4, 8 or 16 blocks.
   * - 0x06
     - WRITE_ERROR
     - A scan whose host writes returned an error.
   * - 0x07
     - BAD_OPCODE
     - An unknown opcode.
   * - 0x08
     - NO_GENERATION
     - An append or barrier while no generation is open that the waiting
       records leave no room for (see Mode). It takes no LSN and changes
       nothing.

Completions are written in the order they arise. A barrier's completion is
written after the completions of every append it covers, and barriers complete
in issue order, except one that completes with NO_GENERATION (see Mode). Apart
from that, completions of different commands are in no fixed order (an append
that follows a barrier can complete before it). The
completion ring is never overrun: the block writes an entry only while
``CQ_TAIL + 1 != CQ_HEAD`` modulo the ring size, so a ring of 2^n entries holds
2^n - 1 completions, and further completions wait.

A write of a new base or size moves a ring and restarts it. SQ_HEAD or
CQ_TAIL returns to 0, and the phase bit of the next completion to 1. A write
of the value a register already holds changes nothing. SQ_TAIL and CQ_HEAD
keep their values, so software sets them for the moved ring before it sets
CTRL.ENABLE. The register rules accept such a write only while nothing of
either ring is in flight.

Commands
--------

Append
~~~~~~

An append takes the next LSN in submission order across all streams. LSNs are
32 bits and wrap modulo 2^32. The payload is fetched, the record is framed and
written to the staging ring, and the completion with the LSN is posted once
the record's CRC is in staging.

Barriers
~~~~~~~~

A barrier's cover is the LSN of the last append sequenced before it. A
barrier with no append sequenced since reset or the last accepted NEXT_LSN
write has no cover. A lazy
barrier completes once its cover is staged and every earlier barrier has
completed. A durable barrier completes once a commit record sequenced after it
has been programmed on every active lane and every earlier barrier has
completed. Up to 16 barriers are in flight. A 17th waits in the submission
ring, and the commands behind it wait too, except while no generation is open
(see Mode).

A commit record is placed at the earliest of these points, counted from the
oldest durable barrier that has no commit yet: when the group-commit window
of bytes has been sequenced after it, when no append is waiting, or when the
next append would leave fewer than 24 bytes of the open stripe. An append is
waiting from the fourth cycle after the handshake of the last read beat of its
descriptor on R until it is sequenced or completes with NO_GENERATION or
MEDIA_ERROR, whatever other commands stand before it, unless a mode or scan
command, or a barrier held back by 16 barriers in flight, stands before it. An
append of a reserved type never waits. A read error ends the wait of the
descriptors of its batch in the fourth cycle after the handshake of the failed
beat, and the batches read behind it, which are dropped, do not wait. The
commit is
always followed by an end-of-burst record, which closes the stripe, and the
stripe is programmed as soon as the lanes are free. Every durable barrier
sequenced before the commit shares it.

Mode
~~~~

A mode command sets the lane count, segment size, group-commit window and
epoch and starts a new generation of the log. The new generation starts at
the first multiple of 16 blocks (the largest segment) at or after the head
that holds no programmed page, whatever the old and new segment sizes, so that
a scan can find it without knowing either. Its first segment is erased
first. The jump can pass over up to 15 blocks, so while the checkpoint lies
between the head and the new generation's first segment, and does not equal
the head, the mode command waits with STATUS.LOG_FULL set until a checkpoint
write moves the checkpoint on. Its completion is written once it stops
waiting, the commands posted behind it wait with it, and STATUS.QUIESCED
stays low meanwhile. A checkpoint in the first segment itself does not hold
the command. It holds the log with STATUS.LOG_FULL, as at any segment that
the head enters (see Flash layout). Until the new generation's first segment
is free of the checkpoint, HEAD reads the old head and checkpoint submissions
are judged against it. HEAD then reads that segment's first block, page 0.
The generation takes the mode command's epoch, also where its first block is
block 0 after the ring end.

The trailers of the generation's first stripe carry the generation-start flag
and the last LSN of the previous generation. Two events set that LSN, and the
later one counts. A record programmed in full sets it to the record's LSN
field, and an accepted NEXT_LSN write sets it to the written value minus one.
A record counts as programmed in full once the stripe that holds its last byte
has been programmed on every active lane. A record dropped at a media fault
changes nothing. Without a fault the LSN is NEXT_LSN minus one as it reads
before the generation's first append. After a fault it is the last LSN
programmed, or the value of a NEXT_LSN write accepted after that program,
before or after the fault, minus one. Firmware writes NEXT_LSN as the last
recovered LSN plus one after a scan (see Resuming the log), and a later scan
then follows into the new generation even when the first scan recovered less
than was programmed.

A mode command accepted in media fault drops every record sequenced before it,
also those whose payload is still being fetched or framed, and the new
generation starts with the first record sequenced after the mode command. The
block knows only the head register, so a segment holds no programmed page when
the head is at page 0 of its first block. The head moves on when a stripe is
started, so a media fault that comes before any stripe of the open generation
has been programmed on every active lane moves the head back to page 0 of the
generation's first block. HEAD then reads that position, and the next mode
command starts its generation there again and erases what the failed stripes
left. Where a page fails again and its lane has no spare or table entry left,
that generation faults on its first stripe in the same way, and every
generation started there does so until a HEAD write moves the head past the
block. A HEAD write to page 0 of the next multiple of 16 blocks, or to any
position between the block and it, makes the next mode command start its
generation at that multiple, and a scan from a checkpoint behind the block
reaches it, because Redo scan passes over the failed page. After reset the
head and the checkpoint are both block 0, page 0, so the first mode command
erases segment 0 and starts the log there (a checkpoint equal to the head does
not protect its segment).

A HEAD write ends the generation, and so does a NEXT_LSN write below the value
read once a stripe of the generation has been programmed. From then until the
next mode command, as from reset until the first, no generation is open and no
stripe is programmed. Appends are staged, complete as usual and wait. Their
records are limited to the staging window, which ends with the
second stripe after the last stripe programmed. A stripe has the lane count
that MODE reads, and counts whole also where an end-of-burst record closed it
early. An append whose record does not fit in that window, where the stream
stands when the append is taken, and a barrier that finds 16 barriers in
flight, complete at once with NO_GENERATION. Such an append takes no LSN
and nothing of it is logged. Such a barrier is not made durable and is not
ordered with the barriers in flight. Commit and end-of-burst records are not
held to the window. They are placed while fewer than four stripes closed early
by such records wait to be programmed, and otherwise wait for the generation.
By then no append fits the window. The commands behind them go on, so a mode
command posted after them is reached. A mode
command with a valid mode that meets such waiting records does not complete
with NOT_QUIESCED. It first opens a generation for them with its own segment
size and epoch and the lane count that MODE reads, placed and started as
above, and waits until the records are programmed and the log is quiesced.
Where the open stripe holds records and no durable barrier waits for a
commit, the command first closes that stripe with an end-of-burst record, so
that records appended with no barrier behind them are programmed too.
Where its lane count is the one MODE reads, that generation is its own, and
the command then completes and sets MODE and GROUP_COMMIT. Otherwise it then
sets its mode and starts its own generation as above, behind those records.

Scan
~~~~

A scan is accepted only while quiesced. While it runs the submission ring is
not served. See the section on the redo scan.

Log format
----------

Records
~~~~~~~

A record is an 8-byte header, 0 to 65,535 payload bytes and a 4-byte CRC.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
   * - 0
     - identifier: stream [7:4], type [3:0]
   * - 1-2
     - word count (payload length), little-endian
   * - 3-6
     - LSN, little-endian
   * - 7
     - SEC-DED check byte over bytes 0-6

The check byte is a Hsiao (64,56) code. Data bit ``i`` (bit ``i mod 8`` of
byte ``i div 8``) has as its column the ``i``-th of the 56 eight-bit values
of weight three in ascending order (0x07, 0x0B, 0x0D, 0x0E, 0x13, 0x15, 0x16,
0x19, 0x1A, 0x1C, 0x23, 0x25, 0x26, 0x29, 0x2A, 0x2C, 0x31, 0x32, 0x34, 0x38,
0x43, 0x45, 0x46, 0x49, 0x4A, 0x4C, 0x51, 0x52, 0x54, 0x58, 0x61, 0x62, 0x64,
0x68, 0x70, 0x83, 0x85, 0x86, 0x89, 0x8A, 0x8C, 0x91, 0x92, 0x94, 0x98, 0xA1,
0xA2, 0xA4, 0xA8, 0xB0, 0xC1, 0xC2, 0xC4, 0xC8, 0xD0, 0xE0). Check bit ``j``
is the XOR of the data bits whose column has bit ``j`` set. On decode, a zero
syndrome is clean, a syndrome equal to column ``i`` flips data bit ``i``, a
syndrome of weight one is a flipped check bit, and any other syndrome is
uncorrectable.

The CRC is zlib's CRC-32 (reflected polynomial 0xEDB88320, initial value and
final XOR 0xFFFFFFFF) over the payload only, stored little-endian. An empty
payload has CRC 0.

.. list-table::
   :header-rows: 1

   * - Type
     - Record
     - Stream
     - LSN field
     - Payload
   * - 0x0-0xB
     - host record
     - from the append
     - its own LSN
     - the appended bytes
   * - 0xC
     - commit
     - 0
     - last host LSN sequenced before it
     - none
   * - 0xD
     - end of burst
     - 0
     - last host LSN sequenced before it
     - none
   * - 0xE
     - abort marker
     - of the failed record
     - last host LSN sequenced before it
     - 4 bytes: LSN of the failed record, little-endian
   * - 0xF
     - reserved
     -
     -
     -

Only host records take LSNs, so host LSNs are consecutive. The LSN field of
the records in the log never decreases (modulo 2^32). A commit or end-of-burst
record with no append sequenced since reset or the last accepted NEXT_LSN write
carries NEXT_LSN minus one. When a payload read
fails, the record stays in the log at its full length, with zeros in place of
the 8-byte beats that failed and a CRC that matches the stored bytes, and an
abort marker naming its LSN follows it. The marker is sequenced as soon as the
failure is known, so appends sequenced meanwhile lie between the record and
its marker. A durable barrier makes the marker durable only if the marker was
sequenced before the barrier, so a power cut can keep a failed record that an
earlier barrier covered and lose its marker. The append's READ_ERROR
completion tells software of the failure in any case.

Stream and stripes
~~~~~~~~~~~~~~~~~~

The log is one byte stream. Records follow each other without alignment,
except that the record after an end-of-burst record starts at the next
multiple of 32 bytes. The stream is cut into stripes of N units, N being the
number of active lanes (lanes 0 to N-1). A stripe holds up to C = N x 4,064
stream bytes and starts at a multiple of 32 bytes. It closes when it is full,
and then the next stripe starts right behind it (a record may continue across
the boundary), or at the end of an end-of-burst record, and then the next
stripe starts at the next multiple of 32 bytes. An end-of-burst record that
ends exactly at the capacity sets the stripe's end-of-burst flag. An end-of-burst record that
crosses a stripe boundary closes the stripe in which it ends.

Byte ``k`` of a stripe's V valid stream bytes goes to lane ``k mod N`` as byte
``k div N`` of that lane's unit. Each active lane receives G = ceil(V/N)
bytes. The bytes of the last group at or above V are pad bytes 0x00. Unit
bytes G to 4,063 are fill bytes 0xFF. For example a 178-byte burst over three
lanes gives G = 60 and two pad bytes.

Units and trailers
~~~~~~~~~~~~~~~~~~

A unit is one 4 KiB page: 4,064 body bytes and a 32-byte trailer of four
8-byte words. Each word holds seven field bytes and, in byte 7, their check
byte in the header's code, so a single flipped bit per word is corrected.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [31:0]
     - first LSN: LSN field of the first record with a byte in the stripe
   * - 0
     - [47:32]
     - epoch
   * - 0
     - [55:48]
     - marker 0x5A
   * - 1
     - [31:0]
     - last LSN: LSN field of the last record with a byte in the stripe
   * - 1
     - [47:32]
     - logical block of the stripe
   * - 1
     - [55:48]
     - page of the stripe
   * - 2
     - [31:0]
     - body CRC: CRC-32 of this unit's 4,064 body bytes, pads and fill
       included
   * - 2
     - [47:32]
     - offset, in the stripe's stream bytes, of the first record header that
       starts in the stripe, or 0xFFFF
   * - 2
     - [49:48]
     - lane index
   * - 2
     - [51:50]
     - lane count minus one
   * - 2
     - [52]
     - generation start
   * - 2
     - [53]
     - end of burst: the stripe was closed by an end-of-burst record
   * - 3
     - [31:0]
     - last LSN of the previous generation (generation start only, else 0)
   * - 3
     - [47:32]
     - valid stream bytes V of the stripe
   * - 3
     - [51:48]
     - log2 of the segment size in blocks

Bits not listed are zero. Erased flash reads 0xFF. A unit whose four trailer
words are all ones is erased, although all ones is a valid code word.

The body CRC only classifies faults. Records are judged by their own header
code and CRC.

Flash layout
~~~~~~~~~~~~

Each lane has ``BlocksPerLane`` blocks of ``PagesPerBlock`` pages (256 and 64
by default). The last ``SpareBlocks`` blocks (16) of each lane form the spare
pool. The others are log blocks. Stripe ``s`` of the log uses the same page of
the same logical block on every active lane. A segment is 2^k blocks on each
active lane (``segment_kib`` = 256 KiB x 2^k). The log is a ring of log blocks
in ascending order. Within a generation, the epoch advances by one when the
head wraps from the last log block to block 0.

Erase-ahead: when the head enters a segment, the blocks of the next segment
are erased on every active lane, one block at a time per lane, beside the
programs. A segment that holds the checkpoint block is not erased, because it
can hold live records, unless nothing live is left in it: the checkpoint
block equals the head block in the checkpoint's lap (see Register rules), or
the checkpoint lies behind the head in the head's own segment in the same
lap, and then only the blocks from the head on are erased. The erase is
tried again after each accepted checkpoint write. When the head needs a
segment that is not erased because of the checkpoint, programs stall and
STATUS.LOG_FULL is set. A segment of k' = 2^k blocks per lane takes k' erases
in a row on each lane while the k' blocks of the segment before it are
programmed, so under a sustained load a program never waits on an erase only
as long as t_e <= F / k', where F is the time to fill a segment at the full
media rate. F / k' is the program time of one block, 64 pages of 1,966
cycles (125,824 cycles). The looser t_e <= F (2k' - 1) / k'^2 holds only for
the first segment after an idle log. The lane model's 1 ms default meets
t_e <= F / k' in every mode.

Bad blocks: the bad-block table has ``BbtEntries`` entries per lane (8), each
{valid, logical block, first remapped page, spare block}. A page at or above
the first remapped page of a valid entry's logical block is read and
programmed in the spare block. On a program fail at page p the block takes the
lane's next unused spare (the lowest spare block not in the table), adds an
entry with first page p, raises IRQ_STATUS.BAD_BLOCK and programs the unit
again at page p of the spare. At most two spares are tried for one unit.
After the second spare fails (the unit's third program fail), or with no spare
or entry left, the block enters media fault. A failed spare stays in the
table, and the next spare gets an entry of its own with the same logical block
and first page. Where several valid entries match a page, the one with the
highest index is used, so firmware reloads each entry at its own index. An erase fail remaps the whole block (first page 0) to the lane's next
unused spare, which is erased before use, and raises IRQ_STATUS.BAD_BLOCK. An
erase fail on that spare takes the next one in the same way. With no spare or
entry left the block enters media fault, and the failed block is never
programmed. When the erase-ahead reaches a block whose entry starts at a page
above 0, it erases the spare only and sets the entry's first page to 0, so
the whole block is then read and programmed in the spare, and it raises
IRQ_STATUS.BAD_BLOCK because the table changed. Firmware saves the table and
loads it through the BBT registers before a scan.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - reserved record type
     - Completion RESERVED_TYPE, no LSN, nothing logged.
   * - host read error on a payload
     - Record logged with the bytes received and zeros for failed beats,
       matching CRC, abort marker after it, completion READ_ERROR with the
       LSN.
   * - host read error on a descriptor
     - The batch is dropped, the submission ring stops, DESC_ERROR and
       ERR_CODE 1 with the batch address.
   * - host write error on a completion
     - The entry is lost, WRITE_ERROR and ERR_CODE 2 with the address.
       CQ_TAIL still advances.
   * - host write error during a scan
     - The scan runs to its end and completes with WRITE_ERROR.
   * - stray response (a read beat or write response whose ID has no burst
       of the block outstanding)
     - The beat or response is accepted and discarded, ERR_CODE 3 with the
       ID in ERR_ADDR. No interrupt is raised.
   * - program fail
     - Retry at the same page of the next spare, the next stripe waits, up
       to two spares.
   * - erase fail
     - The block is remapped whole to a spare, which is erased.
   * - spare pool empty or table full at a program or erase fail, or two
       spares failed for one unit
     - Media fault: every pending and new barrier and every new append
       completes with MEDIA_ERROR, staged bytes are dropped, the log counts
       as quiesced, MEDIA_FAULT raised. The next mode command clears it and
       starts a new generation. A barrier that was in flight in any cycle of
       the fault completes with MEDIA_ERROR even when the mode command has
       cleared the fault first, whether it is lazy or durable and whether or
       not a commit was placed for it.
   * - log full
     - Programs stall, LOG_FULL. Logging resumes after a checkpoint write
       lets the next segment be erased.
   * - mode or scan while not quiesced
     - Completion NOT_QUIESCED, nothing changes, except for a mode command
       that meets records waiting for a generation (see Mode).
   * - a 17th barrier
     - Dispatch waits until a barrier completes, except while no generation
       is open (see Mode).
   * - completion ring full
     - Completions wait. The commands behind them continue until internal
       queues fill.

Reset
-----

``rst_ni`` resets every unit: all control state, the registers, the ring
indices, the mode, the checkpoint, the head and the bad-block table return to
their reset values. Work in flight is lost, as at a power cut: staged records
are dropped, a program or erase under way on a lane is abandoned, and the host
sees no further completions for it. While the block is in reset every valid
and ready output is low and ``pready`` is low, so no port accepts a transfer.
The reset is released synchronously, and the first APB access after its
release is served normally. The flash channel controllers share the block's
reset.

The host bus need not be reset with the block. For 1,024 cycles after the
reset is released the block issues no read or write address, while
``r_ready`` and ``b_ready`` are high, so that bursts issued before the reset
can finish. Requests from inside the block are accepted in that time and wait.
Read beats and write responses that arrive then are stray responses (see
Error cases) and change nothing else. The block cannot tell a late beat of an
earlier burst from a beat of a new burst on the same ID, so the host bus must
return every beat and response of the earlier bursts within those 1,024
cycles. Write data of a burst that the reset cut short is never completed by
the block, and the host bus must drop it.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - append and barrier completions
     - A barrier's completion follows the completions of the appends it
       covers. Otherwise free.
   * - two barriers
     - Complete in issue order.
   * - scan completion and its replay writes
     - The completion is written after every replay, result and gap-list
       write has its response.
   * - checkpoint write and erase-ahead
     - The erase of a segment is decided against the checkpoint at the time
       the head enters the previous segment. A checkpoint write accepted
       later retries a refused erase. A checkpoint write never moves behind
       an erase already started, because the checkpoint only moves forward.
   * - APB write and hardware update of one register
     - The hardware update wins.
   * - doorbell and ring fetch
     - A doorbell write is seen by every fetch decision from the second
       cycle after its access phase. A fetch under way reads only entries
       below the tail it was started with.
   * - completion ring doorbell and completion write
     - A CQ_HEAD write is seen by every completion decision after its
       access phase. A decision before that uses the old value, which can
       only leave less room.
   * - mode command in media fault and records sequenced before the fault
       still being framed
     - The records are dropped with the rest of the old generation. Their
       appends still complete once they are staged. The new generation
       starts behind them.

Redo scan
---------

A scan starts at the checkpoint block, page 0, with the checkpoint epoch, or
at the position and epoch of the descriptor. It reads the page of the
position on all four lanes and decodes each unit's trailer. A trailer decodes
when each of its four words is clean or corrected, the marker is 0x5A and the
words are not all ones. The lane count is lane 0's if its trailer decodes at
the expected block, page and lane (any epoch), else that of the last stripe
that continued the log, else 1. A unit continues the log when its trailer
decodes and its epoch, block, page, lane and lane count are the expected ones.
A unit with the generation-start flag whose previous last LSN equals the last
recovered LSN (any value when no record has been recovered) also continues the
log at the expected position, whatever its epoch, and its epoch becomes the
expected one. A unit whose trailer decodes at the expected position with an
older epoch (16-bit signed difference) is stale, and a stripe is stale when
each of its units continues or is stale and at least one is stale. Any other
unit that does not continue is lost. A page read whose status has the fail
bit set gives a unit whose trailer does not decode, whatever data came with
it. Such a unit is erased if its trailer words read all ones and lost
otherwise, unless a spare probe finds the unit. The read is not repeated and
the scan completes normally. The position advances page by page and
block by block. Where it wraps from the last log block to block 0, the
expected epoch advances by one.

A stripe whose units all continue the log is merged back into the stream. The
scanner corrects a single header bit flip, treats an uncorrectable header as a
corrupted record, checks each payload CRC and checks that host LSNs follow
each other. Host records and abort markers are replayed to the destination
address in LSN order, each as its header with the corrected check byte and
its payload, each padded with zeros to a multiple of 8 bytes. Commit and
end-of-burst records are not written. A record is recovered once its CRC
passes. The durable tail is the LSN field of the last commit record recovered
before the first gap.

When a unit does not continue the log, or its body CRC fails, the scanner
reads the same page of the lane's next unused spare blocks in the order the
block would take them, up to two, and uses the first whose unit continues the
log and passes its body CRC. This finds remaps made just before a power cut
that firmware had not saved. Where no spare passes its body CRC, the unit read
first is used if it continues the log, else the first spare whose unit
continues the log, because records are judged by their own header code and
CRC. A spare used for a page of a lane's block is read for every later page of
that block on that lane. Such a spare is no longer unused, and the block would
take only spares above it, so a later probe of a page of that block on that
lane, also one read from that spare, reads the next two unused spares above
the highest spare used for the block. A spare that a probe reads is no longer
unused either where its unit there continues the log or is lost, whether or
not the probe uses it, because the block took it for that unit (a failed
program or erase leaves a lost unit). Such a spare is not read for later pages
of the block. A spare whose unit there reads erased, or whose trailer decodes
and does not continue the log, stays unused, because the block may have taken
it for a later block whose erase failed ahead of the log. The spares of a
loaded table are not unused, but they are not spares used for a block, because
the block takes the lowest spare outside its table whatever block it remaps. A
later page already read ahead from the block is read again from the spare
before it is judged. A spare used for lane 0 gives the stripe's lane count,
and a spare that is not used does not. The other units of the stripe are
judged against the unit that is used for lane 0, with its lane count, epoch
and generation start, also where that differs from lane 0's first read.

A stripe read can be issued before the scanner has room for its pages, up to
one stripe ahead. The scanner then holds back such a page with ``rd_ready``
low, after at most its first four beats, until room is free, which is when
the oldest stripe that the scanner holds has been replayed.

Where a unit reads erased, the scanner issues on that lane, behind the unit's
first spare probe, the reads that a clean end of the log takes next: the
second spare, both spares at the next stripe, and page 0 of the next multiple
of 16 blocks with both its spares. It holds back each of these pages with
``rd_ready`` low, after at most its first four beats, until the scan needs the
page. A page that the
scan does not need is read out and discarded, so the pages that the scan
judges, and everything it reports, are the same as when each read waits for
the one before it.

.. list-table::
   :header-rows: 1

   * - Cause
     - Code
     - Seen as
   * - torn tail
     - 1
     - A stripe with lost units (trailer uncorrectable, erased, or at the
       wrong position), after which the log does not continue.
   * - dropped unit
     - 2
     - A lost unit, after the spare probes, with a later stripe that
       continues the log.
   * - corrupted record
     - 3
     - An uncorrectable header or a failed payload CRC in a stripe whose
       trailers are all valid.
   * - stale epoch
     - 4
     - Units with valid trailers from an older epoch where the log should
       continue.
   * - dropped at media fault
     - 5
     - LSNs between a generation start's previous last LSN and the first LSN
       of the generation. Listed, not a gap.

After the first gap nothing more is written to the destination, except that
the bytes of the one record at which recovery stopped may already have been
written past the extent in result word 4 (at most that record, padded to 8
bytes). The scan continues at the trailer level to the end of the generation
and lists each further gap. A lost stripe is a dropped unit when the next
stripe, read with the same epoch, continues the log (a generation start there
does not count), else a torn tail. The end of a generation is an erased stripe
or a torn tail. There the scanner checks the next stripe and then page 0 of
the next multiple of 16 blocks for a generation start whose previous last LSN
equals the last recovered LSN, and continues there with that stripe's epoch.
Every gap listed since the last recovered record is then marked closed,
because no LSN is missing, and recovery resumes. Where that page 0 holds no
such generation start but a unit that is lost after its spare probes, which is
what a generation start that failed leaves (see Mode), the scanner checks page
0 of the multiple of 16 blocks after it in the same way, and so on. Otherwise
the log ends there, and the pages read past the end of the generation list no
gap. It also ends at a stale stripe, without a probe, or after one lap of the
ring. A generation whose first stripe met a media fault is started again at
its own first block (see Mode), so that page holds the generation after the
fault.

At the end, once every replay write has its response, the scanner writes the
result block and the gap list to the result address and then posts its
completion. A write error on the result block or the gap list itself is
reported in the completion only.

.. list-table::
   :header-rows: 1

   * - Word
     - Result block field
   * - 0
     - status (as the completion)
   * - 1
     - durable tail LSN
   * - 2
     - last recovered LSN
   * - 3
     - number of records recovered
   * - 4
     - bytes written from the destination address
   * - 5
     - [15:0] number of gaps, listed or not; [31:16] number of gap-list
       entries written, closed entries included
   * - 6
     - [15:0] block, [23:16] page of the end of the log
   * - 7
     - [15:0] epoch at the end of the log, [16] durable tail valid, [17] a
       record was recovered

The gap list follows the result block, 16 bytes an entry, at most 16 entries.
The last recovered LSN below is the LSN field of the last record that
continued the log where no record has been recovered since the first gap.
While no record has been recovered, it is one less than the first LSN field of
the first stripe that continued the log for every gap, and 0 where nothing
continued at all.

.. list-table::
   :header-rows: 1

   * - Cause
     - First missing LSN
     - Last missing LSN
     - Position
   * - torn tail
     - last recovered + 1
     - 0xFFFFFFFF, or the generation start's previous last LSN where one
       closes it
     - the lost stripe
   * - dropped unit
     - last recovered + 1
     - first LSN field of the next stripe that continues the log
     - the lost stripe
   * - corrupted record
     - last recovered + 1
     - the record's LSN if its header decodes, else the first missing LSN
     - the stripe where its header completes (bad header) or where its last
       byte lies (bad CRC)
   * - stale epoch
     - last recovered + 1
     - 0xFFFFFFFF
     - the stale stripe
   * - dropped at media fault
     - previous last LSN + 1
     - first LSN of the generation - 1
     - the generation start

Result word 7 bit 17 and completion word 3 bit 17 are set when any record
(host record or abort marker) was replayed. Result words 1 and 2 and the
completion's result and word 2 are 0 when their flag is clear.

.. list-table::
   :header-rows: 1

   * - Word
     - Gap entry field
   * - 0
     - first missing LSN
   * - 1
     - last missing LSN, 0xFFFFFFFF where the log ends
   * - 2
     - [7:0] cause, [8] closed (listed but not a gap)
   * - 3
     - [15:0] block, [23:16] page where it was found

Resuming the log
~~~~~~~~~~~~~~~~

After a scan, firmware writes NEXT_LSN as the last recovered LSN plus one,
HEAD as the end of the log, the checkpoint, and the bad-block table, and then
issues a mode command. The new generation starts at the next free segment
boundary, so no recovered record is erased, and a later scan reads both
generations.

Targets
-------

These are the requirements' figures. Each is measured at the top level with
the lane model above.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Conditions
   * - payload throughput, four lanes
     - at least 600 MB/s
     - 1 ms of simulated time after warm-up, records uniform from 256 B to
       4 KiB over 16 streams, one durable barrier per 256 KiB, 200 cycles of
       host memory latency, 10% random host-bus backpressure
   * - payload throughput, one lane
     - at least 170 MB/s
     - as above
   * - barrier latency, idle log
     - one program time plus 96 cycles after the last record is staged
     - every lane count and record size, in an empty open stripe or behind
       a partly filled one
   * - barrier latency, loaded
     - at most two stripe program times after the last record is staged
     - the throughput load, at one and at four lanes
   * - scan rate
     - at least 90% of the lanes' read bandwidth (720 MB/s at four lanes)
     - a clean four-lane 2 MiB log, 200 cycles of host latency, no host
       backpressure
