Save and restore
================

Preemption touches five units. The SVD scheduler decides and sequences, the eigensolver stops at a sweep
boundary, reads its store out and writes it back, ysr_svd frames the save image and parses its header, the
tile fetch reads the save area, and the DMA engine writes and reads host memory. The signals between them are
listed here. Their behaviour at the block's ports and registers is specified in the interface chapter Jacobi
save and restore.

Scheduler and eigensolver
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - signal
     - dir
     - meaning
   * - ``hold_request``
     - to solver
     - level. Sampled at the end of every sweep after which another sweep follows. When high, the solver
       stops there instead of starting the next sweep.
   * - ``held``
     - from solver
     - one-cycle pulse when the solver has stopped at a sweep boundary with no item in flight and every write
       landed. ``held_state`` (``solver_state_t``) is valid from this pulse until the solver leaves the
       held state.
   * - ``save_valid``, ``save_ready``, ``save_data`` [511:0], ``save_last``
     - from solver
     - the store blocks in the order of the save image, two per beat, starting after ``held``. ``save_last``
       marks the beat with the last block. When the block count is odd the high half of that beat is zero.
   * - ``hold_release``
     - to solver
     - one-cycle pulse in the held state: the store is handed over and the solver returns to idle without a
       ``done`` or ``stopped`` pulse
   * - ``hold_continue``
     - to solver
     - one-cycle pulse in the held state: the save was cut. The solver drops the rest of its read-out and
       starts the next sweep.
   * - ``start_resume``, ``start_state``
     - to solver
     - with ``start_valid``: the job is a resumed one. The solver takes the restore stream instead of
       converting the Gram matrix, then runs sweep ``start_state.sweeps + 1`` onward with the registers of
       ``start_state``.
   * - ``restore_valid``, ``restore_ready``, ``restore_data`` [511:0]
     - to solver
     - the store blocks of the save image, header removed, in the order in which they were saved, two per beat.
       The solver takes the B (B + 1) / 2 + B^2 blocks and ignores the rest of the last beat.

A kill ends the held state and the restore like any other state of the solver.

Scheduler and the rest of the SVD engine
----------------------------------------

The scheduler keeps, per context, at most one suspended job: its ensemble's first frame number, ring base,
sweep count, whether its save has been answered, and whether a save of the running job was cut. A resumed job
is launched with ``gram_start`` in ``ModeRestore``. In that mode ysr_gram's tile fetch reads the save area,
save_chunks(N) requests of 256 bytes in address order through both halves of the tile buffer, and ysr_gram
gives the save image back as a stream of 512-bit beats (``restore_valid``, ``restore_ready``,
``restore_data``), four beats per request in address order, header first. ``gram_done`` pulses after the last
beat of the stream has been taken.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - signal
     - dir
     - meaning
   * - ``preempt_enable``, ``preempt_slack`` [23:0], ``preemptible`` [C]
     - to sched
     - settings from the registers
   * - ``jacobi_hold_request``, ``jacobi_hold_release``, ``jacobi_hold_continue``
     - from sched
     - to the solver's ``hold_request``, ``hold_release`` and ``hold_continue``
   * - ``jacobi_held``, ``jacobi_held_sweeps`` [4:0]
     - to sched
     - the solver's ``held`` pulse and ``held_state.sweeps``
   * - ``save_start``, ``save_abort``
     - from sched
     - one-cycle pulses. ``save_start`` follows ``jacobi_held`` of a preempted job, and ysr_svd then frames
       the save image (header from the job and ``held_state``, blocks from the solver, zero padding) into a
       beat FIFO towards the DMA engine. ``save_abort`` ends a save on a kill, a run clear or a cut.
   * - ``save_issued_valid``, ``save_issued_ctx``, ``save_cut_valid``, ``save_cut_ctx``, ``save_done_valid``,
       ``save_done_ctx``
     - to sched
     - the DMA engine's pulses, each with its context
   * - ``job_resume``
     - from sched
     - high for the whole of a resumed job. ``jacobi_start_valid`` then starts the solver with
       ``start_resume``.
   * - ``resume_sweeps`` [4:0], ``job_first_frame`` [31:0]
     - from sched
     - the record of the resumed job, for the header check, and the ensemble's first frame for the header
       of a save
   * - ``restore_header_ok``, ``restore_header_bad``
     - to sched
     - one-cycle pulse when ysr_svd has compared the header of the restore stream. ``ok`` comes with the solver
       registers latched for ``start_state``, and the scheduler then starts the solver. ``bad`` is followed by
       ``header_kill_valid`` towards the DMA engine, and the job ends when the kill comes back.
   * - ``suspended`` [C], ``job_suspended`` [C], ``job_resumed`` [C], ``save_cut_count`` [C]
     - from sched
     - PREEMPT_STATUS and one-cycle counter pulses, through ysr_svd to the registers

Scheduler sequencing
--------------------

The scheduler adds two phases to the job sequence, PhaseSave and PhaseRestore, and a suspended-job record per
context (ysr_svd_suspend). The record holds the ensemble's first frame number, its ring base, the sweep count at
the hold and whether the save has been answered. The live charge Q of the running job (``charge_q`` in
ysr_svd_vtime) is a register of its own beside the stored virtual times, and it is added to V(c) at the job's
end or at its hand-over.

