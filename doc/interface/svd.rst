SVD engine
==========

The SVD engine (ysr_svd) filters one ensemble at a time. A job reads the ensemble from the context's ring through the DMA tile port, accumulates its Gram matrix, diagonalizes it, ranks the eigenvalues, projects every pixel onto the selected eigenvectors and streams the power Doppler image to the context's image program. A job is preempted only in its eigensolver phase, at the end of a sweep, and only when the chapter Jacobi save and restore allows it.

Ports
-----

``[C]`` marks an array over the contexts (``Cfg.num_contexts``). Struct types are those of ysr_pkg. The request and response structs of the tile port and the image beat are type parameters (``tile_req_t``, ``tile_rsp_t``, ``image_beat_t``).

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - port
     - dir
     - use
   * - ``run[C]``, ``dead[C]``
     - in
     - ContextControl run and dead bits
   * - ``run_set[C]``, ``run_clear[C]``
     - in
     - one-cycle pulses when run is set or cleared
   * - ``svd_cfg[C]``
     - in
     - ``ysr_svd_pkg::svd_cfg_t``: ENSEMBLE.FRAMES (N), ENSEMBLE.HOP (H), CUTOFF.LO, CUTOFF.HI, JACOBI_THRESHOLD, JACOBI_TOLERANCE, JACOBI_SWEEPS
   * - ``acq_cfg[C]``
     - in
     - only GRID.COLS and GRID.ROWS are used (pixel count P)
   * - ``weight[C]``
     - in
     - WEIGHT.SVD
   * - ``filter_cfg[C]``
     - in
     - FILTER.ENSEMBLE, FILTER.VELOCITY and FILTER.SHIFT (``filter_cfg_t``)
   * - ``adapt_cfg[C]``
     - in
     - CUTOFF_ADAPT, CUTOFF_CURVE and CUTOFF_LEVELS (``ysr_svd_pkg::adapt_cfg_t``)
   * - ``ring_frames[C]``
     - in
     - RING_FRAMES
   * - ``kill_valid``, ``kill_ctx``, ``kill_event``
     - in
     - a context was killed by the DMA (the event code is not used here)
   * - ``frame_valid``, ``frame_event``
     - in
     - a frame's last write response arrived (``frame_event_t``: context, ring index)
   * - ``release_valid``, ``release_data``
     - out
     - ring frames returned to the firing-credit scheduler (``ring_release_t``), no backpressure
   * - ``tile_req_valid``, ``tile_req_ready``, ``tile_req``
     - out, in, out
     - tile reads (``tile_req_t``)
   * - ``tile_rsp_valid``, ``tile_rsp``
     - in
     - tile returns (``tile_rsp_t``), always accepted
   * - ``image_valid``, ``image_ready``, ``image_beat``
     - out, in, out
     - power Doppler image beats (``image_beat_t``)
   * - ``image_start_valid``, ``image_start_ctx``, ``image_start_frame``
     - out
     - one-cycle pulse before the first beat of an image: context and number of the ensemble's first frame (32 bits)
   * - ``image_start_velocity``
     - out
     - with ``image_start_valid``, set when the image carries a velocity image
   * - ``image_start_record``, ``image_start_record_beats``
     - out
     - with ``image_start_valid``, set when the image carries a cutoff record, and the record's beat count
       (``RecordBeatsW`` bits)
   * - ``image_abort_valid``, ``image_abort_ctx``
     - out
     - one-cycle pulse when a started image will not be completed. No beat of that image is sent in that cycle or later
   * - ``filt_valid``, ``filt_ready``, ``filt_beat``
     - out, in, out
     - filtered ensemble beats (``filt_beat_t``, a type parameter)
   * - ``filt_start_valid``, ``filt_start_ctx``, ``filt_start_frames``
     - out
     - one-cycle pulse before the first beat of a job's filtered ensemble: context and N
   * - ``filt_abort_valid``, ``filt_abort_ctx``
     - out
     - one-cycle pulse when a started filtered ensemble will not be completed. No beat of it is sent in that cycle or later
   * - ``result_valid``, ``result_ctx``, ``result_sweeps``, ``result_offdiag``
     - out
     - one-cycle pulse when the eigensolver of a job finishes: sweeps used and the FP32 off-diagonal measure (JACOBI_RESULT, JACOBI_OFFDIAG)
   * - ``busy[C]``
     - out
     - the context holds SVD work (see below)
   * - ``engine_busy``
     - out
     - a job is running (SVD_BUSY counts its cycles)
   * - ``cycle_served[C]``
     - out
     - high in every cycle of a job of the context (SVD_CYCLES)
   * - ``job_completed[C]``
     - out
     - one-cycle pulse when a job of the context completes with its image and, with FILTER.ENSEMBLE set, its
       filtered ensemble (JOBS_DONE)
   * - ``chosen_lo``, ``chosen_hi``
     - out
     - lo and hi used by the job that pulses ``job_completed`` (CUTOFF_CHOSEN), valid with that pulse

