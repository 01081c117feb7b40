Descriptor programs and host memory
===================================

Every context owns three descriptor programs in host memory. The ring program receives the context's compound
frames in buffer-fill mode, the image program receives one power Doppler image per buffer, and the filtered
program receives the filtered ensembles of the chapter Filtered ensemble and velocity. The engine
fetches the programs, writes frames, images and status words, reads frames back as tiles for the SVD engine,
writes and reads the save area of a preempted Jacobi job (chapter Jacobi save and restore), and checks every
bus request against the context's address window. The descriptor model follows the "1394 OpenHCI DMA
Overview", sections Packet Descriptors and Common Context Registers. Its bus packet formats
and status codes are not used.

Descriptors
-----------

A descriptor is 16 bytes, four little-endian 32-bit words, and is 16-byte aligned. A block is Z consecutive
descriptors (1 to 8). Every descriptor of a block describes a buffer, and the last one also carries the
branch to the next block.

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - word
     - bits
     - field
   * - w0
     - 23:0
     - req_count, the buffer size in bytes, a nonzero multiple of 256
   * - w0
     - 28
     - irq, which raises the image-done cause of the context (filter-done for the filtered program) once the
       buffer's status has been written
   * - w0
     - 31:29, 27:24
     - zero
   * - w1
     - 31:0
     - buffer address, 256-byte aligned
   * - w2
     - 31:4, 3:0
     - branch, the next block address in 16-byte units and its Z, read in the last descriptor of a block
       only. Z = 0 ends the program.
   * - w3
     - 31:0
     - status, written by the engine

A descriptor with a nonzero reserved bit in w0, a req_count of zero or not a multiple of 256, or a buffer
address that is not 256-byte aligned is a program error. So is a branch or a start pointer with Z above 8.
The error is raised when the descriptor becomes the program's current buffer, or when the branch is followed.

.. list-table:: Status word (w3)
   :header-rows: 1
   :widths: 14 86

   * - bits
     - field
   * - 23:0
     - res_count, bytes of the buffer left unused
   * - 24
     - complete, set when the buffer holds its frames, its image or at least one filtered block
   * - 25
     - drop-before, set when this program dropped a frame, an image or a filtered block since its previous
       status word
   * - 26
     - gap (images only), set when a frame of the ensemble after the first was preceded by a dropped frame
   * - 27
     - velocity skipped (images only), set when the buffer held the power image but not the velocity image
   * - 28
     - record skipped (images only), set when the image announced a cutoff record and the buffer held the
       power image but not the record
   * - 31:29
     - zero

CommandPtr is {block address [31:4], Z [3:0]}. When run is set, a program starts at the block given by the
value last written to its command pointer (RING_CMDPTR, IMAGE_CMDPTR or FILTER_CMDPTR), not at the position
that the register reads back. While the context is inactive they read back the program's position, which is
the block that holds its current buffer, or the branch word of its last block (Z = 0) once the last buffer of
the program has been retired. When run is cleared after the last buffer of a block was retired and before the
next block was fetched, that block is read. After a kill they read the block in which the error occurred. That
is the block being fetched for a descriptor read error, the block of the faulty descriptor or branch for a
program error, and otherwise the block of the current buffer.

Ring program
------------

A frame occupies frame_bytes = 256 * ceil(P / 64) bytes for a grid of P pixels, in walk order, 4 bytes per
pixel. A ring buffer must hold a whole number of frames. Frames fill the current buffer in order from its
start. When a buffer is full its status is written (res_count 0, complete) and the next descriptor becomes
current. A frame that would not fit in the space left is a program error, raised by the first frame that does
not fit, after the frames that fit have been written.

The next descriptor becomes current as soon as the bursts of the buffer's last frame have been handed to the
bus. It does not wait for their write responses or for the buffer's status word. A program error in that
descriptor can therefore kill the context while the last frame of the previous buffer still waits for its
write responses. That frame is then counted only if its last write response arrived before the kill, and
otherwise it is returned in a ring release like any frame not yet announced (section Errors and kill).

Frames are numbered when they are written, starting at 0 when run is set, and the ring index of frame n is
n mod RING_FRAMES. A dropped frame takes no number. After the last write response of a frame the engine
records the frame's address and a gap-before bit in the frame table entry of its ring index, sends a frame
event {ctx, ring index} to the SVD engine, and counts the frame in FRAMES_WRITTEN.

