Roughy-FDR microarchitecture
============================

The block is a pipeline from host memory to the flash lanes and back. The
register file and rings fetch descriptors and hand them in ring order to the
sequencer, which is the only point where order is fixed. The sequencer gives
each append its LSN and its extent in the log stream, and sends the payload
fetch to the fetch DMA and the record to the framer. The framer writes the
header, the payload and the CRC into the staging ring. The stripe writer cuts
the staged stream into stripes and deals each stripe to the lane engines,
which program one unit each. The barrier tracker watches three stream
positions and completes barriers in issue order. The space manager decides
where each stripe goes and erases ahead of the head. At boot the scanner reads
the stripes back through the lane engines, uses the staging ring as its stripe
buffer and replays the records through the replay DMA.

Everything runs on ``clk_i`` at 96 MHz. ``rst_ni`` passes through
``rfdr_reset_sync`` and every unit has an asynchronous active-low reset on its
control state. The synchronizer has three stages. Its last is one flop for
each unit, so that each reset tree starts beside its unit, and all of them
sample the second stage and release on the same edge.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Job
   * - register file
     - ``rfdr_regs``
     - APB4 registers, mode register, quiescence, interrupts, error capture
   * - rings
     - ``rfdr_rings``
     - submission ring fetch in batches of eight, in-order hand-off,
       completion queue with phase bit
   * - fetch DMA
     - ``rfdr_fetch_dma``
     - AXI AR/R, payload bursts on IDs 0-7, 2 KiB reorder buffer, descriptor
       reads on ID 8
   * - sequencer
     - ``rfdr_sequencer``
     - LSNs, extents, barrier covers, commit and end-of-burst placement,
       admission
   * - framer
     - ``rfdr_framer``
     - header with SEC-DED, payload rotation, CRC-32 at 8 bytes a cycle,
       staging writes
   * - staging
     - ``rfdr_staging``
     - 2,048 lines of 32 bytes on eight single-port macros, one access a
       cycle for three clients
   * - stripe writer
     - ``rfdr_stripe_writer``
     - stripe close, lane distribution and padding, trailer fields, release
   * - lane engine
     - ``rfdr_lane_engine`` (x4)
     - flash channel, fill, trailer and body CRC, retry, erase, cache reads
   * - space manager
     - ``rfdr_space_mgr``
     - head, segments, erase-ahead, checkpoint, bad-block table
   * - barrier tracker
     - ``rfdr_barrier_tracker``
     - barrier table, group commit, in-order completion
   * - scanner
     - ``rfdr_scanner``
     - stripe reads, trailer checks, spare probes, de-striping, record
       checks, gap list on a two-port macro, replay
   * - replay DMA
     - ``rfdr_replay_dma``
     - AXI AW/W/B for completions and scan output

Stream positions
----------------

The log is one byte stream, and a 32-bit position names a byte in it. The
staging ring holds the bytes at ``position mod 65536``. Four positions carry
the state of the append path, and every unit compares them only by signed
difference.

.. list-table::
   :header-rows: 1

   * - Position
     - Owner
     - Meaning
   * - ``seq_pos``
     - sequencer
     - end of the last sequenced record
   * - ``wr_pos``
     - framer
     - every record byte below it is in staging
   * - ``staged_pos``
     - framer
     - every record below it is staged and its completion has been handed
       to the rings
   * - ``prog_pos``
     - stripe writer
     - every byte below it is programmed on every active lane and its
       staging space is free

Admission keeps the staging ring from overrunning and bounds how far the host
runs ahead of the media. Two limits are taken from ``prog_pos``, where C is
the stripe capacity.

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
     - Applies to
   * - ``fetch_pos``
     - ``prog_pos + 2C``
     - the header of a record the sequencer places, and the first byte of a
       burst the fetch DMA issues
   * - ``admit_pos``
     - end of the second stripe that is not yet programmed
     - the header and the CRC of a host record or abort marker the framer
       writes

A record therefore counts as staged only while at most one stripe waits
before its own, so the media holds at most the stripe being programmed and
the one being filled. With full stripes the two limits are equal. A flushed
stripe is shorter than C, and a byte count alone would then let records be
staged in a third stripe, which at one lane would keep a loaded barrier 2.6
program times behind its cover. The sequencer keeps the ends of up to four
flushed stripes ahead of ``prog_pos`` and forms ``admit_pos`` from the first
two, in two register stages. An end-of-burst record that closes a stripe early
waits while all four are taken.

Stripes closed by a commit are queued like any other, and a commit is placed
only while the queue has room. Counted as bytes, they would let a record staged
next to a commit stripe wait behind three stripes, so that a durable barrier
issued within two stripes of the previous one could take up to three program
times. Staging therefore stops behind a commit until the stripe ahead of it is
programmed, which costs about 2% of the four-lane throughput.

Placement and fetch still run on the byte count, so payload for the next
stripe is already in flight, held in the reorder buffer, when staging opens.
Payload may run up to one burst past ``fetch_pos``. Commit and end-of-burst
records skip the check.

While no generation is open nothing is programmed, and both limits stand
still. The sequencer then completes at once, with NO_GENERATION, an append
whose record would end past ``admit_pos`` and a barrier that finds the tracker
full, so that a mode command posted behind them is reached.
The append is checked where its header is admitted, ahead of the wait for
commit room and of a stripe close, and three cycles after a close or a mode,
when ``admit_pos`` has taken the new stripe. A commit that finds all four
flushed stripes taken waits for the generation, and the commands behind it go
on. No append fits by then. The sequencer counts the generation as closed
from reset, and from a fall of ``gen_open`` while ``seq_pos`` equals
``prog_pos``, until ``gen_open`` rises. An erase fault ends the generation
with records still to program and the media fault follows, so it does not
count.

