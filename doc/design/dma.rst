DMA context engine
==================

ysr_dma runs the three descriptor programs of every context, writes compound frames, power Doppler and
velocity images and filtered ensembles to host memory, reads frames back as tiles for the SVD engine, writes
and reads the save area of a preempted Jacobi job, and is the block's only AXI4 master. Every unit inside it
serves all contexts, and all per-context state sits in small tables indexed by context, so a context that
dies or stalls holds nothing that another context needs.
The behaviour seen at the ports is given in the interface chapter on descriptor programs and host memory.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - job
   * - ysr_dma
     - frame size and save area page per context, dead state, header kill and kill reporting, response routing
       by traffic class, busy
   * - ysr_dma_program
     - block fetch, prefetch, head buffer, end of program, wake and CommandPtr readback of the 24 programs
   * - ysr_dma_frame
     - frame intake, stream hold limit, ring buffer fill, completion, frame table, frame events, ring releases
   * - ysr_dma_image
     - image intake, stream hold limit, one image per buffer, velocity placement, completion, abort
   * - ysr_dma_filtered
     - filtered block intake, stream hold limit, buffer fill by blocks, job end, drops, completion, abort
   * - ysr_dma_records
     - per-context record queues of the frame, image and filtered paths, response counts, completion arbiter
   * - ysr_dma_intake
     - intake states, stream hold limit, cut and abort of one write stream, around its burst packer, used by
       the frame, image, filtered and save paths
   * - ysr_dma_save
     - save intake, per-burst hold count and credit pacing, save_issued, save_cut and save_done
   * - ysr_dma_burst
     - packs a beat stream into 256-byte write bursts on one or two page runs
   * - ysr_dma_status
     - per-context status word queues, narrow status writes, interrupt causes after the write response
   * - ysr_dma_tile
     - frame table lookup, restore addresses, per-context issue slots, read data by ID, flushed completions,
       gap tracking
   * - ysr_dma_axi
     - outstanding limits, W ordering, R and B registers, around one request select per channel
   * - ysr_dma_select
     - round-robin choice of a context with room, then of a source of that context, window stage
   * - ysr_dma_window
     - two-stage range check of one request against its context's window
   * - ysr_dma_pkg
     - request, response, buffer and status types shared by these modules

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - port
     - dir
     - type
     - use
   * - clk, rst_n
     - in
     - logic
     - rst_n is active low and asynchronous
   * - m_axi_req, m_axi_rsp
     - out, in
     - axi_req_t, axi_rsp_t (type parameters)
     - AXI4 master
   * - frame_valid, frame_ready, frame_beat
     - in, out, in
     - frame_beat_t
     - compound frames, one context per frame, last on the final beat. A frame with drop set is discarded
       and counts as a dropped frame for drop-before and gap-before, without a release or a count.
   * - image_valid, image_ready, image_beat
     - in, out, in
     - image_beat_t
     - power Doppler images, 16 pixels per beat, then the velocity image and the cutoff record when the
       start announced them, last on the final beat
   * - image_start_valid, image_start_ctx, image_start_velocity
     - in
     - logic, ctx_t, logic
     - one-cycle pulse before the job's projection tile reads. It clears the context's gap tracking and sets
       whether the image carries a velocity image (beats with velocity set).
   * - image_start_record, image_start_record_beats
     - in
     - logic, [RecordBeatsW-1:0]
     - with the start pulse, whether the image ends with a cutoff record (beats with record set) and its
       length in beats, a nonzero multiple of four
   * - image_abort_valid, image_abort_ctx
     - in
     - logic, ctx_t
     - one-cycle pulse that ends the context's open image. No further beat of that image may follow.
   * - filt_valid, filt_ready, filt_beat
     - in, out, in
     - filt_beat_t
     - filtered ensemble, N x 4 beats per block, block_last on a block's final beat, last on the job's
   * - filt_start_valid, filt_start_ctx, filt_start_frames
     - in
     - logic, ctx_t, [FrameCountW-1:0]
     - one-cycle pulse before a job's first filtered beat, with N
   * - filt_abort_valid, filt_abort_ctx
     - in
     - logic, ctx_t
     - one-cycle pulse that ends the context's filtered ensemble. No further beat of it may follow.
   * - save_start_valid, save_start_ctx
     - in
     - logic, ctx_t
     - one-cycle pulse before the first beat of a save
   * - save_valid, save_ready, save_beat
     - in, out, in
     - save_beat_t
     - save image of a preempted job, whole bursts, last on the final beat
   * - save_abort_valid, save_abort_ctx
     - in
     - logic, ctx_t
     - one-cycle pulse that ends the context's save. No further beat of it may follow.
   * - save_issued_valid, save_issued_ctx
     - out
     - logic, ctx_t
     - one-cycle pulse when the last burst of a save has been accepted on AW
   * - save_cut_valid, save_cut_ctx
     - out
     - logic, ctx_t
     - one-cycle pulse when a save is cut by the hold limit
   * - save_done_valid, save_done_ctx
     - out
     - logic, ctx_t
     - one-cycle pulse when every write of an issued save has been answered with OKAY
   * - header_kill_valid, header_kill_ctx
     - in
     - logic, ctx_t
     - one-cycle pulse that kills the context with EvtSaveHeader
   * - tile_req_valid, tile_req_ready, tile_req
     - in, out, in
     - tile_req_t
     - one 256-byte read at frame_table[ctx][ring_index] + 256 * tile, or with restore set at
       SAVE_BASE + 256 (tile x max_frames + row)
   * - tile_rsp_valid, tile_rsp
     - out
     - tile_rsp_t
     - four beats per read (beat 0 to 3), or one flushed response with beat 3. Never stalled.
   * - frame_event_valid, frame_event
     - out
     - frame_event_t
     - one-cycle pulse per written frame, never held
   * - ring_release_valid, ring_release
     - out
     - ring_release_t
     - one-cycle pulse, count frames returned to the firing scheduler
   * - kill_valid, kill_ctx, kill_event
     - out
     - logic, ctx_t, event_e
     - one-cycle pulse per kill, to the registers and the SVD scheduler
   * - run, dead, run_set, wake
     - in
     - [Contexts-1:0]
     - context control from the registers, run_set and wake are pulses
   * - ring_cmdptr, image_cmdptr, filter_cmdptr
     - in
     - [31:0] per context
     - program starts
   * - window_base, window_limit
     - in
     - [31:0] per context
     - address window
   * - save_base
     - in
     - [31:0] per context
     - SAVE_BASE, registered at the port
   * - read_limit, write_limit
     - in
     - [4:0] per context
     - BUS_LIMITS fields
   * - ring_frames
     - in
     - [RingCountW-1:0] per context
     - RING_FRAMES
   * - grid_cols, grid_rows
     - in
     - [GridDimW-1:0] per context
     - grid size, for the frame and image size
   * - frames_written, frames_dropped, images_written, images_dropped, velocities_skipped, blocks_written,
       blocks_dropped
     - out
     - [Contexts-1:0]
     - counter increment pulses, at most one per context and cycle
   * - irq_image_done, irq_frame_dropped, irq_image_dropped, irq_filter_done, irq_block_dropped,
       irq_velocity_skipped, irq_record_skipped
     - out
     - [Contexts-1:0]
     - interrupt cause pulses. irq_record_skipped also serves as the RECORDS_SKIPPED increment.
   * - busy
     - out
     - [Contexts-1:0]
     - the context holds work or an outstanding transaction
   * - ring_cmdptr_rb, image_cmdptr_rb, filter_cmdptr_rb
     - out
     - [31:0] per context
     - CommandPtr readback