A frame is dropped when the ring program has no current buffer and either has ended or run is clear. A
dropped frame is counted in FRAMES_DROPPED, raises the frame-dropped cause, returns its ring frame to the
firing scheduler (ring release {ctx, 1}), sets drop-before in the program's next status word and sets
gap-before in the frame table entry of the next frame written. A frame that arrives while a descriptor fetch
is in flight waits for it, within the stream hold limit below.

Image program
-------------

An image has the same size as a frame of the context's grid. Each image takes the current buffer of the image
program. If the buffer is at least image-sized, the image is written from the buffer's start and the status is
res_count = req_count - image bytes, complete, drop-before and gap. If the buffer is smaller, the image is
dropped and the buffer is retired with res_count = req_count and complete clear, and drop-before of that drop
is set in the program's next status word. If the program has no current buffer and has ended or run is clear,
the image is dropped. A dropped image is counted in IMAGES_DROPPED and raises the image-dropped cause. An
image is counted in IMAGES_WRITTEN, and raises image-done if w0.irq is set, when the write response of its
status has arrived.

An image whose start announces a cutoff record (``image_start_record``, with its length in
``image_start_record_beats``) carries the record's beats after all its power and velocity beats. Where the
record is placed, and what a buffer too small for it writes, counts and flags, is given in section Image
buffer with a record of the Adaptive cutoffs chapter.

The gap bit of an image is set when any tile read of that context with a row other than 0, issued after the
image start of the job, found gap-before set in the frame table. Row 0 is the ensemble's first frame, so a
drop just before the first frame does not flag the image. With an ensemble of N frames and hop H, a drop
before frame f flags the ensembles whose frames after the first include f (for N = 200, H = 100 and a drop
after frame 249, ensembles 1 and 2 but not 0).

An image that the SVD engine abandons after some of its beats ends at the abort. No status is written, and
the same buffer receives the next image. The bursts of its beats are still written, and beats that do not
fill a four-beat burst are not. While the bursts wait for the context's write limit they hold the image
stream on the context's own account. When that wait reaches the stream hold limit below, the bursts not yet
issued are never issued. An abandoned image is not counted in IMAGES_DROPPED.

End of program and wake
-----------------------

The engine fetches a block with one read burst of its Z descriptors (two bursts where the block crosses a 4 KB
line). When the last descriptor of a block becomes the current buffer the engine follows the branch. A
nonzero Z starts the fetch of the next block at once, so the next block is prefetched while the last buffer
of the current one fills. A branch with Z = 0 makes that block the program's last block, and the program ends
when its last buffer is retired. The context keeps run set and the program waits.

A write of WAKE sets a sticky wake flag in every program of the context. A program clears its own flag when
it re-reads the branch word of its last block, which it does as soon as it has a last block and a set flag,
whether it is waiting or still filling that block's last buffer. If the branch now has a nonzero Z, the new
block is fetched and the program continues. If it is still zero, the program keeps waiting until the next
wake. A block appended after the engine has prefetched a stale branch is therefore found after one wake, and
one wake serves every program. A program started with Z = 0 has no last block and ignores wake until run is
set again.

Stream hold limit
-----------------

The frame stream and the image stream are shared by all contexts, so the time that one frame or image may
hold its stream on its own context's account is limited. A cycle counts against the limit of the frame or
image at the engine's intake when the stream offers a beat that is not taken and that frame or image waits
for one of these reasons:

* its program has no current buffer yet because a descriptor fetch is in flight,
* its context has four frames (two images) written and not yet completed,
* its context is at its BUS_LIMITS.WRITES limit while a burst of this frame or image waits to be issued.

Waits for arbitration with other contexts, for the W channel or for AWREADY and WREADY do not count. When a
frame or image has held its stream for 256 such cycles, it is dropped:

* A frame or image that had not started is dropped as if its program had ended.
* A frame that had started is cut. The rest of its beats are taken at one per cycle and discarded, and its
  bursts not yet issued are never issued. Bursts already issued complete, so part of the frame can be in
  memory, where the next frame written overwrites it. A cut frame takes no ring index and no space in the
  buffer, has no frame table entry, frame event or status word, is counted in FRAMES_DROPPED, raises the
  frame-dropped cause, sets drop-before and gap-before like any dropped frame, and returns its ring frame
  once its issued bursts have been answered.