Because ``staged_pos`` moves only after the append's completion has been
accepted by the rings, and every barrier, lazy or durable, waits for
``staged_pos`` to reach its cover, a barrier can never be written to the
completion ring ahead of its cover. The rings therefore serve their four
completion sources in plain round-robin order, through one queue.

Append path
-----------

The register file acts on an APB transfer in its setup phase, and the read
data is selected in two steps, because one select over the whole register map,
decoded from the address port, missed the clock after the global placement of
``make synth``. In the setup
phase, ``paddr[4:2]`` picks one register from each of the four groups of
eight word offsets, and the four words are registered with ``paddr[6:5]`` and
a hit flag, which alone decodes ``paddr[11:7]``. In the access phase the
registered bits pick the word that drives ``prdata``. The word is the
register as it was in the setup phase, and no wait state is added.

The rings fetch up to eight descriptors in one burst and queue them for the
sequencer. The batch size is decided over two cycles: the room up to the tail,
the ring end and the 4 KiB page end is registered first, and the free slots
are applied in the next cycle, so a batch is issued at most every other cycle.
The page room is taken from address bits [11:5] alone, so a batch never needs
the fetch DMA to split it. The doorbells and
ring masks are registered on entry, and a new ring base or size comes with a
restart flag from the register file, so no ring compares its geometry. The
eight slots
keep only the descriptor words that a command reads (168 of 256 bits). For an
append the sequencer checks the type, takes the LSN, fixes the extent
``[seq_pos, seq_pos + 12 + len)`` and sends the record command to the framer
and the payload command to the fetch DMA on separate channels. Both consume in
sequence order.

The sequencer decides each dispatch from registers and carries it out in the
next cycle from one flag per action, so the wide loads behind it start from a
flop and need no decode. The
comparisons of the head against the open stripe and ``fetch_pos`` are
registered one cycle before the decision, so a dispatch waits one cycle after
anything that moves the head or the open stripe. Nothing a decision reads can
move before it is carried out, because only a dispatch moves the head or the
open stripe, and the sequencer places at most one item every three cycles.
Every record end and the room it leaves are summed from registers a cycle
ahead, so carrying out a dispatch only selects among the sums, and the cover
and commit ends are loaded from their own sums. The idle flag waits for a
decision through the dispatch flags of the next cycle, so no input reaches it
through the decision. No dispatch is decided in the cycle a NEXT_LSN write
arrives. A mode or scan command is decided on a quiesced flag that the top
level forms from the idle flags of the same cycle, not on the register file's
copy, which is a cycle late, so no unit starts work between the decision and
the command. A mode command keeps the head register until the space manager
drops ``mode_busy``, and only then is its completion written, so the commands
behind it wait with it and the sequencer's idle flag stays low meanwhile. An append decided in the cycle before the block enters media fault
is dropped when the fault arrives and decided again, so it completes with
MEDIA_ERROR and takes no LSN. The record and payload queues write their free
slot in every cycle, so the fault reaches only their pointers.

The fetch DMA splits a payload into bursts of 32 beats from its first beat,
cut short only at a 4 KiB boundary or at the payload's end, and issues up to
eight bursts on IDs 0 to 7. The reorder buffer is a ring of 256 beats in two
256 x 32 two-port macros side by side. A burst is given the lowest free ID
and as many ring beats as it has when its address is issued. Beats are
written at the burst's base plus the beats received so far, each with a
valid flag, and drained in issue order at one beat a cycle. An ID is free
again as soon as its last beat is written, so a burst that returns early
never waits for the drain of an earlier one, and a short burst holds only the
ring space it needs. Eight bursts of about 230 bytes cover 200 cycles of host
latency at 8 bytes a cycle. The read address is registered at the port, and a
burst's admission is compared a cycle late, which is safe because
``admit_pos`` only moves forward. The free beats of the ring are counted in a
register, so the address grant waits on no subtraction, and a drained beat's
flag is cleared a cycle after the drain. The lowest free ID and whether any is
left are registered from the next cycle's busy flags, with both outcomes of a
grant encoded ahead of it, and the valid flag of the beat at the drain pointer
is registered in the same way from the flags of the two possible next heads
and the beat written in the cycle. Neither register adds a cycle, so the grant
and the drain decide in the same cycles as before while the busy flags and the
256-way flag select stay off their paths. The idle flag that feeds
STATUS.QUIESCED covers payload reads alone, from the command to the last beat
in the output buffer. A payload address or beat in a skid buffer keeps its ID
busy, so the flag needs neither buffer's valid.

The framer writes the header line first, then rotates the payload from its
host alignment to its stream offset, runs the CRC and writes 32-byte lines
with byte masks. Partial lines at record boundaries are written with a mask,
so neighbouring records never need a read-modify-write.

