Gram accumulator, power Doppler and SVD scheduler
=================================================

The SVD engine is built around one MAC array that serves two phases of a job. In the Gram phase it forms the exact Gram matrix of the ensemble, and in the projection phase it projects every pixel onto the selected eigenvectors and, for a context with the filtered ensemble or the velocity image, rebuilds the filtered frames from those projections. Between them the eigensolver (described with the Jacobi unit) works on the shared Gram/eigenvector store. The scheduler (ysr_svd_sched) chooses the jobs and sequences their phases, and ysr_svd connects the units.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ysr_svd
     - wrapper: scheduler, Gram unit, eigensolver with store, power Doppler unit
   * - ysr_svd_sched
     - ready ensembles, virtual time, phase sequencing, ring release
   * - ysr_min_tree
     - pipelined least-value search over the contexts
   * - ysr_gram
     - tile sequencing for both phases and the reconstruction, Gram read-modify-write, coefficient requests
   * - ysr_tile_fetch
     - tile requests, return assembly, outstanding reads per tag
   * - ysr_tile_buffer
     - two halves of 256 rows x 2,048 bits behind ysr_ram_sp
   * - ysr_svd_save
     - save image framing: header, store blocks, padding, four-beat FIFO towards the DMA engine
   * - ysr_svd_restore
     - header check of a restore stream, store blocks to the eigensolver
   * - ysr_mac_array
     - 64 pixels x 2 operand sets of complex multiply in three modes, two 64-input adder trees, 128 accumulators
   * - ysr_pd
     - power Doppler unit: ranking, coefficient and eigenvector supply, power, reconstruction, velocity
   * - ysr_pd_rank
     - eigenvalue ranking and the list of selected columns
   * - ysr_coef_convert
     - FP32 to 24-bit fixed point, 2^22 = 1.0, round to nearest even, saturating
   * - ysr_pd_power
     - two projection banks behind ysr_ram_1r1w, four FP32 power lanes, output tile
   * - ysr_pd_recon
     - coefficient conversion with the filter shift and store, frame pair slots, rounding, filtered beat queue
   * - ysr_pd_image
     - merge of the power and velocity beats into the image stream
   * - ysr_svd_pkg
     - settings struct, widths and fixed latencies of the unit

Tile fetch and buffer
---------------------

A tile is read as one request per frame (256 bytes, four beats). The fetcher fills one half of the tile buffer while the compute side reads the other. It may start the requests of tile t+1 as soon as the half that held tile t-1 has been released by the compute side, so the fetch of the next tile overlaps the use of the current one. Returns of the running job's tag are assembled in a three-beat staging register and written as one 2,048-bit row on the fourth beat, because the SRAM macros have no write mask. A half is marked full one cycle after its last row is written, so the compute side never reads a row in the cycle it is written. Returns of any other tag are counted and dropped, and flushed returns are counted and not written.

Outstanding requests are counted per tag (16 counters) and mapped to contexts through a tag-to-context table written at issue. This gives the per-context read counts that hold a context busy after its job was aborted, and it lets the scheduler refuse to reuse a tag that still has reads in flight. Issues and returns are registered before they reach the counters, so that no port drives a counter through logic. A tag is shown as pending from the cycle after its first issue, as without the register, and stays pending one cycle longer after its last return. The fetcher takes the tile count of the job at start, and the count must not change while the job runs.

Restore mode. A resumed job starts the Gram unit in ModeRestore, and the fetcher then reads the save area of
the context instead of the ring. It issues save_chunks(N) requests with ``restore`` set, and request r goes out
as tile r / max_frames and row r mod max_frames, with the job's context and tag and ``ring_index`` zero. A
restore tile therefore fills a whole buffer half (the last one only in part), and the halves alternate as for
frame tiles. Tag drop, flush, the counts per tag and cancel work as in the other modes. ysr_gram reads the rows
of a full half in order, one row per 256-byte chunk, and gives each row as four beats on ``restore_valid``,
``restore_ready`` and ``restore_data``, the low 512 bits first. The beats are taken from the buffer output
directly, because a single-port half holds its read data until the next read of that half, and the next row
is read in the cycle that takes the fourth beat of the current one. The stream therefore moves one beat per
cycle within a half and loses two cycles at a change of half. ``done`` pulses in the cycle after the last beat
is taken. The chunk count is computed at start with a 9x9-bit product, as the scheduler computes the tile
count.

Save and restore
----------------

ysr_svd connects the scheduler, the eigensolver and the DMA engine for save and restore with the signal names
of the chapter Save and restore, and adds two small units between them.

ysr_svd_save frames the save image. On ``save_start`` it latches the context, the ensemble's first frame
number, N and ``held_state`` of the solver, pulses ``save_start_valid`` in the next cycle, and then writes
into a FIFO of four beats: the header beat, three zero beats, the solver's block beats as they come (with
``save_ready`` of the solver driven by the room in the FIFO), and zero beats up to a multiple of four. ``last``
is set on the final beat, so a save is always 4 save_chunks(N) beats. ``save_start_valid`` comes one cycle
before the first beat can leave the FIFO. ``save_abort`` empties the FIFO at once and returns the framing to
idle, and ``save_abort_valid`` follows one cycle later, when no beat is shown. A kill (``unit_abort``) empties
the FIFO as well.

