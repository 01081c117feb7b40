Filtered ensemble and velocity
==============================

A context can ask its SVD jobs for two more results: the filtered ensemble, written back to host memory
through a third descriptor program, and a lag-one velocity image, written behind the power image. Both are set
in the FILTER register with the rest of the configuration, so they never change while a job of the context
runs. With both off a job behaves exactly as described in the SVD engine chapter, and turning them on never
changes the power image.

Reconstruction
--------------

Let V_b be the eigenvector columns of rank lo to hi-1 (section Image stream of the SVD engine chapter) and
K = hi - lo. The filtered ensemble is the projection of the ensemble onto the blood subspace,
S_f = S V_b V_b^H. It is formed from the projections that the power image already uses, and the clutter is
never subtracted from the total.

The context's filter shift s = FILTER.SHIFT, a two's complement value from -16 to 15, is a gain of 2^s on
the filtered ensemble. It is applied where each projection is kept for the reconstruction, so that the
weak blood components keep their fraction bits. For every pixel p of a tile and every selected column k, the
projection y_k[p] = sum over t of S[p, t] V24[t, k] (V24 being the 24-bit eigenvector entries of the
projection) is kept as a coefficient of 24+24 bits with 3 + s fraction bits:

.. code-block:: text

   c_k[p] = sat24(floor((Y + 2^(18 - s)) / 2^(19 - s)))      Y = the 48-bit projection sum, whose LSB is 2^-22

sat24 limits each part to -2^23 to 2^23 - 1. The reconstruction then forms, for every frame t of the ensemble,

.. code-block:: text

   X[p, t] = sum over k of c_k[p] * conj(V16[t, k])

exactly, where V16[t, k] is the eigenvector entry rounded to nearest even to 16-bit fixed point with 15
fraction bits and saturated to -32767 to 32767 (a subnormal entry converts to zero). X is an integer whose
LSB is 2^-(18 + s) of an input sample unit. It never exceeds 48 bits, because |c| and |V16| are bounded.
Each component of X is rounded by a fixed 18 bits:

.. code-block:: text

   x[p, t] = sat16(floor((X + 2^17) / 2^18))      sat16 limits to -32768 to 32767

The rounded samples x are the filtered ensemble. They are what is written and what the velocity estimate
reads. The blood signal lies some 50 dB below the clutter that set the input scale, so a shift of 6 to 10
keeps its precision at ordinary levels. Pixels past P in the last tile give x = 0.

Lag-one velocity
----------------

For every pixel the lag-one autocorrelation of the rounded samples is accumulated exactly:

.. code-block:: text

   R[p] = sum over t from 0 to N-2 of x[p, t+1] * conj(x[p, t])      (40-bit signed real and imaginary parts)

Its phase is given as a signed 16-bit value v[p] with pi at 2^15. v[p] lies within 2 LSB of
round(atan2(Im R, Re R) * 2^15 / pi), taken modulo 2^16, so pi and -pi both map near -32768. R = 0 gives
exactly v = 0. The conversion of the phase to axial velocity (speed of sound, firing rate,
carrier) is left to the host.

Image buffer with velocity
--------------------------

With FILTER.VELOCITY set, each image buffer holds the power image at its start, as before, and the velocity
image from offset frame_bytes. The velocity image takes 2 bytes per pixel in walk order, 32 pixels per 64
bytes with pixel k in bits 16k+15:16k, and is padded with zeros to velocity_bytes = 256 * ceil(P / 128).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - buffer size (req_count)
     - outcome
   * - at least frame_bytes + velocity_bytes
     - both images are written. res_count = req_count - frame_bytes - velocity_bytes.
   * - at least frame_bytes and less than that
     - the power image and its status are written as without velocity. Status bit 27 (velocity skipped) is
       set, the skip is counted in VELOCITIES_SKIPPED and raises the velocity-skipped cause. res_count =
       req_count - frame_bytes.
   * - less than frame_bytes
     - the image is dropped as without velocity, and the velocity image with it

A velocity skip is counted, and its cause raised, when the write response of the image's status arrives,
together with IMAGES_WRITTEN. A power-only buffer takes the velocity beats and discards them.

Filtered program
----------------

With FILTER.ENSEMBLE set, the context's filtered program receives the filtered ensemble. It uses the
descriptor format, prefetch, end of program, wake and CommandPtr read-back of the other two programs
(chapter Descriptor programs and host memory). FILTER_CMDPTR gives its first block, and a write of WAKE sets
the wake flag of all three programs.

The ensemble is written tile-major in blocks. Block b holds the filtered samples of tile b, frames 0 to N-1
in order, each frame as the 64 pixels of the tile in 256 bytes (4 bytes per sample, the in-phase part in bits
15:0 and the quadrature part in bits 31:16). A block is therefore N * 256 bytes, and a job writes ceil(P / 64)
blocks.

Blocks fill the current buffer in order from its start, in buffer-fill mode, and a block is never split
between two buffers. When the space left in the current buffer is less than one block, the buffer is retired
and the block goes to the next buffer. A buffer that cannot hold one block at all is retired with nothing in
it. Every job starts in a new buffer, and the buffer that holds the last block of a job is retired when that
block has been written.

