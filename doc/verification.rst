Verification
============

The block is checked against one transaction-level reference model written from the specification, and by
top-level tests that drive the five external ports with bus models. Unit testbenches of the harder units use
the same model. Expected values always come from the model or from numpy and scipy, never from the design.

Reference model
---------------

The model is the Python package ``ysr_model`` in ``dv/model``. It follows the numeric rules of the
specification (section Fixed decisions) bit for bit and is vectorized with numpy. Its own tests require a
16x16 grid with 32 channels and 3 angles to be beamformed and compounded in less than 0.5 s.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - module
     - contents
     - exactness
   * - ``acq``
     - walk order and walk position, pixel and element positions, per lane and pixel the receive distance R,
       transmit delay T, delay D, sample n, fraction f, valid, row gain G, window index, weight and phase,
       sine and cosine tables, interpolation, rotation, the lane tree sum, compounding with both shifts and
       saturations, RF beat packing (sample-major, 16 channels per beat) and TUSER
     - bit exact
   * - ``svd``
     - exact Gram matrix in int64 with the 48-bit range check, Hermitian check, float64 power Doppler from
       ``scipy.linalg.eigh`` or ``numpy.linalg.svd`` (eigenvalues descending, ranks lo to hi-1), a variant
       with 24-bit projection coefficients, normalized RMS error in dB, FP32 helpers with subnormal flush,
       synthetic ensembles with a set clutter-to-blood ratio
     - Gram exact, power Doppler float64
   * - ``memory``
     - frame and image packing with padding to 64 pixels, descriptors and status words, block programs with
       branch words and command pointers, appending a block to a program, ring frame addresses, window test
     - exact

The model does not reproduce the FP32 Jacobi arithmetic, the scheduling order between contexts, cycle
timing, or the counters. Power Doppler images are therefore compared by normalized RMS error,
20 log10(‖measured − reference‖ / ‖reference‖), against the float64 reference computed from the frames that
the design wrote. The limit is −50 dB.

The model has its own tests (``dv/model/test_model.py``). They compare every lane control and the lane sums
with a scalar implementation written separately from the vectorized one, the receive distance with float64
``hypot``, the Gram matrix with Python integers and numpy complex products, and the eigh and SVD paths of the
power Doppler reference with each other. A point target must focus on its own pixel.

Model assumptions
-----------------

The specification leaves these points open, and the model takes the reading given here.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - point
     - reading
   * - transmit delay range
     - T is computed exactly. A grid whose T leaves 24-bit signed is not used by the tests.
   * - delay range
     - D is computed exactly and a lane is valid only by the rule D ≥ 0 and n + 1 ≤ SAMPLES − 1. Sample,
       fraction and phase of an invalid lane are not compared, only its zero weight and zero contribution.
   * - sine table rounding
     - round half to even, which never matters because no table entry lies on a half.
   * - lanes at or above CHANNELS
     - invalid, weight 0.
   * - NRMSE of an all-zero reference
     - the image must be all zero.

Testbench
---------

The top-level testbench in ``dv/top`` uses cocotb and pyuvm on Verilator with the ``ysr_top`` ports of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - component
     - job
   * - host
     - cocotbext-axi ``AxiLiteMaster`` on ``s_axil``, register helpers built from ``dv/ysr_regmap.py``,
       context programming, run, stop and wake
   * - board
     - answers the fire port (random ready), numbers groups per context, and sends one packet per grant on
       ``s_axis_rf`` in grant order through ``AxiStreamSource``, starting a random 0 to 40 cycles after the
       grant when the stream is free (0 to 300 in BeamformerBusy, 0 to 8 in the other target runs) and
       sending one beat per cycle. Fault plans make a firing short, overlong, misordered (wrong angle in
       TUSER) or never sent, and insert unsolicited packets for a chosen TUSER. The target tests can also
       stop the stream part way through a packet and queue unsolicited packets of several TUSER values.
   * - memory
     - ``AxiRam`` on ``m_axi`` with random ready and valid gaps on all five channels, random extra latency,
       SLVERR on chosen address ranges, and a monitor that checks every AW and AR against the window of the
       context in its ID, the traffic class, INCR bursts and 4 KB boundaries
   * - scene
     - per context, RF for each (group, angle) from a few strong static targets and weak moving targets
       50 dB below them, optionally with added noise, so frames and ensembles are reproducible from the seed
   * - scoreboard
     - frames read from the ring buffers are matched in order against the model frames of the groups whose
       firings were all granted and sent intact. A group may be skipped only where the test allows it
       (faults, dropped frames). Images are compared with the float64 reference of their ensemble.