ysr_svd_restore takes the restore stream of the Gram unit. The first beat is latched, the next three are
dropped, and in the following cycle the CONTEXT, ENSEMBLE, FRAMES and SWEEPS words are compared in all 32 bits
with the job's context, the first frame number of the scheduler's record, N and ``resume_sweeps``.
``restore_header_ok`` or ``restore_header_bad`` pulses one cycle later, and ``start_state`` holds SWEEPS and
the words TRACE to EQUAL from then on. After ``ok`` the next ceil((B (B + 1) / 2 + B^2) / 2) beats go to the
solver's restore port unchanged, and the padding beats behind them are taken and dropped so that the Gram unit
can finish its stream. After ``bad`` the stream is held and ``header_kill_valid`` pulses one cycle after
``bad`` with the context, and the kill that comes back from the DMA engine cancels the job.

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - port of ysr_svd
     - dir
     - use
   * - ``preempt_enable``, ``preempt_slack`` [23:0], ``preemptible`` [C]
     - in
     - PREEMPT.ENABLE, PREEMPT.SLACK and PREEMPT_CFG.PREEMPTIBLE, to the scheduler
   * - ``suspended`` [C], ``job_suspended`` [C], ``job_resumed`` [C], ``save_cut_count`` [C]
     - out
     - PREEMPT_STATUS.SUSPENDED and the pulses of JOBS_SUSPENDED, JOBS_RESUMED and SAVES_CUT
   * - ``save_start_valid``, ``save_start_ctx``
     - out
     - one-cycle pulse before the first beat of a save
   * - ``save_valid``, ``save_ready``, ``save_beat``
     - out, in, out
     - save image beats (``save_beat_t``, a type parameter)
   * - ``save_abort_valid``, ``save_abort_ctx``
     - out
     - one-cycle pulse after a save was stopped, with no beat in that cycle or later
   * - ``save_issued_valid``, ``save_issued_ctx``, ``save_cut_valid``, ``save_cut_ctx``, ``save_done_valid``,
       ``save_done_ctx``
     - in
     - pulses of the DMA engine, to the scheduler
   * - ``header_kill_valid``, ``header_kill_ctx``
     - out
     - one-cycle pulse when a restore header did not match

A restore takes 4 save_chunks(N) beats from the Gram unit and needs at least one cycle per beat, plus the
cycles of the fetch. The tests of the suites svd_save, svd_restore and svd_gram (restore_stream,
restore_cancel) check the framing, the header check and the read-back alone, and the suite svd_preempt runs
the whole engine with preemption.

MAC array
---------

Every cell multiplies a 16+16-bit operand by a 24+24-bit operand. In Gram and projection mode the 16-bit operand is the pixel. Each operand set has its own copy of the 16-bit operand register, kept apart in synthesis, because a single register in front of the products of both sets misses the clock in the full design. A conjugated operand is negated as it is loaded, so stages 1 to 3 form the same complex product in every mode. Each real 16x24 product is split in stage 1 into a 16x16 product of the low 15 operand bits (unsigned) and a 16x9 product of the signed high 9 bits. Stage 2 adds the real and imaginary parts in three slices: bits 0 to 14 of the low products with their carry, the bits above them, and the high products. Stage 3 joins the slices into the complex result, and its 26-bit add selects between two sums of its upper half by the carry of its lower half. The operand registers and the multiplier stages load only when their stage holds data.

No stage of the array adds more than 25 bits in one carry chain, because longer adds miss the clock in the layout build. The adder tree therefore adds the low 19 bits of every level first and the high 20 bits one stage later with the registered carry. At the root the high half is split once more, into 10 bits that are added with the carry of the low half and 10 bits that are added one stage later, and the lower parts wait for the upper one. The accumulators take the products of stage 3 through registers of their own (stage 4), so the product registers drive the adder tree alone and the accumulate starts from a register beside it. Each accumulator is held as a low and a high half of 24 bits with a pending carry. A frame adds into the low half and adds the previous carry into the high half, and the accumulator output adds the pending carry into the high half. The first frame of a pass drops the carry of the pass before.

.. list-table::
   :header-rows: 1

   * - mode
     - 16-bit operand of set s
     - 24-bit operand of set s, pixel p
     - result
   * - Gram (ModeGram)
     - tile row j, pixel p
     - conj(held[s][p]), held rows i and i+1
     - tree sum over p of x conj(h)
   * - projection (ModeProject)
     - tile row t, pixel p
     - coef[s], columns a and b
     - acc[s][p], sum over the pass of x c
   * - reconstruction (ModeReconstruct)
     - conj(vector[s])
     - coef_row[p]
     - acc[s][p], sum over the pass of y conj(v)

.. list-table::
   :header-rows: 1

   * - stage
     - Gram mode
     - projection and reconstruction modes
   * - 0
     - operands
     - same
   * - 1
     - partial products
     - same
   * - 2
     - sums of the partial products in three slices
     - same
   * - 3
     - conj(h) x (33 bits used)
     - x c or y conj(v) (41 bits)
   * - 4 to 11
     - two 64-input adder trees, one level per stage, the high halves one stage behind, the root's upper part
       two stages behind
     - accumulation over the pass (48 bits, written at stage 4)

Reconstruction mode
~~~~~~~~~~~~~~~~~~~

Reconstruction mode forms, per pixel p and operand set s, the sum over a pass of coef_row[p] conj(vector[s]). The coefficient row (y_k[p] of one selected column k) is the same for both sets and takes the 24-bit side. The V entries take the 16-bit side, V[t, k] in set 0 and V[t+1, k] in set 1, and each is broadcast to the 64 pixels. The imaginary part of the V entry is negated as it is loaded into the 16-bit operand register, so neither component may be -32768, and an assertion checks this at the input. This is the mode in which the two sets have different 16-bit operands.

The products go into the projection accumulators, with in_first starting a new sum, and reach them at the same stage as in projection mode. Gram and projection results are the same as before the mode was added. ysr_gram selects the mode for the entries of the reconstruction passes only (section Reconstruction).