The segments of a record (header, payload words, CRC) pass a two-entry skid
buffer ahead of the line packer, so the segment mux and the CRC stage never
see the packer's ready in the same cycle. A line goes to staging only from an
empty write register, so the packer never waits on the staging grant in the
same cycle either. Lines complete at most every fourth cycle, so the empty
register costs no rate. The packer decides whether a segment leaves a gap
behind the fill point (after an end-of-burst record) and whether it completes
its line as it takes the segment, and keeps both in flops, so the line and
write registers never wait on a position compare. Only the first word of the
line register waits for the write register. The other words take the merged
bytes whenever a segment is placed, because a merge that is not taken is made
again from the same bytes, and whatever a completed line leaves behind lies
outside the new line's mask. A flag kept beside the line mask tells whether
the line is empty, so the idle flag and the emit decision need no reduction of
the mask. In the same way the word
builder works out on entry whether a payload reaches past its first host beat,
and compares the bytes left a word ahead, so the payload handshake waits on no
length compare. The record report and the completion compare the head of their
queue with ``wr_pos`` a cycle ahead and leave only into an empty output
register, which adds a cycle to each and no rate, because records leave at
most every other cycle. The admission limits are compared with ``admit_pos``
as it stood a cycle earlier.

Staging
-------

The staging ring is eight 1024 x 64 single-port macros, four side by side
making one 256-bit line and two rows making 2,048 lines. The macros' inputs
come straight from flops and their outputs are registered before any logic,
because the macro's clock-to-output time is most of a cycle at the slow
corner. The address and data of the client that holds the grant are
registered whether or not it is valid, and only the row request waits for
the valid, so no client's valid fans out to the wide fields. They are
selected by a copy of the grant, so the grant that drives the clients'
readies keeps a small load. A read returns
three cycles after its grant. At full rate the framer
writes one line every four cycles and the stripe writer reads one every two,
so the port is at most 75% busy while logging. While scanning it is under 50%
busy.

Stripes and lanes
-----------------

The stripe writer follows the record reports and ``wr_pos``. A stripe closes
when the stream reaches its capacity or at the end of an end-of-burst record.
A closed stripe is programmed when the space manager offers its location and
every active lane engine is ready. All lanes start together, and a stripe
starts only after every lane has reported the one before it without a fail.
The stripe is read from
staging once, one line every two cycles at most, and its bytes are dealt with
running counters into per-lane FIFOs of 32-bit beats, so every lane sends one
beat a cycle from its first beat. A lane FIFO passes the beats of a pass once it
holds two of them, eight at three and four lanes, or once the pass has been
dealt. Four lanes use staging lines as fast as they are read, so a group that
waits for its line is never made up and the prefill is their only margin
against a withheld read. Three lanes ran a queue dry inside a unit with a
prefill of two when staging was withheld, and one or two lanes are read ahead
of their use. The lane engine adds fill,
computes the body CRC as the beats go out and appends the four trailer words.

The stripe writer steps one record report a cycle. A report is compared with
the open stripe when it is taken, and the step in the next cycle reads only
the registered result. The compares use offsets from the stripe start in 18
bits, which is enough because a record that is stepped starts at most one
record length before the start and ends at most one record length past the
end. A close moves the start, so the report behind a close is compared again
in the cycle after, which costs one cycle per stripe. A closed stripe is taken
while the writer is idle, which it is again from the cycle after its
predecessor starts on the lanes, and it is sized from the head of the sealed
stripes in that cycle. At three lanes the division by three is a product by a
reciprocal, whose two halves are registered before the rounding sum, so sizing
takes a second cycle there. The two halves are formed from the valid count as
the stripe is sealed and are queued with its other fields, so the sizing
registers read them from the head of the sealed stripes without a multiplier
in between. The stripe is launched once its data is staged, its
location is offered and its lanes are ready. The data and lane checks are registered from their ports, and
the dealer starts its pass in the cycle after the launch, so that the location
offer does not reach the dealer. The start is registered once for each group of
the dealer's loads (staging reads, pass counters, lane count and masks, and the
lane gates), because a single register drove over a hundred loads spread across
the placed block. The withdraw is registered in the same way, once for the
staging reads, the line queue and the owed count, once for the pass counters
and the window, and once for the lane FIFOs and their gates.

Stripes in series
~~~~~~~~~~~~~~~~~

A stripe is launched ahead, while the lanes are in the array time of the one
before it, so that two stripes in series cost two program times and a few
cycles. Once the dealer's pass of the running stripe has ended and the next
stripe is sized, staged and offered a location, every active lane engine takes
the next program command and the dealer deals its beats into the lane FIFOs,
which fill to their depth and then hold the pass. The location is read from
the offer when the command is built but taken only when the stripe starts,
because a stripe that is dropped must leave the head where it was. The
space manager keeps its offer unchanged until it is taken. Only a mode command,
a HEAD write, a NEXT_LSN write that ends the generation or an erase fault
changes it otherwise. The first three are accepted
only while the log is quiesced or in media fault, when no stripe is held, and
an erase fault withdraws the offer and drops the stripe ahead. The return of
the head at a media fault (see Space and erase) also changes the offer, but in
media fault the stripe writer starts no stripe and drops the one ahead. The
stripe writer sends the sequencer the cycle in which its media fault starts,
and the sequencer keeps its own copies of the flag beside their loads, cleared
by its mode set as the stripe writer's is, so the wire between the units ends
on a flop. The stripe writer sees an erase fault a cycle after the space
manager decides it, so a stripe can start with the offer of the fault's cycle. The space manager
therefore accepts a take in the cycle after an erase fault if its offer was
standing in the fault's cycle and was not taken there, and moves the head.

Two lane engine inputs order the programs:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``prog_go``
     - one-cycle pulse that starts the oldest command the lane has taken and
       not started. The stripe writer sends it to every active lane once every
       active lane has taken the stripe's command and the stripe before it,
       if any, has been released without a fail. It takes the location in the
       same cycle.
   * - ``prog_drop``
     - one-cycle pulse that discards every command the lane has taken and not
       started, with no report