Rules checked in every test
---------------------------

* Every frame written is bit exact with the model and its padding is zero. No frame slot is written twice.
* Every image has NRMSE at most −50 dB against the float64 reference, zero padding and the expected
  res_count in its status.
* No bus request leaves its context's window, uses a traffic class other than 0 to 4, or crosses 4 KB.
* Grants of a context come in angle order. At most three firings are granted and not yet delivered.
  A context is not granted more groups than its ring allows, counting released frames at H per image.
* While ``rst_n`` is low, fire_valid and every valid and ready of ``m_axi`` stay low.
* A cycle watchdog fails every test that does not reach its goal.

Tests
-----

Single-context tests are in ``dv/top/test_top.py`` (suite ``top``). Tests that need the multi-context
scheduler are in ``dv/top/test_top_multi.py`` (suite ``top_multi``). The isolation and fault cases of the
design review are in ``dv/top/test_targets_faults.py`` (suite ``top_targets_faults``, about 2 minutes),
which ``make test`` runs. The performance and fairness targets are in ``dv/top/test_targets.py`` (suite
``top_targets``, about 6 minutes). That suite is marked slow, so ``make test`` leaves it out, and it is run
with ``dv/run.py --slow`` or by name. Their helpers (looped programs, counter windows, the round robin bound, the
stream stall and the flood) are in ``dv/top/targets.py``. The fault numbers refer to the table in the design
review document.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - test
     - what it checks
     - design review faults
   * - EndToEnd
     - register programming to two power Doppler images (32 channels, 16x16, 3 angles, N = H = 8), frames
       bit exact, counters, image interrupt set and cleared, at most the two admitted groups after run clear
     - 5
   * - RandomSeed1 to 3
     - random grid (8 to 24 columns, 6 to 17 rows, odd rows included), channels, samples, angles, window,
       demodulation step, ensemble and hop, ring and image block sizes, frames per buffer, with bus
       backpressure and latency and fire port backpressure
     - 7
   * - FiringFaults
     - 12% of firings short, overlong, misordered or never sent (firing timeout 3,000 cycles), frames of
       intact groups only, FIRINGS_LOST and PACKETS_DISCARDED account for every fault
     - 1, 3
   * - BeyondSamples
     - delays below zero and beyond the recorded samples on the same frame, bit exact
     -
   * - ResetInTraffic
     - reset in mid-traffic, every port quiet in reset, a register read, a stray packet and the fire port in
       the first cycle after reset, registers and counters at reset values, then a fresh run bit exact
     -
   * - FirstCycleAfterReset
     - a read, a write and a packet presented in the first cycle after reset, then a run bit exact
     -
   * - RunClearedMidEnsemble
     - run cleared after 5 of 8 frames, active clears, no image, at most the two admitted groups after the clear,
       restart from ensemble 0 bit exact
     - 5
   * - WakeAfterStalePrefetch
     - ring program ends and drops frames while the one-buffer image program waits at its end, one wake
       after appending a block to each program, both continue, image 1 status has drop-before and no gap
     - 5, 8
   * - WindowViolation
     - ring buffer outside the window: dead with event 5, no request outside the window, frames before the
       kill exact, dead cause raised, dead clears only with run clear and active low
     - 2
   * - WriteErrorResponse
     - SLVERR on a ring buffer: dead with event 3, frames before the kill exact
     - 2
   * - TwoContextEndToEnd (multi)
     - two contexts with weights 1 and 2, hop 4 and 8, with bus backpressure, both bit exact
     -
   * - IsolationFlood (multi)
     - context 1 run alone, then beside context 2 with 30% faulty firings and unsolicited packets for
       context 5: context 1's frames and image bytes are identical to its solo run, context 5 counts every
       unsolicited packet
     - 1, 3
   * - IsolationKill (multi)
     - as above with context 2 killed by a window violation
     - 2
   * - RunClearedWhileOtherFilters (multi)
     - context 2's run cleared mid-ensemble while context 1 keeps filtering, context 1 exact
     - 4, 5
   * - IsolationTargets (faults)
     - contexts 0 and 1 run alone, then beside a context flooded with packets of an ungranted angle (context 2),
       one killed by an SLVERR on a ring buffer (context 3) and one killed by a window violation (context 4),
       with packets of the stopped context 6 in the flood. The first 12 frames and 2 images of contexts 0 and 1
       are byte-identical to the solo runs. Contexts 3 and 4 are dead with events 3 and 5, and
       PACKETS_DISCARDED of contexts 2 and 6 equals the flood packets sent with their TUSER.
     - 1, 2, 3
   * - StalledPacket (faults)
     - the stream stops after 60 of 192 beats of a packet without TLAST (FIRE_TIMEOUT 2,000). Run is cleared
       half a timeout later, and ACTIVE must clear within the allowance given below. FIRINGS_LOST counts the
       firing, the stopped cause is raised and the two frames before the stall are exact.
     - 15
   * - KillDuringTileRead (faults)
     - SLVERR on tile reads of one ring buffer of context 2 beside context 1: dead with event 2, no bus request
       after dead is seen, no image, context 1 exact (16 frames, 3 images), then run clear, ACTIVE low and
       dead clear
     - 2
   * - KillDuringImageWrite (faults)
     - SLVERR on the second image buffer of context 2 beside context 1: dead with event 3, one image written
       and within the NRMSE limit, context 1 exact, then run clear, ACTIVE low and dead clear
     - 2
   * - RefusedRun (faults)
     - RING_FRAMES 11 with N = 8 and H = 4: REFUSE_CAUSE reads exactly bit 0, run and active stay clear, the
       run refused cause is raised, no grant and no bus request follow. RING_FRAMES 12 is then accepted and
       the run is exact.
     -
   * - BeamformerBusy (targets)
     - beamformer busy in steady state, with the GROUP_WAIT_MAX bound (see Performance and fairness)
     - 9, 13
   * - ContextSwitch (targets)
     - idle beamformer cycles per group with one context and with two alternating contexts
     - 6
   * - FairnessBeamformer (targets)
     - pixel-firing shares with weights 1:2:4:8 and the GROUP_WAIT_MAX bound
     - 12
   * - FairnessSvd (targets)
     - SVD_CYCLES shares with weights 1:2:4:8
     - 11, 12, 16