.. list-table::
   :header-rows: 1

   * - port
     - width
     - use
   * - coef_row[64]
     - 24+24 bits each
     - coefficient of each pixel, 24-bit operand of both sets
   * - vector[2]
     - 16+16 bits each
     - V entry of each set, conjugated into the 16-bit operand
   * - acc[2][64]
     - 48+48 bits each
     - sum over the pass, valid six cycles after the last frame enters (MacAccLatency)

Gram phase
----------

For every tile and every even i, rows i and i+1 are read into the held registers (two cycles), then rows j = i to N-1 are streamed, one per cycle. The two tree sums are the contributions of the tile to entries (i, j) and (i+1, j). The store read is issued nine cycles after the tile buffer read, its data arrives with the tree sums four cycles later (GramReadLatency), and the sum is written back two cycles after that. The 48-bit add of the write-back is split at bit 24, the low half with its carry in the first cycle and the high half in the second. The Gram phase ends one cycle after its last write. The first tile writes without reading. Entry (i+1, i) lies below the diagonal and is masked, as is row i+1 when N is odd. The store registers reads and writes twice before its banks, so a write reaches its bank two cycles after the port (GramWriteLatency) and the banks see the port's order. An entry is written six cycles after its read. Consecutive entries of a stream differ, and a tile takes at least 16 cycles, so no read can meet a write of the same entry still in flight. The assertions rmw_read_beside_write and rmw_read_before_write in ysr_gram check that no read of an entry comes within six cycles before its write, and ysr_gram refuses to elaborate with a store latency that leaves less than a tile between the two. The accumulation is exact: with 16-bit pixels a tile contributes less than 2^38 and a frame of 32,768 pixels less than 2^47.

A tile takes N(N+2)/4 + N cycles for even N, about N^2/4, which is the N(N+1)/2 entries over 128 complex MACs per cycle, times 2 for the two operand sets.

Ranking and selection
---------------------

The eigenvalues are read through the store's diagonal port in groups of 16 candidates. For a group the 16 candidate values are loaded, then every diagonal entry m is read once and compared with all 16 candidates in parallel. The rank of candidate k counts the entries greater than it, and an equal entry with a lower index. FP32 values are compared as integers after mapping the sign (negative values inverted, positive values with the top bit set, zero and subnormals as +0). Afterwards the candidates whose rank is in [lo, hi) are appended to the selected-column list, one per cycle. A group takes N + 40 cycles, so the whole ranking takes ceil(N/16)(N + 40) cycles (4,736 at N = 256).

While the candidates of a group are appended, every candidate's rank is also written into two tables of
max_frames 8-bit entries held in registers: the rank of each column and the column of each rank. The
rank-to-column table is read by the cutoff unit. The column-to-rank table serves the selection at chosen
cutoffs (section Adaptive cutoffs). Both are written for every job, and nothing reads them with the extension
off.

Adaptive cutoffs
----------------

With any test enable of the context set, the scheduler follows the ranking with a cutoff phase (PhaseCutoff),
in which ysr_pd runs its cutoff unit (section Adaptive cutoff unit)
and then selects the columns at the chosen cutoffs. The scheduler starts the Gram unit in projection mode at
the end of ranking as without the extension, so the first tile is fetched during the cutoff phase, and holds
it in its wait state with ``proj_hold`` until the phase ends. The image and the filtered ensemble are
announced at the end of the cutoff phase, and ``record_start`` is pulsed to the cutoff unit in the same cycle.

V reads of the Doppler pass. A request names two ranks and a frame. It is registered, the two ranks are
looked up in the rank-to-column table, and the columns and the frame are registered into the projection read
port of the store, with both rows set to the frame, as the projection reads them. The entries go through the
16-bit conversion of the reconstruction (ysr_coef_convert with 15 fraction bits and the symmetric limit) and
reach the unit ungated, eight cycles after the request. The coefficient and reconstruction requests never come
during the pass, because the Gram unit is held, and an assertion checks this.

Eigenvalue reads of the scan. A rank is registered, looked up in the rank-to-column table and registered
again as the address of the store's diagonal port, which ranking no longer uses. The eigenvalue reaches the
unit six cycles after the request. The eigenvalues are read before the first projection pass of the job, so
the coefficient store, which may reuse the A half of the Gram store, has not yet overwritten any of them.

Selection at the chosen cutoffs. When the unit is done, ysr_pd_rank walks the columns 0 to N-1 at one per
cycle, reads each column's rank from the column-to-rank table and appends the column to the selected-column
list when its rank lies in [lo, hi). The table read is registered, and the append is made a cycle later. The
list then holds the same columns in the same order as ranking would have appended them at fixed cutoffs lo and
hi, so the projection, power, reconstruction and velocity are exactly those of a job with these fixed
cutoffs. The walk takes N + 2 cycles. The cutoff phase therefore lasts ceil((LO_MAX - LO + 1)/2) N + 35
cycles for the pass and 2N + 14 for the scan and the selection, with the eight- and six-cycle read latencies
above. Both figures are checked at N = 8, LO = 0 and LO_MAX = 3 by the suite svd_cutoff_smoke.

Record. ysr_pd_image takes a third source, the record beats of the cutoff unit, once the power image and, when
on, the velocity image have both given their last beat. Record beats come in groups of four like the others,
carry ``record``, and the final one carries ``last``. With the extension on, ``last`` is not set on a power or
velocity beat. The scheduler gives ``image_start_record`` and the beat count 4 ceil((64 + 8N) / 256) with the
image start.

Kill and run clear. A kill in the cutoff phase aborts it at once like any other phase, and the Gram unit's
fetch of the first tile is cancelled with it. A run clear is taken at the end of the pass (``pass_done``) or
at the end of the selection. No image or filtered ensemble has been announced in the cutoff phase, so neither
is aborted. The chosen lo and hi are kept with the job and given to the registers (CUTOFF_CHOSEN) with
``job_completed``. A job with every enable clear gives its fixed LO and HI there.