.. list-table:: Status word of a filtered buffer (w3)
   :header-rows: 1
   :widths: 14 86

   * - bits
     - field
   * - 23:0
     - res_count, bytes of the buffer after its last block
   * - 24
     - complete, set when the buffer holds at least one block
   * - 25
     - drop-before, set when this program dropped a block since its previous status word
   * - 31:26
     - zero

The status of a buffer that cannot hold one block has res_count = req_count, complete clear, and drop-before
as for any other buffer. A status word is written only after the write responses of every block in its buffer,
and a filtered buffer whose descriptor has w0.irq set raises the filter-done cause once that status word's
write response has arrived. A block is counted in BLOCKS_WRITTEN when the write responses of all its bursts
have arrived.

A block that finds the filtered program with no current buffer, ended or with run clear, is dropped. So is
every later block of the same job, even if a wake gives the program a new block in the meantime. Resuming
inside a job would leave the host unable to tell which tiles a buffer holds, so a wake takes effect from the
next job, which starts in a new buffer at tile 0. Every dropped block is counted in BLOCKS_DROPPED, raises the
block-dropped cause and sets drop-before in the program's next status word. The job itself, its image and its
ring release go on.

Stream hold limit
-----------------

The filtered stream is shared by all contexts like the frame and image streams, and the hold limit of section
Stream hold limit of the DMA chapter applies to it with the same reasons and the same 256 cycles. When a
filtered block has held the stream for 256 cycles on its own context's account, the rest of that job's
filtered ensemble is dropped. The block in progress is cut like a frame (its issued bursts complete and the
rest of its beats are taken at one per cycle and discarded) and counts as dropped with every later block of
the job. The buffer that held the cut block is retired at the end of the job with the res_count of its
complete blocks and drop-before set. The SVD engine goes on at full rate.

Besides a descriptor fetch in flight and the context's write limit, a block waits on its own account while
its context has three blocks or retired buffers whose write responses or status words are still due.

Each frame pair of the reconstruction takes at least 128 cycles, so the filtered stream offers at most one
beat in 16 cycles, the pace of the frame stream for which the write limits are sized. A context that is below
its write limit, has its current buffer and answers its writes within the frame pace therefore never reaches
the hold limit.

Job timing
----------

With either enable set, every tile of the power Doppler phase runs its projection passes, then its
reconstruction, and the tile reads of the next tile overlap both. The reconstruction of a tile takes one pass
per frame pair (t, t+1), ceil(N/2) passes, and each pass takes max(K, D, 128) cycles, where D = 8 is the
number of cycles that the 128 accumulators of a pass take to drain. Beyond these passes a tile's
reconstruction takes at most 64 cycles, with the streams ready. Its cycles are charged to the context's
virtual time and counted in SVD_CYCLES like the rest of the job.

At full size (N = 200, K = 200, P = 20,480) the reconstruction adds 6.4 M cycles to a job, the same as its
projection. Each full-rate context that uses the extension then adds 5.3% to the SVD engine's load. Within the
80% load of the first release, three of five full-rate contexts can use it at 10 sweeps (77%), and one at 15
sweeps (77%).

Errors, kill and run clear
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - event
     - effect on the image, velocity and filtered streams
   * - filtered program ended
     - the job's remaining blocks dropped and counted. Image and ring release go on.
   * - filtered block held past the hold limit
     - the rest of the job's filtered ensemble dropped and counted
   * - image buffer holds the power image only
     - velocity image skipped, flagged in the status and counted
   * - error response to a filtered write, or a filtered request outside the window
     - context dead with EvtDataWrite (0x03) or EvtWindow (0x05), as for frames and images
   * - kill of the context
     - its job aborted at once. The image and filtered streams are cut, the rest is accepted and discarded,
       and no status is written for the buffers the job left incomplete.
   * - run cleared
     - the job is abandoned at the end of the tile in use. The image and filtered streams are cut there, no
       status is written for the buffers the job left incomplete, and the blocks already written stay in
       memory.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - case
     - outcome
   * - filtered block while the filtered program's next block is being fetched
     - the block waits for the fetch, within the stream hold limit
   * - wake while a job's blocks are being dropped
     - the program fetches its new block, the job's later blocks are still dropped, and the next job starts
       in the new buffer
   * - filtered ensemble stopped by ``filt_abort_valid``
     - the blocks already written stay in memory and are counted once their write responses have arrived. The
       buffer the job was filling keeps no status and stays current, and the next job writes it from its
       start. The bursts of the block in progress hold the filtered stream on the context's own account while
       they wait for its write limit, and those not issued when the stream hold limit is reached are never
       issued. A block that loses bursts this way is not counted in BLOCKS_WRITTEN.
   * - filtered, frame and image bursts ready in the same cycle
     - the write channel takes whole bursts in round robin over the streams, so no stream waits for more
       than two bursts of the others