Performance and fairness
------------------------

The performance and fairness targets are measured from the registers at the top level. A window opens with a
write of COUNTER_CLEAR and closes when BF_BUSY, SVD_BUSY, the context counters and CYCLES are read, in that
order. The specification does not give the ensemble size, hop or sweep limit of the busy measurement, so the
values in the table below are used. In every run the receive board starts each firing within 300 cycles of
its grant and sends one beat per cycle, and a firing that starts later during a window fails the test. The
quick board of the other runs starts within 8 cycles of the grant when the stream is free.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - test
     - configuration
     - window
   * - BeamformerBusy
     - 8 contexts, 16x16 grids, 3 angles, 16 channels, 96 samples, N = 8, H = 4, sweep limit 2,
       RING_FRAMES 16, weights 1, QUANTUM = one group (768), board start uniform in 0 to 300 cycles
     - 50,000 cycles, opened once every context has FRAMES_WRITTEN at least RING_FRAMES and one job done
   * - ContextSwitch
     - 8x8 grids, 1 angle, 16 channels, 48 samples, N = H = 8, sweep limit 1, RING_FRAMES 64,
       QUANTUM 64, quick board; context 0 alone, then contexts 0 and 1 alternating every group
     - 48 grants after 8, before any ring can fill
   * - FairnessBeamformer
     - 4 contexts, WEIGHT.ACQ and WEIGHT.SVD 1, 2, 4 and 8, 8x8 grids, 4 angles, 48 samples, N = H = 8, sweep
       limit 1, RING_FRAMES 64, QUANTUM = one group (256), quick board
     - 600 groups after 60
   * - FairnessSvd
     - as FairnessBeamformer with 1 angle, QUANTUM 64, N = 8, H = 4, RING_FRAMES 32 and JACOBI_TOLERANCE 0,
       so every job runs exactly one sweep
     - 300 jobs after 24