Projection and power
--------------------

For every tile, the selected columns are taken in pairs, and each pair is one pass over the frames t = 0 to N-1. The Gram unit requests the coefficients of (pair, t) and reads tile row t six cycles later. The coefficient supply looks up the two columns in the selected list, reads V[t][a] and V[t][b] from the store, converts them to 24-bit fixed point and zeroes a column past the end of the list. The coefficients arrive seven cycles after the request, together with the tile row: one cycle for the request register, four for the store read and two for the conversion. An empty selection makes one pass with zero coefficients.

At the end of a pass the 128 accumulators are copied into one of two projection banks in the power unit, and the next pass starts at once. The Gram unit holds a credit per bank. Four power lanes drain a bank in 16 cycles. Each lane converts the four 48-bit parts of one pixel to FP32 (with the exponent lowered by 22), squares them, adds the four squares and adds the result into the pixel's FP32 power. The first pass of a tile adds into zero. The accumulator add of a pixel happens every 16 cycles at most, well beyond the three-cycle add latency. When the last pass of a tile has been written, the 64 powers move to the output registers, which stream four beats, and the next tile's first pass cannot start draining before that move. The tile's last-tile flag waits in a register of its own and moves with the powers, because the next tile can finish while the output registers still wait for ready, and ``last`` must belong to the tile that is sent.

The two projection banks are held in 16 instances of ysr_ram_1r1w, one per drain slot. Each instance has two words of 768 bits, one per bank, and a word holds the four pixels of its slot with both operand sets. At the end of a pass all 16 instances are written at the address of the write bank, and during a drain one instance is read per cycle. SRAM macros cannot serve here, because a pass hands over all 128 accumulators in one cycle and the next pass reuses them at once, while a macro takes one word per cycle. At 1,536 bits each, the instances are built from registers by the wrapper. The registered read adds one cycle between the drain counter and the lanes. A bank is written only while it is empty and read only while it is full, and an assertion checks that no pass writes the bank being drained.

.. list-table::
   :header-rows: 1

   * - path
     - latency (cycles)
   * - coefficient request to coefficient
     - 7 (CoefLatency)
   * - tile row read to tree sums
     - 13
   * - tile row read to accumulators complete
     - 6
   * - bank drain start to power written
     - 18

The projection phase takes, per tile, ceil(K/2) passes of N cycles for K selected columns, so the full image costs about P N K / 128 cycles. The power lanes keep up while N is at least 16. For N = 8 every pass waits for the 16-cycle drain.

Reconstruction
--------------

With FILTER.ENSEMBLE or FILTER.VELOCITY set, the Gram unit follows the projection passes of every tile with its reconstruction. The tile buffer is not read, so the half that held the tile is released when the last projection pass has read it, and the fetch of the next tile runs during the reconstruction. The first reconstruction pass waits until the side pipeline is empty, which puts the coefficients of the last projection pass in the store before they are read.

A reconstruction pass covers the frame pair (t, t + 1) and issues the K selected columns at one per cycle, in the order of the selection list (one column with zero entries for an empty selection). In ModeReconstruct the MAC array multiplies the coefficient row of column k by conj(V16[t][k]) in operand set 0 and by conj(V16[t + 1][k]) in set 1, and accumulates over k in the projection accumulators, with the latency of a projection pass. A pass starts only when three conditions hold: 128 cycles have passed since the first issue of the pass before (the pass timer, which also spans the tiles), the beat queue has room for the pass, and for the first pass of a tile the velocity estimate can take a whole tile. The tile ends with the issue of the last column of its last pair, and the next tile's projection can start in the following cycle.

A run clear lets the tile in use finish its block. When that tile ends, the scheduler raises ``recon_hold``, which keeps the next tile from starting its first reconstruction pass, and waits for ``recon_idle``, which is high when no beat is reserved in the beat queue. Every pass reserves its beats when it starts, so the beats of the last frame pair and any beat still queued have left by then, and the abort follows. The next tile's projection may run in the meantime, and the abort drops it.

.. list-table::
   :header-rows: 1

   * - path
     - latency (cycles)
   * - column issue to coefficient row and V16 pair at the array
     - 7 (CoefLatency, as for the projection)
   * - column issue to coefficient store read
     - 6
   * - issue of the last column of a pair to accumulators complete
     - 12
   * - accumulators complete to first beat in the queue
     - 4

Coefficient store. At the end of every projection pass, each part of the 48-bit sums of both operand sets is converted to c = sat24(floor((Y + 2^(18 - s)) / 2^(19 - s))) in three steps, s being FILTER.SHIFT. The shift m = 18 - s (3 to 34 bits) is split as m = 3 + 8a + b with a from 0 to 3 and b from 0 to 7, both taken from 15 - s. The first stage registers Y shifted right by 3 + 8a, as 32 bits, the sign of Y and a flag that the shifted bits above bit 31 are copies of it. The second stage shifts by b, which gives Z = floor(Y / 2^m), and registers floor(Z / 2), the bit below it and the saturation test. In the next cycle the store is written with c = sat24(floor((Z + 1) / 2)), whose add is 24 bits wide. The write comes two cycles after the pass's accumulators are complete, and the first reconstruction read of the tile comes six cycles after the write at the earliest, because the reconstruction waits for the side pipeline to empty. The store has two ysr_ram_1r1w banks of max_frames / 2 rows of 3,072 bits (64 pixels of 24+24 bits), the even columns of the selection list in bank 0 and the odd ones in bank 1. A projection pass writes its two columns into the two banks at the address of its pair, and a reconstruction reads both banks at column k / 2 and keeps the bank of k mod 2. The store is written only in the projection passes of a tile and read only in its reconstruction, so reads and writes never meet.

