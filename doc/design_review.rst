Design review
=============

The plan was reviewed independently of its writing before design work. Concrete cases were worked through it,
and only faults that could be shown were reported. A second reading of the plan and the requirements added
four cases. Each row gives the failing case, its severity, the fix, and the test or run that covers it, as
suite and test name of ``dv/run.py``, or as a proof of ``make formal``. Suites marked slow are run by name and
not by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 1
     - Packets paired with grants by queue position. With grants A1, A2 and B0 outstanding, one extra (A,0)
       packet shifts every later packet onto the wrong grant and breaks B's group.
     - high
     - A grant table of three entries is compared in parallel with TUSER. A packet takes the oldest entry of
       its own context and angle, and an unmatched packet is discarded and counted against its TUSER context.
     - rf_ingress FloodDoesNotShift, SamePairOldestFirst, RandomRounds, OverlongCountsOnce; top FiringFaults,
       ShortPacketCount, OverlongPacketCount, OverlongPacketOneAngle; top_multi BackToBackFlood, AllContextFaults;
       make formal rf_ingress, credit_loop
   * - 2
     - A kill in mid-transfer left units waiting on bus data. A tile read of context A fails at row 5 of 32,
       rows 6 to 31 are never issued, and the Gram accumulator holds the SVD engine for every context.
     - high
     - After a kill the DMA engine finishes every pending item of the context locally within a fixed bound.
       Unissued reads complete as flushed, and frame and image streams are accepted and discarded.
     - dma test_kill_flush_bound, test_kill_two_contexts, test_bus_error_read, test_bus_error_write, test_image_abort; top_targets_faults KillDuringTileRead, KillDuringImageWrite, KillDuringSolve; make formal dma_tile, svd_kill
   * - 3
     - A group that lost its last firing never closed its compound buffer, so the acquisition path stalled or
       the reserved ring frame leaked.
     - high
     - Every grant becomes exactly one token in grant order. Lost, discarded and dead firings become empty
       broken tokens, buffers open and close on token boundaries, and the broken group's ring frame returns.
     - fire_sched DeadMidGroup; rf_ingress ShortAndOverlong, TimeoutUnstarted, TimeoutBoundary; compound BrokenGroups and the open-once and close-once assertions; top FiringFaults; top_multi AllContextFaults; make formal compound, fire_sched, credit_loop
   * - 4
     - Late tile reads of an abandoned job landed in the next job's tile buffer.
     - high
     - Tile reads carry a job tag, returns of another tag are dropped, and an abandoned job's outstanding reads
       are counted down before the context goes inactive.
     - svd StaleReturnsTest, KillTest, RunClearTest, ProjectionAbortTest; svd_gram stale_returns_dropped
   * - 5
     - Ring credits had no way back after dropped frames or a run clear, so an ensemble never completed and
       the context could not restart.
     - high
     - Frames are numbered only when written, an unwritten reserved frame returns at its drain's end, and a
       run clear releases every held frame before active clears. Free plus held equals the ring size.
     - fire_sched RingFullOwnContext, RunSetReloadsRing and the ring assertion; dma test_buffer_fill, test_program_error; svd RunClearTest, KillTest; make formal fire_sched, svd_sched; the credit model of make model
   * - 6
     - A compound buffer was reused before its drain finished when a large group was followed by small ones.
     - high
     - The last angle streams its sums through shift, saturation and packing into the output FIFO, so a buffer
       is free when its group's last pixel passes.
     - compound AlternateBuffers; make formal compound (a buffer closes when its group's last pixel passes)
   * - 7
     - Even and odd banks chosen by pixel address collide on odd grids across an angle boundary.
     - high
     - Banks are chosen by the parity of the walk position, the read-modify-write latency is odd, walks are
       even in length, and the minimum grid exceeds the latency. An assertion checks every cycle.
     - compound OddGapRespected and the bank assertion; compound_conflict OddDistanceConflict; make formal compound (bank proof, under the delay generator's parity rule)
   * - 8
     - One wake bit served two programs. The ring program consumed the wake while the image program later
       ended on a stale prefetched block.
     - high
     - A wake write sets a sticky flag in each program, and each program clears its own flag when it re-reads
       its last branch descriptor.
     - dma test_wake_stale_ring, test_wake_stale_image, test_wake_both_programs; the descriptor model of make model
   * - 9
     - At the test sizes the SVD engine, not the beamformer, limits throughput once the rings fill, because of
       the exposed per-step latency of the Jacobi solver.
     - high
     - The next step's parameters are computed while the current step is applied, only the upper triangle of
       A is rotated, and the busy target is measured in steady state at stated sizes.
     - top_targets_ci BeamformerBusyShort; top_targets BeamformerBusy (slow suite); jacobi cycle measurements (a 7-sweep job at N = 32 takes 26,408 cycles against 26,600)
   * - 10
     - The Jacobi budget left out the per-step latency of the parameter unit.
     - medium
     - The sweep budget includes the exposed step latency, and the full-size load is recomputed.
     - jacobi and jacobi_slow cycle measurements
   * - 11
     - Cumulative served-time counters let a restarted context take the SVD engine for as long as it was
       stopped.
     - medium
     - Virtual time. A context that becomes backlogged, or whose run is set, starts no lower than the least
       value among the backlogged contexts.
     - svd RestartTest
   * - 12
     - The fairness targets need hundreds of scheduling rounds, beyond a run at the sizes first assumed.
     - high
     - Each fairness target is measured where its scheduler is the bottleneck, at small sizes.
     - svd_fairness FairnessTest, IntermittentTest; top_targets_ci FairnessBeamformerShort, FairnessSvdShort; top_targets FairnessBeamformer, FairnessSvd (slow suite); fire_sched DrrShares
   * - 13
     - Three RF slots reach the busy target on small grids only if the receive board answers quickly.
     - medium
     - The busy measurement uses a board model that starts each firing within 300 cycles of its grant and
       sends one beat per cycle.
     - fire_sched CreditTurnaround; top_targets_ci BeamformerBusyShort; top_targets BeamformerBusy (slow suite)
   * - 14
     - A firing that starts after an odd gap shorter than the read-modify-write latency makes a read and a
       write meet in one compound bank. Even-length firings do not make the gap even.
     - high
     - The first pixel of a full firing enters only on an even cycle of a free-running parity bit, so firing
       starts are an even number of cycles apart.
     - delay_gen firing-start parity checks; compound PhasePerGroup, OddGapRespected; compound_conflict OddDistanceConflict; make formal compound
   * - 15
     - A packet that stops part way is never timed out, so its group never closes and its context cannot stop.
     - high
     - The firing timeout also runs between beats of a started packet. On expiry the packet is discarded, the
       grant retired, the slot released and an empty broken token issued. Later beats are dropped.
     - rf_ingress TimeoutStalledPacket, TimeoutBoundary; top_targets_faults StalledPacket; make formal rf_stall
   * - 16
     - A context that briefly runs out of ready ensembles has its SVD debt erased when it becomes backlogged
       again, so a weight-1 context can take half of the engine.
     - high
     - A context that becomes backlogged takes the larger of its own retained virtual time and the least value
       among the backlogged contexts.
     - svd_fairness IntermittentTest
   * - 17
     - The drop-before flag of a power Doppler image was set on the next image rather than on the images
       whose ensembles span the gap.
     - medium
     - Each frame table entry keeps a gap-before bit, and an image's status has the gap flag when any frame
       of its ensemble after the first has that bit.
     - dma test_gap_flag

Filtered ensemble and velocity
------------------------------

The plan's section on the filtered ensemble and the velocity image was reviewed in the same way before its
design work, against the requirements, the whole plan and the specification of the DMA and SVD interfaces as
built. The rows continue the numbering above. Tests of
``dv/model/test_model.py`` are model tests run with pytest, outside ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 18
     - The reconstruction outran its own write limit. With N = 200, K = 16 and 8 accumulators to drain, a
       frame pair every 16 cycles is a 256-byte burst every 8 cycles, while 8 writes of 100 cycles allow one
       every 12.5. The filtered stream waits at its own limit, the hold limit drops the rest of the ensemble
       in a run with no fault, and where the drop falls depends on other contexts' traffic.
     - high
     - A frame pair takes max(K, D, 128) cycles, so the filtered stream offers at most one beat in 16 cycles,
       the pace of the frame stream for which the write limits are sized.
     - svd_filtered FilteredSyntheticTest, FilteredTimingTest; dma test_filtered_pace_low_limit; top_multi
       FilteredIsolationBacklog
   * - 19
     - A block dropped at an ended filtered program, then a wake, resumed inside the same job. With N = 16,
       4 tiles and one 4 KB buffer, a wake before tile 2 puts tile 2 in the new buffer and a wake after it
       puts tile 3 there, and the host sees the same status and counts in both runs.
     - medium
     - A dropped block drops every later block of the same job, and a wake takes effect from the next job,
       which starts in a new buffer at tile 0.
     - dma test_filtered_end_and_wake; top FilteredProgramEndsMidJob; model test_filtered_end_drops_rest_of_job
   * - 20
     - The reconstruction had no conjugate. One pixel, N = 2, S = (1, -i) and a column (1, i) / sqrt(2) with
       lo = 0 and hi = 1 give x = (1, i) instead of (1, -i), an error of +3 dB and R(1) of the wrong sign.
     - medium
     - x[p, t] is the sum over the selected columns k of c_k[p] conj(V[t, k]), with the conjugate that
       follows the projection's convention.
     - svd_filtered FilteredConjugateTest; svd_mac; model test_filtered_conjugate_one_pixel
   * - 21
     - The load with the extension used 9 sweeps, while the first release's budget uses 10 and 15. Each
       full-rate context with the reconstruction adds 5.3%, so three contexts at 15 sweeps give 88%.
     - low
     - The specification states how many full-rate contexts can use the extension within 80% at 10 and 15
       sweeps (chapter Filtered ensemble and velocity, section Job timing).
     - model test_extension_load_figures
   * - 22
     - Turning on the velocity image dropped the power image of a buffer sized for the power image alone,
       against the rule that the extension never changes the power image.
     - low
     - A buffer that holds the power image but not the velocity image gets the power image and its status,
       with status bit 27 set and the skip counted in VELOCITIES_SKIPPED.
     - dma test_velocity_image; top VelocitySkipped; model test_image_outcome_with_velocity

Adaptive cutoffs
----------------

The plan's section on the adaptive cutoffs was reviewed in the same way before its design work, against the
requirements and the whole plan. The rows continue the numbering
above. The cutoff unit's own testbench is the suite svd_cutoff.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 23
     - The noise floor was the log2 code of the smallest eigenvalue, which an FP32 eigensolver does not
       resolve. With N = 200, P = 20,480, rank-3 clutter, blood 50 dB lower over 20 ranks and noise 10 dB
       below the blood, the noise eigenvalues (about 0.02 against lambda_0 near 1.4e6) lie below the solver's
       error and scatter around zero. lambda_{N-1} is negative and maps to code 0, no rank passes, hi falls
       to HI = 100, and 77 noise ranks enter the image (about -28 dB against the -50 dB target, where float64
       gives hi = 23).
     - high
     - The floor is the larger of code(lambda_{N-1}) and code(lambda_0) - FLOOR_DEPTH, taken signed. The
       specification states the solver's resolution, 2^-20 of lambda_0, and run is refused with FLOOR_DEPTH
       above 320. hi is predicted from the scene only where the noise lies above the resolution, and at 50 dB
       it is checked against the record.
     - top_cutoff CutoffScene30dB, CutoffScene50dB, CutoffRefused; svd_cutoff floor_below_resolution,
       negative_and_subnormal; model test_floor_term_signed, test_floor_with_negative_smallest_eigenvalue,
       test_hi_predicted_at_30db, test_noise_below_resolution_at_50db
   * - 24
     - The record's eigenvalues could be overwritten before the record was written. With the filtered
       ensemble on and the coefficient store in the A half of the Gram store, K = 20 coefficient rows overwrite
       A[0,0] to A[19,19] in the first tile, the record written after the last tile carries coefficient bits as
       eigenvalues, and the host's rerun of the decision gives another lo.
     - high
     - The scan copies the ranked eigenvalues into an array of its own (256 x 32 bits), and the record is
       written from it. The scan reads the diagonal before the first projection pass of the job.
     - top_cutoff CutoffFilteredK20
   * - 25
     - The phase magnitude overflowed at -pi. A column alternating in sign (blood at the aliasing velocity)
       gives a real negative r_k, the CORDIC returns -32768, and a 16-bit absolute value returns -32768, which
       fails the Doppler test while the host's rerun passes it, so the fastest blood rank is taken as clutter.
     - low
     - The magnitude is 17 bits wide and runs from 0 to 32768, in the RTL and in the model.
     - svd_cutoff alternating_column; model test_phase_of_alternating_column_is_minus_pi

Jacobi save and restore
-----------------------

The plan's section on Jacobi save and restore was reviewed in the same way before its design work. The rows
continue the numbering above. Tests named ``make model`` are configurations of the credit model (chapter
Protocol models). Planted faults 54 to 56 of ``make mutants`` each remove the fix of one row. Each was applied
to a copy of the RTL, and the row's test was run alone on that copy with seed 1 (``dv/run.py <suite>
--testcase <test> --seed 1``).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - failing case
     - severity
     - fix
     - covered by
   * - 26
     - A save counted as one object against the stream hold limit was cut in every run without a fault. At
       N = 200 the save is 1,883 bursts, and with WRITES = 8 and a latency of 100 cycles it waits for the write
       limit for far more than 256 cycles in all.
     - high
     - Each burst of the save has its own hold count, from the cycle its four beats are at the intake until
       it is issued, and the save is paced by the write limit. Run set of a preemptible context is refused
       with REFUSE_CAUSE.SAVE when WRITES is below 2, because with one write a save burst can wait for a frame
       burst's response and then for its own turn.
     - dma test_save_pacing_slow_responses (fails with the hold counted over the whole save, planted fault 47);
       regs SaveRefuse, SaveNotCheckedUnlessPreemptible
   * - 27
     - The wait bound of a context behind a preemptible job was too short. A context that becomes selectable
       just after a preemption point waits for a whole sweep and the save at the next point, one that becomes
       selectable just after a resume also waits for the rest of the restore, and the last stretch of a job
       runs to its end.
     - medium
     - The bound is the longest stretch between two preemption points (with the save at its end, or the
       restore before the first sweep after a resume, or the last sweep and the phases after it) plus the
       selection latency of 16 cycles.
     - top_preempt WaitWithinBound (4,702 cycles against a bound of 8,416, and 19,386 with preemption off),
       with a bound taken from bus events that is somewhat looser than the specification's (known issues)
   * - 28
     - A suspended job did not count for selection. With a ring of N + H frames the suspended ensemble holds
       N frames and the acquisition fills the other H, so the context never has a ready ensemble of its own
       and its job is never resumed. A context that left the backlogged set while suspended would also have
       its virtual time lifted on its return, as a new arrival's is.
     - high
     - A resumable suspended job makes its context selectable as a ready ensemble does, its selection resumes
       the job before any ready ensemble, and the context counts as backlogged while it holds the job.
     - make model credit, credit-preempt (no deadlock and every ensemble filtered at R = N + H), credit-stuck
       (the selection without the fix starves); svd_preempt SuspendedReadyTest (fails with planted fault 54,
       which lets a resumable suspended job count for selection only beside a ready ensemble of its context.
       The engine stays idle with the job's frames held until the cycle watchdog stops the test.) The backlog
       half of the fix is checked by the assertion suspended_backlogged and make formal svd_preempt, not by a
       test's own checks. With that half removed on a copy, the assertion stopped the same test (known
       issues).
   * - 29
     - A resumed job kept the tag it had before its suspension. Tile returns of another job with that tag,
       still outstanding after a kill, could then be taken as restore data.
     - medium
     - A resumed job takes a fresh tag under the rule of a start, that is only a tag with no returns
       outstanding.
     - svd_preempt FreshTagTest (fails with planted fault 55, which gives a resumed job no new tag, so that it
       resumes under the tag of the killed job before it, the suspended job's first tag. The test fails only on
       its comparison of the internal tags, and the outputs stayed bit-identical.) The test passed with the
       wait for a tag without outstanding returns removed for a resume on a copy. Both weaknesses are listed in
       the known issues.
   * - 30
     - The plan gave no budget for the cycles of a save and a restore, so the cost of a preemption and the
       SLACK that keeps it small could not be checked.
     - low
     - The specification bounds the save and the restore in cycles from the save size, the bus limits and
       the latency (chapter Jacobi save and restore, section Timing), about 49,600 engine cycles for one
       preemption at N = 200 with both limits at 8 and a latency of 100 cycles.
     - jacobi_hold SaveRestoreCycles (fails with planted fault 56, a read-out of one block per cycle. Its save
       took 397 cycles at N = 32 against the limit of 264, where the RTL takes 201, and stayed within the limit
       at N = 8 and 16.); top_preempt PreemptOnce logs the save and restore spans against the figures