Preemption test. ysr_svd_vtime compares the least virtual time among the selectable contexts other than the
running one with the running context's value. The selection tree leaves the running context out, which changes
nothing for selection because the engine is idle for the whole settling time before it. The product
SLACK x S(c) is split across two stages, two 12 x 17-bit products of the registered SLACK and then their sum.
The test V(d) + SLACK x S(c) < V(c) + Q is registered with PREEMPT.ENABLE and the context's PREEMPTIBLE, and
ysr_svd_phase registers it once more into ``jacobi_hold_request`` in PhaseJacobi after the
solver has started, unless a save of the job was cut or the context is stopping. The solver samples the request
at the end of every sweep that another sweep follows, and the values behind it are then at most six cycles
old.

.. list-table::
   :header-rows: 1
   :widths: 40 20

   * - value
     - cycles to ``jacobi_hold_request``
   * - virtual time or selectable set
     - 6 (three tree levels, the sum, the test, the request)
   * - SLACK
     - 6 (register, products, sum, the sum with V(d), the test, the request)
   * - charge Q, PREEMPT.ENABLE, PREEMPTIBLE
     - 3

Save. A ``jacobi_held`` pulse in PhaseJacobi is always a preemption, because the solver holds only on request.
The scheduler answers with ``save_start`` in the next cycle, keeps the sweep count, and waits in PhaseSave.
``save_issued_valid`` of the job's context ends the phase with ``jacobi_hold_release``, a ``job_suspended``
pulse and PhaseEnd, where the charge is applied as at the end of a job and the record is written. No frames
are released and ``job_completed`` stays low. ``save_cut_valid`` instead gives ``jacobi_hold_continue``,
``save_abort`` and a ``save_cut_count`` pulse, marks the job as cut and returns to PhaseJacobi with the solver
still launched. ``save_done_valid`` marks the record answered whenever it comes, and ``save_start`` clears
the mark.

Selection and resume. A context with a record counts as backlogged, and it is selectable only once the record is
answered. Its selection then resumes the job before any of its ready ensembles: the job takes the next tag
under the rule of a fresh job, its ring base and first frame come from the record, ``resume_sweeps`` carries the
record's sweep count, and the ready count and the next ensemble's ring index stay as they are.
``job_resume`` is high for the whole job. PhaseLaunch starts the Gram unit in ModeRestore, pulses
``job_resumed`` and drops the record, and PhaseRestore waits for ``restore_header_ok`` before PhaseJacobi
starts the solver. After ``restore_header_bad`` the job stays in PhaseRestore until the kill of the context
aborts it.

Kill and run clear. A kill or a run clear aborts the job at once in PhaseSave, with ``save_abort``, and in
PhaseRestore. A kill drops the record of its context, also in the cycle of the hand-over. A run clear keeps the
record and the frames until the save is answered, or until the context is dead, and then releases every held
frame and drops the record. A resumed job releases H frames at its end like any job.

Selection after a hand-over. ``save_issued_valid`` in cycle t gives PhaseEnd and the charge in t + 1, the
trees settle on the new value by t + 6, and the next selection comes at t + 6, or at t + 11 when the values
are first lowered by the least backlogged value. This is within the 16 cycles of T_select in the interface
chapter.

ysr_svd and the DMA engine
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - signal
     - dir
     - meaning
   * - ``save_start_valid``, ``save_start_ctx``
     - to DMA
     - one-cycle pulse before the first beat of a save
   * - ``save_valid``, ``save_ready``, ``save_beat`` (``save_beat_t``)
     - to DMA
     - the save image: four header beats, the block beats, and zero beats to a multiple of four. ``last`` is
       set on the final beat.
   * - ``save_abort_valid``, ``save_abort_ctx``
     - to DMA
     - one-cycle pulse: the save will not be completed. No beat of it is sent in that cycle or later. Bursts
       already issued complete.
   * - ``save_issued_valid``, ``save_issued_ctx``
     - from DMA
     - one-cycle pulse when the last burst of a save has been issued on the address channel
   * - ``save_cut_valid``, ``save_cut_ctx``
     - from DMA
     - one-cycle pulse when a save is cut by the hold limit. The DMA takes and discards every later beat of
       that save up to the one with ``last``, or up to ``save_abort_valid``.
   * - ``save_done_valid``, ``save_done_ctx``
     - from DMA
     - one-cycle pulse when the last write response of a save has returned and every response was OKAY
   * - ``header_kill_valid``, ``header_kill_ctx``
     - to DMA
     - one-cycle pulse: a restore found a header mismatch. The DMA kills the context with EvtSaveHeader as it
       kills on its own events, and reports the kill to the registers and the SVD engine as usual.

Restore reads use the tile port. A request with ``restore`` set reads 256 bytes at
SAVE_BASE + 256 (tile x max_frames + row) with the restore class, and is answered by four beats like a tile
row, with its tag and row. max_frames is a power of two in every build.

Registers
---------

ysr_regs gives ``preempt_enable``, ``preempt_slack`` [23:0] and ``preemptible`` [C] to the SVD engine and
``save_base`` [C] to the DMA engine. The SVD engine gives ``suspended`` [C] (PREEMPT_STATUS) and one-cycle
pulses ``job_suspended`` [C], ``job_resumed`` [C] and ``save_cut_count`` [C] for the counters. The run check of
REFUSE_CAUSE.SAVE uses ``ysr_svd_pkg::save_chunks`` and ``SaveWritesMin``.