The ring and image programs of these runs branch from their last block back to the first, so that no
program ends in a long run. A program holds at least RING_FRAMES frames, so no frame is overwritten while it
is held.

The figures are computed as follows, with G the group cost COLS x ROWS x ANGLES of a context.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - figure
     - formula
     - limit
   * - beamformer busy
     - BF_BUSY / CYCLES
     - at least 90%
   * - idle cycles per group
     - (CYCLES - BF_BUSY) / (BF_BUSY / G), every idle cycle charged to the switch
     - at most 64 with alternating contexts
   * - share deviation
     - (x_c / sum x) / (w_c / sum w) - 1, x being PIXEL_FIRINGS or SVD_CYCLES and w the weight
     - within ±5%

FairnessBeamformer also requires the beamformer to set the pace. The free ring frames of each context,
estimated every 1,024 cycles as RING_FRAMES minus the groups granted plus one minus H x JOBS_DONE, must stay
at least one. With one angle the SVD engine was busy 99% of such a window, which is why four angles are
used. FairnessSvd requires SVD_BUSY / CYCLES of at least 95%.

The bound on GROUP_WAIT_MAX is that of deficit round robin. With q_j = QUANTUM x WEIGHT.ACQ of context j,
a visit admits at most n_j = floor((q_j + G_j - 1) / G_j) groups, because the deficit left by the previous
visit is below G_j. Context c needs r_c = ceil(G_c / q_c) visits to collect its cost. A group is charged its
cost in cycles, one pixel per cycle, plus the 64-cycle switch allowance. Before c is admitted, the group being
granted and the group waiting in the next-group register must also pass, and up to three firings of P_max
pixels can hold the RF slots. The bound in cycles is

   B_c = r_c (sum over j != c of n_j (G_j + 64) + 4 x 8) + 2 (G_max + 64) + 3 P_max

where 4 x 8 covers the four cycles of each pointer visit to the eight contexts. BeamformerBusy and
FairnessBeamformer check every context's GROUP_WAIT_MAX against B_c.

The specification bounds the stop of a context with a stalled packet only through FIRE_TIMEOUT. StalledPacket
allows 2 x FIRE_TIMEOUT + 2,000 cycles from run clear to ACTIVE low: the remaining grants of the group and of
one admitted group time out in parallel in the three slots, and the open packet closes one further timeout
after its last beat. For a dead context the specification gives no figure, and the kill tests allow 20,000
cycles.

Measured figures
~~~~~~~~~~~~~~~~