Every output valid is low while ``rst_n`` is asserted.

Ensembles
---------

Frames of a context are numbered from 0 in the order they are written after run is set, and they are written in ring order, so frame f is at ring index (r0 + f) mod RING_FRAMES, where r0 is the ring index carried by the first frame event after run set. Ensemble k holds frames kH to kH+N-1 and is ready when frame kH+N-1 has been written. The engine keeps a count of ready ensembles per context and always runs the oldest ready ensemble of the context it selects.

Job order
---------

Each context has a virtual time. A running job adds round(65536 / WEIGHT.SVD) to its context's virtual time for every cycle it runs (a weight of 0 counts as 1), and the sum is applied when the job ends. When the engine is free, it starts the oldest ready ensemble of the context with the least virtual time among the contexts that have run set, are not dead and have a ready ensemble. A tie goes to the lowest context number.

A context is backlogged while it has run set, is not dead, and has a ready ensemble or a running job. When a context becomes backlogged, or its run is set, its virtual time is raised to the least value among the other backlogged contexts if it is below it, and kept otherwise. A context that runs out of ready ensembles for a short time therefore keeps what it has used beyond its share. The least value among backlogged contexts is subtracted from every virtual time between jobs (values below it become 0), so values stay below 2^42 and are held in 48 bits.

Within a job the phases are always, in order: Gram accumulation, conversion and Jacobi sweeps, eigenvalue ranking, projection and power with the image stream. With FILTER.ENSEMBLE or FILTER.VELOCITY set, each tile of the last phase is followed by its reconstruction (chapter Filtered ensemble and velocity). With the adaptive cutoffs on, ranking is followed by the Doppler pass and the scan that choose lo and hi, and by the selection of the columns at lo and hi (chapter Adaptive cutoffs). The job tag (JobTagW bits) increments with every job. A job does not start while returns of its tag from an earlier job are outstanding.

Tile reads
----------

A tile is 64 pixels (256 bytes) of every frame of the ensemble. The Gram phase and the projection phase each read tiles 0 to ceil(P/64)-1 in order. For each tile one request is issued per frame, rows 0 to N-1 in order, with ``ring_index`` the ring position of that frame, ``row`` its position in the ensemble, ``tile`` the tile number, and ``ctx`` and ``tag`` of the job. The reads of the next tile are issued while the current tile is used, so up to 2N requests of one job can be outstanding.

Every request must be answered by four beats (``beat`` 0 to 3, pixels 16b to 16b+15 in beat b, pixel k of a beat in bits 32k+31:32k), and the returns of one tag must arrive in request order. A return whose tag is not the running job's is counted and dropped. A return with ``flushed`` set is counted and not written. Returns are counted per tag, and a context stays busy until every request it issued has returned.

Image stream
------------

The image of ensemble k is announced by ``image_start_valid`` with the context and frame number kH, then follows as four beats per tile, tiles in order. Each beat carries 16 FP32 powers, pixel k of the beat in bits 32k+31:32k, in the same walk order as the frames. ``last`` is set on the final beat of the image. Pixels past P in the last tile carry power 0. The power of a pixel is the sum over the eigenvalue ranks lo to hi-1 (ranks counted from 0 in descending order, ties broken by the lower column index) of the squared magnitude of its projection onto that eigenvector. Eigenvalues are compared as FP32 values, and a subnormal eigenvalue counts as zero. The projection uses the eigenvector entries rounded to nearest even to 24-bit fixed point with 22 fraction bits, saturated to the range -2 to 2 - 2^-22. A subnormal entry converts to zero. An empty selection gives an image of zeros.

