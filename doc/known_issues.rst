Known issues
============

Each line gives an open item and its reason. Failing tests that stay in the suite are listed by suite and
test name, and ``dv/run.py`` reports them as known failures without failing the run. A failing model test is
marked as an expected failure of pytest, which fails the run if the test starts to pass.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``dv/model`` test_fixed_chain_phase_at_ordinary_level, 64 pixels and N = 32
     - The phase against the float64 chain misses 2^-8 pi RMS in one of its 20 draws (weakness phase limit
       on small grids below). The case is marked as an expected failure of pytest.
   * - ``svd_filtered`` FilteredSmallGridTest
     - At 64 pixels and N = 32 (shift 7 from the blood level) the phase is 1.01 x 2^-8 pi RMS against the
       float64 chain over the 47 pixels within 20 dB of the largest. The samples are within -59.2 dB of
       float64 and every phase is within 1 LSB of the exact R(1) of the written samples, and the grid at N = 8
       passes at 0.49 x 2^-8 pi. The miss comes from the eigenvectors of the solver and not from the formats.
       With exact float64 eigenvectors in place of the solver's, the integer chain reaches 0.16 x 2^-8 pi on the
       same scene (N = 32, 47 pixels, shift 7) and 0.03 x 2^-8 pi at N = 8, measured by
       ``python -m pytest dv/model/test_model.py -k small_grid_scene -s``.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason and best figure
   * - full-size Jacobi sweep
     - A steady sweep at N = 200 takes about 510 k cycles (521,236 for the first, with conversion and copies)
       against a budget of 497.5 k, measured by the slow ``jacobi_slow`` suite (``dv/run.py jacobi_slow``). The
       registered read word and the direct feed of the parameter unit added 4 cycles to that sweep and 16 cycles
       to the 7-sweep job at N = 32, which takes 26,424 cycles (``dv/run.py jacobi``). The excess over the
       budget comes from item packing (edge items use one lane of a block unit, and some block items are partly
       empty), not from exposed step latency. The full-size SVD load is 59% at 9 sweeps and 72% at 15, inside
       the 80% limit.
   * - skipped rotation pairs
     - A pair below the threshold is applied as an identity rotation and costs apply cycles, because the index
       exchange of the odd-even ordering travels with its data.
   * - layout of the units and of the top
     - The seven units whose RTL changed since the run of ``make pnr BUILD=build LAYOUT_CORES=3 -j3`` on the
       RTL with Jacobi save and restore were laid out again by their own targets (``make -f tools/pnr.mk
       pnr-unit-UNIT``), and the other five keep the figures of that run, because their RTL has not changed.
       Every unit is routed with no violation, proved equal to its RTL, passes its reset check and meets every
       condition of timing. No run of ``make pnr`` over all twelve units has been made on the present RTL.
       ysr_svd and ``ysr_top`` are not laid out whole. The netlist of the reduced top is synthesized, checked from
       reset and replayed at its ports by ``make pnr-top``, which passes on the present RTL.
   * - hold buffers of the unit layouts
     - The target is a share under 5% of the cells of every unit. ysr_rf_ingress has 512 hold buffers (6.0%),
       each between a bit of ``beat_data`` and the same bit of ``wr_data``, two registers joined by one
       inverter. These paths meet hold before repair with 0.8 ps to spare and are padded for the repair margin
       of 10 ps, with a skew of 1.6 ps in the tree. Two settings of the tree's sink clusters gave 512 and 513,
       and the best figure stays 512 (``make -f tools/pnr.mk pnr-unit-ysr_rf_ingress``). ysr_rf_store has 1,479
       (5.2%), on its write data port into the macros, because the 50 ps minimum input delay falls short of the
       macros' 50 ps hold time together with their clock skew against the register that the minimum port
       delays refer to (``make pnr``). The other ten units have 0.0% to 4.0% (timing chapter, section Layout
       results).
   * - layout of ysr_jacobi
     - The last layout of the unit alone (``make -f tools/pnr.mk pnr-unit-ysr_jacobi``), at 4 lanes, was routed
       with no violation and equal to its RTL, but missed setup by 152.3 ps at WC through the read crossbar, the
       recovery of ``rst_n`` into the per-bank flags by 81.3 ps and hold by 3.5 ps at BC on an output of
       ``a_req``. The read word of each bank is now registered and the flags are reset from a synchronized
       copy, and the unit alone has not been laid out since. Its 27,726 port bits need a core utilization of
       30% with pins on every track, and its store ports are laid out as internal nets in ysr_eigensolver, so
       ``make pnr`` leaves ysr_jacobi out.
   * - netlist simulation of the top
     - EndToEnd cannot run on the synthesized netlist of ``ysr_top`` with its Python testbench, because the
       simulator runs out of memory once the interpreter starts (``make -f tools/pnr.mk pnr-top-test``). The
       netlist is checked instead by a replay of EndToEnd's ports, recorded on the RTL of the layout build,
       which passes with no mismatch over 22,251 cycles (``make pnr-top``). It compares with the RTL at the
       ports only, and timing is not simulated.
   * - CI time
     - ``make ci``, with coverage, the formal proofs and the planted faults, aims at half an hour. The
       best measured run of ``.ci/run`` on a clean clone with an empty HOME, on the present version and with
       no other job on the 8-core machine, took 38.6 minutes (2,314 s).