Per-context inputs are unpacked arrays [Contexts]. Every ready and valid output is low while rst_n is low.
The pulses of frames_written, frames_dropped, images_dropped, blocks_written and blocks_dropped and the
three dropped causes leave from registers, one cycle after the completion or decision that raises them.
velocities_skipped, its cause and irq_record_skipped pulse with images_written, at the status write
response. A block is
decided as dropped when its first beat reaches the intake, or when it is cut, and the intake holds one block
at a time, so blocks_dropped never needs more than one pulse per cycle. Each later block of a dropped job is
counted as it passes.

Programs
--------

Each of the 24 programs keeps a slot for one block, a head register that holds its current buffer, the branch
word of the slot's block, its last block's final descriptor address, a wake flag and a re-read state. Program
p of context c and kind k (ring 0, image 1, filtered 2) is number 3c + k, and a small table gives the context
and kind of an arbiter index. Descriptors of the slot are kept in four prefetch banks (ysr_ram_1r1w, 48 words
of 42 bits each), one descriptor per bank and row, so that a 512-bit read beat writes its four descriptors in
one cycle. A round-robin arbiter over the programs grants descriptor reads, with at most one read in flight
per context, and a second arbiter loads the next descriptor of a ready slot into an empty head. The fetch
requests see run through a register, and the grant is checked against the run port, so a fetch starts one
cycle after run rises and never once it has fallen. Loading the
last descriptor of a block frees the slot, and a nonzero branch starts the prefetch of the next block into it
at once. A zero branch marks the block as the last one. A set wake flag then starts a one-beat re-read of the
branch word, and the flag is cleared when that read is granted, so a wake that arrives during the read is
kept.