* An image that had started is cut the same way. It writes no status word, its buffer stays current for the
  next image, and it is counted in IMAGES_DROPPED with the image-dropped cause and sets drop-before in the
  program's next status word.

A frame or image of one context therefore delays the frames or images of other contexts behind it by at most
256 cycles beyond the pace of the bus for each frame or image of the held context ahead of it. Frames of all
contexts leave the compound accumulator in group order through one queue, and the frame stream holds up to 64
beats, so several frames of a held context can be ahead. A frame or image of a context that is below its write
limit, has its current buffer and has record room waits only for the bus. A context whose descriptor reads or
write responses are slower than the limit loses its own frames and images and no other context's.

A save holds the save stream under a rule of its own, counted per burst, which is given in the chapter Jacobi
save and restore, section Save pacing.

The tile request port takes a tile request of a live context only while no earlier tile request of the same
context waits to be issued. A tile request therefore waits at the port only behind its own context's read
limit, and tile requests of other contexts are not delayed by it inside the engine. Descriptor fetches and
status words likewise wait for their own context's limits only.

Save area
---------

A save of a preempted job is written to the context's save area without a descriptor program and without a
status word. Beat b of the save image lands at SAVE_BASE + 64 b, in 256-byte bursts of the save class. A
restore reads the area through the tile request port, where a request with restore set reads 256 bytes at
SAVE_BASE + 256 (tile x max_frames + row) with the restore class and is answered like a tile read, flushed
responses on a kill included. Both classes are checked against the window like every other request.

Ordering
--------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - event
     - happens only after
   * - status write of a buffer
     - the write responses of all data written into that buffer
   * - image-done cause, IMAGES_WRITTEN
     - the write response of the image's status
   * - frame table entry, frame event, FRAMES_WRITTEN
     - the write responses of all bursts of that frame
   * - frame events of one context
     - the frame events of its earlier frames (ring order)
   * - status words of one program
     - the status words of its earlier buffers
   * - BLOCKS_WRITTEN
     - the write responses of all bursts of that block
   * - filter-done cause
     - the write response of the filtered buffer's status

Bus use
-------

The AXI ID is {ctx[2:0], class[2:0]} with the classes 0 descriptor, 1 status, 2 frame, 3 tile, 4 image,
5 filtered, 6 save and 7 restore.
Read responses of one ID return in order and responses of different IDs may interleave at any beat. Frames,
images, filtered blocks, saves, tiles and restore reads move in 256-byte bursts of four 512-bit beats,
descriptor blocks in bursts of up to three beats, and status words as single 4-byte writes (AWSIZE 2). No
burst crosses a 4 KB line. Bursts are INCR, AxCACHE is 0011 and AxPROT is 000.

BUS_LIMITS.READS and BUS_LIMITS.WRITES bound the requests of a context that have been issued and not answered.
A limit of 0 acts as 1, and a read limit above 16 acts as 16. Read requests and write requests are each
arbitrated round robin between contexts, so a context at its limit or with a slow stream never holds the bus
for another. The write requests of one context (status words and bursts of the frame, image, filtered and
save streams) also take turns, one request each, so a stream that offers a burst in every cycle delays a
burst of another stream by at most one of its own.

Every request is compared with the context's window before it is issued. It must satisfy
WINDOW_BASE <= address and address + bytes <= WINDOW_LIMIT, where bytes is the whole burst. Descriptor reads
are aligned down to 64 bytes, which cannot leave a 256-byte aligned window that holds the block. A status
word lies inside its descriptor, so a program that was fetched cannot write a status outside the window.

Errors and kill
---------------

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - code
     - event
     - cause
   * - 0x01
     - EvtDescriptorRead
     - error response (SLVERR or DECERR) to a descriptor read
   * - 0x02
     - EvtDataRead
     - error response to a tile read
   * - 0x03
     - EvtDataWrite
     - error response to a frame, image or filtered write
   * - 0x04
     - EvtStatusWrite
     - error response to a status write
   * - 0x05
     - EvtWindow
     - a request outside the window, on any traffic class but save and restore. The request is not issued.
   * - 0x06
     - EvtProgram
     - a malformed descriptor or branch, or a ring buffer that does not hold whole frames