A lane engine takes a command while it holds no command that has not started,
so it holds at most one besides the program it runs. It starts a program in
the cycle of ``prog_go`` or later, once the held command's lookup is answered
and its previous program has ended. The flash command is loaded without
waiting for the first beat, because the flash times a program from its last
beat and the prefill keeps the beats back to back from the first one. A
program status is reported to the stripe writer in the cycle it is decoded.
The stripe writer sends ``prog_go`` and releases the beats of the stripe ahead
in the cycle after the last status reaches it, so the next program command is
on the flash channel three cycles after the last status is decoded. The lane looks up the held command's block once it has taken it,
which is normally in the array time of the current program. A program fail
sends the held command back to its lookup, which is made again once the
spare request has been answered, because a spare that replaces the current
block can also replace the held stripe's block. ``prog_go`` must come after
the cycle in which the lane took the command. ``prog_drop`` also discards a
command taken in its own cycle, and it wins over a start in that cycle.

A program fail that takes a spare needs the running stripe's beats again on
that lane. The stripe writer then withdraws the stripe dealt ahead. The lane
engine can take the first beat of the retry in the second cycle after its
``replay_req``, and from that cycle on it must see no beat of the stripe
ahead. The dealer
ends its pass, empties its line queue, window and every lane FIFO and drops the
staging reads still owed. It then deals the running stripe to the failing lane
and, after that pass, the stripe ahead again to every active lane
from its first beat. The held commands stay where they are. A program that
fails with no spare left, an erase fault or a media fault drops the stripe
ahead. ``prog_drop`` goes to every lane, the dealer is withdrawn and the
location is not taken. A lane-count change is accepted only while the stripe
writer is idle, so no stripe is held then.

The lane engine puts each beat into a two-entry queue ahead of the flash
channel and registers the same beat for the body CRC, so the CRC runs a cycle
behind the beats. It packs the trailer from the command in the cycle after the
program starts, because a retry of the running program still needs its own
trailer. The queue's ready is registered, and the channel's ``wr_ready``
drives only the queue's pointer and count, because the channel ports can be
placed far from the lane engine. The engine's ``wdata_ready`` therefore does
not depend on the channel. While the channel is ready, the queue passes one
beat a cycle. The channel status is registered at the port and
decoded in the next cycle, which adds a cycle to every program, erase and read
status.

The dealer keeps the lines it has asked for in a queue of five 256-bit lines
in flops ahead of its two-line window. A line holds its place from the read
request until the window takes it, about five cycles at one line every two,
and the spare places let reads catch up after the port was withheld. Four
places let a four-lane unit run dry in the stripe writer testbench when the
staging port is ready only 70% of the time at random, and with five no lane
queue fell below four beats there. Two-port macros do not pay for storage this
small: a 256-bit line needs eight RM_IHPSG13_2P_256x32 side by side, each of
about 0.096 mm², against about 0.1 mm² for the whole flop queue.

Read data goes into the window directly only when the queue is empty and the
second window line is free at the start of the cycle. Otherwise it enters the
queue, even when the window shifts in that cycle, so the queue's write enable
depends on registers and the read valid alone. The dealer takes a group when
the first window line is held, the second one is held or not needed, and
every lane of the pass has room. Whether a group needs the second line and
whether it ends the first one depend on its starting word and the lane count.
Both are registered with the group's position, from masks that are set when
the pass starts, and the last group is flagged a cycle ahead in the same way.
The group's pad bytes are also registered with its position, compared with the
count of bytes left when the previous group is taken, so the group's bytes
reach the lane FIFOs through the word select, the pad select and the lane
select alone. The lane FIFOs write their free slot in every cycle with room,
and the window lines are loaded whether or not a withdraw arrives in the cycle,
because a withdraw clears both window flags. The group taken thus drives only
the FIFO pointers and the pass counters, and the withdraw reaches no wide
enable. None of this adds a cycle to a pass.

Barriers
--------

The barrier tracker holds up to 16 barriers in issue order. A durable barrier
binds to the first commit sequenced after it and completes when ``prog_pos``
passes the commit's end. Because the commit is always followed by an
end-of-burst record, the stripe that holds it is closed at once and is
programmed as soon as the lanes are free. On an idle log that costs one
program time plus the pipeline. Under load it costs the program in flight plus
its own. The sequencer keeps 24 bytes at the end of the open stripe while a
durable barrier waits for its commit, so that the commit lands in the stripe
that holds the cover.

A barrier can arrive after its cover has been placed, so the sequencer also
never places a host record that would end in the last 11 bytes of a stripe or
exactly at its end, where no commit could follow it in the same stripe. The
open stripe is closed before such a record instead, unless the record would
end there from an empty stripe as well. That is the case at any lane count
for a record whose size with its 12 bytes of overhead is 0 to 11 bytes short
of a whole number of stripes, for example 4,041 to 4,052 payload bytes at one
lane and 8,105 to 8,116 at one or two lanes. The size is taken modulo the
stripe from its quotient by 4 KiB (a unit is 32 bytes short of 4 KiB, so that
quotient is at most one unit low), and the check then needs only the room of
the open stripe and of one more stripe, however many stripe ends the record
crosses. The whole units and the bytes past them do not depend on the lane
count, so they are worked out as the descriptor enters the input queue and are
queued with it. The units left over past the last whole stripe are added for
the lane count as the descriptor enters the head register. On an idle log the open stripe is also
closed before a record that does not fit in it, which the sequencer takes to
be the case whenever the stripe writer has nothing to program, unless the
record leaves no room for its commit from an empty stripe either. Such a
record needs two program times wherever it starts, and a close would add a
third. While the stripe writer is busy, the stripe is closed before a record
that does not fit when a durable barrier follows the record in the input
queue, because a cover that spills a few bytes into the next stripe holds back
the stripe before it until the cover is staged.