The programs' busy covers a descriptor read from its grant to its last beat, a ready slot that waits for the
load arbiter with its head empty, and the head load. The wait is kept in a register per program that is set by
the events that raise the load request (the last beat of a block read, a head pop or a malformed descriptor in
front of a ready slot) and cleared by the load grant. It follows the request without decoding the slot, and
busy has no idle cycle between a read and its load. A block read that is answered after run has fallen is still
loaded into the head, because a frame that waits for the fetch is written or dropped as that block decides.

A block fetch is split in stage A, which computes the aligned beat address, the beat count and the 4 KB
split, and stage B, which presents one or two bursts to the arbiter. Stage B is one issue slot per context,
offered as its own read source, so a fetch that waits for its context's read limit, such as the second
burst of a split block at a limit of 1, never holds the fetches of other contexts. Because each context has
at most one fetch in flight, stage A always finds its context's slot free. The read data passes one register stage
before it is written into the banks. Descriptor checks are made on the way into the banks and raised when
the descriptor is loaded into the head.

Frame and image paths
---------------------

The frame, image and filtered paths share ysr_dma_intake, which holds the intake states (idle, decide, write,
drain, discard), the current context, the hold counter, the cut and abort handling and the burst packer. Each
path forms its own decision in the decide stage from the intake's state and context and keeps its own records,
buffer state and per-object registers. The frame path has no abort, and its intake is built without one
(HasAbort = 0). An abort in the drain state marks the object as abandoned only where the path says that the
drained object can still be aborted, which is true for a filtered block that is not its job's last.

The frame intake decides a frame on the cycle after its first beat appears, from the context's head buffer,
its fill offset and the frame size. A written frame gets a record (ring index, address, gap-before, status
due, descriptor address, drop-before) in a four-entry queue of its context. The burst packer gathers four
beats, requests a 256-byte burst and counts the bursts of the frame, and the record is closed with that count
at the frame's last beat. A partial burst that the packer flushes at an abort, a cut or a kill leaves as a
discard, so every data burst on the bus has four beats and the partial burst counts as answered. After the
last beat the intake stays in a drain state until every burst of the frame has left the packer, so the packer
never holds bursts of two frames and a burst waiting for its context's write limit never stands in front of
another context's data. Only then is the head buffer retired when the frame was its last, and the next frame
is decided. The frame path has no abort. A frame leaves the
write state with bursts still queued only when it is cut or its context is dead, and those bursts pass the
write select without waiting for a write slot, as discards or as requests of a dead context.

Write responses of the frame class are counted per context. A record completes when it is closed and its
context has counted as many responses as its bursts, and a round-robin arbiter completes one record per
cycle. The check that the head record is answered is registered, so a record completes one cycle after the
response that answers it, and the check is ignored for a cycle after a completion or a close of the same
context. Bursts that leave as discards are counted one cycle after they pass the write select, and the ring
release of a completed cut frame follows one cycle after its completion. Completion writes the frame table, loads the frame event and, for the last frame of a buffer, the
status request. A context completes only while its status queue has room for two more words, which covers a
word already waiting at either path, so the completion registers never wait on a full queue. The frame table
is one ysr_ram_1r1w of Contexts x RING_FRAMES words of 25 bits (8 x 512 at full size, 102 kbit), written at
completion and read by the tile path. The record queues of both paths are one module, ysr_dma_records, with
the record type as a parameter and a few flag bits that are set after the start (gap and aborted for images,
cut for frames).

The image path has the same intake, drain state and packer with a two-entry record queue per context. The
head buffer is retired when the image has drained, so an aborted or cut image leaves it in place. An image
aborted in the write state is flagged as aborted in its record and goes to the drain state marked as
abandoned, so that its flushed and queued bursts wait there on its own context's account and the next image,
of any context, is decided only once they have left or been cut. An abandoned image retires no buffer, and
its cut is not counted as a dropped image and sets no drop-before. As with frames, image_ready in the decide
stage depends only on the dead state, so a dropped or undersized image is taken from the cycle after its
decision. The filtered path takes a dropped block the same way. The packers'
page registers follow their open ports while no object is open, so that the decision opens an object
without loading its address.

The image start pulse stores whether the context's next image carries velocity. The decide stage then
compares the buffer with frame_bytes + velocity_bytes (velocity_bytes in 256-byte units is
(frame_tiles + 1) / 2) and chooses both images or the power image alone. The packer keeps two page
counters, the power image's from the buffer start and the velocity image's from frame_bytes, and each burst
takes the counter of its beats' kind, which changes only at four-beat bounds. In a power-only buffer the
intake takes velocity beats at full rate without passing them to the packer. When the image's last beat is
such a beat, the intake closes the packer through its flush, which finds no partial burst. The record carries
the skip, which sets status bit 27 and, with the status write response, pulses velocities_skipped.

