Known issues
============

Each line gives an open item and its reason. Failing tests that stay in the suite are listed by suite and
test name, and ``dv/run.py`` reports them as known failures without failing the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - test
     - reason
   * - ``top`` FiringFaults
     - The testbench's port-level count of firings granted and not yet delivered reaches four. The design's
       own slot-credit assertion holds, so the count in the testbench does not yet follow every case in which
       the ingress retires a faulty firing's grant early.
   * - ``delay_gen`` SingleFiring on the team simulator
     - With a random start state the team simulator also draws the input ports, so ``rst_n`` can start low
       with no falling edge, and the reset check at 5 ns sees an output still at its drawn value. The test
       passes on Verilator and on the team simulator without a random start.

Targets not met
---------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason and best figure
   * - Jacobi throughput at N = 32
     - The solver exposes about 62 cycles per step, so a sweep at N = 32 takes 4,047 cycles. With 7 sweeps a
       job needs 28.3 k solver cycles against the 26.6 k that the beamformer allows per ensemble at the test
       sizes. A sweep limit of 5 fits. Measured by the ``jacobi`` suite of ``make test``.
   * - full-size Jacobi sweep
     - About 541 k cycles per sweep at N = 200 against a budget of 497.5 k, so the full-size SVD load is 60% at
       9 sweeps and 74% at 15, inside the 80% limit but above the budget. Measured by the slow ``jacobi_slow``
       suite (``dv/run.py jacobi_slow``).
   * - skipped rotation pairs
     - A pair below the threshold is applied as an identity rotation and costs apply cycles, because the index
       exchange of the odd-even ordering travels with it.
   * - beamforming datapath timing
     - Synthesis estimates a worst slack of -138 ps at 600 MHz (``make synth TOP=ysr_bf_datapath
       LIST=rtl/bf_datapath.f``). The miss comes from the estimated wire load over the block, and a layout is
       needed to judge it.
   * - delay generator timing
     - Synthesis found -4 ps on the three-operand add of the start values in the parameter loader (``make synth
       TOP=ysr_delay_gen LIST=rtl/delay_gen.f``). The add was split one stage earlier, and the unit has not been
       synthesized again since.
   * - full-size synthesis of the whole design
     - ``make synth`` has not been run on ``ysr_top``. Synthesis stops on ysr_jacobi, and so on ysr_svd,
       because the rotation tables ``rot_cos`` and ``rot_sin`` (8,192 and 16,384 bits) are registers read by
       every rotation unit, and on ysr_pd, whose ``bank_q`` array (24,576 bits) is not behind a RAM wrapper.
       ysr_gram and ysr_svd_sched were synthesized alone.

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

Weaknesses found by reasoning
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - shared frame and image streams in the DMA engine
     - A frame that waits for its context's descriptor fetch, or for record room (four frames in flight per
       context), holds the frame stream for every context. The wait is bounded by the bus latency.
   * - tile reads behind a read limit
     - The tile pipeline stalls behind a context that is at its outstanding read limit.
   * - host reads of the tables
     - A host read of the angle or window table waits while the delay generator uses the table port. The wait
       is bounded by the gap between parameter loads, about 80 cycles.
   * - context switch on the smallest groups
     - On 8x8 one-angle groups the delay generator needs 27 cycles between groups, because the 64 window
       reads of the next group's load start only after the last firing has issued its first row.
   * - overlong packets
     - An overlong packet counts as two discards in PACKETS_DISCARDED, one for the packet and one for the
       beats past its count.
   * - group count behind ACTIVE and GROUPS_DONE
     - A frame's last beat and a broken group's ring release can close two groups of one context in the same
       cycle. Only the top-level test KillDuringImageWrite is known to reach this case, no unit-level or
       formal check covers the count, and no test compares GROUPS_DONE with an expected value.

Planted faults of the SVD engine
--------------------------------

Rows 21 to 30 of ``dv/mutants.tsv`` (Jacobi eigensolver, Gram accumulator, power Doppler and SVD job
scheduler) were drawn and run once against their whole suites. Rows 22, 26 and 29 were killed. Rows 21, 23,
24, 25, 27, 28 and 30 survived and need tests or proofs, so these four units are not yet in
``dv/mutants_enabled.txt`` and ``make mutants`` does not run their rows.

Not yet built
-------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - item
     - reason
   * - ``make coverage``, ``make formal``, ``make pnr``
     - Line and branch coverage, the formal proofs and the layout flow are not built yet. The targets fail
       with a message.