V16 supply. The reconstruction needs V[t][k] and V[t + 1][k] in the same cycle. They lie in one 2x2 block at different quarters, hence in different banks. The projection port of the store has a second row input (p_rd_row_b) for its read from the copy in A, so the reconstruction reads V[t][k] from V and V[t + 1][k] from the copy in one cycle, through the same column lookup as the projection. The projection drives both rows with t, so its reads are unchanged. Each entry is converted by ysr_coef_convert with 16 bits, 15 fraction bits and the symmetric limit of 32767, alongside the 24-bit conversion of the projection. When N is odd, the second frame of the last pair reads the padded row N, whose result is not emitted.

Rounding. At the end of a pass the 128 accumulators are copied in one cycle into eight slots of 16 pixels, each an instance of ysr_ram_1r1w of one 1,536-bit word, slot 4s + b holding pixels 16b to 16b + 15 of frame t + s. The slots are drained one per cycle (D = 8, four slots for the single frame of an odd N). Each drained slot keeps bits 47 to 17 of every sum, Z = floor(X / 2^17), and rounds it to x = sat16(floor((Z + 1) / 2)), whose saturation test looks at the bits of Z above bit 16 and whose add is 16 bits wide. The filter shift is already in the coefficients, so this rounding is the same for every context. Pixels at or beyond P in the last tile are forced to zero. The result is one 512-bit beat per slot, in the order of the filtered stream.

Stream packing. The rounded beats enter a queue of 16 beats with flip-flop storage, which a kill or a new job empties at once. A pass reserves its eight (or four) beats when it starts, so the queue never overflows and the array never waits on a pass in flight. The head of the queue goes to the filtered stream when FILTER.ENSEMBLE is set, with ``block_last`` on beat 3 of frame N - 1 and ``last`` on that beat of the last tile, and in the same cycle to the velocity estimate when FILTER.VELOCITY is set. With only the velocity image, the queue drains at one beat per cycle. Nothing is subtracted, and the power path sees the same passes and banks as without the enables, so the power image is bit-identical.

Image stream. ysr_pd_image passes the power beats through unchanged while the velocity image is off. With it on, the velocity beats of ysr_pd_velocity and the power beats share the stream in groups of four. The source whose beat is shown first keeps the stream until four of its beats are taken, and a shown beat is never withdrawn except by an abort. ``last`` is set on the final beat of whichever source finishes second, and that beat ends the image. The owner is chosen from the ungated valids of the two sources, and a kill clears ``image_valid`` only at the output, so the kill input does not reach the owner or the beat select.

Per tile the reconstruction takes ceil(N/2) passes of max(K, 128) cycles, plus the wait for the side pipeline after the projection, about 14 cycles. The last pass ends with the issue of its last column, so while the streams are ready a tile ends before the sum of its passes (see the measured results). The filtered stream offers at most 8 beats per 128 cycles.

Scheduler
---------

The scheduler is split into five modules. ysr_svd_sched contains the other four, registers the SVD settings
and captures the settings of each job at its selection.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ysr_svd_sched
     - settings register, context masks, job settings, stream sideband, busy and counter outputs
   * - ysr_svd_vtime
     - virtual times, the two least-value trees, the scheduling actions, the charge of the running job and the
       preemption test
   * - ysr_svd_ring
     - ready counts, frames to go, held and owed frames, ring index and frame number of the next ensemble,
       ring release
   * - ysr_svd_phase
     - phase sequencing with the save and restore phases, kill and run clear of the running job, job context
       and tag, unit starts and stream starts and aborts
   * - ysr_svd_suspend
     - one suspended-job record per context (chapter Save and restore)

Settings. The SVD settings of every context (``svd_cfg``) are registered at the scheduler's input, and every
job reads them from that register. A setting changes only while its context is stopped, and a run set comes at
least three cycles after a register write (interface chapter Context control and interrupts, section Bus
timing), so a job never sees the register stage. In the cycle of a run set the count of frames to go is loaded
from N and H at the port, because the ports of ysr_svd allow a setting to change in that cycle. The register
removes the path from the port into the frame numbers of the contexts, which missed the clock when ysr_svd was
synthesized alone (chapter Timing).

Per context the scheduler keeps the ready-ensemble count, the frames to go until the next ensemble is ready, the held and owed frame counts, the ring index and frame number of the next ensemble, and a 48-bit virtual time. A frame event of a running context adds a held frame and counts down the frames to go. When that count reaches zero, the ready count increments and the count restarts at H (it starts at N after run set). A job start decrements the ready count and advances the ring index by H modulo RING_FRAMES. Releases are added into a per-context owed count and issued one context per cycle. At the end of a run clear the owed count adds the held count from its register, which then equals the new held count because no frame is held and no job of the context ends in that cycle. A frame written while run is clear is added last, so the frame event reaches the owed count through one increment.

Virtual time. The stride per served cycle, round(65536 / weight), comes from a 256-entry constant table, so the per-cycle charge is a 48-bit add and no divider is needed. The charge of the running job is applied in the cycle after the job ends. Two pipelined least-value trees (three stages for eight contexts) run over the virtual times: one over the contexts that may be selected, other than the one whose job is running, and one over the backlogged contexts whose lift is not pending. The engine is idle for the whole settling time before a selection, so leaving the running context out changes no selection, and during a job the first tree gives the least value that the preemption test needs. The scheduler takes one action per cycle, in this priority:

1. Charge the job that just ended.
2. Lift every pending context to the least backlogged value if below it.
3. Subtract the least backlogged value from every context (clamped at 0).
4. Start a job for the least selectable context.

Actions 2 to 4 wait until the trees have settled on the current values, which takes four cycles after any change of a value or of the backlogged set. The selected context is checked again against the current state before its job starts.