An abort marker that is alone in the open stripe, as when it follows the
commit of its record's barrier, would keep the log from quiescing. The
sequencer closes such a stripe with an end-of-burst record once the input
runs dry and no durable barrier waits. A marker that shares its stripe with
a host record waits for that record's commit like any other record.

The tracker compares every entry with registered copies of ``staged_pos``
and ``prog_pos`` in every cycle and completes the head from those results
only when neither the head nor any entry changed in the cycle before. The
positions only move forward, so results that lag by two cycles are safe. A
completion therefore leaves up to three cycles after the position it waits
for, and at most every other cycle. The fill of the group commit window is
summed from registers and lags by a cycle.

Two cycle rules keep a group to one commit. The tracker's ``commit_req`` is
a register computed from its table after the bindings of a ``commit_done``
pulse taken in the same cycle, and the sequencer ignores ``commit_req`` in the
cycle after it placed a commit, because the request it sees then was computed
before the tracker saw the pulse. A barrier that is still in the channel
register when a commit passes binds to the next commit, which its own request
places.

The tracker registers the stream position, the window fill and the request
in turn, so a record reaches ``commit_req`` four cycles after the sequencer
carries it out. While a durable barrier waits for its commit, the sequencer
places nothing in that time. The record after the one that fills the window
then waits two cycles longer and lands behind the commit.

With a group-commit window of 0 bytes the request is also raised from a
durable barrier taken in the same cycle, so the sequencer sees it in the cycle
after the arrival. A request that waited for the barrier to enter the table
would reach the sequencer after it has decided on the next append, which would
then land between the cover and its commit.

Protocol models
---------------

Two Murphi models, run by ``make model`` with rumur, checked these rules
before the barrier tracker was written. The message-level model
(``dv/model/rfdr_log.m``) has two lanes, three appends of one or two slots, one
durable and one lazy barrier, a three-segment ring with erase-ahead and a
checkpoint that firmware moves at any time, and a power cut at any step
followed by a scan. It checks that every record covered by an acknowledged
durable barrier is recovered, that recovered LSNs follow each other, that an
unexpected message is an error, and, in the runs without a power cut, that no
state is stuck. It leaves out record sizes, program failures, spares and the
stale and torn cases, which the simulation tests cover. The cycle-level model
(``dv/model/rfdr_commit.m``) has the sequencer's two-entry input queue, the
barrier channel register, the registered commit request and pulse, and a
two-slot barrier table. It checks issue order, that no durable barrier
completes before its commit is programmed, that a commit never binds a
barrier sequenced after it, and that every commit covers at least one
barrier.

The models found two faults of the plan. A checkpoint written at the head of
a full ring blocked the very erase the head was waiting for, and the log never
resumed, so the erase rule now exempts a checkpoint that equals the head. A
registered commit request stayed high for one cycle after its commit and
placed a second commit with nothing to cover, which the two cycle rules above
prevent. Both runs finish in a few seconds.

Space and erase
---------------

The space manager holds the head as a block and page, so a change of segment
size never moves it. The head moves on when the stripe writer takes a location
at the start of a stripe. The stripe writer pulses ``stripe_done`` in the cycle
after a stripe is released without a fail, and the space manager keeps a flag
from the placement of a generation until the first such pulse. A media fault
while the flag is set puts the head back to page 0, so HEAD reads the
generation's first block and the next mode command places its generation
there. The head is still in that block, because the stripe writer starts the
second stripe only as the first is released. The media fault that an erase
fault raises comes a cycle after that pulse at the earliest, so the head never
goes back over a stripe programmed in full. A HEAD write clears the flag.
Erase-ahead uses one erase slot per lane beside the
programs. The bad-block table is a register array per lane, compared in
parallel on every address lookup, and the highest matching entry is picked as
a one-hot select. A map request is registered and answered two cycles after
it is raised, which the lane engine waits for. The erase pointer has
comparators of its own, with a register between the compare and the pick, and
its result is used once the table and the pointer have held for two cycles.
The refusal of the erase at the pointer is registered too, so an erase starts
a cycle after anything that can change it. The idle flag is low in every
cycle from which an erase step, a conversion or a spare allocation can start
within two cycles, which covers a checkpoint write or a head move into the next
block from its own cycle, while the refusal is still registered from before
it. The register file accepts table and head writes on that flag of the
write's own cycle, and they land two cycles later. A table or head write
needs the flag in media fault too, where the log counts as quiesced, because
an erase on another lane can still fail and take a spare after the fault is
raised, and that remap records the erase pointer, which a head write moves, as
its log block. ``mode_busy`` is high
from the cycle after a mode command until the new generation is placed,
except while only a checkpoint in the generation's first segment holds it,
because that holds the log as at any segment the head enters. A mode command that meets records
staged with no generation open is held by the sequencer, which raises ``gen_request`` from a
register until ``gen_open`` rises and meanwhile drives ``mode_new`` with the command's segment
size and epoch and the lane count of the records. The space manager places that generation as
for a mode command. With an unchanged lane count the held command then completes with a
``mode_adopt`` pulse that loads the mode register, and no ``mode_set`` restarts the stripe
writer. Otherwise it is carried out as usual once the log is quiesced. Once a generation's
first stripe is taken (``gen_used``), a NEXT_LSN write above the present value is refused, and
one below it reaches the space manager as ``lsn_jump`` and ends the generation. Firmware writes
to the table and to the head are registered in the space manager and land a cycle after their
pulse, and its table read port and head output show them in that cycle. A
checkpoint write is judged in the cycle of its pulse against the head and
checkpoint of that cycle, and only the decision and the data are registered.
The checkpoint register is loaded a cycle later, and until then the checkpoint
output and the erase and mode checks take the new checkpoint from that
register, so the compare never drives the register's enable. The
spares in use are kept as
a bitmap per lane, set on an allocation and rebuilt from the entries of the
lane that firmware writes, so the spare list needs no compare of its own.
The next two unused spares are registered from the bitmap, so they are
loaded two cycles after the pulse of a firmware write. Allocation takes the
first of them, or the second right after an allocation, and the scanner gets
the bitmap itself for its probes. A lane makes no
allocation in those two cycles, because it would take a spare that the written
entry holds or miss one that it frees. A spare request that meets them is
answered up to two cycles late, which the lane engine waits for, and an erase
fail waits in the same way. An
erase fail with no spare or entry left stops the generation and puts the
stripe writer into media fault once no stripe is being programmed.