The figures below were measured with the simulation build (32 lanes), testbench seed 41 and zero initial
register values (see Status). On a loaded host BeamformerBusy took 3 minutes, FairnessBeamformer 3.5 minutes
and FairnessSvd 5.5 minutes.

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - test (suite)
     - figure
     - result
   * - BeamformerBusy (top_targets)
     - BF_BUSY 50,004 of CYCLES 50,332, 99.3% busy, 5.0 idle cycles per group, SVD_BUSY 77.9%, rings filled
       after 105,672 cycles
     - pass (target 90%)
   * - BeamformerBusy (top_targets)
     - GROUP_WAIT_MAX 6,143 cycles in every context, bound 8,288
     - pass
   * - ContextSwitch (top_targets)
     - 26.9 idle cycles per group with one context, 27.5 with two contexts alternating every group
     - pass (limit 64)
   * - FairnessBeamformer (top_targets)
     - PIXEL_FIRINGS 10,496, 20,800, 40,960 and 82,112 over 603 groups, deviations +1.99%, +1.06%, -0.50% and
       -0.26%, BF_BUSY 89.3%, SVD_BUSY 51.8%, at least 55 ring frames free; GROUP_WAIT_MAX 4,303, 4,020,
       3,444 and 2,298 cycles against bounds 5,344, 5,024, 4,384 and 3,104
     - pass (±5%, bounds)
   * - FairnessSvd (top_targets)
     - SVD_CYCLES 23,780, 47,560, 96,309 and 192,044 over 302 jobs (362,044 cycles), deviations -0.83%,
       -0.83%, +0.41% and +0.11%, SVD_BUSY 99.3%, BF_BUSY 21.4%
     - pass (±5%)
   * - StalledPacket (top_targets_faults)
     - ACTIVE low 5,192 cycles after run clear with FIRE_TIMEOUT 2,000
     - pass (allowance 6,000)
   * - KillDuringTileRead, KillDuringImageWrite (top_targets_faults)
     - ACTIVE low 44 cycles after run clear of the dead context, neighbour exact
     - pass
   * - IsolationTargets (top_targets_faults)
     - 12 frames and 2 images of each victim identical to the solo runs, 29 and 28 flood packets counted
       against contexts 2 and 6
     - pass
   * - RefusedRun (top_targets_faults)
     - REFUSE_CAUSE 0x1
     - pass

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``formal/``, at most three at a time, and prints one line per
proof with its kind, result and run time. Each proof reads the RTL with its properties, and a harness module
in ``formal/`` that instantiates the unit with the configuration ``YsrFormalCfg`` of the package (two
contexts, three RF slots, a six-frame ring, ensembles of up to four frames, grids up to 64 pixels). The
harness constrains the inputs to the interface rules of the unit, with a comment on each rule, and states the
induction helpers that the proof needs. A full proof is k-induction (smtbmc with Yices) or PDR (abc pdr) and
holds in every reachable state. A bounded proof checks every input sequence up to its depth from reset. A
cover run (smtbmc with Yices) searches up to its depth for a trace to each cover statement of a harness, and
passes only when every one is reached, so that it shows which behaviour a proof actually exercises. The target
fails on a proof that is not proved, a cover statement not reached, a missing tool, an error or a log it
cannot read. A proof that finds a real fault is listed in ``formal/run.py`` and in the known issues, is
reported as a known failure, and must keep failing by a counterexample. No proof is listed at present.