Bound. A context is selected only while it has the least value, so after its job its value exceeds the least value by at most the charge of one job. A lifted value is never above the least value, and retained values only fall under the subtraction. After the subtraction every value is therefore at most the largest job charge. A full-size job (N = 256, P = 32,768, 31 sweeps) takes fewer than 2^26 cycles and the largest stride is 2^16, so every value is below 2^42. Values are kept in 48 bits and the charge saturates.

Phase sequencing. A selected job spends one cycle computing its tile count (ceil(P/64), from a 9x9-bit product), then runs the Gram phase, the eigensolver, the ranking, the cutoff phase when the extension is on, and the projection phase in turn. A kill of the job's context aborts every unit at once. A run clear is latched and takes effect at the end of the tile in use in the Gram and projection phases, and at once in the other phases. With either filter enable set, a tile of the projection phase ends when the last beat of its reconstruction has left (section Reconstruction). The filter settings of the context are latched with the rest of the job at selection. The filtered ensemble is announced with the image at the start of the projection phase, and the job ends when both its image and its filtered ensemble have left. An abort pulses the abort of each stream that was announced and has not ended. The aborted job then ends without releasing frames. The context is held busy until its reads are back, and then all its held frames are released in one record. A job of a preemptible context can instead end its eigensolver phase in a save and be suspended, and a resumed job runs a restore in place of its Gram phase (chapter Save and restore, section Scheduler sequencing).

Budget
------

The budget below counts cycles of the engine per job. Tile fetch latency is hidden except for the first tile of each phase.

.. list-table::
   :header-rows: 1

   * - phase
     - cycles
     - N = 200, P = 20,480, K = 199
   * - Gram
     - T (N(N+2)/4 + N) with T = P/64 tiles
     - 3.3 M
   * - eigensolver
     - see the Jacobi unit
     - 5.1 M (10 sweeps)
   * - ranking
     - ceil(N/16)(N + 40)
     - 3,120
   * - cutoff phase (extension on, LO_MAX - LO = 50)
     - ceil((LO_MAX - LO + 1)/2) N + 2N + 49
     - 5,649
   * - projection
     - T ceil(K/2) N
     - 6.4 M
   * - reconstruction (either enable set)
     - T ceil(N/2) max(K, 128)
     - 6.4 M (K = 200)

Measured results
----------------

The testbench runs ysr_svd in a reduced build (32 frames, 1,024 pixels, eight contexts) with a random-latency tile port, a frame source that respects the ring, and an image sink with random backpressure. The Gram matrix of every completed job is compared entry by entry with the reference model, and every image with a float64 reference computed from the SVD of the ensemble. The suites are run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - figure
     - measured
     - target
     - suite and test
   * - image NRMSE, 50 dB clutter-to-blood ratio, N = 8 and 16, 128 pixels
     - -68.2 dB worst of 6 images
     - at most -50 dB
     - svd, GramAndImageTest
   * - image NRMSE, rank-one clutter with lo = 2, repeated top eigenvalue
     - -71.5 dB worst
     - at most -50 dB
     - svd, CornerTest
   * - all-zero ensemble, empty selection
     - every power exactly 0
     - 0
     - svd, CornerTest
   * - SVD cycles served, weights 1:2:4:8, 330 jobs (N = 8, H = 4, 8x8 grid, sweep limit 2)
     - 0.0667, 0.1332, 0.2667, 0.5334
     - 1/15, 2/15, 4/15, 8/15 within 5%
     - svd_fairness, FairnessTest
   * - share of a weight-1 context that runs dry after each job, against weight 8
     - 0.1108
     - 1/9 within 25%
     - svd_fairness, IntermittentTest
   * - jobs of two weight-1 contexts in the 20 jobs after one restarts
     - 10 and 10
     - equal within 2
     - svd, RestartTest
   * - next job after a kill in mid-tile, with 20 stale beats arriving during it
     - Gram exact, NRMSE -61.6 dB
     - exact, at most -50 dB
     - svd, KillTest
   * - run clear in the Gram phase
     - no image, all held frames released, restart at frame 0
     - as specified
     - svd, RunClearTest
   * - run clear with the next tile's reads in flight, 68 stale beats arriving in another context's Gram phase
     - Gram exact, NRMSE -68.4 dB, victim frames released
     - exact, at most -50 dB
     - svd, StaleReturnsTest
   * - run clear and kill in the projection phase
     - image aborted after 4 and 1 beats, no beat after the abort, frames released
     - as specified
     - svd, ProjectionAbortTest
   * - filtered ensemble, N = 7, K = 6, P = 100 (two tiles), shift 6, against an integer model of the reconstruction
     - all 700 samples equal, pixels past P zero
     - exact
     - svd, FilteredEnsembleTest
   * - same ensemble against float64 S V_b V_b^H
     - NRMSE -82.0 dB
     - none given (shows the meaning of the samples)
     - svd, FilteredEnsembleTest
   * - power image of the same ensemble with the filtered ensemble, and with it and the velocity image
     - bit-identical to the image with both off
     - bit-identical
     - svd, FilteredEnsembleTest
   * - velocity phases against round(atan2(Im R, Re R) 2^15 / pi) of the rounded samples
     - within 1 LSB, four velocity beats in one group
     - within 2 LSB
     - svd, FilteredEnsembleTest
   * - run clear and kill while the filtered ensemble streams (two tiles, both enables), then a filtered job of
       another context
     - run clear after one whole block, image and filtered stream aborted, no beat after the aborts, frames
       released, the next job's blocks complete and its NRMSE -102.8 dB
     - as specified
     - svd, FilteredAbortTest
   * - tile reconstruction from the last projection issue to the tile end, beyond ceil(N/2) max(K, 128)
     - -43 cycles (no pass waited on the streams)
     - at most 64
     - svd, FilteredEnsembleTest
   * - preemption point to hand-over, L = 40, W = 8, nothing else on the bus
     - 69 cycles at N = 16, 24 at N = 8
     - at most 221 and 172 (interface chapter Jacobi save and restore, section Timing)
     - svd_preempt, SaveRestoreTimingTest
   * - start of the restore (Gram unit in ModeRestore) to the first step of the next sweep, same bus
     - 213 cycles at N = 16, 103 at N = 8
     - at most 308 and 268, at least B^2 (64 and 16)
     - svd_preempt, SaveRestoreTimingTest
   * - job resumed while its first tag is held by a killed job with 5 reads late
     - fresh tag, outputs bit-identical to the job run alone
     - bit-identical
     - svd_preempt, FreshTagTest