The codes 0x07 to 0x0B of the save and restore classes and of a save header mismatch are listed in the
chapter Jacobi save and restore, section Event codes, and kill the context in the same way. The first of
these events kills the context. Dead is set with the event code, and the kill is reported once
to the register block and to the SVD scheduler. Later events of a dead context are not reported. From then
on the engine issues no request for the context, absorbs the responses still due, and finishes its pending
work locally. A request of the context already presented on the address channel of either direction when it
dies stays there until it is accepted, as the bus protocol requires, and its response is absorbed as well.
No request of a dead context is presented later. Pending work ends as follows:

* Every tile read of the context that has not delivered all four beats completes with one tile response
  with flushed = 1, beat = 3, zero data and the read's tag and row. A read that had delivered some beats
  also ends this way. For one context these responses are all out within 20 cycles of the kill output, and
  each further context killed at the same time adds up to 18 cycles. A tile request of a dead context
  accepted later completes the same way, 3 cycles after it is accepted when no earlier flush is waiting.
* Frames, images, filtered blocks and save beats of the context are accepted at one beat per cycle, with one
  idle cycle at the start of each frame, image, block or save, and discarded. A frame in progress is cut
  off, and every frame of the context that was numbered but not yet announced by a frame event is returned
  in a ring release.
* Status words, frame events and interrupt causes that were still waiting are dropped.

Busy falls once the context holds no work and no outstanding bus transaction. Dead is cleared by software.
Setting run again restarts every program from its CommandPtr.

Reset
-----

Reset clears every program, record, queue and count of the engine, and its handshakes stay low while rst_n is
low. The memory system is reset with the block, so no response to a request issued before the reset arrives
after it. Programs start again only when run is set.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - case
     - outcome
   * - wake while the block fetch of a program is in flight
     - the flag stays set. If the fetched block turns out to be a last block, its branch is re-read as soon
       as its last descriptor becomes current.
   * - wake while a branch re-read is in flight
     - the flag is set again and the branch is read once more after the first read returns with Z = 0
   * - wake with the ring program waiting and the image program inside a block with a stale branch
     - the ring program re-reads at once, the image program when the last descriptor of its block becomes
       current. Each clears only its own flag.
   * - frame while the next block is being fetched
     - the frame waits for the fetch and is then written or dropped as the block decides. After 256 cycles of
       waiting it is dropped under the stream hold limit.
   * - frame or image of a context at its write limit
     - its bursts wait for the context's write responses. After 256 cycles of waiting the frame or image is
       cut under the stream hold limit.
   * - tile request of a context that already has a tile request waiting for its read limit
     - the request waits at the port until the earlier one is issued
   * - run cleared in the middle of a frame
     - the frame is written and completes normally. No new descriptor fetch starts while run is clear, and a
       frame that then finds no current buffer is dropped.
   * - kill during a frame, image or filtered block drain
     - bursts not yet issued are dropped, the rest of the stream is accepted and discarded, nothing waits on
       the bus
   * - kill with tile reads outstanding
     - all complete as flushed within the bound above. Their bus data, when it arrives, is discarded.
   * - error response, window violation, program error and save header mismatch of one context in the same
       cycle
     - one kill is reported. Its code is the first present in the order read window (EvtWindow or
       EvtRestoreWindow), write window (EvtWindow or EvtSaveWindow), read error response, write error
       response, program error, save header mismatch (EvtSaveHeader).
   * - program error in the next ring descriptor while the last frame of the previous buffer waits for its
       write responses
     - the frame is counted if its last write response arrived before the kill, and otherwise it is returned
       in a ring release. The previous buffer's status word is written only if it was issued before the kill.
   * - filtered job started and aborted while the last block of the context's previous job waits for the
       write limit
     - the previous job's buffer is retired with its status word once that block has drained, and the job
       after the abort starts in the next buffer
   * - run set while the context is still active
     - does not reach the engine. The register block refuses the run set (REFUSE_CAUSE.ACTIVE), so the
       programs restart from their CommandPtr, with frame numbering at 0, only once the context is idle.