With FILTER.VELOCITY set, the image stream also carries the velocity image of the chapter Filtered ensemble
and velocity, in beats with ``velocity`` set. Each velocity beat holds 32 phases, pixel k of the beat in bits
16k+15:16k, and the velocity beats of an image are padded with zero beats to a multiple of four. Power beats
and velocity beats each keep walk order and may interleave at four-beat boundaries. ``last`` is set on the
final beat of the image, whichever kind it is. A cutoff record (chapter Adaptive cutoffs) follows every
power and velocity beat of its image in beats with ``record`` set, and then ``last`` is on its final beat.

Filtered stream
---------------

With FILTER.ENSEMBLE set, a job announces its filtered ensemble by ``filt_start_valid`` once its power Doppler
phase starts, and then sends one block per tile, tiles in order, each block frames 0 to N-1 in order, four
beats per frame. Beat b of a frame holds pixels 16b to 16b+15 of the tile, pixel k of the beat in bits
32k+31:32k with the in-phase part in the low half. ``block_last`` is set on the final beat of each block and
``last`` on the final beat of the job's last block. A job stopped before its last block pulses
``filt_abort_valid`` instead. With FILTER.ENSEMBLE clear the stream stays idle.

``filt_start_valid`` is pulsed in the same cycle as the ``image_start_valid`` of the same job. A kill event of
the running job's context is followed in the next cycle by ``image_abort_valid`` and ``filt_abort_valid`` for
the streams that were started, and a beat can still be taken in the cycle of the kill event itself. After a
run clear both aborts come in one cycle, two cycles after the last beat of the block of the tile in use has
been taken. A stream whose last beat has been taken is not aborted.

Ring release
------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - event
     - release
   * - job k completes
     - H frames of its context, in one record, when its last image beat has been accepted, and with
       FILTER.ENSEMBLE set its last filtered beat as well
   * - run cleared
     - every frame the context holds (written and not released), in one record, once the context has no job and no outstanding tile read
   * - frame written while run is clear
     - that frame, at once

Releases of different contexts in the same cycle are issued one per cycle, lowest context first, and several pending releases of one context may be merged into one record. On run clear the ready count and ensemble number of the context are also cleared, so setting run again starts at ensemble 0.

Kill and run clear
------------------

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - phase of the context's job
     - kill event of the context
     - run cleared
   * - Gram
     - aborted at once
     - abandoned at the end of the tile in use
   * - Jacobi or ranking
     - aborted at once
     - abandoned at once
   * - Doppler pass
     - aborted at once
     - abandoned at the end of the pass
   * - scan and selection
     - aborted at once
     - abandoned at the end of the selection
   * - projection and power
     - aborted at once, ``image_abort_valid`` for the started image and ``filt_abort_valid`` for the started
       filtered ensemble
     - abandoned at the end of the tile in use (after its reconstruction), ``image_abort_valid`` and
       ``filt_abort_valid``
   * - no job of the context
     - no effect on the engine
     - held frames released

A kill event or a ``run_clear`` pulse is taken by the scheduler in the cycle after it is asserted, under the rule of the phase that the job is in then. A run clear in the last cycle of a phase therefore follows the rule of the next phase: after the last cycle of ranking the job is abandoned at the end of the Doppler pass (or at once without the adaptive cutoffs), after the last cycle of the selection at the end of the first projection tile, with its image announced and aborted, and after the last cycle of the projection phase the job has completed. A kill in the last cycle of a phase aborts the job at once, whichever phase follows.

An aborted or abandoned job writes no complete image, releases no frames by itself, and does not pulse ``job_completed``. Its cycles count in ``cycle_served`` and in its context's virtual time. A killed context is not scheduled while dead, and its frames are released when its run is cleared. Tile reads still outstanding for the job are counted down and dropped by tag, and the context's ``busy`` stays high until they are all back. Another context's job can start at once.

``busy[c]`` is high while context c has a running job, a run clear in progress, an outstanding tile read or a release not yet issued.