The start pulse also stores whether the image ends with a cutoff record and the record's length in pages. A
register per context holds the end of the record in the buffer (frame_tiles, the velocity pages when the image
carries velocity, and the record pages), summed a cycle after the start from registers, so that the decide
stage only compares it with the buffer. Record beats follow every power and velocity beat, and take the
velocity counter when the velocity image is written and the power counter when the image has none. Either
counter then stands at the record's first page. A buffer that holds the images but not the record, or a
power-only buffer, writes the images alone, takes the record beats at full rate without passing them to the
packer, and flags the record skip, which sets status bit 28 and pulses irq_record_skipped with the status
write response. An image without a record (image_start_record low) sees none of this.

Filtered path
-------------

ysr_dma_filtered has the intake states, drain, packer and hold counter of the image path and a four-entry
record queue per context. The start pulse loads the context's block size N (in 256-byte units) and clears
its dropping flag. Each block is decided at its first beat. A block of a dropping job, or one that finds no
head buffer with the program ended or run clear, is dropped and sets the flag. A block that fits in the rest
of the head buffer is written at the head's page plus the fill offset. Otherwise the decide stage retires the
head buffer by pushing a status record and popping the head, and decides again once the next head is
loaded, so a buffer that cannot hold one block is retired with a fill of zero.

The record queue holds two kinds of records in order. A block record counts the block's bursts and, once
they are answered, pulses blocks_written. A status record carries the status word of a retired buffer and
has no bursts, so it completes after every block before it. A block is decided only while two record places
are free, so the status that ends its job always finds one. The end of a job (the beat with last, seen in
the write, drain or discard state) marks the context's buffer as due when the job has used it, and a small
arbiter pushes the status record of one due context per cycle in which the intake pushes nothing. A cut
block restores the fill offset, sets the dropping flag and is flagged in its record, which then completes
without a count. An abort clears the fill offset and the dropping flag and leaves the head in place. An
abort that arrives while the last block of the context's previous job drains belongs to the next job, which
has placed nothing yet. It clears only the dropping flag and leaves that block and the previous job's buffer
alone, so the drain still marks the job's end and the buffer is retired with its status word.

A block aborted in the write state is flagged in its record and goes to the drain state marked as
abandoned, and a block of an unfinished job aborted in the drain state is marked the same way. Its flushed and queued bursts
leave as the context's write limit allows, and the drain counts against the hold limit as for any block, so
they never hold the decision of another context's block. A cut of an abandoned block only turns its bursts
into discards. It restores no fill offset, sets no dropping flag and is not counted as dropped, because the
abort has already reset the job state and the next job of the context may have started. A cut that falls in
the cycle of the abort itself is counted as dropped and sets drop-before, and the abort still clears the
fill offset and the flag.

Status words of the filtered path have the filtered kind, so their write response raises filter-done instead
of image-done.

Save path
---------

ysr_dma_save runs the save stream through its own ysr_dma_intake, built with HasAbort and BurstHold set. A
save has no program and no record queue. Its first beat is written at the context's save area page, which
ysr_dma registers from save_base, as soon as the packer has drained the previous save, and a beat of a dead
context is taken and discarded. The packer counts the bursts up to save_last and reports them at the close.

One open save is tracked from save_start_valid: its context, its burst count once closed, and the number of
its bursts accepted on AW, taken from ysr_dma_axi. save_issued pulses when the closed count has been
accepted. A cut, an abort of the open context or a kill ends the open save without a pulse. Per context,
AW acceptances and write responses of the save class are counted, and an error response is remembered until
the next start. A context whose save was issued pulses save_done once its count is back to zero with no
error, and one context is chosen per cycle if two are ready. The three pulses leave from registers and are
masked by the dead state of their context, so a kill in the cycle of a cut, an issue or a last response
wins.

save_abort in the write state or in the drain turns the packer's queued bursts and its partial burst into
discards, as a cut does, and the intake then drains them on the context's account. Bursts already in the
window stage or on AW complete. An abort after save_issued finds no open save and is ignored.

Stream hold limit
-----------------

Each intake counts the cycles in which its current frame or image holds the stream on its own context's
account. In the decide stage these are the cycles in which it waits for a head buffer or record room. In the
write and drain states they are the cycles in which a beat is offered and refused, or the drain is unfinished,
while the context is at its write limit, so cycles lost to arbitration are not counted. A refused beat counts
only while a burst of the object waits in the packer to be issued, so the cycles in which the packer is full
of beats of issued bursts that wait for the W channel are not counted. When the count reaches StreamHoldMax (256), a frame still in the decide stage is
dropped as if its program had ended. A frame in the write or drain state is cut. The packer flushes its
partial burst, and every queued burst of the frame leaves as a discard, which passes the arbiter without a
write slot, is dropped after the window stage and counts as an answered burst for its record. The rest of the
frame is taken at full rate and discarded. The intake restores the context's ring index and fill offset to
their values before the frame and sets gap-before and drop-before. The cut record completes in order once its
issued bursts are answered, writes no frame table entry, event or status, and returns its ring frame. Bursts
issued before the cut still write their data, which the next frame overwrites.