Scan
----

During a scan the staging ring is the scanner's stripe buffer. Each unit of a
stripe is written into its own 4 KiB region, in four stripe slots that fill
the ring, so the lanes read ahead while earlier stripes are checked and
merged. Once every unit's trailer has been checked the
de-striper reads the regions line by line and rebuilds the stream at 8 bytes
a cycle. The record parser checks headers and CRCs and hands records to the
replay DMA, which writes long address-sequential bursts with the write
address issued ahead of the data and at least eight bursts outstanding.

Staging read data arrives late in the cycle, so the trailer check and the
de-striper register it before any logic. The de-striper writes each returned
line byte by byte into one of two group buffers in stream order (byte j of a
group of N lines is byte j div N of lane j mod N). It sends a group a word per
cycle through a one-hot pointer over both buffers, so a word goes out through
an AND-OR select and the parser's handshake drives only the pointer, never the
enables of the buffers. The parser decodes each header a cycle ahead from its
byte window, together with its LSN order, its length and type checks and the
replay address, and starts a header step only when the window's first eight
bytes held still for a cycle. The CRC runs every payload step at eight bytes,
with zeros past the step's byte count, so its register needs no count select.
After a short last chunk the register holds the CRC followed by the missing
zero bytes, which are taken back out in the next cycle. The CRC compare is
registered after that, so the CRC step waits until two cycles after the last
payload step and until the first four bytes held still for a cycle. Together
these cost about three cycles per record. The payload step size is
registered with the remaining length, also as a thermometer. Whether the
window is short of bytes for each kind of step is registered with the byte
count, so the step decision starts from flops. The replay command and beat follow the parser state, so a step
decision drives only the valids and the window's final select. The controller
registers the check's verdict and the slot's position before it decides, and
a drain of the parser during a decision returns through the check step, so
that the registered verdict sees the drained parser state.

The scanner's parts start one cycle after the scan command is taken, from
registers. The issue unit registers the lane queues' ready flags, and any read
offered clears them for a cycle, so stripe reads go out at most every other
cycle. Whether a stripe read can go out is decided from flops. The room ahead
of the evaluated stripe and of the free slots, the stop position of a limit
and the lap count's zero test are registered from their values of the next
cycle, whether a lane holds a read is registered like the compare with its
oldest held read, and the spare that a remapped block is read from is looked
up a cycle ahead. A step of the evaluation reaches the room a cycle late, and
no stripe read goes out in the cycle after the block or a remap changes. The
evaluated slot's position, read places and unit flags reach the trailer check
and the controller through registers, and the unit flags take the updates of
their own cycle, so the check never waits on a flag that a probe has just
cleared. A read can go out one stripe beyond the free slots once the stripe in
its slot has its verdict. Its lanes hold the page in the flash until the slot
is freed, so its array time runs while the de-striper empties the slot, and
a probe never waits behind a page held for a slot whose stripe still needs
the probe. The trailer check drives the probe valids, and a flag that any
probe waits, straight from flops. The controller's jump to the next segment and the end of the scan wait
on a registered flag that the lanes are idle and the stripe pipeline is
drained, so each of them takes one cycle more than the lanes need.

The replay DMA has a splitter per client, and the write address goes to the
client that has a burst and room for its response, alternating when both
have, so a scan whose responses lag never holds back a completion write. A
burst waiting for its response keeps only its length and two flags. The
address reported with a write error follows from the end of the burst before
it, and only a command that does not start where the client's previous one
ended leaves its address in a queue of four. That address is worked out in
the cycle after the response, so a write error is reported a cycle later than
the client's response. The address, write data and response channels are
registered at the port. The flag that holds the write address back for 1,024
cycles after reset is a flop, loaded from a compare of the count against its
last value, so the address pick starts from a flop. The jump queue and the
queue of bursts waiting for a response write their free slot in every cycle,
so the command take and the address issue reach only their pointers and
counts.