The Gram and projection datapaths are also tested alone at full size (suite svd_gram): exact Gram entries for N = 4, 5 and 8 with random and extreme pixels, and exact projection accumulators against integer sums. In the same suite, stale_returns_dropped cancels a job with reads in flight and starts the next job at once. The old returns arrive during the next job, with random beat fields on the idle bus. The next job's Gram matrix must be exact, and the pending outputs per tag and per context must follow the returns counted by the testbench.

The MAC array is also tested alone (suite svd_mac), against an integer model of every Gram sum and of every accumulator in every cycle. reconstruct_exact streams reconstruction passes of one to nine frames with idle cycles between them and first flags in mid-stream, with full-scale coefficients and V components of +-32767 among random values. reconstruct_full_scale sums passes of 20 to 30 frames with every operand at an extreme. modes_mixed interleaves Gram frames with projection and reconstruction passes, and gram_and_projection_exact runs the two earlier modes alone with extreme pixels, held rows and coefficients. Each Gram sum must come 12 cycles after its frame.

The power Doppler unit is tested alone at full size as well (suite svd_pd). rank_selection ranks nine sets of eigenvalues (N from 8 to 40, with ties, zeros of both signs, subnormals and cutoffs past N) and compares the selected columns with an independent ranking. It also checks that done stays low in reset, pulses once per start, and comes only after every eigenvalue has been read. coefficient_rounding converts 2,048 V entries (ties, saturation, zeros, subnormals and infinities) and compares each with an integer model of rounding to nearest even. coefficient_shift writes projection sums into the coefficient store at each of the 32 filter shifts (three pairs of columns per shift, with sums at the saturation limits, at ties, at the 48-bit limits and at random) and reads every column back through the reconstruction port. Each of the 24,576 parts must equal sat24(floor((Y + 2^(18 - s)) / 2^(19 - s))) computed on Python integers, and 4,854 of them are at a limit.

Velocity unit
-------------

The velocity unit (ysr_pd_velocity) takes the rounded filtered samples of the reconstruction, accumulates the lag-one autocorrelation R of every pixel over the frames of a tile, turns each R into a phase with a pipelined CORDIC (ysr_cordic) and sends the phases as velocity beats of the image stream. It takes one beat of 16 pixels per cycle without backpressure and converts one pixel per cycle.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ysr_pd_velocity
     - previous-frame samples, product and accumulator pipeline, two accumulator banks, two output slots
   * - ysr_cordic
     - normalization, quadrant fold, 16 vectoring iterations, rounding to a 16-bit phase

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - port
     - dir
     - use
   * - ``cancel``
     - in
     - one-cycle pulse that drops every tile, phase and beat in flight
   * - ``sample_valid``, ``sample_data``, ``sample_beat``
     - in
     - one beat of 16 rounded samples (``iq16_t``, pixel k in bits 32k+31:32k), pixels 16b to 16b+15 of the tile, always taken
   * - ``sample_first_frame``, ``sample_last_frame``, ``sample_last_tile``
     - in
     - the beat belongs to frame 0, to frame N-1, to the job's last tile
   * - ``tile_ready``
     - out
     - the unit can take every beat of one more tile
   * - ``velocity_valid``, ``velocity_ready``, ``velocity_data``, ``velocity_last``
     - out, in, out, out
     - 32 phases per beat, pixel k in bits 16k+15:16k, ``last`` on the fourth beat of the final group

Accumulation
~~~~~~~~~~~~

The unit keeps the samples of the previous frame of the tile in registers (64 pixels of 32 bits). A beat reads the 16 stored samples of its pixels and writes its own in their place. Stage 1 forms the four 16x16 products of x[t+1] conj(x[t]) for every pixel of the beat, and stage 2 adds them into the real and imaginary parts in two slices, bits 0 to 15 with their carry and the bits above. Stage 3 adds the parts into the pixel's accumulator. Each accumulator component is held as a 16-bit low half, a 24-bit high half and a 2-bit pending carry, and the low slice of a product adds into the low half while the previous carry adds into the high half, as in the MAC array. No add in the unit is wider than 25 bits.

A beat of frame 0 clears the accumulators of its pixels instead of adding, so a bank needs no clearing between tiles, and a tile of one frame gives R = 0. The sum of at most 255 products of 16-bit samples stays below 2^39, so the 40-bit accumulator is exact.

Banks and tile_ready
~~~~~~~~~~~~~~~~~~~~

There are two accumulator banks, and a tile takes the next bank with its first beat (beat 0 of frame 0). When beat 3 of the tile's last frame has been added, the bank holds its complete tile and waits for the drain. The drain shifts the bank down by one pixel per cycle for 64 cycles, resolves the pending carry of the pixel that leaves and hands it to the CORDIC. The bank is free again when the drain ends.