A cut image is flagged as aborted in its record, so it writes no status and its buffer stays current. It
is counted as a dropped image.

The save intake (BurstHold) keeps a count per queued burst instead of one per object. A burst's count starts
when its last beat enters the packer's request queue, rises in every cycle in which the head request is not
a discard and its context is at its write limit, and ends when the burst leaves the queue, where the second
count becomes the head's. The head's count is the larger, so only it is compared with StreamHoldMax. The
intake stops taking beats in the cycle after the head request was found waiting at the limit (credit
pacing), which keeps a second burst from starting its count behind the first. This pause is registered,
because save_ready must come from registers, so one more beat can be taken. When the head's count reaches
256 the save is cut in the next cycle. The intake refuses the beat of that cycle, turns the queued bursts
into discards, takes the rest of the save at full rate in the discard state and pulses save_cut.

Status writes and interrupts
----------------------------

Status requests of the three paths enter a four-entry queue of their context, one per cycle. The frame and
image paths alternate, and a filtered word that was passed over goes first in the next cycle. A frame or
image completion needs room for two more words beside those waiting at the paths, and a filtered completion
for three, so all three can load a word for one context in the same cycle. Each queue is offered as its own write source, so a status word waiting for its context's write
limit holds only that context's queue. A status write is issued with AWSIZE 2 and its strobe on the word's
four bytes, and its data enters one shared queue in issue order, one cycle after the issue. The head word of
every context is registered in every cycle beside the one-hot pop, so the beat and its lane are formed in
that cycle from registers alone and never from the write grant. A word held for that cycle counts as queued
when the next issue checks the queue for room. Issued status writes are remembered per context in a
four-entry queue, entered in the same cycle as the data, and the write response pops it and raises
image-done and IMAGES_WRITTEN. The limit of four issued words per context is checked against a count that
rises at the grant and falls at the response, because the response record of a grant is entered a cycle
later.

A status word keeps its context busy in the completion register of its path from the cycle it leaves the
record queue, then in the status queue, in the cycle after its issue and in the response record until its
write response. Frame events, ring releases, tile responses and save pulses keep their context busy for the
cycle in which they stand on the output registers.

Tiles
-----

A tile request reads the frame table in its first cycle, forms the burst address in the second, and is
offered to the read arbiter in the third from an issue slot of its context. Each context has one slot, which
is offered as its own read source, so a context at its read limit holds only its own slot. The request port
takes a request of a live context only while that context has neither a slot nor a lookup in use, so the
lookup stage never waits. A request of a dead context is taken whenever the lookup stage frees and is
flushed from there.

An issued read pushes its tag and row into a 16-entry queue of its context. Read data of the tile class is
matched to the head of its context's queue, with a beat counter per context, and a last beat pops the queue. Because responses of one ID return in order and each context has
its own queue, interleaved read data of different contexts needs no reordering. The response register adds
one cycle, so a beat reaches tile_rsp two cycles after it arrives on the bus.

A request with restore set skips the frame table. The first cycle registers the context's save area page,
and the second adds (tile << log2 max_frames) | row to it, so the offset needs no multiplier. A restore
read leaves the gap tracking alone. The issue slot offers it with the restore class, and its tag entry keeps
the class, so that an assertion checks read data against the class of the head read. The SVD engine never
has tile and restore reads of one context outstanding together, because their responses could pass each
other.

On a kill the context's queue is emptied at one flushed response per cycle, then its slot and its request in
the lookup stage. While a flush is waiting the read data channel is held (rready low), so
only a beat already registered can delay the flush, and the bound of the interface chapter follows.

Bus interface
-------------

The read sources are one descriptor slot and one tile slot per context. The write sources are one status queue
per context, the frame packer, the image packer, the filtered packer and the save packer. Each presents one
request with its context. A request is eligible when its context is below its outstanding limit, is dead, or
the request is a discard. One ysr_dma_select per channel holds an eight-way round-robin arbiter that picks a
context, and the source of every context is chosen beside it, so the grant only selects one choice. On the
read side the lowest eligible source of a context wins. On the write side each context remembers the source it
last sent, and the first eligible source after it wins, so the status words and the four streams of one
context take turns by request, and a filtered stream that offers a burst in every cycle leaves every other
burst to the frame stream. The winner goes through the window stage and is then issued, or dropped if it
violates the window, is a discard or its context is dead. A dropped write still takes its place in the W order
queue, which then drains the source's beats without sending them. Outstanding counts rise at the grant and
fall at the drop or the response, discards excepted, so the limit is exact and covers the requests inside the
window stage. The window stage registers the request and its context's window, then forms the end address and
compares both ends in its second cycle. AR, AW and W leave from registers, and R and B are registered on
entry.