Each lane's read queue writes the command into its free entry in every cycle,
so the issue unit's valid reaches only the queue's pointers and count. Each
lane takes the lane engine's read beats through a skid buffer, so the
lane engine sees a registered ready, and keeps the tag of the page being read
in registers rather than choosing it from the tag table in front of the
ready. The lane gathers eight read beats into one line and pauses its read
while that line waits for staging. A page's read status can pass its last
beats while they wait in the skid buffer, so the lane holds the status until
the last beat is out. It decodes the body CRC word of each trailer at the
line's seventh beat and reports only whether it matches the CRC of the read
status, so the slots keep one bit per unit instead of the CRC. The lanes, the trailer check and the
de-striper share the scanner's staging port round robin. The choice goes
into a request register, which drives staging straight from flops and holds
the request until staging takes it, because staging needs a stable request.
The de-striper's words pass through a skid buffer, so the parser's ready
never reaches the group buffers or their counters.

A unit that does not continue the log, or whose body CRC fails, is probed
in the two lowest spares of the lane's pool that the loaded table does not
hold and the scan has not taken, and that lie above every spare adopted for
the same block, one after the other. A probe takes the spare that it adopts,
and also each spare it reads whose unit continues the log or is lost. The
trailer check collects those marks for the stripe and hands them to the issue
unit with the verdict, so the two spares of a probe under way never change.
The scanner keeps an adoption flag, its block and a taken flag for every spare
of the pool, so the choice reaches the top of the pool, and it is made from
the table's bitmap in parallel logic and registered. A block reads from the spare of its latest adoption. The other lanes
are judged against lane 0's first read while lane 0 is probed, and judged
again from their own units if a spare moves its lane count, epoch or
generation start. Each lane is checked against both references in parallel,
and lane 0's probe state only picks one of the two results, which keeps it
off the compares. No stripe read ahead is issued from a stripe's first probe
until its verdict is taken. A cycle after a spare is adopted, every slot
already read ahead from the same block on that lane is given the spare as its
physical block and marked, and the check reads a marked unit again from the
spare before it judges the stripe. The extra page read is made only after an
unsaved remap. Where the first read does not continue and neither spare passes
its body CRC, the first spare that continues is taken, and it is read again
when the second spare has been read over it.

A clean log ends with nine reads per lane: the erased stripe, the next stripe
and page 0 of the next segment, each with both spares. When a lane's unit
reads erased and the next stripe is already issued, the issue unit queues the
six reads that a clean end takes next behind the lane's first probe, marked
as held. The lane keeps a held page in the flash, but for the first beats
that wait in its own skid buffer and the lane engine's, until
the controller's next read of that lane either equals the oldest held read,
which then counts as issued, or differs from it, which drops every held read
of the lane. A dropped page is read out and discarded, with no staging write
and no unit report. The scan therefore reads and judges the same pages as
with one read after another, and at a clean end each array time runs under
the previous page's data-out. The compare of a stripe read with the oldest
held read is registered to keep it off the stripe read's valid, so a stripe
read waits a cycle after anything that the compare depends on changes, and a
stripe read that goes to a spare block never takes a held read. The jump to
the next segment waits for lanes that are idle apart from held reads. Where the
page 0 that a jump reads holds a unit that is lost after its probes and no
generation start that continues the log, the controller jumps on to the next
segment from there, until the lap is used up. The
finish drops every held read and waits until the lanes have read them out.

The gap list is kept in a
256 x 32 two-port macro, three words an entry, with the closed flags in
flops. It is written once per gap and read once at the end. The result block
is started only once every replay write has its response, so that its status
word includes a write error answered late.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Budget
   * - four-lane media
     - 4 x 4,064 bytes every 1,966 cycles plus the stripe pipeline, about
       790 MB/s of stream, against about 620 MB/s needed for 600 MB/s of
       payload
   * - one-lane media
     - about 198 MB/s of stream, against about 175 MB/s needed
   * - host reads
     - 768 MB/s peak, 691 MB/s with 10% backpressure
   * - framer
     - 8 bytes a cycle, at most one bubble per record
   * - staging port
     - at most 75% busy while logging
   * - idle barrier
     - one program time plus under 30 cycles of pipeline. A record that
       leaves no room for its commit in its stripe, a record larger than the
       room left behind a partly filled stripe and a record larger than a
       stripe each need a second program time, so the block misses the
       target for them (``top_perf_barrier_idle`` reports them)
   * - loaded barrier
     - two program times plus about 20 cycles of stripe pipeline per
       program, less the time from staging opening to the cover's CRC being
       written
   * - scan
     - 720 MB/s of reads against about 93% of the 64-bit write channel for
       the replay

Implementation
--------------

``make synth`` synthesizes the whole block in Yosys against the slow corner
of the SG13G2 cells and SRAM macros (1.08 V, 125 °C), with the hierarchy kept
per unit for the cell counts and then flattened for timing. OpenROAD times
the netlist twice, each time after ``repair_design``: before placement, and
after a timing-driven global placement of the whole netlist (40% utilization,
macros placed with the cells) with wire parasitics estimated from the
placement. The clock
is ideal at both points and only data pins are timed, because the resets are
not buffered before clock tree synthesis. Either point with negative setup
slack fails the target. The worst paths are listed per unit in
``paths_by_unit.txt`` of each point.

ABC maps each unit with the delay target of the clock period and buffers the
nets that its gates drive to at most 8 loads, the default fanout limit of the
cell library. Its own default of 10 left ``sg13g2_buf_1`` cells with 10
loads, which ``repair_design`` did not split after placement. Nets driven by
flops and ports are buffered by ``repair_design``.