``tile_ready`` is high while the bank that the next tile would take is free. It falls only in the cycle after a first beat is taken, and rises when a drain ends or after a cancel. A sequencer that sees it high can therefore start a tile and send the first beat any number of cycles later. It must not start a second tile before the first beat of the started one has been sent and ``tile_ready`` is high again. While the other bank is free, a tile can begin in the cycle after the previous tile's last beat, and with the image stream ready a bank is free 69 cycles after its tile's last beat.

CORDIC
~~~~~~

The CORDIC works at a fixed width of 25 bits. Stage 1 counts the redundant sign bits that both components of R share, and stage 2 shifts both by that count and keeps the top 21 bits with two guard bits below them. Stage 3 folds the left half plane onto the right one by negating both components, with the angle starting at pi. Sixteen vectoring iterations follow, one per stage, each adding or subtracting atan(2^-i) from a constant table in units of pi / 2^21. The last stage rounds the 22-bit angle to the 16-bit phase, so pi and -pi both come out as -32768. An R of zero is flagged at the input and gives exactly 0, because the iterations would otherwise leave the sum of the table.

After 16 iterations the remaining angle is at most atan(2^-15), a third of an output step. The table entries, the truncated shifts and the final rounding add less than one more step, which keeps the phase inside the 2 LSB bound of the specification. The CORDIC has a latency of 20 cycles and takes one pixel per cycle. It carries a tag type parameter through its pipeline, and a cancel clears its valid bits.

Output
~~~~~~

The phases of a tile are written into one of two output slots of 64 phases, and a slot leaves as two beats. Slot 0 and slot 1 form a group of four beats, and the slots are sent in turn, so a tile's drain waits until the earlier contents of its slot have been sent. When the job's last tile lands in slot 0, slot 1 is marked as a zero slot with ``last`` on its second beat, which pads the image to a multiple of four beats. A cancel clears the banks, the slots and the valid bits of every stage, and ``velocity_valid`` is low in the cycle of the cancel.

.. list-table::
   :header-rows: 1

   * - path
     - latency (cycles)
   * - beat to accumulator
     - 4
   * - last beat of a tile to its first velocity beat, slot free and stream ready
     - 90
   * - last beat of a tile to its bank free, stream ready
     - 69
   * - CORDIC input to phase
     - 20

Per tile the unit needs 64 cycles of drain, while the reconstruction of a tile takes at least 128 cycles, so the unit never holds the sequencer while the image stream is ready. Against a stalled image stream the two banks and two slots hold four tiles before ``tile_ready`` stays low.

Velocity tests
~~~~~~~~~~~~~~

The unit is tested alone at full size (suite svd_velocity), and the CORDIC alone (suite svd_cordic), each by ``dv/run.py`` with the suite's name. Both suites pass on Verilator and on the team simulator (``make test-team-sim``). The testbench model computes R exactly from the samples and checks every phase within 2 LSB (modulo 2^16) of round(atan2(Im R, Re R) 2^15 / pi), and R = 0 for exactly 0. Padding beats must be zero, and ``last`` must fall on the final beat only.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus and check
   * - random_jobs
     - jobs of 1 to 5 tiles for N = 1, 2, 7, 8, 32 and 256 with full-scale, small, extreme, rotating and zero samples, random beat gaps, random ready and first beats up to 20 cycles after ``tile_ready``
   * - extreme_samples
     - samples of -32768, -32767, 0 and 32767, with the largest R of N = 256 on the real axis and at pi
   * - special_phases
     - R exactly zero by cancellation, R on each axis, at pi and just inside +pi and -pi, R of magnitude 1 in every quadrant, all-zero tiles and N = 1
   * - phase_steps
     - x[t] = 30000 exp(i t theta) for 64 values of theta, with v within 2 LSB of theta 2^15 / pi
   * - backpressure
     - six tiles of N = 1 against a stalled stream. Four tiles are taken and ``tile_ready`` stays low, then every beat must be correct once the stream moves.
   * - tile_ready_behaviour
     - high after reset, low from the cycle after the second of two back-to-back tiles until a drain ends, held while a sequencer waits up to 40 cycles before its first beat, and the two latencies of the table above
   * - odd_tile_count
     - jobs of 1 and 3 tiles, with two zero beats and ``last`` on the fourth beat of the final group
   * - cancel_mid_tile, cancel_mid_output
     - a cancel while a tile arrives (some with a beat in the cycle of the cancel), and with beats waiting for ready and tiles in the CORDIC. No beat of the old job may follow the cancel, ``tile_ready`` must be high in the next cycle, and the next job must be exact.
   * - reset_mid_traffic
     - a reset during a job, no beat after it, and the next job exact
   * - phase_accuracy (svd_cordic)
     - 292 corner values (every power of two near each axis and quadrant boundary, the 40-bit limits) and 60,000 random R of every magnitude, at a constant latency
   * - cancel_flushes (svd_cordic)
     - cancels at four points of a random stream. The results in flight must be dropped and every later input must come out.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - figure
     - measured
     - target
     - measured by
   * - largest phase error against atan2 of the exact R, unit tests
     - 1 LSB
     - 2 LSB
     - svd_velocity, svd_cordic
   * - phase error of the 60,116 non-zero CORDIC inputs (-1, 0, +1 LSB)
     - 3,568, 52,170, 4,378
     - within 2 LSB
     - svd_cordic, phase_accuracy
   * - phase steps x[t] = A exp(i t theta), distance from theta 2^15 / pi
     - at most 1 LSB
     - 2 LSB
     - svd_velocity, phase_steps
   * - ysr_pd_velocity alone at the slow corner, 600 MHz
     - 17 ps slack, 102,018 cells, 20,473 registers, area 14,505 um^2
     - slack at least 0
     - ``make synth TOP=ysr_pd_velocity LIST=rtl/svd.f``

The latest path of the synthesized unit is the 16x16 product of stage 1. The slack is the synthesis estimate of the layout, and the unit has not been placed and routed.