Kill and dead state
-------------------

The top collects kill requests from the window checks, error responses, program checks and the header kill
of the SVD engine, which is registered at the port. The window and error codes follow the traffic class
(EvtSaveWindow and EvtSaveWrite for the save class, EvtRestoreWindow and EvtRestoreRead for the restore
class), and a header kill carries EvtSaveHeader with the lowest priority. The first one of a live context
sets its dead state in the next cycle and queues one kill report. The same cycle's rising
edge of dead is the kill pulse that every unit uses to drop its records, flush its queues and switch its
intake to discard. Dead also follows the registers' dead bit, so a kill raised elsewhere in the block stops
this engine the same way. Run set clears the engine's own kill once the registers' dead bit is clear.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - path
     - cycles, without contention
   * - tile request accepted to AR valid, bus idle
     - 5
   * - R beat on the bus to tile_rsp_valid
     - 2
   * - last write response of a frame to frame_event_valid
     - 4
   * - frame or image first beat to first beat accepted
     - 2
   * - last save burst accepted on AW to save_issued_valid
     - 2
   * - last save write response on the bus to save_done_valid
     - 3

Assertions
----------

Each module ends with its assertions. They cover request stability on AR, AW, W and the internal request
ports, no burst across 4 KB, outstanding counts within their limits, record and queue bounds, one descriptor
read per context, read data only for an outstanding tile read, flushed completions only for dead contexts,
ring indices within the ring, one context per frame, image and filtered block, no burst of another object
queued behind a cut, fetch and lookup stages that never wait for a live context, one status and one tile issue
per cycle, every filtered block inside its buffer, a buffer retired only while it is current and a job end
only for a used buffer, a job end that survives an abort of the next job, one decision per object in the
shared intake, hold charges only while a burst waits, a cutoff record inside its buffer and never without
its velocity image, one filtered record per cycle, save beats only after a start, no more save bursts on AW
than the save holds, read data of the class of its head read, and the block's handshakes low in reset.

The formal proofs of the unit (formal/dma*.sby) check the window, the 4 KB rule and the outstanding limits on
every AXI request at the ports, the filtered, save and restore classes included. Cover statements show that
a filtered burst, a save burst and a restore read reach the bus within the depth of the bounded proof. The
image hold proof admits images that end with a cutoff record, and its cover run reaches a record beat
written and one skipped.

Verification
------------