.. list-table::
   :header-rows: 1
   :widths: 14 50 16 10 10

   * - proof
     - what it shows
     - kind
     - result
     - run time
   * - fire_sched
     - every RF slot credit is held by exactly one of: the free set, the offered grant, the issue record or a
       firing downstream, so at most three firings hold slots. Free plus held ring frames equals the ring size
       in every context. Every accepted grant is the next issue record, with its context, angle and slot, and
       every non-empty issue record comes from a grant.
     - full, k = 8
     - pass
     - 1.4 s
   * - rf_ingress
     - every issue record becomes exactly one token, in issue order and with its context, angle, flags and
       slot (one record picked at random is followed through the queue). A granted slot comes back once,
       either as a slot release or as a full token, never both. The token queue never overflows, no beat is
       written past its count, and a grant waits at most FIRE_TIMEOUT + 1 cycles for its packet.
     - full, k = 4
     - pass
     - 13.0 s
   * - compound
     - for every well-framed tag stream, a group opens one buffer and closes it once, only one group is open
       at a time, and exactly the broken groups return one ring frame of their own context. When the pixels
       of a group enter on the cycle parity of their walk position plus a constant of the group, as the delay
       generator keeps them, no accumulator bank is read and written in the same cycle. Without that rule the
       proof finds a conflict within 9 cycles.
     - full (PDR)
     - pass
     - 1.0 s
   * - svd_sched
     - the job's context and tag do not change while a job runs, a job starts only when the engine is idle,
       and the units are started only in their phase. The frames held by a running context cover its ready
       ensembles and the running one, and the frames it releases never exceed the hops of its completed jobs,
       so a frame is released only after the last ensemble that reads it has completed.
     - full, k = 10
     - pass
     - 3.3 s
   * - svd_kill
     - a kill of the context whose job is running or being selected aborts that job in the next cycle.
     - bounded, depth 12
     - pass
     - 4.7 s
   * - credit_loop
     - the scheduler and the ingress together, with a delay generator that returns the slots of full tokens
       it took: every slot is held by exactly one of the free set, the offered grant, the issue record, the
       ingress or the delay generator, issue records arrive only within the token queue's headroom and only
       into slots that came back, and the ingress properties above hold against the real scheduler.
     - full, k = 4
     - pass
     - 9.6 s
   * - dma_window
     - every request leaves the window check unchanged and in order, and is flagged exactly when it starts
       below the base or ends above the limit of the window it was compared against.
     - full, k = 4
     - pass
     - 4.4 s
   * - dma_tile
     - after a kill, every tile read of the context that is still open, or waits in the context's issue
       slot, completes as flushed within 20 cycles of the unit's kill pulse, which comes at least a cycle
       before the kill output, or within 38 when the other context flushes in that time, and no read of a
       dead context is issued. The bus sends no new beat in the cycle after the unit holds it, and a context
       is killed once per run of the proof. The per-context issue slots leave the bound unchanged, because a
       slot is flushed only after the read queues, while rready is held low. The proof also holds with 18
       cycles and 17 for the other context, and fails with 17 and 16, so the stated bound keeps a margin.
     - full (PDR)
     - pass
     - 26.4 s
   * - dma
     - at the AXI port of the whole DMA engine: every read and write address and burst lies inside the
       window of the context named in its ID, no burst crosses 4 KB, and no context has more reads or writes
       open than its limits. The head buffers that the descriptor programs hand to the frame and image paths
       are cut to free values, which only adds behaviour and lets frames and images reach the bus early.
     - bounded, depth 14 (abc bmc3)
     - pass
     - 128.8 s
   * - dma_cover
     - the model of the dma proof reaches, within its depth, a read accepted at the port (step 6), a write
       burst of more than one beat accepted (step 9) and the write response of a frame burst (step 9).
     - cover, depth 14
     - pass
     - 20.3 s
   * - rf_stall
     - the ingress harness with two more properties: a started packet that holds a grant and receives no beat
       for FIRE_TIMEOUT cycles loses the grant, and its slot is released in the next cycle.
     - full, k = 4
     - pass
     - 6.9 s
   * - rf_stall_cover
     - a started packet that stops is timed out (reached at step 6).
     - cover, depth 12
     - pass
     - 1.3 s

The run times are those of one ``make formal`` on the build machine, shared with other jobs at a load average
of about 17, with three proofs at a time. It took 129 s of wall-clock time, set by the DMA proof.

The rules of each unit are also written as concurrent assertions at the end of its module, so that the tests
check them in simulation: grant_becomes_issue, issue_from_grant, empty_issue_only_dead and the slot and ring
assertions in ysr_fire_sched; open_packet_owns_entry, waiting_within_timeout, stalled_packet_times_out and
stalled_packet_released with the table assertions in ysr_rf_ingress; one_buffer_per_group with open_once and
close_once in ysr_compound; one_job_at_a_time, unit_starts_inside_job, job_frames_held and kill_aborts_job in
ysr_svd_sched; request_inside_window in ysr_dma_window; flush_within_bound in ysr_dma_tile;
read_inside_own_window, write_inside_own_window, reads_within_limit and writes_within_limit in ysr_dma. The
rules that follow one record through a queue (token order, the slot returned once, the frames released against
completed jobs) exist only in the harnesses. With these assertions in place, the suites fire_sched,
rf_ingress, compound, svd, dma and top_targets_faults passed in Verilator, and EndToEnd of the suite top
passed in the team simulator. With a planted fault that gives an issue record the wrong angle,
grant_becomes_issue stopped the fire_sched suite in Verilator and in the team simulator. After
flush_within_bound took in the issue slots and the two stall assertions were added, the suites dma (56 tests)
and rf_ingress (33 tests) passed again in Verilator. The other suites were not run again.