After the placement, ``repair_design`` runs a second time on parasitics
estimated again if the first pass leaves any slew, load or fanout violation.
The first pass sizes its new buffers against wires estimated before those
buffers existed. With one pass, ``make synth`` left 188 slew violations in
the whole block, on long fanout chains and on the staging and fetch DMA macro
inputs. The summary gives the count left after both passes and, apart, the
count after the first.

Before the placement, every load of a constant is given its own tie cell and
the ports are buffered, as the layout flow does in its floorplan and
placement steps. Synthesis leaves one tie cell for all constants of the
block (the unused reset pins of the flops without reset, the macros' delay
and mask pins, and constants at unit ports), and a single net of that size
has a slew of hundreds of nanoseconds, which the timer carries through every
gate with a tied input. The slew, load and fanout violations left by
``repair_design`` are counted on the nets that carry timing. Violations on
nets driven by a tie cell are counted apart, because those nets are
constant. Every line of the timer's design rule report must be read, and
every violation the timer counts must be listed with its net and driver
(``rules_by_unit.txt``), or the run fails. After the placed figures are
taken, ``repair_timing`` sizes and buffers for setup, as the layout flow does
after clock tree synthesis, and its worst and total slack are reported for
reference. What fails after it is logic depth or distance, and what it
repairs is wire that ``repair_design`` alone leaves to weak drivers. The target is checked on the slack after
``repair_design``.

The clock is 10.417 ns (96 MHz). Every input and output carries a maximum
delay of 3.125 ns and a minimum delay of 0.5 ns (inputs) or 0 ns (outputs),
as set in ``syn/rfdr.sdc``. The delays are referred to the clock as it
arrives at one of the unit's own registers (the first by name), not at the
clock port, because the logic on the other side of a port is clocked by the
same balanced tree. Before clock tree synthesis that pin has no latency, so
the figures of ``make synth`` are as with an ideal clock. After it, an ideal
launch at the port would turn every input into a hold path as long as the
whole tree and shorten every output's setup by the same amount. The error
left is the unit's own skew around the reference register, and the layout
report gives that register's latency beside the tree's earliest and latest
arrival. The only timing exception is ``rst_ni`` at the block's top, which
drives ``rfdr_reset_sync`` alone and is false from the port. A unit laid out
on its own receives the synchronized reset at its ``rst_ni`` port, which keeps
its input delay, so the release of its reset is timed for recovery and removal
at every reset pin. ``make synth`` times the release after placement and
``repair_design``, when the reset net is buffered, and not before.

``make pnr`` takes the units through the stock OpenROAD flow on SG13G2 with
its SRAM macros, one unit at a time and each at its full configuration, from
one configuration (``syn/pnr/config.mk``) and the same SDC. The whole block
is about four times larger than one layout run can take, and reduced sizes
would shrink exactly the tables and buffers whose timing matters, so the
units are laid out instead. The scanner is laid out as its four parts
(``rfdr_scan_ctrl``, ``rfdr_scan_destripe``, ``rfdr_scan_parse`` and
``rfdr_scan_report``), because it is over 40,000 cells on its own. Paths
between units and the scanner's own glue logic are timed only by
``make synth``. Each run must end with every net routed, no router DRC
violation, and no negative setup, hold, recovery or removal slack at the slow
and fast corners.
The macros' supply pins (``VDD!``, ``VDDARRAY!`` and ``VSS!`` on Metal4) are
joined to the core grid by Metal5 stripes.

The core is sized for 30% utilization, macros included, at a placement
density of 0.6. Hold is repaired after clock tree synthesis and again after
global routing, with a margin of 0.2 ns at every register and 0.9 ns at the
SRAM macros' inputs. The macros are clocked through their own balancing
buffers, and the register tree came out faster than estimated before routing:
the fetch DMA lost 0.31 ns of hold slack into a macro this way and the staging
unit 0.59 ns into its macros' data pins. The extra 0.7 ns is therefore set as
a hold uncertainty on the macros' clock pins (``syn/pnr/hold.tcl``) and
removed again before the sign-off figures are taken, so that those are at the
SDC alone. A margin of 0.25 ns or more at every register needs more hold
buffers than the resizer allows (a fifth of the instances) on most units.

``syn/pnr/signoff.tcl`` takes the figures from the routed design with
extracted parasitics: worst setup and hold slack at each corner, the worst
recovery and removal slack of the reset release on its own, cells and
their area (fill, decap, tap and antenna cells apart), macros, and routed and
unrouted signal nets, and the clock latency of the register the ports are
timed against beside the tree's earliest and latest arrival.
``syn/pnr/check_pnr.py`` adds the router's violation
count and the flow's wall time, and fails the unit on any negative slack
(recovery and removal included),
unrouted net or violation.

The two-port 256x32 macro is 703 um wide, which is more than the side of the
square core that 30% gives ``rfdr_scan_report``, so that unit is placed in a
core sized for 20%. In ``rfdr_scan_report`` and ``rfdr_staging`` the macros
line the edges of the core, and the pin placer put hundreds of ports in the
narrow channel between a macro and the core edge, which global routing could
not clear (an overflow of 2,969 in the report unit). The macros of these two
units are therefore placed by hand (``syn/pnr/macros.tcl``) at the sites the
macro placer had chosen, and their ports are kept off the edges the macros
line.

With the ports constrained against the ideal clock, ``rfdr_staging``, whose
2.7 mm core gives its registers about 1.9 ns of clock tree, missed hold on its
request inputs by up to 1.28 ns and needed more hold buffers than the resizer
allows. The reference register above replaced that constraint.

The results of the units' runs are given in the README, with the revision
each was run on.
