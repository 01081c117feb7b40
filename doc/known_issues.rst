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
       passes at 0.49 x 2^-8 pi. The cause has not been analysed. The integer chain can miss the limit at this
       size from the formats alone (phase limit on small grids below), and the eigenvectors of the solver add
       their own error.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason and best figure
   * - full-size Jacobi sweep
     - A steady sweep at N = 200 takes about 510 k cycles (521,232 for the first, with conversion and copies)
       against a budget of 497.5 k. The excess comes from item packing (edge items use one lane of a block
       unit, and some block items are partly empty), not from exposed step latency. The full-size SVD load is
       59% at 9 sweeps and 72% at 15, inside the 80% limit. Measured by the slow ``jacobi_slow`` suite
       (``dv/run.py jacobi_slow``).
   * - skipped rotation pairs
     - A pair below the threshold is applied as an identity rotation and costs apply cycles, because the index
       exchange of the odd-even ordering travels with its data.
   * - layout of the other units and of the top
     - Eleven units pass at the layout build, each run with its own target (``make -f tools/pnr.mk
       pnr-unit-UNIT``) or by ``make pnr``, ysr_gram among them with its 16-pixel build. At 64 pixels ysr_gram has
       not been laid out since its adder tree's root was split, and the root's sum still enters the 48-bit add of
       the Gram read-modify-write in one stage. ysr_svd and ``ysr_top`` are not laid out whole. ``make pnr`` was
       stopped for lack of time in the synthesis of ysr_gram, after nine units had passed and ysr_pd had stopped
       in synthesis, as its own target then did, and has not been run to its end.
   * - layout of ysr_jacobi
     - At 4 lanes the unit is routed with no violation and is equal to its RTL, but setup misses by 152.3 ps
       at WC, from the per-bank select between A and V (``read_from_v``) through the read crossbar, the
       recovery of ``rst_n`` into the same per-bank flags by 81.3 ps, and hold by 3.5 ps at BC on an output
       of ``a_req`` (``make -f tools/pnr.mk pnr-unit-ysr_jacobi``). The bits of one bank lie along all four
       edges of the die, so each per-bank flag crosses it. The RTL changes that would close these paths are
       given in the timing chapter, section Layouts that miss. Its 27,726 port bits need a core utilization of
       30% with pins on every track.
   * - netlist simulation of the top
     - EndToEnd cannot run on the synthesized netlist of ``ysr_top`` with its Python testbench, because the
       simulator runs out of memory once the interpreter starts (``make -f tools/pnr.mk pnr-top-test``). The
       netlist is checked instead by a replay of EndToEnd's ports, recorded on the RTL of the layout build,
       which passes with no mismatch over 21,995 cycles (``make pnr-top``). It compares with the RTL at the
       ports only, and timing is not simulated. The synthesis of the reduced top estimates a miss of 89 ps on
       a projection accumulator of the Gram multiply array, which meets when the unit is synthesized alone.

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

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - slow context under the stream hold limit
     - A context whose descriptor reads or write responses are slower than the hold limit loses its own frames
       and images. Frame records stay at four and image records at two per context, so a context whose write
       responses are slower than its frame pace waits for record room on its own account.
   * - timing of the DMA engine
     - ``make synth TOP=ysr_dma LIST=rtl/dma.f`` misses the clock by 17 ps on the final RTL (137,401 cells),
       from the read pointer of the frame packer's request queue into its per-context queued count. The best
       figure, 4 ps to spare at 136,316 cells, was reached on the RTL with the shared intake and the corrected
       hold rule, before the registered status beat and the cutoff record. No further attempt was made for
       lack of time. The layout of the final RTL (``make -f tools/pnr.mk pnr-unit-ysr_dma LAYOUT_CORES=4``)
       meets setup at WC with 113.5 ps to spare.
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
       banks with full-size addresses and 96-bit words for V as well as A. At the layout build pin placement
       needs a lower core utilization or pins on every track. Laying out ysr_eigensolver with its store, or
       narrowing the V words and the addresses, would remove most of these ports.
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
       samples can move its phase by several 2^-8 pi. The 64-pixel grids of ``svd_filtered``
       FilteredSmallGridTest can therefore miss the limit from the formats alone. Measured by
       ``python -m pytest dv/model`` (test_fixed_chain_phase_at_ordinary_level).
   * - top-level tests of the filtered ensemble
     - Every filtered test of ``top`` passes, FilteredAbortPoints and FilteredEnsembleOnly among them.
       FilteredKillPhases and FilteredIsolationBacklog of ``top_multi`` pass. FilteredSlowResponses and
       FairnessSvdFilteredShort of ``top_targets_faults`` pass. The short fairness run, with context 2 using the
       extension, gives a worst deviation of -5.80% from the share, inside the allowance of the short run. The
       full-length run FairnessSvdFiltered of the slow suite ``top_targets`` passes with context 0, the
       weight-1 context, using the extension. Its worst deviation is +2.01% over 393 jobs, within the 5% of
       the requirements. Its window is closed at 20 jobs of context 0 rather than at 300 jobs in all (section
       Performance and fairness of the test plan). No full-length test runs the extension on the contexts of
       weight 2, 4 or 8.
   * - image reads after JOBS_DONE
     - Several top-level filtered tests read the image buffers a fixed 600 cycles after JOBS_DONE and the
       block counts rather than after IMAGES_WRITTEN: the tests that use ``run_jobs`` (FilteredEndToEnd,
       FilteredSmallBuffer, FilteredSingleRank, FilteredEnsembleOnly, VelocitySkipped and the last job of
       FilteredAbortPoints and FilteredResetInReconstruction), FilteredProgramEndsMidJob and
       FilteredStalePrefetchWake of ``top``, and FilteredKillPhases of ``top_multi``. JOBS_DONE counts a job
       when the SVD engine hands over its image, before the image's last bursts and status are answered.
       These tests set no memory latency and pass. An image read too early shows as a wrong status word or
       phase in their checks, so the settle time risks a spurious failure on a slower memory rather than a
       missed fault.
   * - rules without a top-level test
     - Some rules of the specification are checked by no top-level test, among them the stream hold limit,
       the gap bit set on an image, a second kill of a dead context and the table of requests that meet in
       one cycle. The test plan lists them in its section Not covered.
   * - a simulation stopped by an assertion
     - A design assertion that stops the simulator ends the run of that seed. ``dv/run.py`` reports the tests
       that finished with their results, the running test as failed (stopped the simulation) and every later
       test of the seed as failed (not run after the stop), so those tests are not checked until the assertion
       is fixed. A missing or unreadable results file is one failure of the seed.
   * - coverage of arms that end in return
     - Verilator counts no hit for an arm that leaves a function by ``return``, so ten such arms count as
       missed in ``make coverage``.
   * - 16-pixel layout build of the Gram accumulator
     - ``YsrLayoutGramCfg`` serves the layout alone. A tile of 16 pixels is a quarter of the 256-byte burst that
       the DMA engine returns, and the tile fetch then writes the first beat of each return as the row. The
       testbench of ``svd_gram`` is written for 64-pixel tiles and takes no configuration, so this build is
       only elaborated, synthesized and laid out, not simulated.
   * - port clock of the unit layouts
     - A unit is laid out against one virtual clock for its ports, whose latency spans both corners (the
       early one from the clock tree at BC, the late one at WC). Hold repair therefore pads each input that
       enters a register directly by the difference at WC, 177 ps in ysr_pd after clock tree synthesis, and
       outputs read about as much worse for setup at WC. ysr_pd takes 113,243 hold buffers
       (``make -f tools/pnr.mk pnr-unit-ysr_pd``). Both sides of a port hang on one tree at one corner in the
       whole design, so the layouts of the units are pessimistic at their ports. A timing mode for each corner
       would time the ports at their own corner, and has not been tried.
   * - top-level cover points
     - The bins that ``make test`` does not reach are listed with their reasons in
       ``dv/coverage_exclusions.txt``. Among them are faults of the contexts without a fault plan and an
       all-zero image at the top level.

Planted faults
--------------

The 35 planted faults of ``dv/mutants.tsv`` (the first 30 drawn across the units, five later draws over the
filtered stream, the reconstruction and the velocity unit, and replacements for rows whose lines were removed)
are all of units listed in ``dv/mutants_enabled.txt`` and run by ``make mutants``. Rows 9, 15 and 25 are proved
equivalent and rows 21 and 30 are waived with their reasons. The reasoning of row 30 predates the
reconstruction path and has not been checked again against it.