The harnesses assume the following interface rules. A slot or a ring frame is returned only by the unit that
holds it, and a context's run is set only when it is inactive. FIRE_TIMEOUT is held at one value from 1 to 6
in the ingress proof. The SVD scheduler sees an ensemble size from 1 to 4, a hop from 1 to the ensemble size,
a ring of at least N + H frames, settings that do not change while the context is active, and a kill that sets
dead until run is set again. The DMA proof holds the window and limit registers constant, drives dead as the
register block does, and has a memory that answers only open transactions and holds a response until it is
taken. The data of a waiting read response, frame beat or image beat is left free, which only widens the
proof.

The following are not proved. The DMA proof is bounded at depth 14. Without the cut points the first write
burst reaches the port at step 19 (a cover run to depth 40 found it), and a bounded proof of depth 20 had
reached only depth 12 after a minute, so the cut model is proved instead. It holds every behaviour of the
engine to depth 14, but a write that follows the real descriptor path starts later and is not reached. The
stream hold limit has no proof, and neither has
the tile tag filter of the SVD engine (returns of another job's tag never write the tile buffer). The
full-rate discard of a dead context's frames and images has no proof, because the image start and abort rules
of the SVD side are not modelled. The credit loop ends at a model of the delay generator and the beamformer,
and the ring frames return from a model of the compound accumulator, the DMA engine and the SVD scheduler. The
parity rule that the bank proof assumes is the delay generator's, and it is not proved there.

Cover points
------------

Cover points are sampled with cocotb-coverage and written to ``coverage_<test>.yml`` in the simulation
folder.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - cover point
     - bins
   * - top.firing.fault
     - none, short, overlong, misorder, skip
   * - top.firing.angle, top.firing.context
     - angles 0 to 2, contexts 0 to 7, crossed with the fault
   * - top.bus.class
     - descriptor read, status write, frame write, tile read, image write
   * - top.context.event
     - event codes 0 to 8
   * - top.frame.outcome
     - exact, dropped, broken
   * - top.image.outcome
     - within the NRMSE limit, zero ensemble, after a stale wake
   * - top.scenario
     - one bin per scenario in the test table

Not covered
-----------

The Gram matrix and the Jacobi results are not visible at the top-level ports, so exactness and symmetry of
the Gram store, trace preservation and orthonormality of V are left to the Gram and Jacobi unit tests. Fault
6 (a large group followed by small ones of other contexts) and the restart case of fault 11 (virtual time
after a context is stopped and run again) have no top-level test. Sizes beyond one build are not exercised,
because the tests take the build configuration as it stands. The performance figures are those of the
simulation build and one seed.

Status
------

The model tests pass (``python -m pytest dv/model/test_model.py``, 26 tests). Started from random register
values, the top-level build stops on an assertion in the first clock edge of reset. Two such stops were seen
on successive versions of the design: ``ports_quiet_in_reset`` in ysr_top, with m_axi_wvalid, m_axi_arvalid,
m_axi_bready and m_axi_rready at 1 while rst_n was low, and then ``quiet_in_reset`` of the register port.
Both disagree with section Reset of the specification, by which every ready and valid output is low while
rst_n is low. Every test of the suites ``top_targets`` and ``top_targets_faults`` stops there when run as the
suites are defined, with random initial values. The same tests were therefore run with zero initial values
on both versions, and every one of them passed with the figures above, which did not change between the
versions. EndToEnd of the suite ``top`` was run once and stopped at the same assertion. The other tests of
the suites ``top`` and ``top_multi`` have not been run against the design.