Deviations from the plan
------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - Jacobi ordering
     - The solver uses an odd-even ordering with index exchange, with N steps per sweep, in place of the
       round-robin ordering with N - 1 steps. A round-robin step moves every index and breaks the in-place,
       conflict-free writes of the bank map.
   * - deadlock below a ring of N + H frames
     - The credit model finds no deadlock at a ring of N + H - 1 frames. A job needs only its own N frames and
       releases H at its end, so a ring of N to N + H - 1 frames only keeps the beamformer waiting for the SVD
       engine. The model finds the deadlock at a ring of N - 1 frames. Run is still refused below N + H.
   * - stream hold limit of the DMA engine
     - A frame or image that waits on its own context's account (descriptor fetch, record room, write limit)
       is dropped or cut after 256 cycles, so one context cannot hold the shared frame and image streams. The
       rule was added after the plan review and has not been through a review of its own. The limit is a
       constant, not a register.
   * - column-to-rank table and selection walk
     - Besides the rank-to-column table of the plan, ranking keeps the rank of every column (max_frames x 8
       bits in registers), and a walk of N + 2 cycles after the scan appends the columns of ranks [lo, hi) in
       column order. This makes a job at chosen cutoffs identical to one at the same fixed cutoffs, at the
       cost of N + 2 cycles and 2,048 register bits at full size beyond the plan's figures.

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - restore figure at full size and short memory latency
     - The restore row of section Timing of the interface chapter Jacobi save and restore allows 2L + 128
       cycles beyond the stream or the block count. The eigensolver alone needs about 85 + B of them after its
       last block (drain, diagonal reads and rotations of the first step), measured at N = 8, 16 and 32 by
       ``dv/run.py jacobi_hold`` (SaveRestoreCycles). At N = 200 (B = 100) that is about 185 cycles, so the
       figure holds there only for a memory latency L of at least 29 cycles, before the header check of the
       SVD engine is counted. The test checks N <= 32 only, where the figure holds at L = 0.
   * - hold tests at 4 lanes
     - The suite ``jacobi_hold`` runs at 16 lanes only. The read-out and the restore use the first block unit
       alone and do not depend on the lane count, but the held and resumed sweeps at 4 lanes are not run.
   * - slow suites on the RTL with save and restore
     - The slow suites ``top_targets`` and ``top_isolation_backlog`` pass on the RTL before Jacobi save and
       restore, and ``jacobi_slow`` on the RTL before the store ports of the eigensolver were registered.
       None of them has been run since. ``top_layout_record`` passes on the RTL with save and restore (``make
       pnr-top``), and so does PreemptFairnessFull of ``top_preempt_slow``.
   * - unknown values in two-state runs
     - Verilator gives every register a value, so a request that carries a register no job has written passes
       the unit and top-level suites. The column of a projection slot past the selection count was such a case,
       found by the four-state replay of EndToEnd on the RTL (``make pnr-top``) and now fixed. That replay and the
       unit suites on the team simulator are the only four-state runs, and the svd, svd_gram and jacobi suites
       have not been run there.
   * - fairness run with the adaptive cutoffs
     - FairnessSvdCutoff checks the shares with the pass, the scan and the record on, but its context 0 jobs
       are hardly longer than the others (1,185 SVD cycles against 1,174 to 1,180). By section Job timing of
       the chapter Adaptive cutoffs the pass and the scan take 69 cycles at N = 8 and LO_MAX - LO = 1, which
       suggests that the selection of three ranks in place of seven shortens the projection by about as much
       (the design's projection timing was not examined). A design that left the pass and the scan out of
       the virtual time would move context 0 by about +6%, close to the limit, so the run does not reliably
       catch it. The cycles themselves are measured by ``top_cutoff`` CutoffCycles. The run's jobs stop after
       one sweep, so its records are checked by the decision rerun and not against float64.
   * - slow context under the stream hold limit
     - A context whose descriptor reads or write responses are slower than the hold limit loses its own frames
       and images. Frame records stay at four and image records at two per context, so a context whose write
       responses are slower than its frame pace waits for record room on its own account.
   * - synthesis of ysr_svd alone
     - ``make synth TOP=ysr_svd LIST=rtl/svd.f`` misses the clock by 56 ps on a path inside the eigensolver
       (``read_odd`` into a multiplier of a rotation lane, timing chapter), which ysr_jacobi alone meets. The
       paths from the ports into the scheduler that missed by 142 and 134 ps before are no longer the latest.
       The run left the scheduler's preemption inputs open at ysr_svd, and it was made once on this RTL.
   * - write turns within a context
     - The status words and the frame, image and filtered bursts of one context take turns on the write
       channel. Before the filtered stream the lowest source of a context went first, so the issue order, and
       with it the cycle of a status word or burst, can differ from earlier runs where one context had two
       write requests ready at once. The unit suite checks the outcomes, not that order.
   * - host reads of the tables
     - A host read of the angle or window table waits while the delay generator uses the table port. The wait
       is bounded by the gap between parameter loads, about 80 cycles.
   * - context switch on the smallest groups
     - On 8x8 one-angle groups the delay generator needs 51 cycles between groups, of the 64 allowed. The load
       of the next group starts about 22 cycles into its only firing and takes about 93 cycles, of which 64
       feed the sixteen start value units.
   * - area of the delay generator
     - The per-lane recurrence search is 44% of the unit. It is sized for a lateral step of up to 248 in every
       cycle, which one-row grids need at one pixel per cycle.
   * - virtual time on restart
     - ``top_multi`` RestartJobOrder checks the job order after a restart. The lift alone is not isolated,
       because it differs from the floor only after the least backlogged context has left the backlogged set,
       which the ports do not show. With unequal weights its effect on the job order can exceed one job of
       the restarted context.
   * - group count behind ACTIVE and GROUPS_DONE
     - GROUPS_DONE is compared with the granted groups in most top-level tests, exactly without a kill and
       within two after one. ``top`` BrokenGroupsBetweenFrames places broken groups right behind frames, but
       the ports do not show whether a frame's last beat and a ring release ever met in one cycle, and the
       kill allowance can hide a lost count in KillDuringImageWrite and KillDuringSolve. No unit-level or
       formal check covers the count.
   * - bound of the group count
     - GroupsInFlightMax (122 groups) is derived from stage counts and FIFO depths, not proven, and
       ``top_groups_in_flight`` SlowDescriptorsManyGroups reaches only about 20 groups in flight. The
       assertion groups_within_bound would report a larger count in any test.
   * - kill in the Jacobi sweeps
     - The ports do not show the eigensolver's sweeps. ``top_targets_faults`` KillDuringSolve arms its error
       once a solo run with sweep limit 1 would have left the eigensolver, and shows by JACOBI_RESULT that the
       kill came before the end of the sweeps. The span is measured on the same frames, so it rests on the
       Gram tail and the conversion taking the same cycles in both runs, for which the specification gives no
       figure.
   * - job phase of a run clear after a kill
     - The cover points take the job phase from the context's requests, so the run clear of a dead context
       is classed by the requests of its aborted job. The clear of context 5 in KillDuringSolve therefore
       counts as a clear in the solve phase, and the clears of the other kill tests count the same way.
   * - store ports of the eigensolver
     - ysr_jacobi has 27,726 port bits at every lane count, because its A and V store ports carry all 64
       banks with full-size addresses and 96-bit words for V as well as A. In ysr_eigensolver, which has 873
       port bits, they are internal nets, and it is the unit laid out for the solver. ysr_jacobi alone still
       needs a lower core utilization and pins on every track at the layout build.
   * - filtered block at a run clear
     - A run clear with either filter enable set waits until the block of the tile in use has left, and the
       next tile's projection runs in the meantime only to be dropped by the abort. Against a filtered stream
       that does not move, the wait lasts until the stream hold limit cuts the block, 256 cycles after it
       stalled. A run clear in the job's last tile still abandons the job after its block, so the job is not
       counted in JOBS_DONE although its filtered ensemble is complete, and its image is complete as well
       unless velocity beats were still to come. Neither FilteredAbortTest (``svd``, ``svd_filtered``) clears
       in the last tile.
   * - coefficient store activity
     - The two register stages of the coefficient conversion and the store are written at the end of every
       projection pass, also with both filter enables clear, which costs power but no cycles.
   * - formal proofs
     - The DMA proof is bounded at depth 14 over cut descriptor head buffers. A write that follows the real
       descriptor path first reaches the port at step 19 and has no proof. The windows of all bus requests,
       the placement of filtered blocks in their buffers and the hold bounds of the filtered, frame and image
       streams are proved unbounded on their units, the hold bounds behind an ideal bus and with retire cycles
       left out. The tile tag filter and the full-rate discard of a dead context's frames, images and
       filtered blocks have no proof. The compound bank proof assumes the delay generator's firing-start
       parity rule, which is proved only in simulation.
   * - top-level test of an abort while the previous job's last block drains
     - The DMA engine cleared the fill of the previous job's buffer when a job that started during that
       buffer's last drain was aborted. This is fixed, and the dma unit test
       test_filtered_abort_after_last_block and the filtered placement proof fail without the fix. No test of
       ``top`` shows the fault, because at the top level only a kill can place the abort inside that drain,
       and a kill discards the state that the fault changes.

       A run clear aborts a job in its projection two cycles after the block of its tile in use has been
       taken. The filtered stream takes that block only after the previous block has left its drain, with its
       last burst issued or cut at the stream hold limit, so the abort always comes after the drain. A run
       clear in the Gram phase abandons the job before its filtered start, and no abort reaches the DMA engine.
       A kill aborts at once and can fall inside the drain, but it drops the queued burst and the previous
       buffer's status word, which waits for the write responses that hold the drain. FILTER_CMDPTR then
       reads the block of the buffer that was current at the kill, and run set restarts the program from the
       command pointer that software writes.

       FilteredKillWhilePreviousWaitsForLimit, FilteredGramClearWhilePreviousWaitsForLimit and
       FilteredClearWhilePreviousWaitsForLimit of ``top`` hold the write response of the burst before the last
       one of job 0 at BUS_LIMITS.WRITES = 1, so that the last burst of job 0 is still queued when job 1 is
       killed in its projection or stopped by a run clear in its Gram phase or its projection. They pass with
       and without the fix, as do FilteredClearWhilePreviousDrains and FilteredKillWhilePreviousDrains,
       which slow the W channel of the last burst instead, so that its drain ends before the next job starts.
   * - buffer retires under the hold limit
     - A cycle in which a block's decision retires a buffer that cannot hold it is not counted against the
       hold limit. A filtered program of many buffers smaller than one block therefore holds the stream one
       cycle per retired buffer beyond the limit. The hold proof leaves these cycles out.
   * - timeout boundary in the ingress proofs
     - The ingress proofs show that no grant is taken and no late beat is written once FIRE_TIMEOUT is
       reached, but not that a grant can still be taken in the last cycle before it. The unit test
       TimeoutBoundary checks both sides in simulation.
   * - port-level firing count
     - The top-level testbench releases a complete firing at its last beat and cannot see a slot that is held
       until the beamformer's last read.
   * - phase limit on small grids
     - With exact eigenvectors the integer chain keeps the phase within 2^-8 pi RMS of the float64 chain at
       256 pixels (at most 0.10 x 2^-8 pi over 20 draws at N = 8 and at N = 32) and at 64 pixels with N = 8
       (0.10), but one of 20 draws at 64 pixels and N = 32 reaches 1.47 x 2^-8 pi (clutter 3,000 RMS, blood
       50 dB below, shift 7 from the blood level). On a small grid few pixels lie within 20 dB of the largest,
       and one whose R(1) is small beside its power decides the figure, because the rounding of its 16-bit
       samples can move its phase by several 2^-8 pi. Measured by ``python -m pytest dv/model``
       (test_fixed_chain_phase_at_ordinary_level). The scene of ``svd_filtered`` FilteredSmallGridTest is not
       such a draw, and its miss comes from the eigensolver (failing tests above).
   * - top-level tests of the filtered ensemble
     - Every filtered test of ``top`` passes, FilteredAbortPoints and FilteredEnsembleOnly among them.
       FilteredKillPhases and FilteredIsolationBacklog of ``top_multi`` pass. FilteredSlowResponses and
       FairnessSvdFilteredShort of ``top_targets_faults`` pass. The short fairness run, with context 2 using the
       extension, gives a worst deviation of -4.79% from the share, inside the allowance of the short run. The
       full-length runs of the slow suite ``top_targets`` pass on the RTL before Jacobi save and restore,
       FairnessSvdFiltered with context 0 (weight 1) using the extension and a worst deviation of +2.99%, and
       FairnessSvdFilteredHeavy with context 3 (weight 8) and a worst deviation of +1.46%, both within the 5%
       of the requirements.
       These three figures were measured after their looped filtered setup moved into FilteredMixin, by
       ``dv/run.py top_targets_faults --testcase FairnessSvdFilteredShort`` and ``dv/run.py top_targets
       --testcase FairnessSvdFiltered,FairnessSvdFilteredHeavy``. The window of FairnessSvdFiltered is closed
       at 20 jobs of context 0 rather than at 300 jobs in all (section Performance and fairness of the test
       plan). No full-length test runs the extension on the contexts of weight 2 or 4.
   * - rules without a top-level test
     - Some rules of the specification are checked by no top-level test, among them the stream hold limit,
       the gap bit set on an image, a second kill of a dead context and the table of requests that meet in
       one cycle. The test plan lists them in its section Not covered.
   * - a simulation stopped by an assertion
     - A design assertion that stops the simulator ends the process of that test, which ``dv/run.py`` reports
       as failed (stopped the simulation). Every other test runs in its own process and is checked as usual.
       With ``--whole``, or with another simulator, a stop ends the run of the seed, and every later test of the
       seed is reported as failed (not run after the stop). A missing or unreadable results file is a failure
       of its test, or of the seed in a whole run.
   * - coverage of arms that end in return
     - Verilator counts no hit for an arm that leaves a function by ``return``, so ten such arms count as
       missed in ``make coverage``.
   * - power image outside the accuracy domain of the cutoffs
     - The power image at the recorded cutoffs has a stated accuracy of -50 dB only inside the condition of
       section Power image accuracy of the adaptive cutoffs chapter, whose edge is g_min = 9.29e-5 at
       JACOBI_THRESHOLD zero. ``top_cutoff`` CutoffRandom and CutoffBesideOthers log the selections outside
       it. In CutoffRandom (seed 1) both jobs of round 0 (N = 8, 50 dB) record lo = 3 and hi = 4, with g_hi
       of 2.83e-6 and 1.55e-6 (3.0 and 1.6 times 2^-20), and reach -55.9 and -40.9 dB. Both jobs of round 2
       (N = 16) record lo = 10 and hi = 11 among unresolved ranks (lambda_lo of 3.3e-10 and 3.7e-10 lambda_0)
       and reach +9.6 and +0.8 dB. In CutoffBesideOthers the jobs of context 1 record lo = 2 with hi = 3 and
       hi = 4, with g_hi of 2.1e-6 and 2.0e-6, and reach -48.1 and -62.9 dB. A run of context 1 alone gives
       the same -48.1 dB, and a float32 eigendecomposition (numpy ``eigh``) of the same Gram matrices gives
       -48.7 dB and -66.1 dB. The blood ranks of these 50 dB scenes at N = 8 and 16 therefore have no stated
       image accuracy. The edge rests on a residual of 2^-24 lambda_0 for the pair at a boundary and is 33
       times the smallest gap at which an image above met the limit (2.83e-6). The eigensolver testbench
       (``jacobi`` EigenvalueResolution) measures the sine of the angle to float64 times the gap at 4.7e-8
       lambda_0 or less for every rank below 0.01 lambda_0.
   * - stop of a cutoff job during its record beats
     - No test stops a job during its record beats. PhaseEndStopTest of ``svd`` places stops in the last
       cycle of every phase (failing tests above), and the other tests place them well inside a phase.
   * - cycles of the cutoff extension at the top level
     - CutoffCycles checks the pass and scan cycles at the top level against a range, and their exact figures
       are checked only in the unit suites.
   * - 16-pixel layout build of the Gram accumulator
     - ``YsrLayoutGramCfg`` serves the layout alone. A tile of 16 pixels is a quarter of the 256-byte burst that
       the DMA engine returns, and the tile fetch then writes the first beat of each return as the row. The
       testbench of ``svd_gram`` is written for 64-pixel tiles and takes no configuration, so this build is only
       elaborated, synthesized and laid out, not simulated. ysr_gram has not been laid out at 64 pixels since the
       Gram write-back and the accumulators were split. The one layout run at 64 pixels stopped after global
       routing with 1,007,974 instances, because the shared machine ran short of memory, and its peak was not
       recorded. A new try takes far more time and memory than the 16-pixel build, and was not made.
   * - port clock of the unit layouts
     - The minimum port delays of a unit layout are referred to the clock pin of one flop, so hold at each
       corner follows the tree of that corner. The maximum delays still take a virtual clock with one latency
       for both corners, the early one from the tree at BC and the late one at WC, so setup at the outputs
       reads worse than it is at WC. A flop whose leaf is early or late against the rest of the tree moves the
       hold checks of every port by that skew, which the 50 ps minimum delay is meant to cover. The units
       laid out with this constraint meet hold at both corners.
   * - kills of the save and restore classes that meet in one cycle
     - The code order of kills of one context in the same cycle, which places the save and restore window
       and error codes with the other window and error codes and the save header mismatch last, is set by the
       priority in ysr_dma and ysr_dma_axi. Only a save burst outside the window that meets a header kill is
       tested (test_save_window_meets_header_kill of ``dma``). No test brings the other pairs into one cycle.
       That test takes the meeting from the window stage's output in one sampled cycle and not from the kill
       logic of ysr_dma, and a window kill that reached the kill logic a cycle before the header kill would
       give the same single EvtSaveWindow.
   * - top-level cover points
     - ``dv/coverage_exclusions.txt`` lists no cover point bin as a known gap. The bins that no test of
       ``make test`` hit, a stalled packet in contexts 1 to 7, an all-zero image and the Doppler and floor
       cutoff enables without depth, are hit by StalledPacketEachContext of ``top_targets_faults``,
       ZeroEnsemble of ``top`` and CutoffDopplerFloor of ``top_cutoff``, as read from the cover point files
       of their runs. ``make coverage``, which merges the files of every top-level test and fails on a bin
       that is neither hit nor a known gap, read every bin as hit in the clean-clone run of the test plan
       (section Status), on the RTL before Jacobi save and restore. It has not been run with the bins of
       ``top.preempt``.
   * - top-level tests of Jacobi save and restore
     - ``top_preempt`` and ``top_preempt_slow`` were written from the specification before the SVD and DMA
       engines of the extension were connected at the top level. Every test of ``top_preempt`` has since run
       and passed on the integrated RTL, and again on the present RTL, and the cycle watchdogs come from the
       first of those runs. PreemptFairnessFull of ``top_preempt_slow`` has run once, on the present RTL, and
       passes, and its watchdog comes from that run. ``make coverage`` in the run of ``.ci/run`` on the RTL
       with save and restore read every ``top.preempt`` bin as hit.
   * - scope of the comparison with the RTL before the extension
     - ``top_preempt_before`` compares one scenario of three contexts, with no fault, kill, run clear or
       restart, against the record of the RTL before the extension (section Jacobi save and restore of the
       test plan). Registers are not compared with the old RTL, only the outputs in host memory and the job
       order, and PreemptOffTest and PreemptOffFixedTest of ``svd_preempt`` still take their reference from
       the present RTL.
   * - save image against a bit-exact solver
     - The eigensolver model ``dv/jacobi/jacobi_ref.py`` is a float64 model of the ordering, skip and stop
       rules, not of the FP32 arithmetic, so the A and V blocks of a save image are checked against the Gram
       matrix within roundoff and not bit for bit. Bit-identity is checked on the job's outputs against the
       same job run without preemption.
   * - resumed job and its tag
     - The rule that a resumed job takes a fresh tag with no returns outstanding has no top-level test. Tags
       are not seen at the ports, and a faulty reuse shows only when the tag counter (four bits) wraps onto a
       killed job with tile reads still flushing, which the test cannot place from the ports.
   * - reused tag in FreshTagTest
     - FreshTagTest sees a reused tag only in its comparison of the scheduler's internal tags. With planted
       fault 55 (a resumed job takes no new tag) the resumed job kept the tag of the killed job, the suspended
       job's first tag, and five reads of the killed job were late at the resume. The restore took its 20 beats
       in 48 cycles, the late returns came 5 to 30 cycles after its last one, and the outputs were bit-identical
       to the job run alone. This was seen on a copy with a probe that logs these cycles and compares the
       outputs before the tags. To show the fault at the outputs, the late returns would have to arrive between
       the first request and the last return of the restore, for example held until the restore has issued its
       first read. The test would then expect the header kill or differing outputs, or count the beats that the
       tile fetch takes during the restore against 4 x save_chunks(N).
   * - tag rule of a resume in FreshTagTest
     - The other half of the fix, that a resume waits like a start until its new tag has no returns
       outstanding, is not tested. With that wait left out for a resume on a copy (not a row of the planted
       faults), FreshTagTest passed, because the tag after the killed job's had no returns outstanding when
       the job resumed. A test of it would have to resume a job while the next tag still has returns
       outstanding and check that the restore's first request comes only after they are in. Outside the test,
       the assertion fresh_tag checks every selection in every SVD testbench run.
   * - backlog of a context with a suspended job
     - That a suspended job keeps its context backlogged changes only the lift of another context's virtual
       time, which the ports do not show (as for the lift on restart above). ResumeWithoutEnsemble checks
       the other half of the rule, that the suspended job counts as a ready ensemble for selection.
   * - wait bound from port events
     - WaitWithinBound takes the phases of T_wait from the bus (tile reads and image writes), not from the
       engine, and adds a sweep to T_first and T_last for the conversion and the ranking, so its bound is
       somewhat looser than the specification's.
   * - suspended context kept backlogged
     - The SVD testbench shows that a context whose only work is a suspended job is selected again
       (svd_preempt SuspendedReadyTest). That it counts as backlogged while suspended, which only changes the
       lift of a virtual time, is not observed by the test's own checks. With the suspended term taken out of
       the backlog mask on a copy (not a row of the planted faults), the RTL assertion suspended_backlogged
       stopped SuspendedReadyTest at the hand-over, so the rule is checked only in runs with assertions on.
   * - kill and run clear of a resumable suspended job
     - KillSuspendedTest and RunClearSuspendedTest act when PREEMPT_STATUS.SUSPENDED rises, at the hand-over,
       when the write responses of the save are still outstanding. The row of a suspended job whose save has
       been answered is not tested at the SVD level. At the top level KillSuspendedAnswered and
       ClearSuspendedAnswered of ``top_preempt`` test it.
   * - PREEMPTIBLE setting of the SVD testbench
     - The SVD testbench sets the bit of one context on the harness's ``preemptible`` port by reading the port
       and writing it back. A write takes effect only at the end of the time step, so when several contexts
       are configured in one time step, as all eight are at reset and the two of each run of PreemptOffTest
       and PreemptOffFixedTest are, only the last write counts and the other contexts keep the bit the port
       held before. A context can then be preemptible against its setup, or not preemptible although its setup
       asks for it. This was found by reading the testbench. Whether it bears on the job order of the two
       failing tests has not been analysed.
   * - restore across buffer halves in the SVD testbench
     - At N = 8 to 16 a restore reads at most 14 chunks, which fit one half of the tile buffer of the
       32-frame build. The change of half is tested at full size in svd_gram restore_stream (N = 96, 436
       chunks) only.
   * - timing of the restore read-out
     - The restore path from the solver's restore_ready through the header check to the read enable of the
       tile buffer has not been synthesized.
   * - last sweep ended by the stop test in ``jacobi_hold``
     - HoldAtLastSweep holds through the last sweep at sweep limits 1 and 8, and the job at limit 8 is meant
       to end by the stop test. The test does not check that this job ends before its limit, so both cases
       may be last sweeps by the limit.
   * - save and restore cycles in the SVD testbench
     - SaveRestoreTimingTest of ``svd_preempt`` counts the save from the solver's held pulse and the restore
       from the Gram start in ModeRestore, a few cycles after the selection, to the cycle in which the solver
       begins the first step. The restore count of SaveRestoreCycles (``jacobi_hold``) also takes in that
       step's diagonal reads and rotations. The save side of the DMA engine is the testbench's model, so the
       figures of section Timing are checked on the SVD engine and not on the block.
   * - preemption off in the SVD testbench
     - PreemptOffTest and PreemptOffFixedTest compare a run with PREEMPT.ENABLE clear and a preemptible
       context against a run with it set and no preemptible context, on other context numbers, and compare
       only the first five outputs of each context. Neither run leaves the extension's settings untouched,
       so a change that both settings share is not seen. PreemptOffIdentical of ``top_preempt`` makes that
       comparison at the top level.
   * - ready count of a suspended context
     - SuspendedCountTest of ``svd_preempt`` checks that the two contexts that are not preemptible are never
       suspended and that no save is cut. That a suspended context starts no fresh ensemble is checked only
       by the scheduler assertion suspended_takes_no_ensemble, and no output is compared.
   * - header bits in ``svd_restore``
     - restore_header_mismatch changes six chosen bits (bits 0 and 3 of CONTEXT, bit 31 of ENSEMBLE, bit 20
       of FRAMES, bits 0 and 5 of SWEEPS), so a comparison that left out other bits of these words would
       pass the unit suite.
   * - flush of the save framing by a kill
     - ``svd_save`` holds the kill input ``cancel`` of ysr_svd_save low. In the SVD engine a kill in the save
       phase comes with ``save_abort``, so a flush by ``cancel`` alone is not tested.
   * - tile read beside restore reads in ``dma``
     - The description of test_restore_reads names a tile read of another context beside the restore reads,
       which keeps the tile class, but the test makes restore reads only.
   * - model check of ``svd_preempt`` outside the image accuracy condition
     - The model check skips an image only when an edge of its selection lies within twice 2^-20 lambda_0 of
       its neighbour or its last selected eigenvalue lies below 2^-20 lambda_0. That is looser than the
       condition of section Power image accuracy of the adaptive cutoffs chapter (edge g_min = 9.29e-5),
       so the images of PreemptOnceTest, PreemptSeveralTest and SaveCutTest are held to -50 dB where the
       specification states no accuracy (at 0.11 and 0.07 of the condition's edge in PreemptOnceTest, from
       float64). They pass, but a miss there would not by itself show a departure from the specification.
   * - jobs run alone in ``top_preempt``
     - PreemptOnce, PreemptTwice, PreemptEverySweep and SaveCut compare the preempted job byte for byte with
       the same job run alone, whose frames and record decision are checked but whose power image is not
       compared with float64. A fault shared by both runs is seen at the SVD level only (PreemptOnceTest of
       ``svd_preempt`` compares both images with the model).
   * - images compared by PreemptOffIdentical
     - The image set of the first run holds only context 1 image 0. With the other runs' images removed
       locally, the only errors were for that image, so no image of the short context is compared between
       the runs, although its bus requests are. Why the short context counts no complete image there has not
       been analysed.

Planted faults
--------------

The 47 planted faults of ``dv/mutants.tsv`` (the first 30 drawn across the units, later draws over the filtered
stream, the reconstruction, the velocity unit and the cutoff unit, and replacements for rows whose lines were
removed) are all of units listed in ``dv/mutants_enabled.txt`` and run by ``make mutants``. Rows 42 to 44 are drawn over
the cutoff unit, whose unit suite ``svd_cutoff`` passes. Rows 42 and 44 are killed by it on the present unit. Row
43 changes a comparison that picks the larger of two codes, and it is proved equivalent by
``scripts/eqy_mutant.py 43`` (2,013 s). Rows 33 and 35 left the table when their lines moved out of the frame and
image intakes into the shared intake, and rows 45 and 46 were drawn over the shared intake in their place. Rows 9,
15 and 25 are proved equivalent and rows 21 and 30 are waived with their reasons. Row 47 counts the hold of the
save stream over the whole save instead of per burst, the fault that the save pacing rule removes, and
test_save_pacing_slow_responses of ``dma`` kills it. Rows 47 to 50 were chosen by hand for the save pacing rule and the save run check and not drawn by the
script. Rows 51 to 53 were drawn by the script over the scheduler's phase logic, the eigensolver's save
read-out and the DMA's save stream, and each was killed by its test in a run of those three rows on a copy of
the checkout. Rows 54 to 56 were chosen by hand. Each removes the fix of one row of the design review (rows 28
to 30), and each made its named test fail in a run of that test alone on a copy of rtl/ with the row applied,
not yet in a ``make mutants`` run. Row 55 gives a resumed job no new tag, so it keeps the tag of the job before
it, which is the suspended job's first tag only in the scenario of FreshTagTest. Row 29 left the table
because its line left the scheduler when the scheduler was split, and no replacement was drawn. Rows 24, 25
and 30 follow their text to new lines. Since the reconstruction path was added, the start that row 30 moves
clears the reconstruction and image units as well as the power unit. Its reasoning was checked again against
that path by reading the RTL, and the SVD testbench now checks in every test that the three units are idle at
each Gram start. No proof covers the row, because the equivalence rests on the
job sequencing of the scheduler and the Gram unit, which a proof of ``ysr_pd`` alone does not see. In a run of every enabled row before rows 54 to 56 were added (``scripts/mutants.py run --jobs 2``,
the rows of ``make mutants`` two at a time), all 38 rows run were killed by their tests, the relocated rows 14,
24, 45 and 46 among them.