The unit testbench is dv/dma (cocotb with pyuvm on Verilator, run by ``python3 dv/run.py dma``), with the
tests of the filtered stream and the velocity image in a second test module. Host memory
is a cocotbext-axi AxiRamWrite for the write channels with random backpressure and injected write errors,
and a read responder of the testbench that interleaves bursts of different IDs at random with random
latency and injected read errors on chosen address ranges. The isolation tests replace the AxiRamWrite with a
write responder of the testbench that answers each ID on its own, so that slow responses on one context's
window do not delay another's, and both responders take a latency per address range. A bus monitor checks every request against its
window and the 4 KB rule, counts outstanding requests per context, checks the handshakes in reset, and pairs
write responses with their requests. Expected values come from a model of the descriptor programs written
from the interface description (dv/dma/dma_model.py). Every test starts from a random initial state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - checks
   * - test_buffer_fill
     - frames across buffers and blocks, statuses, irq, end of program, drops, releases, status after data
   * - test_end_and_wake
     - ended program drops, appended block found after wake, drop-before and gap-before, readback
   * - test_wake_stale_ring, test_wake_stale_image
     - wake after a stale prefetch, for each program
   * - test_wake_both_programs
     - one wake serves a waiting ring program and an image program holding a stale block
   * - test_window_violations
     - EvtWindow on descriptor, frame, image and tile requests, nothing outside the window is issued
   * - test_bus_error_read
     - EvtDescriptorRead, EvtDataRead in mid-burst, flushed completions, readback of the failed block
   * - test_bus_error_write
     - EvtDataWrite in mid-burst, discard at full rate, releases, EvtStatusWrite
   * - test_kill_flush_bound
     - 20 tile reads in flight flushed within 20 cycles of the kill output, later requests within 3 cycles
   * - test_kill_two_contexts
     - two contexts killed a cycle apart, all 18 tile reads flushed within 38 cycles of the first kill output
   * - test_outstanding_limits
     - BUS_LIMITS reads and writes per context
   * - test_frame_table_and_tiles
     - frame events, frame table and tile data bit-exact, two contexts with interleaved read data
   * - test_gap_flag
     - N = 8, H = 4, each ensemble filtered once written. A drop after frame 9 flags ensembles 1 and 2 and
       not 0 or 3. A drop before frame 8 flags ensemble 1 only, because frame 8 is the first of ensemble 2.
   * - test_image_program
     - one image per buffer, undersized buffer, ended program, residue, counters, image readback
   * - test_run_clear_mid_frame
     - run cleared during a frame, busy falls, readback
   * - test_reset_mid_traffic
     - reset with a frame, tile reads and bus responses in flight, a frame in the first cycle after reset,
       then frames and tile reads as normal
   * - test_program_error
     - a buffer that does not hold whole frames
   * - test_image_abort
     - an aborted image writes no status and leaves its buffer to the next image
   * - test_flagged_frame
     - a frame with drop set is discarded and recorded as drop-before
   * - test_round_robin
     - descriptor reads of eight starting contexts, write bursts of two busy contexts alternate
   * - test_random_traffic
     - three contexts with frames, images and tile reads at once, checked against the model
   * - test_slow_context_beside_fast
     - a context with a write limit of 1, descriptor reads of 600 to 800 cycles and write responses of 10 to
       150 cycles beside three fast contexts. The fast frames keep their solo pace, each slow frame holds
       the stream at most the hold limit beyond that pace, and only a frame that reached the limit is
       dropped. Written frames, ring indices and statuses follow the model.
   * - test_tile_reads_beside_read_limit
     - eight fast tile reads take no longer than alone while a context at a read limit of 1 waits 600
       cycles for a response with a second read queued
   * - test_slow_images_beside_fast
     - images of a context with a write limit of 1 and write responses of 10 to 150 cycles hold the image
       stream at most the hold limit, only an image that reached the limit is dropped, and the images of a
       fast context are all written. Responses of 300 to 400 cycles then cut the next slow image, and
       responses of at most 40 cycles let the image after it into the buffer that the cut left current.
   * - test_slow_w_channel_frame_image
     - a frame and an image of a context at a write limit of 2, refused for longer than the hold limit by a W
       channel that takes one beat in 200 cycles, are both written
   * - test_image_abort_beside_fast
     - an image of a context at a write limit of 1 with write responses of 300 to 400 cycles is aborted with
       bursts queued. The next image of a fast context is held at most the hold limit beyond its pace and is
       written, the aborted image writes no status and is not counted, and the slow context's next image
       takes the same buffer.
   * - test_busy_over_held_descriptor_read
     - the first block read of a ring, an image and a filtered program held for 300 cycles past a run clear:
       busy stays set through the read and the head load, then falls once, and the readback is the block
   * - test_busy_over_retire_and_prefetch
     - a frame across a run clear retires the last buffer of a block whose branch was prefetched: busy stays
       set through the frame, its status word and the next head load, then falls once
   * - test_abandoned_velocity_bursts
     - velocity images on an 8x24 grid abandoned after each of the three tiles: only four-beat bursts, at the
       model's pages with the beats sent, the two velocity beats of a partial burst not written, no status,
       then a complete image in the same buffer
   * - test_slow_status_beside_fast
     - status words of a slow context wait behind its own bursts while three fast contexts, which retire
       a buffer with every frame, keep their solo pace
   * - test_descriptor_fetch_beside_slow
     - a context at a read limit of 1 whose blocks straddle a 4 KB line and answer after 600 to 800 cycles,
       beside two contexts that fetch a block for every frame and keep their solo pace
   * - test_filtered_buffer_fill
     - blocks across buffers of two descriptor blocks, a buffer too small for one block retired empty, every
       job in a new buffer, a job that finds the program ended, statuses in order and after data, frames of
       the same context beside
   * - test_filtered_end_and_wake
     - a job's blocks dropped from the program's end, a wake after a dropped block taking effect at the next
       job at tile 0 of the new buffer, drop-before, readback, the context's images and frames unaffected
   * - test_filtered_wake_stale
     - wake after a stale prefetch of the filtered program
   * - test_filtered_hold_limit
     - a write limit of 1 and write responses of 300 to 400 cycles: the first block is cut at the hold
       limit, the rest of the job dropped, the buffer retired empty with drop-before at the job's end, the
       next job written in full, another context's frames at their solo pace
   * - test_filtered_pace_low_limit
     - N = 32, a beat every 16 cycles, a write limit of 2 and ordinary write latency: no block dropped or
       held for 16 cycles
   * - test_filtered_slow_w_channel
     - filtered blocks of a context at a write limit of 2, refused for longer than the hold limit by a W
       channel that takes one beat in 64 cycles, are all written
   * - test_filtered_bus_error_and_window
     - EvtDataWrite and EvtWindow on filtered bursts, the rest of the job taken at full rate, no status for
       the open buffer, another context's frames all written
   * - test_filtered_abort
     - an abort in the middle of a block and one while the first block waits for a slow descriptor fetch, no
       status, the next job written from the buffer's start
   * - test_filtered_abort_beside_fast
     - a block of a context at a write limit of 1 with write responses of 300 to 400 cycles is aborted with
       bursts queued. The next job of a fast context is held at most the hold limit beyond its pace and is
       written in full, and the slow context's next job writes its buffer from the start.
   * - test_filtered_abort_in_drain
     - a job of one-frame blocks is aborted while its second block waits for the write limit, and the next
       job's first beat waits until that block is cut at the hold limit. The next job is written from the
       buffer's start, and the cut block is counted neither as written nor as dropped.
   * - test_filtered_cut_last_block
     - a job's last block waits in its drain for the write limit while the context's next job starts, and is
       cut at the hold limit. Only the cut block is dropped, its buffer is retired with drop-before, and the
       next job is written in full in a new buffer.
   * - test_filtered_abort_after_last_block
     - the context's next job starts and is aborted while the previous job's last block waits in its drain for
       the write limit. The previous buffer gets its status word, and the job after the abort is written in
       the next buffer.
   * - test_velocity_image
     - power and velocity beats in random four-beat order placed at the buffer start and at frame_bytes, a
       power-only buffer with bit 27 and the skip count, an undersized buffer, an image without velocity
   * - test_cutoff_record
     - a cutoff record behind the images with and without velocity, a record skipped with bit 28 and the
       record-skipped pulse, a record skipped with the velocity image (bits 27 and 28), a dropped image with
       its record, and an image without a record
   * - test_cutoff_record_velocity
     - with velocity on, two images in a row into buffers of exactly frame_bytes + velocity_bytes +
       record_bytes, on a one-tile grid at N = 8 and on a 16x16 grid at N = 16: each record at
       frame_bytes + velocity_bytes, res_count 0, no skip
   * - test_cutoff_record_skipped_beats
     - the buffer sizes of the top-level record skip test at N = 8 on a 16x16 grid (everything, the images
       but not the record, the power image alone and less). Every record beat that is not written is taken
       and discarded, and the statuses and counts follow the model.
   * - test_filtered_random_traffic
     - three contexts with frames, images with and without velocity and filtered jobs of random N, random
       latency and backpressure, checked against the model
   * - test_write_round_robin
     - frames of a context beside a filtered stream of the same context and then of another one, each
       offering a beat in every cycle, take at most one filtered burst more per frame burst than alone
   * - test_status_busy_after_run_clear
     - run cleared inside a job's block with write responses of 40 to 140 cycles: busy set in every cycle
       until the last status word is answered, then clear
   * - test_status_small_buffers
     - 60 filtered descriptors of 256 bytes in blocks of eight, retired empty, with write responses of 30 to
       60 cycles: every status word and counter against the model
   * - test_save_write
     - the 36 beats of a save at N = 12 land at SAVE_BASE + 64 b in bursts of the save class at a beat per cycle,
       save_issued follows the last burst's AW by 2 cycles and save_done its last write response by 3
   * - test_save_pacing_slow_responses
     - a write limit of 2 and write responses of 100 cycles: every burst waits about one response, the save
       is not cut and is written in full, while the stream is refused for more than two hold limits in
       all, so a count kept for the whole save would cut it
   * - test_save_cut_held_response
     - a write response held for 900 cycles at a write limit of 2: the save is cut 256 to 268 cycles after
       the last burst issued, no later burst is issued, the rest is taken at a beat per cycle, no
       save_issued or save_done, and the next save is written in full
   * - test_save_error_response
     - an error response to a save write kills with EvtSaveWrite, the rest is taken, no save_done
   * - test_save_window_violation
     - a save area that runs past the window kills with EvtSaveWindow at its first burst outside it, and
       no burst outside the window is issued
   * - test_save_abort
     - save_abort while a burst waits for the write limit: the burst is never issued, the issued ones are
       answered, no pulse, and the next save is written in full
   * - test_save_kill_beside_frames
     - a header kill in the middle of a save reports EvtSaveHeader once, and a second one of the dead context
       none. The rest of the save is taken, no save burst is issued after the kill, and the frames and image
       of another context follow the model.
   * - test_save_window_meets_header_kill
     - a save burst outside the window and a header kill of its context in one cycle report one kill with
       EvtSaveWindow
   * - test_restore_reads
     - restore requests read SAVE_BASE + 256 (tile x max_frames + row) with the restore class and answer
       four beats with their tag and row
   * - test_restore_error_and_window
     - a read error on a restore kills with EvtRestoreRead and flushes the later reads, and a restore
       request past the window kills with EvtRestoreWindow, is not issued and completes flushed

A status word cannot leave the window once its descriptor was fetched, so the status class has no window
test. DECERR takes the same path as SLVERR (bit 1 of the response) and is not injected separately.
