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
       synthetic ensembles with a set clutter-to-blood ratio, the filtered ensemble and its 16-bit samples,
       the integer reconstruction for given eigenvectors, R(1) and the phase code
     - Gram exact, power Doppler and filtered ensemble float64, R(1) and phase code exact
   * - ``memory``
     - frame and image packing with padding to 64 pixels, descriptors and status words, block programs with
       branch words and command pointers, appending a block to a program, ring frame addresses, window test,
       velocity image and filtered block packing, image buffer outcome with velocity, filtered program fill
     - exact
   * - ``cutoff``
     - the 12-bit log2 code of FP32 bits, the 16-bit conversion of eigenvector columns, the exact lag-one
       product and its ideal phase, the three tests and the decision, the set of decisions that phases within
       2 LSB can give, the refusal rule, the register words, the cutoff record (build, parse and check), the
       image buffer outcome with a record, the pass requests and cycle counts, and a float64 chain that
       predicts lo and hi from the eigenvalues and eigenvectors of a scene with the margin of every deciding
       test, with the phase bound of section Phase accuracy of the chapter Adaptive cutoffs
     - decision, code, layout and outcome exact, phases and prediction float64
   * - ``preempt``
     - the save area size and block order, the save image (build and parse, header, zero quarters and
       padding), the exact header words TRACE, SKIP_LEVEL, STOP_LEVEL and STEPS from the Gram matrix and the
       registers, a float64 check of the saved solver state, the run check of REFUSE_CAUSE.SAVE, the
       decision at a sweep boundary, selection, backlog and lift with a suspended job, the accounting of a
       job's charges, the figures of section Timing, T_wait, and the counted waits of a save's bursts under
       the write limit
     - layout, header, run check, decision and figures exact, solver state float64
   * - ``ingress``
     - pairing of the packets seen on the RF stream with the grants seen on the fire port (section Channel
       data stream of the specification): packet ends, the grant a packet takes, the cycle in which every
       grant is delivered or retired, FIRINGS_LOST and PACKETS_DISCARDED per context, and the most firings
       granted and not yet delivered or retired
     - cycle exact at the ports

The model does not reproduce the FP32 Jacobi arithmetic, the scheduling order between contexts, cycle
timing inside the block, or any counter other than the two of the ingress. Power Doppler images are therefore
compared by normalized RMS error, 20 log10(‖measured − reference‖ / ‖reference‖), against the float64
reference computed from the frames that the design wrote. The limit is −50 dB.

The model has its own tests (``dv/model/test_model.py``). They compare every lane control and the lane sums
with a scalar implementation written separately from the vectorized one, the receive distance with float64
``hypot``, the Gram matrix with Python integers and numpy complex products, and the eigh and SVD paths of the
power Doppler reference with each other. A point target must focus on its own pixel. The ingress model is
checked on small hand-worked cases: a newer grant retiring an older one, another context's grant left alone,
an overlong packet counted once with its tail dropped, short packets ended by TLAST and by a TUSER change,
the timeout boundary, and the in-flight count.

The integer reconstruction is checked on hand-worked cases, one at shift 8 and one whose coefficient
saturates at shift 15, and at shift 0 against the rounding with the shift taken from X, which gives the same
samples there. With exact eigenvectors it is measured against the float64 chain on 20 draws of each of
64 and 256 pixels at N = 8 and 32, with the clutter at 3,000 RMS.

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
   * - program error in the next ring descriptor
     - the kill comes once the last frame of the buffer before it has left for the bus, and that frame is
       counted only if its last write response arrived first. The memory's random latency decides, so the
       tests accept both.
   * - a retired grant's slot at the ports
     - the count of firings in flight releases a complete firing at its last beat, because the slot's return
       after the beamformer's read is not seen at the ports, so the count can be below the slots in use but
       never above.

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
     - answers the fire port (random ready), records the cycle in which each grant is first offered and its
       handshake, records every beat of ``s_axis_rf`` with its cycle, TUSER and TLAST from the same task, so
       that grants and beats share one cycle count, numbers groups per context, and sends one packet per
       grant on ``s_axis_rf`` in grant order through ``AxiStreamSource``, starting a random 0 to 40 cycles
       after the grant when the stream is free (0 to 300 in the busy runs, 0 to 8 in the other target runs)
       and sending one beat per cycle. Fault plans make a firing short, overlong, misordered (wrong angle in
       TUSER) or never sent, and insert unsolicited packets for a chosen TUSER. The target tests can also
       stop the stream part way through a packet and queue unsolicited packets of several TUSER values.
   * - memory
     - ``AxiRam`` on ``m_axi`` with random ready and valid gaps on all five channels, random extra latency,
       SLVERR on chosen address ranges, and a monitor that checks every AW and AR against the window of the
       context in its ID, the traffic class, INCR bursts and 4 KB boundaries, and counts each context's
       requests issued and not answered. Slow ranges delay the read data of one address range or the write
       responses of another by a set number of cycles. Responses are then returned in order per ID and out
       of order across IDs, as an interconnect with one slow target would, so only the IDs that use a slow
       range wait. A slow write range holds every write beat into it for a set number of cycles, and because
       the memory takes one write at a time, the whole write channel waits behind it.
   * - scene
     - per context, RF for each (group, angle) from a few strong static targets and weak moving targets
       50 dB below them, optionally with added noise, so frames and ensembles are reproducible from the seed
   * - scoreboard
     - frames read from the ring buffers are matched in order against the model frames of the groups whose
       firings were all granted and sent intact. A group may be skipped only where the test allows it
       (faults, dropped frames). In FiringFaults and AllContextFaults the expected frames are instead those
       of the groups whose grants all ended full in the ingress model, beamformed from the RF of the packets
       that filled them, with no skip allowed, because a misordered packet can fill the next group's grant.
       Images are compared with the float64 reference of their ensemble.

Rules checked in every test
---------------------------

* Every frame written is bit exact with the model and its padding is zero. No frame slot is written twice.
* Every image has NRMSE at most −50 dB against the float64 reference, zero padding and the expected
  res_count in its status.
* No bus request leaves its context's window, uses a traffic class other than 0 to 4, or crosses 4 KB.
* Grants of a context come in angle order.
* In the tests that end with a credit check (EndToEnd, the random, fault and packet count tests, and the
  tests of ``top_multi``), at most three firings are granted and not yet delivered or retired, where a grant
  counts from the cycle in which it is first offered and the ingress model gives the cycle of its last beat
  or of its retire. A context is not granted more groups than its ring allows, counting released frames at H
  per image and one per broken group.
* While ``rst_n`` is low, fire_valid and every valid and ready of ``m_axi`` stay low.
* A cycle watchdog fails every test that has not reached its goal at three times the cycles it was measured
  to take (section Run time), and every test logs the cycles it used against its limit.

Tests
-----

Single-context tests are in ``dv/top/test_top.py`` (suite ``top``). Tests that need the multi-context
scheduler are in ``dv/top/test_top_multi.py`` (suite ``top_multi``). The isolation and fault cases of the
design review are in ``dv/top/test_targets_faults.py`` (suite ``top_targets_faults``). The target runs that
``make test`` includes are in ``dv/top/test_targets_ci.py`` (suite ``top_targets_ci``), and the full
performance and fairness runs are in ``dv/top/test_targets.py`` (suite ``top_targets``). That suite is marked
slow, so ``make test`` leaves it out, and it is run with ``dv/run.py --slow`` or by name, as is the slow suite
``top_isolation_backlog`` of the one test SlowNeighbourBacklog. The suite ``top_groups_in_flight``
(``dv/top/test_top_groups_in_flight.py``) holds the one test SlowDescriptorsManyGroups. The random fault test is in
``dv/top/test_random_faults.py`` (suite ``top_random_faults``, which ``make test`` runs). Their helpers
(looped programs, counter windows, the round robin bound, the stream stall and the flood) are in
``dv/top/targets.py``. The group close latency is measured in ``dv/top/test_top_group_close.py`` (suite
``top_group_close``), and the run clear tests of section Context stop are in ``dv/top/test_top_active.py``
(suite ``top_active``). ``make test`` runs both. The fault numbers refer to the table in the design review
document.

The suite ``top_layout_record`` runs EndToEnd on the layout build (``YSR_LAYOUT_BUILD`` in the testbench and
``YSR_TOP_BUILD=layout`` for the test). Under ``YSR_RECORD`` the testbench writes every port of ``ysr_top``,
in hex, once a cycle at the falling clock edge to the file given by ``+ysr_record=FILE``, here
``end_to_end.rec`` in the suite's build folder. The suite is marked slow. The testbench
``dv/top/ysr_top_replay_tb.sv`` replays such a record without Python. It applies the recorded inputs at each
falling edge and compares the outputs a quarter period later, so that the inputs have settled through a netlist
of zero-delay gates. ``irq`` and every valid and ready are compared in every cycle, and each payload only
while its recorded valid is high. An unknown bit where a value is compared is a mismatch. A missing file, an
unreadable line and a record without its end line fail the run. ``ysr_top`` is instantiated without
parameters, as a netlist needs, and with ``Cfg`` set to ``YsrLayoutCfg`` under ``YSR_LAYOUT_BUILD``.
``dv/top/plant_record.py`` copies a record with one recorded output changed, which the replay must report.
The replay of the synthesized netlist of the reduced top is run by ``make pnr-top``, described in ``tools/``.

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
     - 12% of firings short, overlong, misordered or never sent (firing timeout 3,000 cycles). Frames,
       FIRINGS_LOST and PACKETS_DISCARDED equal the ingress model's, and firings in flight are counted with
       the model's retire cycles.
     - 1, 3
   * - ShortPacketCount, OverlongPacketCount, OverlongPacketOneAngle
     - one short or one overlong firing (group 2, angle 1) among six groups: FIRINGS_LOST 1,
       PACKETS_DISCARDED 1, the five intact frames exact. OverlongPacketOneAngle uses one angle, so the next
       group's grant has the TUSER of the overlong packet's tail and must not be taken by it.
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
   * - SlowDescriptorsManyGroups (top_groups_in_flight)
     - 8x8 one-angle groups, one ring buffer per block, every descriptor read answered 700 cycles late, and
       only the stopped cause enabled. Frames are dropped under the stream hold limit until 17 granted groups
       are neither written nor dropped, and run is then cleared. irq rises once, no request of the context
       follows it, FRAMES_WRITTEN plus FRAMES_DROPPED equals the granted groups when irq rises and later,
       the written frames are exact with the dropped ones skipped, and GROUPS_DONE counts every group.
     -
   * - WindowViolation
     - ring buffer outside the window: dead with event 5, no request outside the window, frames before the
       kill exact, dead cause raised, dead clears only with run clear and active low
     - 2
   * - WriteErrorResponse
     - SLVERR on a ring buffer: dead with event 3, frames before the kill exact
     - 2
   * - DescriptorReadError
     - SLVERR on the first ring block: dead with event 1, no frame written
     - 2
   * - StatusWriteError
     - SLVERR on the status word of ring buffer 1: dead with event 4, the four frames of buffers 0 and 1 exact
       (a fifth may complete before the kill)
     - 2
   * - MalformedDescriptor
     - ring buffer 2 with req_count not a multiple of 256: dead with event 6, three or four frames before the
       kill exact (see Model assumptions)
     - 2
   * - DeadRunRefused
     - window violation on ring buffer 5: dead with event 5 after ten exact frames. Once ACTIVE is low,
       RING_CMDPTR reads the block of buffer 5 and IMAGE_CMDPTR the first image block, and a run set reads
       REFUSE_CAUSE exactly bit 7, leaves ContextControl unchanged, raises the run refused cause and is
       followed by no grant or bus request.
     - 2
   * - ConfigWriteWhileActive
     - writes to GRID, WEIGHT, RING_FRAMES, WINDOW_LIMIT, RING_CMDPTR and both tables of a running context,
       and again after run clear while a held grant keeps ACTIVE set, are answered SLVERR and change nothing.
       RING_CMDPTR follows the engine while the context is active, so only its response is checked.
       IRQ_ENABLE of the running context and the registers and tables of the idle context 1 take their
       writes. A run set while ACTIVE is set reads REFUSE_CAUSE exactly bit 8 and leaves RUN clear, at most
       two groups follow the clear, and the stopped cause is raised when ACTIVE falls.
     -
   * - BrokenGroupsBetweenFrames
     - 128 one-angle groups on an 8x8 grid, every odd group and a quarter of the even ones broken by a short
       packet, with 30% bus backpressure. The 48 intact frames are exact, FIRINGS_LOST and PACKETS_DISCARDED
       count the 80 broken groups, and GROUPS_DONE counts all 128. A broken group closes near the last beat of
       the frame before it, so that beat and the broken group's ring release can meet in one cycle, but the
       ports do not show whether they did.
     - 1
   * - GroupCloseThreeAngles, GroupCloseOneAngle (top_group_close)
     - one context on an 8x8 grid with 32 channels, 32 samples and FIRE_TIMEOUT 1,500, groups of three
       angles and of one angle. The last firing of a group is lost by a short packet ended by TLAST, a short
       packet ended by a TUSER change, an overlong packet, a grant that no packet takes, and a packet that
       stops after 10 beats. With three angles the last grant is also retired by a packet of angle 0 that
       takes the next group's grant. With one angle a packet of an angle beyond ANGLES matches nothing and the
       grant times out. The earlier firings of the group are sent 1,000 cycles before the loss, so that no
       earlier token waits (the intact group before the cases writes its frame 215 cycles after its last
       beat). GROUPS_DONE is read back to back, and the increment must be seen within 50 cycles of the retire
       cycle that the ingress model gives (150 for a one-angle group), counting a read as sampling the
       register in the cycle after its handshake. Frames, FRAMES_DROPPED 0, the frame write bursts,
       FIRINGS_LOST and PACKETS_DISCARDED (with the stray context 7) equal the ingress model's, GROUPS_DONE
       counts every granted group, and the one-angle run passes a ring of 4 only because broken groups
       return their ring frames. In ``dv/run.py top_group_close`` the count follows the retire by 43 to 47
       cycles in the three-angle cases and by 138 to 142 in the one-angle cases.
     -
   * - ResetRegisterValues
     - contexts 0 and 4 running with irq high, reset in mid-traffic: irq and every port quiet in reset, no
       ready high in the two synchronizer cycles, and the first read, write and RF packet after the release
       all taken in one cycle. Every global and context register then reads its reset value (BUILD and
       CYCLES excepted, QUANTUM as written in the first cycle, and the unsolicited packet counted against
       context 3), followed by an exact run.
     -
   * - ImageLargerThanBuffer
     - the first image buffer is a quarter of the image: its status reads res_count equal to req_count with
       complete clear, IMAGES_DROPPED 1 and the image dropped cause are raised, and ensemble 0's frames are
       still released, so 24 groups pass a ring of 16 and ensembles 1 and 2 are written within the NRMSE
       limit to buffers 1 and 2.
     -
   * - RunSetWhileRunning
     - a second run set after three frames is no restart (no ring slot written twice, 16 frames and 2 images
       exact, no refusal). With the next grant held, COUNTER_CLEAR then leaves every context counter, BF_BUSY
       and SVD_BUSY at zero and CYCLES below the cycles since the write, and keeps JACOBI_RESULT (1 to the
       sweep limit) and JACOBI_OFFDIAG.
     -
   * - BusAttributes
     - eight groups and one image with ring blocks of eight descriptors placed 16 bytes past a 64-byte line.
       Every request has AxCACHE 0011 and AxPROT 000, frame, tile and image bursts are four 512-bit beats,
       descriptor reads are 512-bit beats, at most three and here once exactly three, and status words are
       single writes with AWSIZE 2.
     -
   * - ImageProgramEnded
     - one image buffer without w0.irq and 32 groups on a ring of 16. The image of ensemble 0 is exact, the
       three later images are dropped (IMAGES_DROPPED 3, image dropped cause, no image done cause), their
       ring frames still come back, and the 16 ring buffers read complete with res_count 0. After run clear
       and ACTIVE low, RING_CMDPTR reads the block of the current ring buffer and IMAGE_CMDPTR the end branch
       word, which carries an address with Z = 0.
     -
   * - ZeroEnsemble
     - context 3 receives channel data that is zero in every sample, so the model's frames are zero. The eight
       frames are exact, and the one image is zero in every byte with the status word res_count and complete
       alone. FRAMES_WRITTEN 8, IMAGES_WRITTEN 1 and JOBS_DONE 1, no drop, loss or discard, JACOBI_RESULT 1
       and JACOBI_OFFDIAG 0 (a zero trace ends the first sweep), CUTOFF_CHOSEN equal to CUTOFF, and IRQ_CAUSE
       holds image done alone.
     -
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
   * - AllContextFaults (multi)
     - all eight contexts on 8x8 grids with 15% of firings short, misordered or never sent, ten groups each,
       then run clear. Frames, FIRINGS_LOST and PACKETS_DISCARDED of every context equal the ingress model's.
     - 1, 3
   * - RestartJobOrder (multi)
     - contexts 0 and 1 with SVD weight 1 on 8x8 one-angle grids, one sweep per job. Context 0 is stopped
       while context 1 runs 12 jobs alone, then run again. In the job order taken from the tile reads, context
       0 never runs more than two jobs in a row over its next 12 jobs, and context 1 runs at least 10 jobs
       among them.
     - 11
   * - BusLimitsAtTheirEnds (multi)
     - context 1 at BUS_LIMITS 0 and context 2 at READS 31 and WRITES 31, with tile reads of context 2
       answered 200 cycles late. Context 1 never has more than one read or one write outstanding, context 2
       reaches 16 outstanding reads and never more, and both are exact (frames dropped under the stream hold
       limit may be skipped).
     -
   * - InterruptsPerContext (multi)
     - context 1 enables only image done and has one image buffer, context 2 loses 30% of its firings with
       every cause masked, and context 5 receives unsolicited packets. IRQ_STATUS reads exactly bit 1 with irq
       high, then 0 with irq low once the cause is cleared, bit 2 alone while context 2 enables firing lost,
       and 0 again when it masks it. The causes of contexts 2 and 5 are set though masked.
     -
   * - BackToBackFlood (multi)
     - every firing of context 2 overlong, and twelve bursts of 40 one-beat unmatched packets sent back to
       back (the first 20 of a burst for one TUSER, then a mix of contexts 1, 2, 3 and 5). Contexts 1 and 3
       run beside it with exact frames and an image, and FIRINGS_LOST and PACKETS_DISCARDED of contexts 1, 2,
       3 and 5 equal the ingress model's.
     - 1, 3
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
   * - StalledPacketEachContext (faults)
     - contexts 1 to 7 in turn (8x8, 3 angles, 16 channels) beside context 0, which runs throughout. The stream
       stops after 30 of 96 beats of group 2, angle 1 (FIRE_TIMEOUT 1,000), run is cleared half a timeout
       later, and ACTIVE must clear within the allowance given below. The stopped cause is raised and at most
       two groups follow the clear. The held stream also holds the packets of context 0, whose grants then
       time out, and the board takes no grant while it sends the packets queued behind the stall. Context 0
       stays running and goes on writing frames after the last stall. At the end, frames, FIRINGS_LOST and
       PACKETS_DISCARDED of all eight contexts equal the ingress model's, the stalled firing of each context
       is lost to its stalled packet in the model, contexts 1 to 7 wrote the two frames before the stall, and
       context 0's images are within the NRMSE limit.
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
   * - KillDuringSolve (faults)
     - SLVERR on a frame write of context 5 (8x8 grid, N = H = 8) while its first job is in the Jacobi
       sweeps, with the first ensemble of context 6 waiting for the engine. A solo run of context 5 with sweep
       limit 1 gives the span from its last Gram read to its first projection read, and the error is armed
       once that span has passed after the last Gram read of the job under test, whose threshold of 2^-40 of
       the trace and tolerance 0 make it run to its sweep limit of 31. Context 5 is dead with event 3, and
       JACOBI_RESULT and JACOBI_OFFDIAG stay 0. SVD_CYCLES no longer grows, and it lies between the cycles
       from its first tile read to the error response and those from its ensemble to the next job. No
       projection read or image write follows, JOBS_DONE and IMAGES_WRITTEN are 0, and the frames before
       the failing one are exact and counted in FRAMES_WRITTEN. The job of context 6 starts within the span
       after the error response, and its two images are byte-identical to its solo run. Run clear, ACTIVE
       low and dead clear follow.
     - 2
   * - RefusedRun (faults)
     - RING_FRAMES 11 with N = 8 and H = 4: REFUSE_CAUSE reads exactly bit 0, run and active stay clear, the
       run refused cause is raised, no grant and no bus request follow. RING_FRAMES 12 is then accepted and
       the run is exact.
     -
   * - SlowNeighbourTiming (faults)
     - BeamformerBusyShort with context 7 at BUS_LIMITS.WRITES 1, its descriptor blocks returned 2,000
       cycles late and every write response in its window 400 cycles late. Busy and GROUP_WAIT_MAX of
       contexts 0 to 6 are held to the limits of BeamformerBusyShort, and context 7 never has more than one
       write outstanding.
     -
   * - SlowNeighbourBacklog (top_isolation_backlog, slow)
     - as SlowNeighbourTiming with write responses 2,000 and descriptor blocks 4,000 cycles late, so context 7
       writes frames more slowly than its share of groups produces them. The suite is slow and runs by
       name.
     -
   * - RandomFaultSeed1 and 2 (random_faults)
     - four contexts, each killed eight times over, beside four contexts compared with their solo runs (see
       Random faults)
     - 1, 2, 3
   * - BeamformerBusy (targets), BeamformerBusyShort (ci)
     - beamformer busy in steady state, with the GROUP_WAIT_MAX bound (see Performance and fairness)
     - 9, 13
   * - ContextSwitch (ci)
     - idle beamformer cycles per group with one context and with two alternating contexts
     - 6
   * - FairnessBeamformer (targets), FairnessBeamformerShort (ci)
     - pixel-firing shares with weights 1:2:4:8 and the GROUP_WAIT_MAX bound
     - 12
   * - FairnessSvd (targets), FairnessSvdShort (ci)
     - SVD_CYCLES shares with weights 1:2:4:8
     - 11, 12, 16

Filtered ensemble and velocity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model gives the float64 chain of the chapter Filtered ensemble and velocity: the eigenvectors of the Gram
matrix from ``numpy.linalg.eigh`` ranked in descending order, S V_b V_b^H for ranks lo to hi-1, its samples
rounded and saturated to 16 bits at the filter shift, and R(1) and its phase from those samples. R(1) from
given 16-bit samples and the phase code round(atan2 x 2^15 / pi) mod 2^16 are exact integer functions. The
placement of filtered blocks in the filtered program, with its status words, drops, counts and causes, and
the outcome of an image buffer with velocity are modelled as the host sees them. The checks and their limits
are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - quantity
     - limit
   * - written filtered samples against the float64 chain at the same shift
     - normalized RMS error at most -50 dB on synthetic ensembles at 50 dB clutter-to-blood ratio, with the
       shift chosen from the blood level
   * - R(1)
     - recomputed exactly from the written samples
   * - phase against the exact R(1) of the written samples
     - within 2 LSB, and exactly 0 where R(1) is zero
   * - phase against the float64 chain
     - 2^-8 pi RMS over the pixels whose filtered power is within 20 dB of the largest
   * - power image with either enable set
     - bit-identical to the job with both clear
   * - cycles a job gains with either enable set
     - at most tiles x (ceil(N/2) x max(K, 128) + 64)
   * - filtered stream with ready held high
     - 16 beats take at least 128 cycles

The shift chosen from the blood level is the largest that keeps the peak of the float64 filtered ensemble
below 8,192. The synthetic ensembles have their clutter at 3,000 RMS, the ordinary level, and some tests
repeat them at 6,000 RMS, near the 16-bit range.

The suite ``svd_filtered`` (``dv/svd/test_svd_filtered.py``) runs these checks on the SVD harness.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - test
     - what it checks
     - design review faults
   * - FilteredSyntheticTest
     - N = 8, 17 and 32 on 50 dB synthetic ensembles of 128 or 256 pixels, at both clutter levels, every limit
       above and the stream's pace
     - 18, 20
   * - FilteredSmallGridTest
     - N = 8 and 32 on 64-pixel grids at the ordinary level, every limit above and the stream's pace
     - 20
   * - FilteredCornerTest
     - K = 1, K = N, rank-one clutter below the cutoff, an all-zero ensemble (zero samples, phase 0),
       repeated eigenvalues, a shift that saturates, blood with a known phase step per frame
     - 20
   * - FilteredConjugateTest
     - one pixel, N = 2, S = (a, -ia), lo = 0, hi = 1: samples S within 1 LSB and phase -16384 within 2 LSB
     - 20
   * - FilteredTimingTest
     - the same job off, with the ensemble, with velocity and with both (N = 8, K = 3 and N = 32, K = 30):
       power image bit-identical, extra cycles within the bound, pace
     - 18
   * - FilteredAbortTest
     - kill and run clear in the projection and in the reconstruction: both streams aborted with no beat in
       or after the abort cycle, a run clear ends on a block boundary with correct blocks, the next job clean
     -

The top-level tests are in ``dv/top/test_top_filtered.py`` and ``dv/top/test_top_filtered_drain.py`` (run
by suite ``top``), ``dv/top/test_top_multi_filtered.py`` (suite ``top_multi``) and
``dv/top/test_targets_faults_filtered.py`` (suite ``top_targets_faults``), with their helpers in
``dv/top/filtered.py``. The full fairness runs with the extension, FairnessSvdFiltered and
FairnessSvdFilteredHeavy, are in ``dv/top/test_targets.py`` (slow suite ``top_targets``).

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - test
     - what it checks
     - design review faults
   * - FilteredEndToEnd
     - two jobs with both enables, blocks, statuses, power and velocity images, counters and causes
     -
   * - FilteredProgramEndsMidJob
     - a buffer that holds two of four blocks: the job's last two blocks dropped, a wake after the first drop
       serves the next job in the new buffer from tile 0, the job after that dropped whole
     - 19
   * - FilteredStalePrefetchWake
     - a block appended and a wake written after the program read its end, the next job in the new block with
       no drop
     -
   * - FilteredSmallBuffer
     - a buffer smaller than one block retired empty, K = N
     -
   * - FilteredSingleRank
     - K = 1 on the dominant clutter component
     -
   * - FilteredEnsembleOnly
     - two jobs with the filtered ensemble and no velocity, in image buffers with room for a velocity image:
       blocks, statuses, power images and their status words, nothing written behind the power image,
       counters and causes
     -
   * - VelocitySkipped
     - velocity only, a buffer that holds the power image alone: status bit 27, VELOCITIES_SKIPPED, the cause,
       nothing written behind it
     - 22
   * - FilteredWriteError, FilteredWindowViolation
     - an error response to a filtered write (event 0x03) and a filtered buffer outside the window (0x05)
     -
   * - FilteredAbortPoints
     - run clear and kill in the projection and in the reconstruction, each placed in its phase by the
       context's own requests, no status for incomplete buffers, the frames of a run clear round against that
       round's grants, at least one block written before a run clear and every written block correct, then a
       clean job
     -
   * - FilteredResetInReconstruction
     - reset with filtered writes in flight, a register read in the first cycle after it, counters at reset
       values, then a clean job
     -
   * - FilteredClearWhilePreviousDrains, FilteredKillWhilePreviousDrains
     - context 0 on a 128-pixel grid with N = 8, H = 1 and filtered buffers of three blocks, with every write
       beat of the last burst of job 0 held 1,000 cycles by the memory. Job 1 reaches its projection while
       that burst is still in the write channel, and is then stopped by a run clear or killed by a tile read
       error. After the run clear, buffer 0 holds both blocks of job 0 with its status, job 1's first block
       opens buffer 1, which keeps no status and stays current (FILTER_CMDPTR), no block of job 0 is written
       over, and BLOCKS_WRITTEN, JOBS_DONE and IMAGES_WRITTEN follow the program model. After the kill, event
       2, the dead cause, no request presented by the dead context after it reads dead, the first block of
       job 0 exact and not written over, no status after buffer 0 and no write of job 1. The kill of these
       tests and of the three below is one method, and a request whose valid rose before the context read dead
       does not count against it.
     -
   * - FilteredKillWhilePreviousWaitsForLimit, FilteredGramClearWhilePreviousWaitsForLimit,
       FilteredClearWhilePreviousWaitsForLimit
     - the setup above at BUS_LIMITS.WRITES = 1, with the write response of the burst before the last one of
       job 0 held for 20,000 cycles, so that the last burst of job 0 waits in the DMA engine while job 1
       starts. Job 1 is killed by a tile read error in its projection, or stopped by a run clear in its Gram
       phase or in its projection, where the hold limit cuts the last block of job 0 and the first block of
       job 1 is dropped. Each test checks that the held burst was still unanswered at the stop, the written blocks
       against the float64 chain, and the status words, counters and FILTER_CMDPTR against the program
       model. It then writes the read-back FILTER_CMDPTR back, sets run on new ring and image programs, and
       checks the next job: in buffer 1 after a run clear, and in buffer 0 from its start after the kill.
       The three tests also pass with the fix of the abort in the previous job's last drain reverted, so they
       do not show that fault (Known issues, top-level test of an abort while the previous job's last block
       drains).
     -
   * - FilteredIsolationBacklog
     - context 1 with N = 16, K = 3 and BUS_LIMITS.WRITES = 2, alone and then beside three backlogged
       contexts, on a host memory that answers its writes within the frame pace: frames, images with
       velocity, filtered buffers and their statuses equal to its solo run, samples and phases against the
       float64 chain, no block, frame or image dropped
     - 18
   * - FilteredKillPhases
     - context 0 (both enables, one block per filtered buffer) killed by a tile read error in the projection
       and, after a dead clear, by a filtered write error in the reconstruction, while context 1 runs with the
       filtered ensemble and no velocity. Context 0: event code, dead cause, each kill in its phase, no bus
       request after the kill, no filtered or image status, no job done. Context 1: frames, filtered blocks
       and statuses against the model, power images with nothing behind them, counters and causes, no kill.
     -
   * - FilteredSlowResponses
     - filtered writes answered after 600 cycles at a write limit of 1: the hold limit cuts the filtered
       ensemble, statuses and counts follow the model, jobs last at most 320 cycles longer than at full speed,
       the neighbour equals its solo run
     -
   * - FairnessSvdFilteredShort
     - FairnessSvdShort with context 2 using both enables
     -
   * - FairnessSvdFiltered
     - FairnessSvd with context 0 (weight 1) using both enables: SVD_CYCLES shares within 5%, every job of
       the window wrote its blocks, and no block, velocity image or image was dropped
     -
   * - FairnessSvdFilteredHeavy
     - as FairnessSvdFiltered with context 3 (weight 8) using both enables
     -

FilteredIsolationBacklog checks that a context using the extension with a small K and a low write limit
drops nothing and writes the same bytes beside backlogged contexts as alone. Its setup follows the
specification in three points.

* The host memory delays each 64-byte beat by 1 to 12 cycles with probability 0.3. Section Stream hold limit
  of the chapter Filtered ensemble and velocity keeps a context clear of the hold limit only while it answers
  its writes within the frame pace. At one beat in 16 cycles a 256-byte burst is offered every 64 cycles, so
  a context at a write limit of W stays below it when every write is answered within W x 64 cycles of its
  request, 128 cycles at W = 2. The test measures each write of context 1 from its address handshake to its
  write response and fails if one takes longer, so that a memory slower than the frame pace cannot cause
  drops that look like a fault of the design. The test used a delay of 1 to 60 cycles per beat before, and
  with it the memory, which serves one write at a time, answered 21 of 261 writes of the solo run after more
  than 128 cycles (at most 243) and the hold limit cut two blocks.
* The scene of context 1 has its clutter at an amplitude of 2,500 with the blood 10 dB below it, and the
  cutoffs are lo = 1 and hi = 4. The eigensolver's bound of section Accuracy of the chapter Eigensolver
  numerics, 8 S N' u x ||G||_2, lies 41.2 dB below the largest eigenvalue at S = 10 and N' = 16, and the
  float64 chain cannot be met where the selected ranks or the gaps at the cutoffs fall below it. The test
  therefore requires the smallest selected eigenvalue and both gaps to be at least 10 dB above the bound.
  Ranks 1 to 3 lie 7.2 to 12.7 dB below the largest and rank 4 14.6 to 15.1 dB, which leaves 24.8 dB. The
  lower clutter amplitude keeps the shift chosen from the blood level at 0. The test selected ranks 13 to 15
  of the scene at 50 dB before, which lie in the noise floor of the integer frames, 84 to 93 dB below the
  largest, and no design can meet -50 dB there.
* JOBS_DONE counts a job when the SVD engine hands over its image (``job_completed`` in the chapter SVD
  engine), and IMAGES_WRITTEN follows the write response of the image's status (section Ordering of the
  chapter Descriptor programs and host memory). The test reads the buffers only once IMAGES_WRITTEN,
  BLOCKS_WRITTEN with BLOCKS_DROPPED, and every filtered status word that the program model expects have
  been reached. The test read them at JOBS_DONE before, when the last velocity burst of an image could
  still be unanswered.

The other filtered tests of ``top`` that read their buffers after the last job (the tests that acquire a
set number of jobs, the last job of FilteredAbortPoints and FilteredResetInReconstruction,
FilteredProgramEndsMidJob and FilteredStalePrefetchWake) and FilteredKillPhases wait the same way, for
IMAGES_WRITTEN, for BLOCKS_WRITTEN with BLOCKS_DROPPED and for every filtered status word that the program
model expects, and run on a host memory that delays 30% of its beats by 1 to 12 cycles.

In ``dv/run.py top_multi`` the filtered samples of both jobs are within -67.6 and -67.8 dB of float64 in
both runs, the phase is within 0.004 x 2^-8 pi RMS of the float64 chain and within 1 LSB of the written
samples, the longest write answer is 54 cycles alone and 57 beside the other contexts, and no block is
dropped.

The model tests ``test_filtered_conjugate_one_pixel`` (fault 16), ``test_filtered_end_drops_rest_of_job``
(fault 15), ``test_extension_load_figures`` (fault 17) and ``test_image_outcome_with_velocity`` (fault 18)
check the same rules on the model itself.

Adaptive cutoffs
~~~~~~~~~~~~~~~~

The model module ``cutoff`` implements the chapter Adaptive cutoffs. The decision is an exact function of the
eigenvalue bits and the phases, so a record written by the design is checked by rerunning the decision on it.
The phases of the design come from a CORDIC that may be 2 LSB away from the ideal rounding, so a decision that
rests on a phase within 2 LSB of the Doppler threshold can go either way. The unit tests therefore require the
design's lo and hi to equal the decision rerun on its own record exactly, and to lie in the set of decisions
that the ideal phases, each moved by up to 2 LSB, can give. Scenes with a predicted outcome are built so that
every deciding test is clear of its threshold, and a test fails its setup when a scene is not.

The scenes hold clutter of a known rank (groups of static targets, each group with its own slow cosine
envelope over the ensemble and a common drift of 0.003 cycles per frame), blood tones of a known rank with
distinct Doppler shifts of 0.12 to 0.42 cycles per frame, and noise. The clutter depth threshold is set
halfway between the last clutter rank and the first blood rank of the float64 curve, and the Doppler
threshold at 1,600 (0.05 pi).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - quantity
     - limit
   * - lo and hi of the ports or of CUTOFF_CHOSEN
     - equal to the record's lo and hi
   * - record's lo and hi
     - equal to the decision rerun on the record's eigenvalues and phases with the job's settings
   * - record's phases in the unit
     - within 2 LSB of the ideal phase of the exact lag-one product, exactly 0 where that product is zero
       and outside [LO, LO_MAX]
   * - record's phases at the top level
     - within the bound of section Phase accuracy for every rank that has one, with S the sweep limit and the
       off-diagonal measure taken as JACOBI_TOLERANCE x trace
   * - record's eigenvalues at the top level
     - within 8 S N' u x ||G||_2 + N' x JACOBI_TOLERANCE x trace of the float64 eigenvalues
   * - lo at 50 dB clutter-to-blood, lo and hi at 30 dB with the noise 10 dB below the blood
     - equal to the float64 prediction, with margins of at least 16 code units (depth), 256 LSB (Doppler)
       and 8 code units (floor)
   * - power image
     - NRMSE at most -50 dB against the float64 reference at the record's lo and hi. CutoffRandom and
       CutoffBesideOthers apply the limit inside the condition of section Power image accuracy and log the
       figure, the gaps and the edge of every selection outside it.
   * - accuracy domain
     - at least one selection of CutoffRandom and of CutoffBesideOthers inside the condition and within a
       factor of two of its edge meets the NRMSE limit
   * - pass and scan cycles in the unit
     - ceil((LO_MAX - LO + 1) / 2) x N + Lv + 27 from start to pass_done and N + Le + 5 from pass_done to
       done, the figures of the cutoff section of the microarchitecture manual, with Lv and Le the latencies
       of the V and eigenvalue reads
   * - cycles a job gains with the extension
     - at least ceil((LO_MAX - LO + 1) / 2) x N and at most the pass (that count and 35), the scan and
       selection (2N + 14) and 11 cycles for each record beat

The unit suite ``svd_cutoff`` (``dv/cutoff``) drives ``ysr_pd_cutoff`` alone. The testbench answers V requests
with the 16-bit entries of a case and eigenvalue requests with its FP32 bits, each after a fixed latency (3 and
2 cycles unless stated), and takes record beats with a random ready. Every job is checked for the request
order (rank pairs from LO, frames 0 to N-1, one request per cycle), the eigenvalue requests (ranks 0 and
N - 1 during the pass for the floor, then 0 to N-1 one per cycle after pass_done), the
record against the model's layout byte for byte, the beat count and ``last``, a beat held while ready is low,
and the limits above. Cases come from the float64 chain of synthetic scenes or from random unitary matrices
with chosen eigenvalue bits.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - test
     - what it checks
     - design review faults
   * - lo_at_lo_max
     - LO = LO_MAX at 0, 3 and 7
     -
   * - lo_max_last_frame
     - LO_MAX = N - 1 at N = 9, 16 and 64, with odd and even candidate counts, no rank passing and a scene
     -
   * - two_frames
     - N = 2 with every enable combination
     -
   * - tied_and_repeated_eigenvalues
     - codes tied at the depth threshold, and four ranks sharing each eigenvalue
     -
   * - negative_and_subnormal
     - negative, subnormal, signed zero, infinite and NaN eigenvalue bits, a negative lambda_0
     -
   * - all_zero_ensemble
     - zero eigenvalues and vectors: lo = LO_MAX with the Doppler test, lo = LO with the depth test at depth 0
     -
   * - rank_one_above_rank
     - rank-one clutter with LO = 3
     -
   * - alternating_column
     - a column alternating in sign at rank 2 and 3 (phase -pi) passes thresholds 32,767 and 32,768
     - 21
   * - each_test_alone_and_together
     - the seven enable combinations on 30 dB scenes at N = 16 and 32
     -
   * - floor_below_resolution
     - N = 200 with the noise eigenvalues scattered around zero and a negative lambda_{N-1}: hi = 23 from
       lambda_0 - FLOOR_DEPTH
     - 19
   * - random_cases, random_cases_slow_memory
     - 60 and 30 random cases over enables, bounds and thresholds, memory latency 1 and 6 cycles, ready at 1,
       0.6, 0.5 or 0.2
     -
   * - cancel_in_pass_and_scan
     - cancel at several points of the pass and of the scan, no request, pass_done or done after it, then a
       clean job
     -
   * - record_backpressure
     - N = 24, 25, 40 and 256 with ready probabilities down to 0.05
     -
   * - pass_cycles, scan_cycles
     - cycle counts of eight shapes up to N = 256 against the figures above
     -

The top-level suite ``top_cutoff`` (``dv/top/test_top_cutoff.py``, helpers in ``dv/top/cutoff_top.py``) uses
16x16 grids at N = 8 and 16 and 8x8 grids at N = 8 to 32.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - test
     - what it checks
     - design review faults
   * - CutoffScene50dB
     - rank-3 clutter with blood 50 dB below, depth and Doppler tests, two jobs: lo as predicted from float64,
       the record, phases within their bound, the power image, CUTOFF_CHOSEN, RECORDS_SKIPPED
     -
   * - CutoffScene30dB
     - rank-2 clutter, blood 30 dB below and noise 10 dB below the blood, all three tests: lo and hi as
       predicted
     - 19
   * - CutoffDopplerFloor
     - the scene of CutoffScene30dB with the Doppler and floor tests and the depth test off: lo and hi as
       predicted
     -
   * - CutoffRerunFixed
     - the extension with the filtered ensemble and velocity, then the same scene in another context with LO
       and HI fixed at the recorded values: power image, velocity image and filtered blocks bit-identical,
       filtered samples and velocity against float64 at the recorded cutoffs
     -
   * - CutoffOffIdentical
     - every enable clear and the other cutoff registers set, beside a context with them at reset, both
       with the filtered ensemble and velocity: image buffers, filtered blocks and statuses identical,
       nothing behind the images, CUTOFF_CHOSEN equal to LO and HI
     -
   * - CutoffRecordSkipped
     - 16x16 grid at N = 8, buffers that take everything, the images but not the record, the power image alone
       and less: status bits 27 and 28, RECORDS_SKIPPED 3, VELOCITIES_SKIPPED 1, the causes, nothing behind
       the images
     -
   * - CutoffCounterClear
     - 8x8 grid at N = 8, the first image buffer without room for the record and the second with it:
       RECORDS_SKIPPED 1 and CUTOFF_CHOSEN equal to the second record, then, with the next grant held,
       COUNTER_CLEAR clears RECORDS_SKIPPED, JOBS_DONE and IMAGES_WRITTEN and keeps CUTOFF_CHOSEN and the
       record-skipped cause
     -
   * - CutoffRefused
     - LO_MAX below LO, LO_MAX at or above HI and FLOOR_DEPTH 321 refused with REFUSE_CAUSE exactly CUTOFF,
       and the same values accepted where the rule does not apply
     -
   * - CutoffClearInPass, CutoffClearInScan, CutoffKillInPass, CutoffKillInScan
     - N = 32 with LO_MAX - LO = 31. The abort is placed from the first tile read of the projection, which
       starts with the pass: a run clear a third of the pass count or the pass count and 40 cycles later, and
       a kill by an error response to that read returned as late. No image write, no job done, CUTOFF_CHOSEN
       unchanged, then a clean job of another context
     -
   * - CutoffResetInPass
     - reset a third into the pass, CUTOFF_ADAPT read in the first cycle after it, every cutoff register at its
       reset value, then a clean job of another context
     -
   * - CutoffRandom
     - three rounds over enables, bounds, thresholds, velocity and the filtered ensemble: record, status,
       power image inside the accuracy domain, CUTOFF_CHOSEN. With seed 1 the first job of round 1 lies
       inside the domain at 1.84 times its edge.
     -
   * - CutoffCycles
     - SVD_CYCLES of one job with the extension, N = 32 and LO_MAX - LO = 15, against a job on the same frames
       in another context with LO and HI fixed at the recorded cutoffs
     -
   * - CutoffFilteredK20
     - N = 24 with K = 20 and the filtered ensemble: lo, hi, eigenvalues of the record against float64,
       filtered samples and velocity
     - 20
   * - CutoffBesideOthers
     - contexts 2 and 3 alone, then beside context 1 with all three tests: their image buffers unchanged, the
       record and image of context 1. Then a directed job of context 4 (N = 8, 30 dB, rank-one clutter) at
       LO = LO_MAX = 2 and HI = 3 with the depth test at 4,095, whose gaps at lo and hi are 1.79 and 1.69
       times the edge of the accuracy domain
     -
   * - FairnessSvdCutoff (slow suite ``top_targets``)
     - FairnessSvd with context 0 (weight 1) using all three tests: SVD_CYCLES shares within 5%, every record
       of the run rerun by the model's decision with its bounds, header and status word, no image dropped or
       record skipped in any context, and CUTOFF_CHOSEN of the other contexts equal to their LO and HI
     -

In ``dv/run.py svd_cutoff`` all 16 tests pass in 256 s, with the pass at exactly its count + Lv + 27 and the
scan at N + Le + 5 for every shape. In ``dv/run.py top_cutoff`` (572 s of simulation for the 15 tests, 5 min
14 s wall time with two simulators) 13 tests pass. At 50 dB both jobs choose lo = 3 as predicted, with margins
of 108 code units (depth) and 1,088 LSB (Doppler), and at 30 dB both choose lo = 2 and hi = 6 as predicted,
with margins of at least 62, 1,074 and 20. Three ranks of each 50 dB job and two of each 30 dB job have a
phase bound, and their phases are within it. In CutoffCycles the job with the extension counts 19,993
SVD_CYCLES and the job at the recorded cutoffs 19,716, 277 more, within the 256 to 453 of section Job timing.
With the store ports of the eigensolver registered, the same test counts 20,003 and 19,722 SVD_CYCLES, 281
more, within 256 to 457 (``make test`` in the run of section Status).
CutoffRandom and CutoffBesideOthers pass with the NRMSE limit applied inside the accuracy domain
(``dv/run.py top_cutoff --testcase CutoffRandom,CutoffBesideOthers``). Four selections of CutoffRandom and two
of CutoffBesideOthers lie outside it and are listed with their figures in the known issues. Inside it, the
first job of round 1 of CutoffRandom (1.84 times the edge) reaches -82.4 dB and the directed job of
CutoffBesideOthers (1.69 times the edge) -69.9 dB. CutoffCounterClear passes in 15,068 cycles. The jobs of FairnessSvdCutoff stop after one sweep, before the eigensolver converges, so its records
are rerun through the decision and not compared with float64. Each record is read once its image status is
written and then cleared with the status, because the looped image program reuses the buffer eight jobs
later.

Cover points ``top.cutoff.enable`` (the eight enable combinations), ``top.cutoff.outcome`` (predicted,
consistent, skipped, refused, aborted, identical) and ``top.cutoff.abort`` (kill and run clear in the pass
and in the scan, reset in the pass) are sampled by the top-level tests. The unit suite writes
``cutoff.unit.enable``, ``cutoff.unit.lo`` (lo at LO, between, LO_MAX passing, LO_MAX with no rank
passing, fixed), ``cutoff.unit.hi``, ``cutoff.unit.abort`` and the cross of enable and lo to its own files,
which the coverage report does not merge. The model tests are ``dv/model/test_cutoff.py``.

Jacobi save and restore
~~~~~~~~~~~~~~~~~~~~~~~

The model module ``preempt`` implements the chapter Jacobi save and restore at the level of the ports and
registers. The eigensolver's FP32 arithmetic is not modelled bit for bit (``dv/jacobi/jacobi_ref.py`` is a
float64 model of the ordering, skip and stop rules), so a save image is checked in three ways. Its layout,
padding, zero quarters and header words CONTEXT, ENSEMBLE, FRAMES, SWEEPS, TRACE, SKIP_LEVEL, STOP_LEVEL and
STEPS are exact, and SKIPS and EQUAL are bounded by the pairs of the sweeps done. Its A and V blocks must
satisfy A = V^H G V with V unitary against the converted Gram matrix of the ensemble that the design wrote,
within 8 x sweeps x N' x 2^-24 (twice that times the norm of G for A), the allowance of the eigensolver unit
tests. A preempted job must give outputs byte-identical to the same job run without preemption in the same
test. The model's tests are ``dv/model/test_preempt.py`` (``python -m pytest dv/model/test_preempt.py``).

The top-level tests are in ``dv/top/test_top_preempt.py`` (suite ``top_preempt``) with their helpers in
``dv/top/preempt.py``, and the full fairness run is in ``dv/top/test_top_preempt_slow.py`` (slow suite
``top_preempt_slow``). Most tests run a long context 1 (8x8 grid, one angle, N = H = 32, the largest ensemble
of the simulation build, RING_FRAMES 64, tolerance and threshold 0, so that every job runs to its sweep
limit, SAVE_BASE 0xE0000 into its window) beside a short context 2 (8x8, N = 8, one sweep, weight 8), whose
run is set once the long job reads its first tile, so that its ensembles are ready at the long job's sweep
boundaries. PREEMPT.SLACK is 0 unless stated. Saves and restores are followed on the bus by their classes 6
and 7, and each save area is copied once all its bursts have been answered. The host memory accepts the two
classes only in these tests, so every other test still fails on a request of class 6 or 7.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - what it checks
   * - PreemptOnce, PreemptTwice, PreemptEverySweep
     - the long context with FILTER.ENSEMBLE, FILTER.VELOCITY and every adaptive cutoff test, four sweeps,
       first alone with the feature's registers untouched, then preempted at sweep 1, at sweeps 1 and 2 (by
       clearing PREEMPT.ENABLE after the wanted number of saves) or at all three boundaries. QUANTUM is one
       group, so that the contexts are admitted in turn and the short context's first ensemble is ready by the
       end of the first sweep, and the short context's programs are looped, so that it has a ready ensemble at
       every later boundary. The short context then stays backlogged, the long job resumes only once the short
       context's virtual time has reached its own, and at the next boundary the live charge of the restore and
       one sweep exceeds the charge of one short job, so the rule of section Decision holds at every boundary. Image buffer
       (power, velocity and record, with its eigenvalues), image status, filtered buffer and status,
       JACOBI_RESULT, JACOBI_OFFDIAG and CUTOFF_CHOSEN are byte-identical to the run alone. Every save writes
       the save_chunks(32) = 50 chunks in address order, every restore reads them in order and only after
       the save's last response, each save image passes the checks above with SWEEPS 1, 2 and 3, the record
       passes the decision rerun, and JOBS_SUSPENDED and JOBS_RESUMED equal the saves, SAVES_CUT and
       PREEMPT_STATUS read 0. An output of the run alone that the preempted run did not capture is an
       error.
   * - PreemptOffIdentical
     - the long context (no extension) and the short one (hop 2) run four times after a reset each: with
       the feature's registers untouched, with ENABLE set and no context preemptible, with the long context
       preemptible and ENABLE clear, and with both and SLACK at its largest value. Against the first run,
       the job order (from the image starts), every bus request relative to the first run set (cycle, ID,
       address, length) and every image are identical, no class 6 or 7 request is seen and the counters read
       0. An image of the first run that another run has not written is an error, and the first run must hold
       the long context's image (each shown to fail the test by a local change that was not kept). The board
       and the memory draw from generators reseeded at the run set.
   * - WaitWithinBound
     - the long context with six sweeps and weight 1 beside the short one (weight 8, hop 8), once with
       ENABLE clear and once set. For each ensemble of the short context that becomes ready while the long job
       holds the engine, the wait from its last frame response to its job's first tile read is logged, and
       with preemption it must be within T_wait. The phases of T_wait come from the run without preemption:
       one sweep is the solve span over the sweeps, T_first the Gram span plus two sweeps and T_last the
       power span plus two sweeps (the extra sweep covers the conversion and the ranking), with T_save from
       the Timing figure at the measured latency.
   * - SaveAtLongLatency
     - WRITES and READS 8, every write response and read of the save area 100 cycles late, four sweeps and
       one preemption (ENABLE is cleared after the first save). The short context has no ready ensemble at
       the end of the first sweep, so a two-sweep job has no point at which the rule of section Decision holds. The model confirms that a save counted as one object against the stream hold limit
       would be cut at the measured latency (its bursts wait 408 cycles in all, 68 at most each). The save is
       not cut, the job is suspended and resumed once, and the span from the first to the last save burst,
       and from the first restore read to its last answer, are within the Timing figures.
   * - SaveCut
     - WRITES 2 and the save area's write responses 600 cycles late. The one save is cut before its last
       burst, SAVES_CUT reads 1, JOBS_SUSPENDED and JOBS_RESUMED 0, no restore read follows and no second
       save starts at the later boundaries, and the job's outputs are byte-identical to its run alone.
   * - ResumeWithoutEnsemble
     - the long context writes fewer than N + H frames, so exactly one ensemble, and the short one two. The
       board stops both contexts together once each has its frames, so QUANTUM is one group with WEIGHT.ACQ 1
       for the long context and 8 for the short one, which keeps the long context's frames written while the
       short one fills well below N + H. The test fails when the long context writes N + H frames. Once the
       short jobs are done the suspended job must resume with no ready ensemble of its context and write its
       image.
   * - SaveRunRefused
     - run set with PREEMPTIBLE and SAVE_BASE unaligned, the area one chunk past WINDOW_LIMIT, SAVE_BASE below
       WINDOW_BASE, WRITES 1 and WRITES 0 reads REFUSE_CAUSE exactly bit 9, raises the run refused cause and
       is followed by no bus request. The area ending at WINDOW_LIMIT with WRITES 2, and an unaligned SAVE_BASE
       without PREEMPTIBLE, are accepted.
   * - KillInSave, ClearInSave
     - an SLVERR on the first save chunk (dead with event 0x07), or a run clear at the first save burst
   * - KillSuspendedUnanswered, ClearSuspendedUnanswered
     - the last save chunk answered 3,000 cycles late, with an SLVERR (event 0x07) or a run clear once
       PREEMPT_STATUS reads 1. After the clear ACTIVE falls only after the last save response.
   * - KillSuspendedAnswered, ClearSuspendedAnswered
     - once the save has been answered and PREEMPT_STATUS reads 1, an SLVERR on the long context's ring
       buffers (event 0x03 at its next frame, four angles so that frames still come) or a run clear
   * - KillInRestore, ClearInRestore, SaveAreaOverwritten
     - an SLVERR on the third chunk read by the restore (event 0x08), a run clear at the first restore read,
       or the SWEEPS word of the save area changed by the host after the save's last response (event 0x0B)
   * - ResetInSave
     - reset 20 cycles after the first save burst, PREEMPT_STATUS read in the first cycle after it, every
       register of the feature at its reset value, then the short context alone, identical to its solo run,
       and no restore read after the reset

In the abort tests the faulty context must end dead with its event and the dead cause, or stopped, with
ACTIVE low within 20,000 cycles, the stopped cause raised, no image burst, IMAGES_WRITTEN and JOBS_DONE 0,
and JOBS_SUSPENDED, JOBS_RESUMED, SAVES_CUT and PREEMPT_STATUS as the state of its job gives them. The short
context's two images must equal those of its solo run. A save or restore request outside the window cannot be
produced through the registers, because the run check refuses such a window, so events 0x09 and 0x0A have no
top-level test and SaveRunRefused tests the refusal instead.

PreemptFairnessShort and PreemptFairnessFull repeat FairnessSvdShort and FairnessSvd with two sweeps per
job, ENABLE set, SLACK 0 and contexts 0 and 1 preemptible. SVD_CYCLES shares must be within 15% over 100 jobs
and within 5% over 300 jobs (section Performance and fairness), at least one job must have been suspended,
no context that is not preemptible may count a suspended job, and no save may be cut.

The suite ``top_preempt_before`` (``dv/top/test_top_preempt_before.py``, scenario and record in
``dv/top/before_preempt.py``) compares the present RTL with preemption off against the RTL before the
extension, commit f2fd7af. Three contexts run with looped programs, one angle, 48 samples, tolerance and
threshold 0, so that every job runs to its sweep limit:

.. list-table::
   :header-rows: 1
   :widths: 12 18 18 12 40

   * - context
     - grid
     - N, H
     - WEIGHT.SVD
     - outputs
   * - 0
     - 8x8
     - 16, 8, three sweeps
     - 1
     - power image and cutoff record (every adaptive cutoff test, LO_MAX 4)
   * - 1
     - 8x8
     - 8, 4, two sweeps
     - 2
     - power image, velocity image and filtered ensemble (eight looped buffers of one block)
   * - 2
     - 16x8
     - 8, 8, two sweeps
     - 4
     - power image at LO 2

The board starts each packet at its grant and the memory answers without added latency, so that no random
draw places a packet or a response. The run ends 3,000 cycles after the contexts have written 6, 16 and
10 images (32 jobs). The testbench follows every write of the block into a frame slot, a ring or image
descriptor's status word, an image buffer, a filtered buffer and its status word. A write onto bytes already
written closes the previous content of that place, which is kept as the first 64 bits of its SHA-256, and the
contents of a place are numbered in turn over its slots, so that the number is the frame, image or block
number. The record holds, per context and in order, the digests of the frames, ring status words, image
buffers, image status words and filtered buffers and status words that the counted images need, and the
order of the counted jobs taken from the first write of each image. A write into a window outside these
places fails the test.

The record ``dv/top/before_preempt.txt`` is generated by ``scripts/record_before_preempt.py``, which copies a
checkout of the RTL before the extension to a scratch folder, adds the scenario, the test
``dv/top/record_before_preempt.py`` and a suite for it to the copy, runs that suite and writes the record with
a header line naming the script and the commit. That run writes none of the extension's registers, which the
old register map does not have. Three tests compare a run of the present RTL with the record and fail on
the first entry that differs, naming it (job position, or context, output and number) with the expected and
the seen digest. Cycle counts are not compared.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - settings of the extension
   * - PreemptOffBeforeExtension
     - every register of the extension at its reset value
   * - NothingPreemptibleBeforeExtension
     - PREEMPT.ENABLE set with SLACK 0, SAVE_BASE 0xE0000 into the window and PREEMPT_CFG 0 in each context
   * - PreemptibleDisabledBeforeExtension
     - PREEMPT at its reset value (ENABLE clear), SAVE_BASE as above and PREEMPTIBLE set in each context

The registers are written before the first context is programmed, so that the contexts start as in the run
with the registers untouched. The last two tests also check that JOBS_SUSPENDED, JOBS_RESUMED and SAVES_CUT
read 0 and that no request of class 6 or 7 is seen. The environment variable ``YSR_BEFORE_PREEMPT_RECORD``
names another record file, which is how the check was shown to fail (see the results below).

Cover points ``top.preempt.outcome`` (preempted, slack, cut, last_sweep), ``top.preempt.abort`` (the eight
kill and clear points and reset_save) and ``top.preempt.fault`` (save_write, restore_read, save_header,
save_cut, run_refused) are sampled by these tests.

On the RTL with the register block of the extension and the SVD and DMA engines not yet connected to it,
``dv/run.py top_preempt --testcase SaveRunRefused`` passes (3,088 cycles, 10 s) and ``dv/run.py top_preempt
--testcase PreemptOffIdentical`` passes (84,668 cycles, 87 s), where each of the four runs ends after 20,428
cycles with the short context's first job still waiting behind the long one. A resumed job that takes a tag with returns
outstanding has no top-level test, because the ports show no tag.

On the present RTL all 20 tests of ``dv/run.py top_preempt --jobs 2`` pass, in 681 s with two simulators,
the abort and fault tests and WaitWithinBound among them (the latter with a longest wait of 4,702 cycles
against a bound of 8,416, and 19,386 cycles with preemption off). PreemptFairnessFull passes on the same RTL
(``dv/run.py top_preempt_slow --testcase PreemptFairnessFull``, 477 s). The results of the preemption tests are
given below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - test
     - cycles
     - result
   * - PreemptOnce
     - 84,256
     - one save and one restore, outputs identical to the run alone, save 205 cycles from its first to its
       last burst (figure 284 at the longest write latency of 10 cycles), restore 188 cycles from its first
       to its last read (figure 540)
   * - PreemptTwice
     - 120,908
     - two saves and two restores, outputs identical to the run alone
   * - PreemptEverySweep
     - 157,560
     - three saves and three restores, outputs identical to the run alone, the second and third saves 196
       cycles each
   * - SaveAtLongLatency
     - 25,136
     - write latency 106, save 670 cycles from its first to its last burst (figure 964), restore 773 cycles
       from its first read to its last answer (figure 1134), at most 8 save writes open, no cut
   * - ResumeWithoutEnsemble
     - 20,592
     - the suspended job resumed with no second ensemble of its context
   * - PreemptFairnessShort
     - 260,648
     - SVD_CYCLES shares +1.30%, -2.84%, -0.55% and +0.82% from 1:2:4:8 over 101 jobs (7, 13, 27 and 54),
       6 and 12 jobs suspended in contexts 0 and 1, no save cut
   * - PreemptFairnessFull (``top_preempt_slow``)
     - 667,736
     - SVD_CYCLES shares +1.66%, -1.12%, +0.15% and 0.00% from 1:2:4:8 over 301 jobs (20, 38, 81 and 162)
       in a window of 612,796 cycles with SVD_BUSY 99.5%, 19 and 38 jobs suspended in contexts 0 and 1, no
       save cut

The record of ``top_preempt_before`` holds 434 entries: 32 jobs, 204 frames, 102 ring status words, 32
image buffers and status words, and 16 filtered buffers and status words of context 1. Its run on commit
f2fd7af ends after 215,208 cycles from the first run set. On the present RTL all three tests of ``dv/run.py
top_preempt_before --jobs 2`` pass in 346 s, with no entry differing and, although cycles are not compared,
the same 215,208 cycles in each. The job order of the record, as context and image, is 0:0, 1:0, 2:0, 2:1, 2:2, 1:1,
2:3, 2:4, 1:2, 2:5, 2:6, 2:7, 1:3, 2:8, 2:9, 1:4, 0:1, 1:5 to 1:9, 0:2, 1:10 to 1:13, 0:3, 1:14, 1:15, 0:4
and 0:5. To show that the check can fail, the digest of context 2 image 3 was changed in its last digit in a
copy of the record, and ``YSR_BEFORE_PREEMPT_RECORD=<copy> dv/run.py top_preempt_before --testcase
PreemptOffBeforeExtension`` failed with "context 2 image 3 differs from the RTL before the extension:
expected 28d1c9093e64e626, seen 28d1c9093e64e625 (1 of 434 entries differ)". The committed record was not
changed.

The SVD-level tests are in ``dv/svd/test_svd_preempt.py`` (suite ``svd_preempt``). PreemptOffTest and
PreemptOffFixedTest check that nothing changes while no job can be preempted. Two contexts of weights 1 and 2
(N = 8, H = 4, 28 frames each, so six ensembles) run twice on the same frames, first with PREEMPT.ENABLE clear
and the weight-1 context preemptible (contexts 0 and 1), then with ENABLE set and neither context preemptible
(contexts 2 and 3). The bus, frame and sink models are reseeded at each run set, so both runs see the same
stimulus and the first run is the reference. The first ten jobs of the second run must complete in the same
order and the same number of cycles as in the first, the first five outputs of each kind of each context
(power, velocity and record beats, filtered blocks, JACOBI_RESULT, chosen cutoffs and the eigenvector entries
read by the projection) must be identical, and no job may be suspended, saved or cut. In
PreemptOffTest the weight-1 context has the filtered ensemble, the velocity image and the adaptive cutoffs and
the weight-2 context the adaptive cutoffs alone. In PreemptOffFixedTest both run 12 sweeps at fixed cutoffs
(LO = 1) with neither filter output.

SuspendedCountTest repeats the setting of the top-level fairness run in the SVD testbench. Four contexts of
weights 1, 2, 4 and 8 (N = 8, H = 4, two sweeps, tolerance 0, a frame of each context every 60 cycles) run
with ENABLE set, SLACK 0 and contexts 1 and 2 preemptible until two suspended jobs have resumed. Contexts 0
and 3 must count no suspension, and no save may be cut. The scheduler assertion suspended_takes_no_ensemble is
checked in every cycle. Its earlier form compared the ready count with ``$past`` of a signal declared in the
assertion's generate loop, and stopped PreemptFairnessShort of ``top_preempt`` after a suspension although the
suspended context's count had not changed. On a copy of rtl/ with that form the test stops at the assertion of
context 1 about 3,500 cycles after reset.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - test
     - cycles
     - result
   * - PreemptOffTest
     - 44,006 in each run
     - job order 0, 1, 1, 0, 1, 1, 1, 0, 1, 0 in both runs, outputs identical, no save
   * - PreemptOffFixedTest
     - 42,211 in each run
     - job order 0, 1, 1, 0, 1, 1, 0, 1, 1, 0 in both runs, outputs identical, no save
   * - SuspendedCountTest
     - 9,907
     - one suspension and one resumption each of contexts 1 and 2, none of contexts 0 and 3, no cut

The figures were measured by ``dv/run.py svd_preempt --testcase
PreemptOffTest,PreemptOffFixedTest,SuspendedCountTest``. Before the SVD testbench kept the PREEMPTIBLE mask
itself, the context settings built it from the port's value, which a write changes only after the time step.
The mask thus kept the port's random initial value (contexts 2, 3 and 5 with seed 1) and lost the bits that
were set in the same time step. In the PREEMPT off tests context 0 was then not preemptible in the first run
and context 2 was preemptible in the second, and both tests failed on the job order. With the mask kept by
the testbench, every one of the 18 tests of ``dv/run.py svd_preempt`` passes, and so do the 10 tests of
``dv/run.py svd``.

The register block's part of preemption is tested in the suite ``regs``. Expected refusals come from the
save area size computed in the testbench from the formula of the chapter Jacobi save and restore (section
Save image), which the test checks against the chapter's figures of 482,048 bytes at N = 200 and 788,736 at
N = 256.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - checks
   * - PreemptRegisters
     - PREEMPT fields and byte strobes, bits 7:1 reading zero, the settings at the ports, SAVE_BASE and
       PREEMPT_CFG of every context at their ports, PREEMPT_STATUS following the SVD engine, read-only and
       kept by COUNTER_CLEAR, PREEMPT written while a context runs
   * - PreemptConfigRefusedWhileActive
     - SAVE_BASE and PREEMPT_CFG refused with SLVERR and unchanged while running and while a unit keeps the
       context active, taken once it is inactive
   * - PreemptCounters
     - JOBS_SUSPENDED, JOBS_RESUMED and SAVES_CUT of every context against random pulses, COUNTER_CLEAR, and an
       increment in the cycle of the clear kept
   * - PreemptEventCodes
     - codes 0x07 to 0x0B reach EVENT with DEAD and the dead cause through both kill ports
   * - SaveRefuse
     - each SAVE condition alone at its edge: the area ending exactly at WINDOW_LIMIT and one 256-byte chunk
       beyond, starting at WINDOW_BASE and one chunk below, each of SAVE_BASE bits 0 to 7, WRITES = 0, 1 and
       2 (and READS = 0, which is not checked), areas whose end passes 2^32 and one at N = 200 that ends at
       the top of a window reaching 0xFFFF_FF00, odd N, N from 2 to 256, a FRAMES write just before run set,
       and 40 random settings with other checks failing alongside
   * - SaveNotCheckedUnlessPreemptible
     - every SAVE condition accepted with PREEMPTIBLE clear, also with PREEMPT.ENABLE set
   * - SaveFramesBeyondBuild
     - REFUSE_CAUSE.SAVE with FRAMES = 511, whose save area of 12,305 chunks needs the 14-bit chunk count

On copies of the checkout, planted faults were run with seed 1. No WRITES check and a save area end that
wraps at 2^32 each failed SaveRefuse and SaveNotCheckedUnlessPreemptible. The check made with PREEMPTIBLE
clear failed SaveNotCheckedUnlessPreemptible and five older tests, RunRefuse among them. Rows 48 to 50 of the
planted faults of ``make mutants`` (the WRITES limit one lower, the 24-bit end and the check made without
PREEMPTIBLE) are killed by the named tests (``scripts/mutants.py run --units regs``, with rows 16 and 17). The register tests do not show the pulses and levels of the SVD engine at the top level.

The eigensolver's part is tested in the suite ``jacobi_hold`` (``dv/jacobi/test_jacobi_hold.py``), which drives
the hold, save and restore ports of ysr_eigensolver in the harness of the suite ``jacobi`` at 16 lanes. The
testbench takes the block beats of a hold and gives them back as the restore stream of the same job, with the
solver's own ``held_state`` as ``start_state``, so the header, the SVD scheduler and the DMA engine take no
part. Every test but SaveRestoreCycles first runs its job without a hold from reset and checks the result
against float64 as the suite ``jacobi`` does. A held job must then end with done_sweeps, done_offdiag,
stat_steps, stat_skips, stat_equal, every eigenvalue and every entry of V read through the projection port equal
to that job bit for bit. Where a test checks the image of a hold, the reference is ``dv/jacobi/jacobi_ref.py``,
and the checks are these:

* the image has ceil(blocks / 2) beats, the high half of the last beat is zero when the block count is odd,
  and the spare quarter of every diagonal block of A is zero,
* at the first hold of a job, every beat equals the model's packing of the store words that the Gram and
  projection ports read after the hold,
* the upper triangle of A and all of V lie within 64 x sweeps x N' x 2^-24 of the float64 state of the same
  ordering after the same sweeps, times the norm of G for A,
* ``held_state.steps`` is sweeps x N' and ``held_state.trace`` is within 2^-23 of the float64 trace,
  relative.

.. list-table::
   :header-rows: 1
   :widths: 22 40 30 8

   * - test
     - stimulus
     - checks
     - design review faults
   * - HoldAndResume
     - N = 16 with a threshold of 1e-5, so that pairs are skipped from the third sweep on. Held after
       sweep 2, then a job on a Gram matrix with a hundredfold smaller trace runs on the store, then the
       resume.
     - the unheld job skips pairs, one hold, the image, the result equal to the unheld job
     -
   * - HoldEverySweep
     - N = 10, held at every sweep boundary and resumed each time after another job on the store, with
       save_ready and restore_valid from a random pattern
     - the unheld job runs at least three sweeps, one hold fewer than its sweeps, every image (against the
       store words at the first hold only, as many beats as the store gives), the result equal. With the
       store's beat list emptied HoldAndResume fails, and with the unheld job limited to one sweep
       HoldEverySweep fails (``dv/run.py jacobi_hold``, local changes not kept).
     -
   * - HoldThenContinue
     - N = 12, save_ready one cycle in three, hold_continue after three beats at the end of sweep 1 and at
       once at the end of sweep 2
     - one hold at the wanted sweep, exactly three or no beats taken, the result equal. The beats are not
       compared.
     -
   * - HoldOddAndTwo
     - N = 13 held after sweep 2, and N = 2 with tolerance 0 and a sweep limit of 3 held after sweep 1 (its
       two blocks are one beat), each with another job on the store before the resume
     - one hold, the image, the result equal
     -
   * - KillWhileHeldOrRestoring
     - N = 8. A kill after two save beats, and a kill after three restore beats of a resume, each followed
       without a reset by a fresh job on the same Gram matrix. The image saved before the second kill is then
       resumed.
     - ``stopped`` after each kill with three restore beats taken in the second, both fresh jobs and the late
       resume equal to the unheld job
     -
   * - HoldAtLastSweep
     - N = 8 at sweep limits 1 and 8, hold_request high through the last sweep
     - no hold, the result equal. The job at limit 8 is meant to end by the stop test, which the test does
       not check (known issues).
     -
   * - SaveRestoreCycles
     - N = 8, 16 and 32 at sweep limit 2 and tolerance 0, held after sweep 1, save_ready and restore_valid
       always high
     - the read-out from the held pulse to the cycle after its last beat within beats_s + 64 cycles, the
       restore from the start handshake to the solver's StStep of the first step, after its diagonal reads
       and rotations, within max(beats_s, B (B + 1) / 2 + B^2) + 128 cycles and to its last beat no faster than B^2, the figures
       of section Timing at zero latency. The resumed job is checked against float64, not against an
       unheld run.
     - 30

The cycles that SaveRestoreCycles measured are given in the microarchitecture manual (chapter Jacobi
eigensolver and SVD store, section Save and restore cycles). The suite does not run at 4 lanes (known issues).

The framing of the save image and the header check of the restore are tested alone in the suites
``svd_save`` (ysr_svd_save) and ``svd_restore`` (ysr_svd_restore), and the read-back of the save area by the
tile fetch in two tests of ``svd_gram`` (ysr_gram). Their expected streams come from ``dv/svd/svd_models.py``,
which builds an image from the header words at the offsets of section Save image, three zero beats, the block
beats and zero beats to a multiple of four, and gives save_chunks(N) from the formula of that section. The
testbenches drive the units' ports with random valid and ready.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - test
     - stimulus
     - checks
   * - save_framing (``svd_save``)
     - N = 8, 9, 16, 2 and 13 in contexts 1, 7, 3, 5 and 0, random header registers, first frame and block
       beats, block_valid at 0.7 and save_ready at 0.6. The job and ``held_state`` are driven only in the
       cycle of ``start``.
     - 4 save_chunks(N) beats, each equal to the model's image, ``last`` on the final one, the job's context
       on every beat, every block beat taken, no beat in the cycle of ``save_start_valid``, a refused beat
       held unchanged, no abort
   * - save_abort_flushes (``svd_save``)
     - N = 16 with save_ready at 0.3, ``stop`` (the scheduler's ``save_abort``) once six beats are taken and
       a beat waits
     - ``save_abort_valid`` with the context in the next cycle and no beat in it, no beat and no block_ready
       in the 20 cycles after, then a save at N = 8 equal to the model's image
   * - restore_header_accepted (``svd_restore``)
     - N = 8, 11 and 16, every header word random, the padding beats random, in_valid at 0.8 and held until
       taken, out_ready at 0.6
     - one header_ok, no header_bad and no kill, ``start_state`` equal to SWEEPS and TRACE to EQUAL of the
       header, exactly the block beats passed on unchanged and none before header_ok, every beat of the
       stream taken
   * - restore_header_mismatch (``svd_restore``)
     - N = 8, one header bit changed in each run: bits 0 and 3 of CONTEXT, bit 31 of ENSEMBLE, bit 20 of
       FRAMES and bits 0 and 5 of SWEEPS
     - no header_ok, one header_bad, header_kill_valid one cycle later with the context, no block beat and
       in_ready low for ten cycles, then cancel. Only these six bits are tried (known issues).
   * - restore_stream (``svd_gram``)
     - restores at N = 96 (436 chunks, across both halves of the tile buffer and into a part-filled one) and
       N = 9, random request ready, latency and beat gaps, restore_ready at 0.7
     - save_chunks(N) requests with ``restore`` set, the job's context and tag, request r at tile
       r / max_frames and row r mod max_frames (max_frames 256), the stream equal to the chunks with the low
       512 bits first, a refused beat held, ``done`` once and in the cycle after the last beat
   * - restore_cancel (``svd_gram``)
     - a restore at N = 16 cancelled with six reads outstanding (latency 40 to 80 cycles) before its first
       beat, then at once another restore of another context and tag, on a port that leaves random beat
       fields on the bus while idle
     - returns of the old tag arrive during the new restore, which is checked as in restore_stream, and no tag
       is pending at the end

``cancel`` of ysr_svd_save is held low in ``svd_save``. In the SVD engine it is driven by a kill, which in the
save phase comes with ``save_abort`` (microarchitecture manual, chapter Save and restore, section Scheduler
sequencing), so a flush by ``cancel`` alone is not tested.

The suite ``svd_preempt`` (``dv/svd/test_svd_preempt.py``) runs the whole SVD engine in the SVD harness. The
testbench's tile port answers restore reads from the save areas that it keeps, and the save side of the DMA
engine is a model in the testbench as well. It takes the save stream with a ready of 0.9, forms bursts of four
beats that wait for the context's write limit (8 unless stated), cuts a save when one burst has waited 256
cycles, appends a burst to the save area when it is issued, answers after 20 to 60 cycles, and gives the issued,
cut and done pulses and the kill of a refused header. Error responses and their kills come from the same model,
so these tests check the engine's answer to the DMA pulses and not the DMA engine.

Most tests run a preemptible context 0 (8x8 grid, N = H = 8, sweep limit 15 at the default tolerance, LO 0,
HI 8, the filtered ensemble and velocity at shift 4, and all three cutoff tests) beside context 1 with the same
settings, whose run is set once the job of context 0 has started, with PREEMPT.ENABLE set and SLACK 0. The
reference is the same ensembles run alone on spare contexts with PREEMPT.ENABLE clear at the start of the
test. The outputs compared with it are the power, velocity and record beats with the frame number of each
image, the filtered blocks, the eigensolver results (sweeps and off-diagonal), the chosen cutoffs and every
eigenvector entry read through the projection port. Suspensions, resumptions and cut saves are counted from
``job_suspended``, ``job_resumed`` and ``save_cut_count``. Where a test checks against the model, every image
of the context must lie within -50 dB of the float64 reference at the cutoffs that its job chose, unless an
edge of the selection lies within twice 2^-20 lambda_0 of its neighbour or its last selected eigenvalue below
that, and every Gram entry must equal the model's. Each context of the check must have at least one image
compared with the model and one Gram matrix checked, so the check fails when every image is unresolved. The
outputs compared with the reference must include at least one image, eigensolver result, chosen cutoff pair
and eigenvector read.
In PreemptOnceTest both jobs choose ranks 2 to 6 and both images are compared with the model. With the
model check changed locally to mark every image unresolved, PreemptOnceTest, PreemptSeveralTest and
SaveCutTest fail on the image count, with the Gram check skipped PreemptOnceTest fails on the Gram count,
and with an empty reference HeaderMismatchTest fails (``dv/run.py svd_preempt``, each change run once and
not kept).

.. list-table::
   :header-rows: 1
   :widths: 22 36 34 8

   * - test
     - stimulus
     - checks
     - design review faults
   * - PreemptOnceTest
     - contexts 0 and 1 as above, one ensemble each, at 35 dB clutter-to-blood. At 50 dB the last selected
       eigenvalue of each job lies within twice the resolution of the next, so neither image could be
       compared with the model.
     - context 0 suspended at least once and resumed as often, no cut, context 1 never suspended, both
       contexts' outputs equal to the reference, a save area of save_chunks(8) = 5 chunks whose header holds
       CONTEXT, ENSEMBLE 0, FRAMES 8, SWEEPS from 1 to below the sweep limit and zero words past EQUAL, both
       contexts against the model, PREEMPT_STATUS clear at the end
     -
   * - PreemptSeveralTest
     - context 0 at LO 2 and HI 8 without the cutoff tests, tolerance 0 and 8 sweeps, beside context 1 of
       weight 8 with twelve ensembles of two sweeps, LO 1 and neither filter enable
     - at least two suspensions and as many resumptions, context 0 equal to the reference and against the
       model. The outputs of context 1 are not checked.
     -
   * - PreemptOffTest, PreemptOffFixedTest
     - two runs with 28 frames per context (six ensembles at hop 4), each after the contexts of the run
       before are idle: contexts 0 (preemptible, weight 1) and 1 (weight 2) with PREEMPT.ENABLE clear, then
       contexts 2 and 3 (neither preemptible) with it set. PreemptOffFixedTest runs both contexts at LO 1 and
       12 sweeps without the cutoff tests and the filter enables, and PreemptOffTest leaves the filter
       enables off on its weight-2 context.
     - the order of the first ten jobs of each run equal, the first five outputs of each context equal, no
       suspension, cut or save. The two runs are compared with each other, not with a run that leaves the
       extension's settings untouched (known issues). Both runs now see the same stimulus, and both tests pass.
     -
   * - SaveCutTest
     - context 0 at WRITES 2, LO 2, HI 8 and 6 sweeps beside context 1 of weight 8 with six ensembles, every
       save write answered after 600 to 700 cycles
     - exactly one save cut by the model, one save_cut_count pulse, no suspension or resumption, context 0
       equal to the reference and against the model
     -
   * - HeaderMismatchTest
     - bit 0 of ENSEMBLE in the save area changed once PREEMPT_STATUS of context 0 rises
     - a header kill of context 0 alone, no image of context 0, context 1 equal to the reference, and after
       run clear context 0 idle with every frame released and PREEMPT_STATUS clear
     -
   * - KillInSaveTest, RunClearInSaveTest, KillSuspendedTest, RunClearSuspendedTest, KillInRestoreTest,
       RunClearInRestoreTest
     - a kill (event 0x02 from the model, then a run clear) or a run clear of context 0 once six beats of its
       save are taken, once PREEMPT_STATUS rises while context 0 does not run, or once its resumed job has a
       restore read outstanding. The suspended point comes at the hand-over, before the save is answered
       (known issues).
     - no image and no filtered job of context 0, PREEMPT_STATUS clear, context 0 idle with every frame
       released and no read outstanding, a save abort and no suspension in the save, one resumption in the
       restore, context 1 equal to the reference
     -
   * - SaveWriteErrorTest, RestoreReadErrorTest
     - an error response to the third save burst (EvtSaveWrite), or to the second restore read, which is
       answered flushed (EvtRestoreRead)
     - context 0 dead with no image, no save of it answered, or one resumption and the failing read answered,
       and after run clear idle with every frame released, PREEMPT_STATUS clear, context 1 equal to the
       reference
     -
   * - FreshTagTest
     - context 1 (weight 255, two sweeps) runs 15 jobs beside the preempted context 0, so that the tag comes
       round to the first tag of context 0. A job of context 2 (16x16) takes that tag and is killed with at
       least three reads outstanding, which are delayed by 60 cycles.
     - the killed job held the first tag of context 0, a read of context 2 was outstanding at the resume,
       the resumed job's tag differs from its first one, context 0 equal to the reference
     - 29
   * - SuspendedReadyTest
     - one ensemble per context, so that context 0 has no ready ensemble once it is suspended
     - one resumption, context 0 equal to the reference. That the context stays backlogged is not observed
       (known issues).
     - 28
   * - SaveRestoreTimingTest
     - N = 16 (contexts 0 and 1) and N = 8 (contexts 2 and 3, ring 32), WRITES 8, the tile port and the model
       with ready always high and a fixed latency L of 40 cycles
     - the save from the solver's held pulse to job_suspended within
       beats_s x max(1, (L + 4) / (4 W)) + 2 L + 64, and the restore from the Gram start in ModeRestore to
       the solver's entry into the first step (StParam, before its diagonal reads) between B^2 and
       max(beats_s x max(1, (L + 4) / (4 R)) + L, B (B + 1) / 2 + B^2) + 2 L + 128, the figures of section
       Timing with R = 16, because the tile port has no read limit. The save side is the testbench's model
       (known issues).
     - 30
   * - SuspendedCountTest
     - four contexts of weights 1, 2, 4 and 8 (8x8, N = 8, H = 4, ring 32, two sweeps, tolerance 0, LO 1,
       HI 8), contexts 1 and 2 preemptible, a frame of each context every 60 cycles without a limit, so that
       ensembles are always ready
     - runs until contexts 1 and 2 have resumed two jobs between them, then no suspension of contexts 0 and
       3 and no cut save. A suspended context's ready count is checked only by the scheduler assertion
       suspended_takes_no_ensemble, and no output is compared (known issues).
     -

The measured figures of SaveRestoreTimingTest and FreshTagTest are given in the chapter SVD engine of the
microarchitecture manual.

The DMA engine's part is tested by ``dv/dma/test_dma_save.py`` in the suite ``dma`` (seeds 1 and 2). The
testbench drives the save stream, ``save_start_valid``, ``save_abort_valid``, the header kill and restore
tile requests of ysr_dma directly, and the suite's monitor checks in every test that each request lies inside
its context's window, that no burst crosses 4 KB and that the ports are quiet in reset. Expected addresses
come from the formulas of the chapter, SAVE_BASE + 64 b for save beat b and SAVE_BASE + 256 (tile x
max_frames + row) for a restore request (max_frames 256), and expected memory contents from the beats sent.
The save area lies 0x24000 into the context's window unless stated.

.. list-table::
   :header-rows: 1
   :widths: 26 34 32 8

   * - test
     - stimulus
     - checks
     - design review faults
   * - test_save_write
     - the 36 beats of a save at N = 12, WRITES 16, write responses after 20 to 40 cycles
     - 256-byte bursts of the save class at SAVE_BASE + 256 k in order, the memory equal to the beats, a beat
       taken every cycle, one save_issued 2 cycles after the last burst's address and one save_done 3 cycles
       after its last write response, no cut and no kill. The two latencies are the design's, the
       specification gives none.
     -
   * - test_save_pacing_slow_responses
     - 64 beats at WRITES 2, every write response after 100 cycles
     - the save written in full at the formula's addresses, no cut, one issued and one done pulse, no kill.
       The waits at the limit that the model derives from the issue cycles cut no burst, while the stream was
       refused for more than two hold limits in all.
     - 26
   * - test_save_cut_held_response
     - WRITES 2, the response of burst 4 held for 900 cycles and the others after 10 to 20, 48 beats
     - bursts 0 to 5 issued and no later one, one cut pulse 256 to 268 cycles after the address of burst 5,
       the beats after the cut taken one per cycle, no issued, done or kill, then a 16-beat save of the same
       context written in full with its done pulse
     -
   * - test_save_error_response
     - an SLVERR on burst 3 of a 32-beat save
     - one kill with EvtSaveWrite, no done or cut pulse, every beat taken and the context idle
     -
   * - test_save_window_violation
     - SAVE_BASE three chunks below WINDOW_LIMIT, 24 beats
     - one kill with EvtSaveWindow, only the three bursts inside the window issued, no issued or done pulse
     -
   * - test_save_abort
     - WRITES 2 and responses after 150 cycles, save_abort 60 cycles into a 32-beat save while burst 2 waits
       for the limit
     - bursts 0 and 1 only, both answered, no pulse, then a 16-beat save written in full with its issued and
       done pulses
     -
   * - test_save_kill_beside_frames
     - a header kill of context 0 30 cycles into a 48-beat save at WRITES 2, beside context 7 writing four
       frames and an image, and a second header kill once context 0 reads dead
     - one kill with EvtSaveHeader, the save beats after it taken at full rate, no save burst more than four
       cycles after it, no pulse, and the frame events, frames, image and status words of context 7 equal
       to the ring and image models with one image written
     -
   * - test_save_window_meets_header_kill
     - SAVE_BASE one chunk below WINDOW_LIMIT, the header kill driven for one cycle from the edge at which
       the write select takes the second save burst
     - the window stage holds a valid violation two edges after the header kill was driven, and one kill
       with EvtSaveWindow follows. The meeting is taken from the window stage and not from the kill logic
       (known issues).
     -
   * - test_restore_reads
     - five restore requests of context 2 (tiles 0 and 1, rows 0, 1, 3 and 7)
     - reads of the restore class at the formula's addresses, four 64-byte beats each, and every answer with
       its tag, row and beat order carrying the memory's data, no kill. No tile read of another context is
       made beside them (known issues).
     -
   * - test_restore_error_and_window
     - six restore reads of context 3 with an SLVERR on row 2, then for context 5 SAVE_BASE one chunk below
       WINDOW_LIMIT and reads of rows 0 and 1
     - one kill with EvtRestoreRead and every row answered with four beats, the last beat of rows 2 to 5
       flushed with zero data (the data of rows 0 and 1 is not compared). Then one kill with
       EvtRestoreWindow, only row 0 on the bus, and the request outside answered by one flushed response at
       beat 3.
     -

The status words of the DMA engine are tested by ``dv/dma/test_dma_status.py`` in the suite ``dma`` (seeds
1 and 2), with the write responder that answers each ID on its own and the model of the descriptor programs.
The grid is 8x8, so a job has one block.

.. list-table::
   :header-rows: 1
   :widths: 26 34 32 8

   * - test
     - stimulus
     - checks
     - design review faults
   * - test_status_busy_after_run_clear
     - filtered buffers of one and two blocks at N = 4, write responses after 40 to 140 cycles, run cleared
       inside a job's block, once for a context idle before the job and once for a context behind two jobs
       whose status words are still queued
     - busy, sampled in every cycle from the first cycle without run, is set while a status word of the jobs
       is unanswered, falls once and stays clear. The status words, their order and the counters equal the
       model's.
     -
   * - test_status_small_buffers
     - a filtered program of 60 descriptors of 256 bytes in blocks of eight, N = 4 on one context and
       N = 8 on another, write responses after 30 to 60 cycles, jobs of one block until the program ends
     - every buffer retired empty with a status word equal to the model's, in program order, 60 status
       writes answered, filter-done and BLOCKS_DROPPED as the model counts them, no image pulse. A block
       left with a buffer after its walk was held for at least the hold limit, and the model drops it
       there.
     -

The suite ``dma`` checks the busy output of ysr_dma across the hand-overs of a stopped context
(``dv/dma/test_dma_program_busy.py``) and the bursts of an abandoned velocity image
(``dv/dma/test_dma_abandoned_bursts.py``). The DMA testbench has no register block, so ACTIVE and the
refusal of configuration writes are not seen there. The busy output is sampled in every cycle from the edge
that clears run, and it must be set at that edge, fall exactly once after the last descriptor read beat and
then stay clear for 100 cycles. Expected buffers, statuses and readbacks come from the descriptor program model.

.. list-table::
   :header-rows: 1
   :widths: 26 34 32 8

   * - test
     - stimulus
     - checks
     - design review faults
   * - test_busy_over_held_descriptor_read
     - contexts 2, 5 and 6 each start one program (ring, image, filtered) whose first block read is answered
       300 cycles after its request, and run is cleared 20 cycles after run set
     - busy falls once and after the read's last beat, and the command pointer readback is the block that the
       model makes current
     -
   * - test_busy_over_retire_and_prefetch
     - a one-buffer ring block whose branch to a two-buffer block has been prefetched, then a frame that fills
       the buffer with run cleared after half its beats
     - busy falls once, after the status word and the head load of the next block, the frame and status word
       equal to the ring model and the readback the next block
     -
   * - test_abandoned_velocity_bursts
     - an 8x24 grid (three tiles, six velocity beats) with velocity on, images aborted after one, two and
       three tiles, the velocity beats sent in groups of four and the two of an unfinished group before the
       abort
     - every image write has AWLEN 3, the written pages and their data are the whole four-beat groups of
       each kind at the buffer start and at frame_bytes, every other page keeps its fill, no status, and then
       a complete image in the same buffer equal to the image model with its status and counts
     -

The credit model (``make model``, chapter Protocol models) holds a suspended job that keeps its N frames in
a ring of N + H frames, with two contexts, N = 2 and H = 1, the smallest size at which one context's
suspended ensemble and another's ready one compete for the engine. It shows no deadlock and that every
context's ensembles still get filtered, and its variant credit-stuck shows that a suspended job that is
selected only beside a ready ensemble of its own starves. It leaves out the decision by virtual time and
SLACK, the end of preemption after a cut save, the sweep count, the save image and its header, the restore
as a phase of its own, the hold limit as a time, and the order of events that meet in one cycle.

EigenvalueResolution of the eigensolver testbench (suites ``jacobi`` and ``jacobi_lanes4``) measures the
resolution on which the noise floor test and the accuracy domain rest. It loads three Hermitian matrices
round(U diag(lambda) U^H) with a random unitary U and lambda_0 = 2^40: eight eigenvalues spread evenly in
octaves from lambda_0 to 2^-28 lambda_0, sixteen with two clutter ranks, five blood ranks from 1e-4 lambda_0,
six noise ranks from 2^-19 to 2^-22 lambda_0 and a tail down to zero, and twelve in pairs 6% apart from
2^-14 to 2^-22 lambda_0. Each is solved at the default tolerance with a sweep limit of 10, the decomposition
is checked as in the other Jacobi tests, and every returned eigenvalue, sorted, must lie within 2^-20 lambda_0
of the float64 eigenvalue of the same rank. The test logs the error of every rank and the sine of the angle
between each returned column and its float64 eigenvector times the distance to the nearest other eigenvalue.
The worst errors are 0.019, 0.063 and 0.25 times 2^-20 lambda_0 (the largest on lambda_0 itself), and 0.045
times 2^-20 lambda_0 below the resolution, in both suites. The sine times the gap is at most 4.7e-8 lambda_0
for every rank below 0.01 lambda_0, and up to 2.5e-7 lambda_0 for the largest ranks, where it is the angle of
the FP32 column itself.

PhaseEndStopTest of the SVD testbench (suite ``svd``) places a kill and a run clear in the last cycle of each
phase of a job with the adaptive cutoffs: the Gram phase, the Jacobi sweeps, ranking, the Doppler pass, the
scan and selection, the projection, and the projection of a job with FILTER.ENSEMBLE set, whose last cycle
ends the reconstruction of its last tile. The doomed job has N = 8 on an 8x8 grid, LO = 1, LO_MAX = 3, the
depth and Doppler tests and a sweep limit of 2. The tile port, the image sink and the filtered sink answer at
once with a fixed latency, so the job's phases take the same cycles in every run. Two runs of the job alone
give the cycles of each phase from the scheduler's phase register, with the pass taken as its
ceil((LO_MAX - LO + 1) / 2) N + 35 cycles from the start of the cutoff phase, and each stop is then driven
in the last cycle of its phase and checked to have landed there. After each stop the test clears run and
requires that every frame was released and that a stop in the Gram phase gave no eigensolver result. A
kill must end the job within 4 cycles with nothing completed after it. A run clear follows the rule of the
phase after the one ending (SVD engine chapter, section Kill and run clear): after ranking the job must end
within the pass, after the selection within the first projection tile with its image aborted, and after the
projection the job must complete. Nothing may be announced for a stop before the selection's end. A
witness job of context 7 (N = 8, 8x16 grid) then runs, and its image must be bit-identical to that of its
solo run at the start of the test, which is checked against float64 at -50 dB.

The eigensolver's last cycle lies a few cycles ahead of the last cycle of the Jacobi phase, and StopAtTheEnd
of the eigensolver testbench (suites ``jacobi`` and ``jacobi_lanes4``) places stops there. The jobs have
N = 2 and 3 with sweep limits 2 and 3, a tolerance of 0 and a Gram matrix of a random 8x8 grid. The last cycle
is the one before done in a run of the same job without a stop. A kill is driven in each cycle from eight
before the last cycle to two after it, and must give stopped in the next cycle and no done up to the last
cycle, and the done of the plain run after it. A run clear reaches the solver as a kill two cycles later,
because the scheduler takes it in the next cycle and registers the abort, so the same sweep is repeated with
that delay and a run clear in the last cycle must leave the done. Each job must show exactly one pulse of
done, stopped or held, and each done job is checked against float64.

The suite ``svd_backpressure`` (``dv/svd/test_svd_backpressure.py``) holds the ready of the image stream low
for 50 to 300 cycles at a time, a hold starting with a chance of 2% in every cycle outside a hold, and checks
every beat of every image against the image format (SVD engine chapter, section Image stream). The model gives
the number of power, velocity and record beats. Beats come in groups of four of one kind, the record follows
every power and velocity beat, and ``last`` is set on the final beat alone. Power beat b holds pixels 16b to
16b + 15, so each tile is compared with the float64 reference of its own 64 pixels, with its error taken
relative to the whole image's reference, and must stay at or below -50 dB. A tile sent in the place of
another fails this by far.

.. list-table::
   :header-rows: 1
   :widths: 26 50 24

   * - test
     - what it checks
     - design review faults
   * - HeldFixedTest
     - fixed cutoffs LO 1 and HI N with N = 3, 4 and 5 on 16x16 and 16x32 grids, two jobs per context
     -
   * - HeldRecordTest
     - the Doppler and floor tests with LO_MAX 2 at N = 4 on 16x16 and 16x32 grids: the record passes the
       model's record check, and the image is compared at the record's cutoffs
     -
   * - HeldVelocityTest
     - the filtered ensemble and the velocity image at N = 3 and 4 on 16x32 grids, three jobs per context:
       every phase within 2 LSB of the exact R(1) of the written samples
     -

ActiveFallsOnce of the register testbench (suite ``regs``) clears RUN of a running context and drives a busy
input as a unit would answer the run_clear pulse: not at all, or from the pulse cycle or the cycle after it,
for 1, 2 or 6 cycles. ACTIVE and the raising of the stopped cause are sampled in every cycle. ACTIVE must stay
set up to the second edge after the one that clears RUN and then until busy has been low for one edge, fall
exactly once, and the stopped cause must be raised exactly once, at that edge. A WEIGHT write issued right
after the clear must be answered SLVERR exactly when ACTIVE is set in its execute cycle. Busy that arrives two
cycles after the pulse, once ACTIVE has fallen, fails the assertion of ysr_regs_ctx that no unit reports busy
in the cycle after ACTIVE falls at the end of the hold. That case stops the simulation, so it is not part of
the test.

Random faults
-------------

Each seed of ``top_random_faults`` faults four contexts and compares the other four with their solo runs.
Seeds 1 and 2 swap the two sets, so that every context is faulted in one seed and compared in the other.
Every context has one angle, 16 channels, 48 samples and N = H = 8, and FIRE_TIMEOUT is 2,000 cycles.

A faulty context has a 16x8 grid, so that its image and every tile pass take two requests and a failing
one never completes the count by which the phase is found. It is run eight times in turn, each time in a
fresh 64 KB area of its window, with one descriptor per ring block and one frame per ring buffer, and each
run is ended by one fault. The seed draws the order of the eight faults and their job phases. Six are error responses, one for each bus class
(descriptor, status, frame, tile, image and filtered), one is a window violation of a class drawn from
descriptor, frame, image and filtered, and one is a malformed ring descriptor. Each is placed in a phase in
which its class has requests: a tile read error in the Gram phase, an image or filtered fault in the power
phase, and the others either before the first tile read or in the Jacobi sweeps, each at least once. A
fault in the sweeps is armed once the Gram pass of the first job has been read, with a sweep limit of 31
that the job always reaches. An error response is armed as an SLVERR range over the class's addresses of
the run, and a window violation or malformed descriptor in the sweeps by rewriting ring descriptors that
the program has not fetched yet. After each kill the test checks the event code and the dead cause, that no
request of the context follows the read that found it dead, that the frames in memory are exact and counted
in FRAMES_WRITTEN (one frame may still wait for its response), that IMAGES_WRITTEN follows the image statuses
in memory with JOBS_DONE at most one above, that a killed image or filtered job completes no image and no
block, and that no filtered status was written. The run is then cleared, ACTIVE must fall within 20,000
cycles, and dead is cleared.

The compared contexts have 8x8 grids, four broken firings of the seed each (short, overlong, misordered and
never sent), one ring block of eight two-frame buffers and one image block of two buffers, so that both
programs end. Their first 16 frames and two images must equal those of their solo runs, which are checked
against the model, and FIRINGS_LOST and PACKETS_DISCARDED must equal the ingress model's in each run, read
one timeout after the grant of the group behind the last broken one. The phase in which each kill came is
logged, and a kill outside its drawn phase is reported but not failed, because the test cannot force the scheduling of the
other contexts' jobs. In seed 1 the two malformed descriptors drawn for the sweeps came before the first tile
read of the next job, and every other fault of both seeds came in its drawn phase.

Busy between units
------------------

The unit suite ``acq_handover`` (``dv/rf_ingress/test_acq_handover.py``) joins the scheduler and the ingress
as in ``ysr_top``, with a delay generator that takes tokens at random and no RF data, so every grant is
retired after FIRE_TIMEOUT (24 cycles). A firing is work of its context from its fire handshake, and an
empty issue record from the cycle it is presented, until the delay generator takes its token. In every such
cycle the OR of the two units' busy outputs must be set for that context, and the tokens must come in the
order of the handshakes and records.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - what it checks
   * - RunClearedDuringNeighbourGroup
     - groups of eight angles and of one angle take turns, run of the one-angle context is cleared during
       the other's group, and its admitted group is granted after the clear
   * - KilledAdmittedGroup
     - a one-angle context is killed behind a four-angle group of a neighbour and its run is cleared five
       cycles later, its admitted group leaves as empty issue records, and no cycle after the kill drops
   * - RandomTurns
     - four contexts of random group sizes and weights, each stopped once by a run clear or a kill, with
       tokens taken in 40% of cycles

Group counters
--------------

Every group whose angle 0 was granted closes once, whether it wrote a frame or was broken, and every grant
taken by the board adds COLS x ROWS to PIXEL_FIRINGS. The tests compare GROUPS_DONE and PIXEL_FIRINGS with
these counts taken from the fire port once every group of the context has closed. That point is reached
when the board holds the next grant after the last group it was asked for, or when ACTIVE has fallen after
run clear. The board is released at run clear, because a grant presented before it stays up until the board
takes it and keeps ACTIVE set. A kill can leave up to two admitted groups that were never presented (the group being granted and
the one admitted behind it), and they close on empty tokens, so after a kill GROUPS_DONE may exceed the count
of granted groups by up to two. The counters are checked in these tests.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - suite
     - tests
   * - ``top``
     - EndToEnd (at 16 groups and again after run clear), RandomSeed1 to 3, FiringFaults, the packet count
       tests, BeyondSamples, ResetInTraffic, FirstCycleAfterReset, RunClearedMidEnsemble, the five kill
       tests, DeadRunRefused, ConfigWriteWhileActive, BrokenGroupsBetweenFrames, ResetRegisterValues,
       ImageLargerThanBuffer, RunSetWhileRunning, BusAttributes and ImageProgramEnded
   * - ``top_multi``
     - TwoContextEndToEnd (after both runs are cleared), IsolationFlood and IsolationKill (context 1),
       RunClearedWhileOtherFilters (context 2), BackToBackFlood, AllContextFaults
   * - ``top_targets_faults``
     - StalledPacket, KillDuringTileRead, KillDuringImageWrite and KillDuringSolve (the killed context),
       RefusedRun

Context stop
------------

The suite ``top_active`` (``dv/top/test_top_active.py``, on the build of ``top``) checks the rule of ACTIVE at
run clear (chapter Context control and interrupts, section Normal operation). Every test of the suite runs a
monitor (``dv/top/active.py``) on the contexts it watches. The monitor reads CONTROL_SET of each of them back
to back over ``s_axil``, because the testbench has no probe inside the block, and takes every read of
CONTROL_SET, the test's own included, as a sample of ACTIVE at the cycle of the read's address handshake. One
context is then sampled every three to four cycles. Only the stopped cause is enabled in the watched contexts,
so a rise of ``irq`` gives the cycle in which a stopped cause was set. With one watched context every rise is
its stopped cause. With two, the monitor reads IRQ_STATUS and IRQ_CAUSE to find the context and clears the
cause, so that a second stopped cause of the same fall shows as a new rise. The monitor also records every
request presented on AW and AR, every write beat (given to its burst in AW order), every B and R response of
the context in the AXI ID, every grant offered on the fire port, and every configuration write with its
response.

A run set of the context starts a new period. The first rise of the stopped cause in a period marks the fall
of ACTIVE to the cycle, and the first sample that reads ACTIVE clear marks it where no cause was seen. In every
period the monitor fails the test if any of the following occurs:

* ACTIVE reads set after it has read clear.
* The stopped cause is set more than once, is set more than two cycles before the last sample that reads
  ACTIVE set, or is not set within 200 cycles of the first sample that reads ACTIVE clear.
* A request, write beat or grant of the context is presented, or a response of the context arrives, in the
  cycle after the rise of the stopped cause or later.
* A configuration write of the context is refused after one was taken, is taken more than two cycles before
  the rise of the stopped cause, or is refused in the cycle after that rise or later.

After each run clear the tests also read GROUPS_DONE, PIXEL_FIRINGS, FRAMES_WRITTEN, FRAMES_DROPPED,
JOBS_DONE, IMAGES_WRITTEN and BLOCKS_WRITTEN once ACTIVE reads clear and again 600 cycles later (400 in
ClearWithoutWork), and fail if any of them has moved. Every context has an 8x8 grid, 16 channels and 96
samples, and N = H = 8 unless given below. Each test sweeps the point of its run clear over a few cycles or
phases, and runs the context again after each fall.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - test
     - what it checks
   * - ClearBehindNeighbour
     - context 0 with four-angle groups and context 1 with one-angle groups, QUANTUM the cost of one group of
       context 0 (256), looped programs. RUN of context 1 is cleared 2, 30 and 90 cycles after angle 0 of a
       group of context 0 is granted, so that the group of context 1 admitted behind it is granted after the
       clear. At most two groups of context 1 may be granted after the clear, and at least one clear must
       have one.
   * - KilledBehindNeighbour
     - the same pair. RUN of context 1 is set 2, 20 and 60 cycles after angle 0 of a group of context 0 is
       granted. Its descriptor reads are answered 500 cycles after issue, so that it is admitted first, and
       the ring block read is answered with SLVERR. DEAD must be set, RUN is cleared four cycles after that
       response, and dead is cleared after the fall. At least one run must close a group.
   * - ClearWithoutWork
     - context 2 with WEIGHT.ACQ = 0 beside a running context 0 (three angles, interrupts masked). It is
       cleared twice with every command pointer at Z = 0, where it must present no bus request, then 300
       cycles after a run with its programs, in the write after its run set, and twice more with the stopped
       cause cleared in the eight writes after the run clear. Every run must give exactly one stopped cause.
   * - FilteredClearOneBlock, FilteredClearTwoBlocks
     - FILTER.ENSEMBLE with N = H = 4, LO = 1, HI = 4, a ring of 8 frames and filtered buffers of one or two
       blocks. Every write response takes 40 to 140 cycles (one figure per 4 KB of the window, drawn from the
       seed). RUN is cleared 0 to 30 cycles after the first projection read of job 0, 1 or 2.
   * - FilteredClearAtRingStatus
     - the same context with one frame per ring buffer and no bus stall. RUN is cleared 0, 2, 5 and 9 cycles
       after the seventh frame burst, while ring status words are due.
   * - ConfigWriteAtStop
     - a context with WEIGHT.ACQ = 0 whose descriptor reads are answered 300 cycles after issue. RUN is
       cleared while the first read is held, and DEMOD is written once per run, timed from a first run so
       that the writes land from 5 cycles before to 9 cycles after the rise of ``irq``, which covers 2 before
       to 6 after. Refused writes (SLVERR) must all come before taken ones, a write whose handshake is 3 or
       more cycles before the rise must be refused, one 1 cycle before it or later must be taken, and DEMOD
       must read the value written exactly when the write was taken.
   * - ClearWithSlowDescriptors
     - one-angle groups, looped ring program of sixteen one-descriptor blocks, every descriptor read answered
       700 cycles after issue, so that frames are dropped under the stream hold limit. After 3,000 cycles of
       each run, RUN is cleared 400, 60 and 4 cycles before the answer of a held ring descriptor read and 3,
       12 and 40 cycles after it. At least one frame of each run must have been dropped before the clear.
       Any assertion of the design fails the test.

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
   * - FairnessSvdFiltered
     - as FairnessSvd, with context 0 using FILTER.ENSEMBLE and FILTER.VELOCITY at FILTER.SHIFT 4, a looped
       filtered program of eight one-block buffers and image buffers with room for the velocity image
     - 300 jobs after 24, and at least 20 jobs of context 0
   * - FairnessSvdFilteredHeavy
     - as FairnessSvdFiltered, with context 3 (weight 8) using the extension in place of context 0
     - 300 jobs after 24, and at least 20 jobs of every context
   * - FairnessSvdCutoff
     - as FairnessSvd, with context 0 using the adaptive cutoffs: every test enabled, LO 1, LO_MAX 2, HI 4,
       CLUTTER_DEPTH 100, FLOOR_DEPTH 320, NOISE_MARGIN 24, DOPPLER_THRESHOLD 1,600, and image buffers with
       room for the record
     - 300 jobs after 24, and at least 20 jobs of context 0
   * - BeamformerBusyShort
     - as BeamformerBusy with RING_FRAMES 12
     - 30,000 cycles, opened as for BeamformerBusy
   * - FairnessBeamformerShort
     - as FairnessBeamformer
     - 300 groups after 30
   * - FairnessSvdShort
     - as FairnessSvd
     - 100 jobs after 24
   * - SlowNeighbourTiming
     - as BeamformerBusyShort, with context 7 at BUS_LIMITS.WRITES 1, reads of its descriptor blocks answered
       2,000 cycles late and write responses in its window 400 cycles late
     - as BeamformerBusyShort
   * - SlowNeighbourBacklog
     - as SlowNeighbourTiming with descriptor reads 4,000 and write responses 2,000 cycles late
     - as BeamformerBusyShort

Every target of the requirements is asserted by a test of ``make test``, as listed below. The runs that
need many scheduling rounds are shortened there, and their full runs are in the slow suite ``top_targets``.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - target
     - test in ``make test`` (suite)
     - full run
   * - beamformer busy at least 90%
     - BeamformerBusyShort (top_targets_ci)
     - BeamformerBusy
   * - context switch at most 64 cycles per group
     - ContextSwitch (top_targets_ci)
     - the same run
   * - pixel-firing shares within 5%, weights 1:2:4:8
     - FairnessBeamformerShort (top_targets_ci)
     - FairnessBeamformer
   * - SVD time shares within 5%, weights 1:2:4:8
     - FairnessSvdShort (top_targets_ci)
     - FairnessSvd
   * - SVD time shares within 5% with one context using the filtered ensemble and velocity
     - FairnessSvdFilteredShort (top_targets_faults)
     - FairnessSvdFiltered (weight 1), FairnessSvdFilteredHeavy (weight 8)
   * - SVD time shares within 5% with one context using the adaptive cutoffs
     - none
     - FairnessSvdCutoff
   * - no group wait beyond the register bound
     - BeamformerBusyShort, FairnessBeamformerShort (top_targets_ci), SlowNeighbourTiming
       (top_targets_faults)
     - BeamformerBusy, FairnessBeamformer
   * - power Doppler NRMSE at most -50 dB
     - every test that writes an image, for example EndToEnd (top)
     - the same runs
   * - isolation bit-identical to solo runs
     - IsolationFlood, IsolationKill (top_multi), IsolationTargets (top_targets_faults)
     - the same runs

A window that opens and closes at arbitrary points can count one scheduling unit (a group or an SVD job) more
or less for each context at its edges. The design review sized the full fairness windows, 600 groups and 300
jobs, so that this error on the 1/15 share of weight 1 is the 5% target, and the error falls as the inverse of
the window. A short window of n units is therefore allowed 5% times the full window over n: 10% for 300 groups
and 15% for 100 jobs. A context that uses the filtered extension has longer jobs, so it completes fewer of
them in the same number of jobs (about 14 instead of 20 for weight 1 at N = 8). FairnessSvdFiltered therefore
keeps its window open until context 0 has completed 20 jobs, which keeps one job within 5% of its share. The
deviations at the 300th job are recorded as well but not checked. FairnessSvdCutoff closes its window the same
way, because the pass, the scan and the record lengthen the jobs of its weight-1 context as well. In
FairnessSvdFilteredHeavy the weight-8 context uses the extension. It takes 8/15 of the engine and completes
about 135 of the 300 jobs, so one of its jobs is below 1% of its share and its own count never decides the
window. The weight-1 context, which a cut job moves most, still completes about 24 of the 300 jobs, and that
window closes at 300 jobs once every context has 20. A 30,000-cycle busy window can also cut one
gap between groups at an edge, and that gap is limited by the 64-cycle switch allowance, so
BeamformerBusyShort requires at least 90% - 64 / 30,000 (89.8%). The GROUP_WAIT_MAX bound and the switch limit
do not depend on the window and are asserted unchanged. These allowances follow from the requirements' figures
and the window lengths alone.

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

where 4 x 8 covers the four cycles of each pointer visit to the eight contexts. BeamformerBusy,
FairnessBeamformer and their short runs check every context's GROUP_WAIT_MAX against B_c. The slow-neighbour
runs check contexts 0 to 6 and record context 7.

The specification bounds the stop of a context with a stalled packet only through FIRE_TIMEOUT. StalledPacket
allows 2 x FIRE_TIMEOUT + 2,000 cycles from run clear to ACTIVE low: the remaining grants of the group and of
one admitted group time out in parallel in the three slots, and the open packet closes one further timeout
after its last beat. StalledPacketEachContext applies the same allowance with FIRE_TIMEOUT 1,000 to each of
contexts 1 to 7. For a dead context the specification gives no figure, and the kill tests allow 20,000
cycles.

Measured figures
~~~~~~~~~~~~~~~~

The figures below were measured with the simulation build (32 lanes), random initial register values and
testbench seed 41, by ``python dv/run.py top_targets --build-root build --jobs 2`` (full runs),
``python dv/run.py top_targets_ci`` (154 s), ``python dv/run.py top_targets_faults`` and
``python dv/run.py top_isolation_backlog --build-root build``. The rows of ``top_targets`` and
``top_isolation_backlog`` were measured on the RTL before Jacobi save and restore, and both suites pass.
Under a load of about 20 on the 8-core machine the six tests of ``top_targets`` took 812 s with two simulators (1,560 s summed), the
longest being FairnessSvdFiltered at 361 s, FairnessSvdFilteredHeavy at 324 s, FairnessSvd at 279 s and
FairnessSvdCutoff at 260 s of simulation. SlowNeighbourBacklog took 55 s. The rows of ``top_targets_ci`` and
``top_targets_faults`` were not run again with them. FairnessSvdFiltered, FairnessSvdFilteredHeavy and
FairnessSvdFilteredShort were run again after their filtered setup moved into FilteredMixin, and then gave
worst deviations of +2.99%, +1.46% and -4.79% (known issues, row on the top-level tests of the filtered
ensemble).

.. list-table::
   :header-rows: 1
   :widths: 30 46 24

   * - test (suite)
     - figure
     - result
   * - BeamformerBusy (top_targets)
     - BF_BUSY 49,978 of CYCLES 50,332, 99.3% busy, 5.4 idle cycles per group, SVD_BUSY 77.2%, rings filled
       after 105,672 cycles, GROUP_WAIT_MAX 6,153 to 6,157 cycles against the bound 8,288
     - pass (90%, bound)
   * - BeamformerBusyShort (top_targets_ci)
     - BF_BUSY 29,992 of CYCLES 30,332, 98.9% busy, 8.7 idle cycles per group, SVD_BUSY 80.2%, rings filled
       after 81,072 cycles, GROUP_WAIT_MAX 6,145 to 6,153 cycles against the bound 8,288
     - pass (89.8%, bound)
   * - ContextSwitch (top_targets_ci)
     - 50.7 idle cycles per group with one context, 51.8 with two contexts alternating every group
     - pass (limit 64)
   * - FairnessBeamformer (top_targets)
     - PIXEL_FIRINGS 10,496, 20,928, 40,960 and 82,048 over 603 groups, deviations +1.95%, +1.64%, -0.54% and
       -0.38%, BF_BUSY 83.3%, SVD_BUSY 48.1%, at least 55 ring frames free; GROUP_WAIT_MAX 4,613, 4,304,
       3,692 and 2,464 cycles against bounds 5,344, 5,024, 4,384 and 3,104
     - pass (±5%, bounds)
   * - FairnessBeamformerShort (top_targets_ci)
     - PIXEL_FIRINGS 5,376, 10,304, 20,480 and 41,152 over 302 groups, deviations +4.30%, -0.04%, -0.66% and
       -0.20%, GROUP_WAIT_MAX 4,609, 4,304, 3,692 and 2,464 cycles against the same bounds
     - pass (±10%, bounds)
   * - FairnessSvd (top_targets)
     - SVD_CYCLES 23,600, 47,200, 95,281 and 188,865 over 301 jobs (20, 40, 80 and 161, 357,932 cycles),
       deviations -0.27%, -0.27%, +0.66% and -0.23%, SVD_BUSY 99.1%, BF_BUSY 21.5%
     - pass (±5%)
   * - FairnessSvdFiltered (top_targets)
     - SVD_CYCLES 32,285, 63,720, 126,260 and 251,916 over 394 jobs (20, 54, 107 and 213, 477,352 cycles),
       deviations +2.13%, +0.78%, -0.15% and -0.39%, SVD_BUSY 99.3%, BF_BUSY 21.1%. Context 0 took 1,614
       SVD cycles per job against 1,180 to 1,183 for the others, and wrote 20 blocks with none dropped, no
       velocity image skipped and no image dropped. At the 302nd job (15, 41, 82 and 164 jobs, 366,156
       cycles) the deviations were -0.81%, +1.70%, -0.22% and -0.22%.
     - pass (±5%)
   * - FairnessSvdFilteredHeavy (top_targets)
     - SVD_CYCLES 28,320, 55,460, 112,100 and 224,960 over 302 jobs (24, 47, 95 and 136, 423,896 cycles),
       deviations +0.94%, -1.16%, -0.11% and +0.23%, SVD_BUSY 99.2%, BF_BUSY 18.3%. Context 3 took 1,654
       SVD cycles per job against 1,180 for the others, and wrote 136 blocks with none dropped, no velocity
       image skipped and no image dropped. Every context had 20 jobs by the 300th job, so the window closed
       there.
     - pass (±5%)
   * - FairnessSvdCutoff (top_targets)
     - SVD_CYCLES 23,700, 47,200, 95,580 and 188,973 over 302 jobs (20, 40, 81 and 161, 358,104 cycles),
       deviations +0.01%, -0.41%, +0.84% and -0.32%, SVD_BUSY 99.2%, BF_BUSY 21.5%. Context 0 took 1,185
       SVD cycles per job against 1,174 to 1,180 for the others. Its 22 records (warm-up and window) agree
       with the decision rerun, and each chose lo = 1 and hi = 4. No context dropped an image or skipped a
       record, and CUTOFF_CHOSEN of contexts 1 to 3 read their LO and HI (1 and 8).
     - pass (±5%)
   * - FairnessSvdShort (top_targets_ci)
     - SVD_CYCLES 8,211, 16,286, 31,671 and 62,462 over 101 jobs (119,436 cycles), deviations +3.82%,
       +2.96%, +0.11% and -1.28%, SVD_BUSY 99.2%
     - pass (±15%)
   * - SlowNeighbourTiming (top_targets_faults)
     - 98.9% busy, GROUP_WAIT_MAX 6,145 to 6,153 cycles in contexts 0 to 6 against 8,288, 2 descriptor reads
       and 17 write responses of context 7 delayed, at most one of its writes outstanding, 5 of its frames
       dropped under the stream hold limit
     - pass
   * - SlowNeighbourBacklog (top_isolation_backlog)
     - the same figures over the longer run of 111,400 cycles, with SVD_BUSY 72.7% and 10 jobs in the window
     - pass
   * - StalledPacket (top_targets_faults)
     - ACTIVE low 5,264 cycles after run clear with FIRE_TIMEOUT 2,000 (read every 32 cycles)
     - pass (allowance 6,000)
   * - StalledPacketEachContext (top_targets_faults)
     - ACTIVE low 1,592 to 1,628 cycles after run clear in contexts 1 to 7 with FIRE_TIMEOUT 1,000 (read
       every 32 cycles). FIRINGS_LOST and PACKETS_DISCARDED 5 each in contexts 1 to 7 and 14 each in context
       0, as the ingress model gives. Context 0 wrote 46 frames and 5 images in 61,156 cycles.
     - pass (allowance 4,000)
   * - KillDuringTileRead, KillDuringImageWrite (top_targets_faults)
     - ACTIVE low 44 cycles after run clear of the dead context, neighbour exact
     - pass
   * - KillDuringSolve (top_targets_faults)
     - error response 4,472 cycles after the last Gram read against a one-sweep span of 991, first tile read
       of the next job 17 cycles after it, SVD_CYCLES 4,506 for the killed job, ACTIVE low 44 cycles after
       run clear
     - pass
   * - IsolationTargets (top_targets_faults)
     - 12 frames and 2 images of each victim identical to the solo runs, 28 flood packets sent to each of
       contexts 2 and 6
     - pass
   * - RefusedRun (top_targets_faults)
     - REFUSE_CAUSE 0x1
     - pass

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs in ``formal/``, at most three at a time and the longest first (section
CI run), and prints one line per proof with its kind, result and run time. Each proof reads the RTL with its
properties, and a harness module in ``formal/`` that instantiates the unit with the configuration ``YsrFormalCfg``
of the package (two contexts, three RF slots, a six-frame ring, ensembles of up to four frames, grids up to 64
pixels). The harness constrains the inputs to the interface rules of the unit, with a comment on each rule, and
states the induction helpers that the proof needs. A full proof is k-induction (smtbmc with Yices) or PDR (abc
pdr) and holds in every reachable state. A bounded proof checks every input sequence up to its depth from reset. A
cover run (smtbmc with Yices) searches up to its depth for a trace to each cover statement of a harness, and
passes only when every one is reached, so that it shows which behaviour a proof actually exercises. The target
fails on a proof that is not proved, a cover statement not reached, a missing tool, an error or a log it cannot
read. A proof that finds a real fault is listed in ``formal/run.py`` and in the known issues, is reported as a
known failure, and must keep failing by a counterexample. No proof is listed at present.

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
     - 2.0 s
   * - rf_ingress
     - every issue record becomes exactly one token, in issue order and with its context, angle, flags and
       slot (one record picked at random is followed through the queue). A granted slot comes back once,
       either as a slot release or as a full token, never both. The token queue never overflows, no beat is
       written past its count, a grant waits at most FIRE_TIMEOUT + 1 cycles for its packet, and a first beat
       takes a grant only while the grant has waited fewer than FIRE_TIMEOUT cycles.
     - full, k = 4
     - pass
     - 12.2 s
   * - compound
     - for every well-framed tag stream, a group opens one buffer and closes it once, only one group is open
       at a time, and exactly the broken groups return one ring frame of their own context. When the pixels
       of a group enter on the cycle parity of their walk position plus a constant of the group, as the delay
       generator keeps them, no accumulator bank is read and written in the same cycle. Without that rule the
       proof finds a conflict within 9 cycles.
     - full (PDR)
     - pass
     - 1.2 s
   * - svd_sched
     - the job's context and tag do not change while a job runs, a job starts only when the engine is idle,
       and the units are started only in their phase. The frames held by a running context cover its ready
       ensembles and the running one, and the frames it releases never exceed the hops of its completed jobs,
       so a frame is released only after the last ensemble that reads it has completed.
     - full, k = 10
     - pass
     - 4.5 s
   * - svd_kill
     - a kill of the context whose job is running or being selected aborts that job in the next cycle.
     - bounded, depth 12
     - pass
     - 6.1 s
   * - svd_preempt
     - with the preemption settings, the solver's hold, the save pulses of the DMA engine and the restore
       header left free, a context holds at most one suspended job and runs no job beside it, a suspended
       job's frames stay held and its context stays backlogged, every selection is charged once, the store is
       handed over only in the cycle after the last burst of the save was issued, and a job whose save was cut
       is not held again. The other immediate assertions of the scheduler modules hold as well. In svd_sched,
       where these inputs are off, no job is held, saved or resumed.
     - bounded, depth 22 (28 once by hand, 1,305 s, before fresh_tag and suspended_backlogged were added)
     - pass
     - 160 s
   * - svd_preempt_cover
     - the environment of svd_preempt reaches a suspension and a cut save in step 13, a resume in step 21,
       and a resumed job that is ranked in step 24 and releases its frames in step 26.
     - cover, depth 30
     - pass
     - 23 s
   * - credit_loop
     - the scheduler and the ingress together, with a delay generator that returns the slots of full tokens
       it took: every slot is held by exactly one of the free set, the offered grant, the issue record, the
       ingress or the delay generator, issue records arrive only within the token queue's headroom and only
       into slots that came back, and the ingress properties above hold against the real scheduler.
     - full, k = 4
     - pass
     - 13.3 s
   * - dma_window
     - every request leaves the window check unchanged and in order, and is flagged exactly when it starts
       below the base or ends above the limit of the window it was compared against.
     - full, k = 4
     - pass
     - 7.3 s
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
     - 26.8 s
   * - dma
     - at the AXI port of the whole DMA engine: every read and write address and burst lies inside the
       window of the context named in its ID, no burst crosses 4 KB, and no context has more reads or writes
       open than its limits. The head buffers that the descriptor programs hand to the frame and image paths
       are cut to free values, which only adds behaviour and lets frames and images reach the bus early. The
       save stream, restore requests, save_base and the header kill are free inputs of the model.
     - bounded, depth 14 (abc bmc3)
     - pass
     - 291.6 s
   * - dma_cover
     - the model of the dma proof reaches, within its depth, a read accepted at the port (step 6), a restore
       read accepted (step 6), a filtered and a save burst accepted (step 7), a write burst of more than one
       beat accepted (step 8) and the write response of a frame burst (step 10).
     - cover, depth 14
     - pass
     - 92.6 s
   * - dma_axi
     - at the AXI port of the bus unit, with every request source free: every read and write address and
       burst lies inside the window of the context named in its ID. With dma_filtered_place, which shows that
       every filtered burst carries its block's context, no filtered write leaves its context's window.
     - full, k = 3
     - pass
     - 57.0 s
   * - dma_axi_cover
     - a filtered burst accepted at the AW port (step 4), and a filtered burst outside its window refused with
       a window kill (step 3).
     - cover, depth 6
     - pass
     - 1.8 s
   * - dma_filtered_place
     - the filtered unit against a model of its buffers. Every block is opened at the page that follows the
       whole blocks already in its buffer, it fits in the space left, so that a block is never split and one
       that does not fit retires the buffer first, and the first block of a job starts its buffer. Every
       filtered burst leaves with its block's context and at the block's next page, and no buffer is retired
       while a block is written into it. Blocks are one to four frames, and a job can be aborted while its
       block is written or drains.
     - full, k = 4
     - pass
     - 2.2 s
   * - dma_filtered_hold
     - the same model behind a bus that takes every request of a context below its write limit, and every W
       beat, at once: the stream is refused on the account of one block for at most StreamHoldMax + 5 = 261
       counted cycles, from the idle cycle before the block to the end of its drain. A cycle in which the bus
       may take a filtered request, or W beats wait behind issued requests, is the bus's pace, and a cycle in
       which the block's program retires a buffer is the program's, so neither is counted. Two of the five
       cycles are those of an aborted block, the cycle of the abort and the flush of its partial burst. With
       a slack of 4 the induction does not close.
     - full, k = 4
     - pass
     - 2.9 s
   * - dma_frame_hold
     - the hold bound of dma_filtered_hold for the frame unit, behind the same bus: the frame stream is
       refused on the account of one frame for at most StreamHoldMax + 4 = 260 counted cycles. The extra cycle
       over the filtered bound is the last discard of a cut frame, which the next frame's decision waits for
       without counting it. With a slack of 3 the induction does not close.
     - full, k = 4
     - pass
     - 2.1 s
   * - dma_frame_cover
     - the model of dma_frame_hold reaches a frame refused for four counted cycles while it is written and a
       frame that ends its drain (both at step 5).
     - cover, depth 8
     - pass
     - 2.8 s
   * - dma_image_hold
     - the same bound for the image unit: the image stream is refused on the account of one image for at
       most StreamHoldMax + 6 = 262 counted cycles. The two cycles over the frame bound are the flush of a
       power-only image whose last beat is a skipped velocity beat, or of an aborted image, and the cycle of the
       abort. Images can be aborted in any state. With a slack of 5 the induction does not close.
     - full, k = 4
     - pass
     - 1.5 s
   * - dma_image_cover
     - the model of dma_image_hold reaches an image refused for four counted cycles while it is written and
       an image that ends its drain (both at step 5).
     - cover, depth 8
     - pass
     - 2.3 s
   * - dma_filtered_cover
     - the model of the filtered proofs reaches a buffer retired for a block that does not fit (step 3), a
       second block placed behind the first (step 11) and a block refused for four counted cycles while it is
       written (step 6).
     - cover, depth 14
     - pass
     - 6.4 s
   * - dma_filtered_abort
     - the placement check with a job aborted while its block drains, the hold counter cut to a free value and
       one context with one-frame blocks, so that a cut after the abort is reached within the depth. Every
       block is placed as dma_filtered_place requires. Before the abandoned drain, a cut after the abort
       restored the buffer's fill and a later job wrote its first block behind it (step 27).
     - bounded, depth 30
     - pass
     - 87.4 s
   * - rf_stall
     - the ingress harness with three more properties: a started packet that holds a grant and receives no
       beat for FIRE_TIMEOUT cycles loses the grant, its slot is released in the next cycle, and a beat of
       the packet that follows FIRE_TIMEOUT or more cycles without a beat is not written.
     - full, k = 4
     - pass
     - 47.1 s
   * - rf_stall_cover
     - a started packet that stops is timed out (reached at step 6).
     - cover, depth 12
     - pass
     - 1.7 s

The run times are those of one run of the proofs of ``make formal`` (``formal/run.py --jobs 2``, two proofs at
a time rather than the target's three) on the build machine, shared with other jobs. It took 281 s of
wall-clock time, set by the DMA proof. The times of dma_filtered_place, dma_filtered_hold, dma_image_hold and
dma_filtered_abort are from a later run of the six DMA proofs (``formal/run.py --jobs 1``) after the
abandoned drain of the filtered and image units was added, in which dma_frame_hold and dma_axi passed as
well. dma, dma_cover and the four DMA cover runs passed again after that change. The times of dma and
dma_cover are from a run of the two (``formal/run.py --jobs 2``) after the save stream and restore reads were
added to the DMA engine. dma_tile, dma_axi, dma_axi_cover, dma_window and the eight proofs and cover runs of
the frame, image and filtered units passed on the same RTL.

The rules of each unit are also written as concurrent assertions at the end of its module, so that the tests
check them in simulation: grant_becomes_issue, issue_from_grant, empty_issue_only_dead and the slot and ring
assertions in ysr_fire_sched; open_packet_owns_entry, waiting_within_timeout, taken_before_timeout,
stalled_packet_times_out, stalled_packet_released and late_beat_dropped with the table assertions in
ysr_rf_ingress; one_buffer_per_group with open_once and close_once in ysr_compound; one_job_at_a_time,
unit_starts_inside_job and kill_aborts_job in ysr_svd_phase, job_frames_held in ysr_svd_sched; request_inside_window in
ysr_dma_window; flush_within_bound in ysr_dma_tile; read_inside_own_window, write_inside_own_window,
reads_within_limit and writes_within_limit in ysr_dma; block_fits_buffer, job_starts_buffer,
block_placed_in_order, burst_in_place and block_before_retire in ysr_dma_filtered_check, which the dma
testbench binds into ysr_dma_filtered; stream_hold_bound in ysr_dma_hold_check, which it binds into
ysr_dma_filtered, ysr_dma_frame and ysr_dma_image with the slack of each proof. The
rules that follow one record through a queue (token order, the slot returned once, the frames released against
completed jobs) exist only in the harnesses. With these assertions in place, the suites fire_sched,
rf_ingress, compound, svd, dma and top_targets_faults passed in Verilator, and EndToEnd of the suite top
passed in the team simulator. With a planted fault that gives an issue record the wrong angle,
grant_becomes_issue stopped the fire_sched suite in Verilator and in the team simulator. After
flush_within_bound took in the issue slots and the two stall assertions were added, the suites dma (56 tests)
and rf_ingress (33 tests) passed again in Verilator. The other suites were not run again. After
taken_before_timeout and late_beat_dropped were added, the suites rf_ingress (45 tests), top (26 tests),
top_multi, top_targets_ci and top_targets_faults passed in Verilator. With a planted fault that lets a grant
be taken at its timeout, and another that lets a late beat keep its packet's grant, taken_before_timeout and
late_beat_dropped stopped TimeoutBoundary, and the two properties failed first in a bounded run of their
proofs. With the filtered and hold checks bound, the suite dma (80 tests) passed in Verilator, and a planted
fault that stops counting the write-limit wait of a block being written made stream_hold_bound stop
test_filtered_hold_limit. The same fault in the frame unit stopped test_slow_context_beside_fast, and in the
image unit test_slow_images_beside_fast. Each of the following planted faults made a bounded run of its proof,
with the induction helpers left out, fail on the property named within 14 steps: the fill left unchanged by a
block (block_placed_in_order), one page more space for a block (block_fits_buffer), no retire at the end of a
job (job_starts_buffer), the burst page left unchanged (burst_in_place), a block decided before the bursts of
the one before it have left (burst_in_place), the end of a job taken before its last bursts have left
(block_before_retire), a write outside its window not dropped and every request checked against the window of
context 0 (write_inside_own_window of dma_axi). The hold bound cannot fail within a bounded run, because a
block reaches it only after 256 cycles. After aborted blocks and images were made to drain on their own
context's account, the suite dma passed with 86 test runs (43 tests over two seeds), among them
test_filtered_abort_beside_fast, test_filtered_abort_in_drain and test_image_abort_beside_fast. On the RTL
before that change the two filtered tests failed on a block's data and stream_hold_bound stopped the image
test. With the save stream and restore reads added, the suite dma passed with 120 test runs (60 tests over two
seeds), and the planted fault of row 47 of ``dv/mutants.tsv``, a save hold counted over the whole save, made
test_save_pacing_slow_responses fail by cutting the save.

The harnesses assume the following interface rules. A slot or a ring frame is returned only by the unit that
holds it, and a context's run is set only when it is inactive. FIRE_TIMEOUT is held at one value from 1 to 6
in the ingress proof. The SVD scheduler sees an ensemble size from 1 to 4, a hop from 1 to the ensemble size,
a ring of at least N + H frames, settings that do not change while the context is active, and a kill that sets
dead until run is set again. Both scheduler harnesses take the scheduler instance, the model of the ring and
these rules from one include file, ``formal/ysr_formal_svd_env.svh``. The harness of svd_sched and svd_kill ties
the preemption inputs to zero, and that of svd_preempt and svd_preempt_cover adds that every save pulse names
one of the contexts. The DMA proof holds the window, limit and save area registers constant, drives dead as the
register block does, and has a memory that answers only open transactions and holds a response until it is
taken. The data of a waiting read response, frame beat or image beat is left free, which only widens the
proof. The bus proof holds the window registers constant and leaves every request source free. The filtered
proofs drive the SVD side as the SVD engine does: a job starts between jobs of its context with one to four
frames per block, a block keeps its context and has N x 4 beats, a refused beat is held until it is taken or
its job is aborted, and the bus unit never counts a dead context as full. The current
buffer stays until the unit retires it and holds at least one page, and write responses come only for open
writes. The induction helpers of the filtered harness tie the model to the intake state, the burst queue and
the fill of each context. The frame proof has frames that keep their context and are held until taken, a
grid and ring that stay for the run, and a bus unit that never counts a dead context as full. The image proof
has the same rules for images, with an image that may be withdrawn when it is aborted.

The following are not proved. The DMA proof is bounded at depth 14. Without the cut points the first write
burst reaches the port at step 19 (a cover run to depth 40 found it), and a bounded proof of depth 20 had
reached only depth 12 after a minute, so the cut model is proved instead. It holds every behaviour of the
engine to depth 14, but a write that follows the real descriptor path starts later and is not reached. The
stream hold limit is proved for the three streams behind an ideal bus. The hold bound charges each object
with the waits of its own decision, so it does not show that an object never waits for another context's
bursts. The unit tests test_filtered_abort_beside_fast and test_image_abort_beside_fast check that case for an
aborted block and image. The tile tag filter of the SVD engine (returns of
another job's tag never write the tile buffer) has no proof. The full-rate discard of a dead context's frames,
images and filtered blocks has no proof, because the image start and abort rules of the SVD side are not
modelled. The placement proofs do not show that a buffer is retired only when a block does not fit or a job
ends, or the res_count of its status word. The credit loop ends at a model of the delay generator and the
beamformer, and the ring frames return from a model of the compound accumulator, the DMA engine and the SVD
scheduler. The parity rule that the bank proof assumes is the delay generator's, and it is not proved there.

Cover points
------------

Cover points are sampled with cocotb-coverage at the end of every top-level test, from the grants, beats
and bus requests that the testbench recorded and from the kills and run clears of the test. A cross of the
context with an outcome has one bin for every pair of context 0 to 7 and outcome.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - cover point
     - bins
   * - top.firing.fault
     - none, short, overlong, misorder, skip, stall
   * - top.firing.angle, top.firing.context
     - angles 0 to 2, contexts 0 to 7, and the cross top.firing.context_x_fault
   * - top.bus.class
     - descriptor_read, status_write, frame_write, tile_read, image_write, filtered_write
   * - top.bus.error, top.bus.error_context
     - the traffic class of a request answered with an error response (descriptor, status, frame, tile,
       image, filtered), its context, and the cross top.bus.context_x_error
   * - top.context.event, top.kill.context
     - event codes 1 to 6 and the context of every kill, crossed in top.kill.context_x_event
   * - top.kill.phase, top.clear.phase
     - the context's job phase (none, gram, solve, power) at a kill and at a run clear, crossed with the
       context in top.kill.context_x_phase and top.clear.context_x_phase
   * - top.descriptor.kind, top.descriptor.context
     - every descriptor that a descriptor read fetched: ring_buffer, ring_branch, ring_end, image_buffer,
       image_branch, image_end (a branch is the last descriptor of a block with Z above 0, an end one with
       Z = 0), crossed with the context in top.descriptor.context_x_kind
   * - top.frame.outcome
     - exact, dropped, broken
   * - top.image.outcome
     - within the NRMSE limit, zero ensemble, after a stale wake
   * - top.scenario
     - one bin per scenario in the test table
   * - top.filter.enable, top.filter.selected
     - ensemble, velocity or both, and K = 1 (one), K = N (all) or between, for every context that uses the
       extension
   * - top.filter.drop
     - program_ended, hold_limit, small_buffer, velocity_skip
   * - top.filter.abort
     - kill and run clear in the projection and in the reconstruction of a context that uses the extension,
       placed by its own tile reads and filtered writes

The job phase is taken from the context's own tile reads and image writes. Tile reads after the last
complete image count the job's reads. No read is phase none, fewer than N x tiles reads is the Gram phase,
exactly N x tiles is the solve, and more, or an image write not yet complete, is the projection and power
Doppler phase (power). A kill is placed at the first request of the context that received an error
response, or at the register read that first found the context dead. A run clear is placed at the write of
RUN to CONTROL_CLEAR.

Each test writes its own hits to ``coverage_<test>.tsv`` in the build folder of its suite (for example
``build/verilator/top``), overwriting the file of an earlier run of that test. The file has one line per
bin and no header. A line holds three fields separated by one tab: the cover point name, the bin and the hit
count of that test alone, a decimal integer of zero or more. A bin of a cross joins the bins of its points
with ``/`` (``2/overlong``). Names and bins contain no tab, space or newline. Bins that were not hit are
written with count 0, so every file lists every bin. Runs are merged by adding the counts of equal point and
bin, and a line that does not have this form is an error.

Line and branch coverage
------------------------

``make coverage`` measures the line and branch coverage of the shipped RTL, the files of ``rtl/ysr_top.f``.
``make test`` runs every suite in builds instrumented by Verilator (``dv/run.py --coverage``, in
``build/cov_verilator``), clears the data of earlier runs first and records its exit status in
``build/cov_verilator/suites.status``. ``make coverage`` reports on that data, so each suite runs once in a CI
run, and it runs the suites itself only when no status has been recorded in the build folder. Suites that build the same top level with the same
parameters share one build, so the four top-level suites compile ``ysr_top_tb`` once. Every test runs in its own
simulator process and writes its own data file, and ``dv/run.py`` merges those of one suite and seed into
``coverage_<suite>_<seed>.dat`` in the build folder of the suite (section Run time). ``scripts/coverage.py``
then merges the data files with ``verilator_coverage``, writes the report to ``build/coverage/report.txt`` and
the annotated sources to ``build/coverage/annotated``, and prints the report.

Testbench harnesses under ``dv`` and the behavioral models of the SRAM macros (``rtl/ysr_sram_sp_tiles.sv`` and
``rtl/ysr_sram_1r1w_tiles.sv``) are not counted. Assertions carry no coverage points. Checker logic inside
``ifndef SYNTHESIS`` that is made of ordinary statements is counted like the rest of the design.

Counting
~~~~~~~~

The builds use ``--coverage-line``. Verilator then places a point on every block of statements that runs
as a whole (the body of a process or a function) and on every arm of a decision, and gives each point its
first line, its column, a label and the source lines of the statements it stands for. The arm labels are
``if``, ``elsif``, ``else``, ``case``, ``cond_then`` and ``cond_else``. They mark the two arms of an ``if``
(the arm of a missing ``else`` included), the arms of an ``if`` chain, every written ``case`` item (a
missing ``default`` gets no point), and the two arms of every ``?:``, in continuous assignments too. The
label ``block`` marks the rest.

Points of the same file, line, column and label are one point, whatever the instance, parameter set or
build they came from, and its count is the sum over all runs. The figures are defined as follows.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - figure
     - definition
   * - line
     - a source line of a file of ``rtl/ysr_top.f`` that belongs to at least one point. It is hit when at
       least one of its points has a count of one or more.
   * - branch
     - a point with an arm label. It is hit when its count is one or more.

Both figures are summed over the files of ``rtl/ysr_top.f``. A continuous assignment without ``?:``, and
code of a generate branch that no build elaborates, carry no points and are not counted.

Verilator 5.052 records no hit for an arm whose statements leave the function by ``return``, even when the
arm runs. Such arms count as missed, and the report lists them under their own heading. They are the
saturation arms of ``saturate`` and ``add_saturate`` in ``rtl/ysr_compound.sv`` and
``rtl/ysr_compound_pack.sv``, the early returns of ``fp_scale`` in ``rtl/ysr_jacobi_pkg.sv`` and one arm in
``rtl/ysr_pd_rank.sv``. Returning a result variable once at the end of the function would let them count.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage_exclusions.txt``, for example::

    exclude rtl/ysr_regs.sv "default: rd_resp = AxiRespDecErr;" unreachable: the case names all fourteen ...

It names a shipped file, the text of the one line it applies to in double quotes (``+N`` adds the N lines
below it) or a line number or range, optionally the label of one point on that line (as in ``:else``), and a
reason that starts with ``unreachable`` (unreachable by construction) or ``debug`` (a path used only for
debugging). The quoted text must occur on exactly one line of the file, so the exclusion follows the code
when lines above it move. A point whose first line is picked, and that carries the label where one is
given, is left out of both figures. Without a label the picked lines leave the line figure too. An
exclusion that matches no point fails the target, and so does one whose points a test hits, because its
reason then no longer holds. Reachable logic is not excluded, and a missed arm that only a power-up value
can reach (the ``else`` of the host read word in ``rtl/ysr_regs_tables.sv``) stays counted as missed.

The five exclusions are the run-time body of ``clog2_min1`` in ``rtl/ysr_pkg.sv``, which only parameter
expressions call, the ``default`` arm of the round robin state in ``rtl/ysr_fire_drr.sv``, and three arms of
the register read multiplexer in ``rtl/ysr_regs.sv`` that no decoded address reaches.

Cover points of the top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every test of the top-level suites that ``make test`` runs, the report reads the cover point file
``coverage_<test>.tsv`` that the test wrote to its build folder (see Cover points). Every line must hold a
point, a bin and a count of zero or more, separated by tabs, and a file must hold at least one line. A bin is
hit when any file counts it. A bin that no file counts must be listed in ``dv/coverage_exclusions.txt`` as a
known gap with its reason, on a line of the form::

    gap POINT:BIN REASON

The bin of a cross joins its parts with ``/``, as in ``top.firing.context_x_fault:2/skip``.

A gap that names a bin no file holds fails the target. A gap that a test hits is reported as a note, so
that the list can be shortened.

Pass and fail
~~~~~~~~~~~~~

The target is 90% of lines and 90% of branches over the whole of ``rtl/ysr_top.f``. ``make coverage`` fails
in each of these cases, and writes the report all the same:

* either figure is below the target,
* a suite fails (a known failure counts as ``make test`` counts it),
* a suite left no data file for one of its seeds, or a top-level test no cover point file,
* a line of a data file, of a cover point file or of the exclusion file cannot be parsed,
* a cover point bin is neither hit nor a known gap,
* an exclusion or a known gap is stale as described above.

Results
~~~~~~~

The figures below were measured by ``make coverage`` in the run of ``.ci/run`` described in section Status
(47 runs of 35 suites). The unit of a file follows its name, as ``scripts/coverage.py`` lists it, and the
packages include the functions of ``rtl/ysr_jacobi_pkg.sv``.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - unit
     - lines
     - branches
   * - packages
     - 88 of 88 (100.0%)
     - 27 of 31 (87.1%)
   * - common cells
     - 85 of 85 (100.0%)
     - 48 of 48 (100.0%)
   * - registers
     - 335 of 335 (100.0%)
     - 141 of 142 (99.3%)
   * - firing scheduler
     - 208 of 208 (100.0%)
     - 65 of 65 (100.0%)
   * - RF ingress and store
     - 241 of 241 (100.0%)
     - 79 of 79 (100.0%)
   * - delay generator
     - 469 of 476 (98.5%)
     - 158 of 158 (100.0%)
   * - beamforming datapath
     - 376 of 376 (100.0%)
     - 276 of 276 (100.0%)
   * - compound accumulator
     - 169 of 175 (96.6%)
     - 61 of 66 (92.4%)
   * - DMA engine
     - 1,446 of 1,448 (99.9%)
     - 486 of 490 (99.2%)
   * - Jacobi eigensolver
     - 1,192 of 1,193 (99.9%)
     - 379 of 383 (99.0%)
   * - Gram, power Doppler and SVD scheduler
     - 1,806 of 1,820 (99.2%)
     - 619 of 633 (97.8%)
   * - top level
     - 48 of 48 (100.0%)
     - 4 of 4 (100.0%)
   * - whole design
     - 6,463 of 6,493 (99.5%)
     - 2,343 of 2,375 (98.7%)

The files of the adaptive cutoffs are above the target on their own: ``rtl/ysr_pd_cutoff.sv`` has 214 of 216
lines and 91 of 94 branches, and ``rtl/ysr_pd_cutoff_lag.sv`` every line and branch. The shared DMA intake
``rtl/ysr_dma_intake.sv`` has every line and 39 of 40 branches.

Every missed line and branch of the registers, the firing scheduler, the compound accumulator, the RF store
and the common cells is either one of the arms that end in ``return`` or the power-up arm of
``rtl/ysr_regs_tables.sv`` named above. ``build/coverage/report.txt`` lists the missed lines of every file.

The top-level cover points have 396 bins, of which 19 belong to the cutoff points that only ``top_cutoff``
writes, and ``dv/coverage_exclusions.txt`` lists none of them as a known gap. StalledPacketEachContext hits
the stalled packet in contexts 1 to 7, ZeroEnsemble the all-zero ensemble and CutoffDopplerFloor the
Doppler and floor enables without depth (top.cutoff.enable doppler_floor), the nine bins that no test of
``make test`` hit before them (section Status). The random fault test reaches the error responses, kills
and run clears of every context in every class, event and job phase, and the program ends and the other
firing faults of every context. These figures were read from the cover point files of every top-level test
of ``make test`` in a run of the design before the three tests were added, and from the files of the three
tests. ``make coverage`` in the run of section Status reads every bin as hit.

CI run
------

``.ci/run`` installs its packages, makes a virtual environment of ``dv/requirements.txt`` outside HOME and runs
``make ci`` on a clean clone. ``make ci`` runs the same targets as before in two steps, and a target that
fails stops the run after the step it belongs to.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - step
     - targets
     - how they share the cores
   * - 1
     - ``make lint``, ``make elab``, ``make test``
     - side by side (``make -j3``): lint and the gate-level elaboration take one core each, and the suites
       take ``TEST_JOBS`` slots, the number of cores
   * - 2
     - ``make coverage``, ``make formal``, ``make mutants``
     - side by side (``make -j3``): the coverage report takes one core on the data of step 1, the proofs run
       three at a time, and the planted faults four at a time with two slots each

Every suite, seed, test, proof, cover run and planted fault of the earlier order is run, and each is judged
exactly as before. Only the order and the overlap changed. A test that starts earlier or later checks the same
things, because every test runs in a simulator process of its own.

Suites and builds
~~~~~~~~~~~~~~~~~

``dv/run.py`` builds each build folder once and then runs every test of every seed in a simulator process of
its own on that build, so the tests of the top-level suites, and those of the SVD suites, run side by side.
``--jobs`` sets how many processes run at once. A build takes as many of these slots as it has compile jobs:
the build shared by the most suites (``ysr_top_tb``) takes half of them and every other build a quarter.

Every build starts before the tests, the one with the most work behind it first, and the tests then start
whenever a slot is free, the one with the most work first. Builds go first because the table holds no compile
times, and a large unit build with short tests (``bf_datapath``, ``delay_gen``) ranked by its tests alone
started last and held up the end of ``make test``. The work of a test is its time in the last results of the
same build folder, or else the mean test of its suite in ``dv/run_times.tsv``, scaled by the expected cycles
of the test (the figure of its cycle watchdog) over the mean figure of its suite. The work behind a build is
the summed seconds of its suites in that table over the number of slots, plus the mean test of its slowest
suite. A suite that the table does not list counts as long. The SVD harness build therefore starts first,
because FairnessTest and IntermittentTest of ``svd_fairness`` are the longest tests, then the top-level build
and the Jacobi build, and the tests of each build start once every build has started.

``dv/run_times.tsv`` holds the process seconds of each suite summed over its tests and the number of its runs
(tests times seeds). ``dv/run.py --write-times FILE`` writes it after a run, keeping the rows of suites that
were not run, and with ``--times-from-log LOG`` it takes the suite lines of a ``make test`` log instead. The
table in the repository was taken from the log of a ``.ci/run`` on the build machine while other jobs loaded
it. The figures only order the work, so their scale does not matter.

Every model build compiles through ccache, which ``.ci/run`` installs. The cache is ``ccache`` in the build
folder, so every build of one run shares it. The runtime library of the simulator and of cocotb is the same in
every build and compiles once, and a build of the same model again compiles nothing. ccache hashes the
precompiled header of a model as one of its inputs, so the builds set the sloppiness that ccache needs for
precompiled headers. Without ccache on the path the builds compile everything, as before. The model's make is
started without the job server of ``make ci`` and keeps its own job count.

Run time
~~~~~~~~

Each process writes its own results and coverage data. When the last test of a suite and seed has run,
``dv/run.py`` merges them into ``results_<suite>_<seed>.xml`` and ``coverage_<suite>_<seed>.dat``, the files
that a whole-suite run writes, and removes the files of the single tests. The data of a seed is written only when
every one of its tests left its own, and a test whose process left no results appears in the merged results
as an error. A test that stops its simulator stops no other test. ``dv/run.py --whole`` runs each suite in one
process, one simulator run per seed, as the other simulators do. Every process loads the test modules and the
model again, which costs a few seconds per test.

Every test has a cycle watchdog set from the cycles it was measured to take. The figure is written beside the
test: ``expected_cycles`` of a test class, the argument of ``watched`` on a test function, and the expected
cycles that each wait of the SVD testbench passes to ``run_until``. The watchdog expires at three times the
figure and never below 2,000 cycles, both set once in ``dv/cycle_watchdog.py``, and the failure gives the
cycles reached and the figure. A derived test does not inherit the figure of its parent, and the Jacobi tests
give one figure for each build of the rotation lanes (16 and 4). The figures are the cycles that each test
logged in ``make test`` on a clean checkout of this version, and for the unit testbenches, which log no cycles,
the simulated time of each test over its clock period in ``dv/run.py``. Where the cycles change with the
seed, the figure is that of the longest seed. A top-level test counts its cycles from the end of its first
reset, and a unit test from its start. The waits inside a test (``wait_for``, ``wait_frames`` and
``wait_counter`` of the top-level testbench, the drain and settle loops of the unit testbenches) keep their own
limits, and the test's watchdog ends them first where it is the shorter.

The slow suites keep their own limits. ``top_targets`` and ``top_isolation_backlog`` keep those set in their
tests, ``top_layout_record`` keeps the 400,000 cycles of the top-level testbench, because the figures were
measured on the simulation build and not the layout build, and ``jacobi_slow`` keeps 3,000,000 cycles for each
solve.

Proofs and planted faults
~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` starts the proofs longest first by their seconds in ``formal/run_times.tsv``, three at a time,
and a proof that the table does not list starts first. ``formal/run.py --write-times FILE`` writes the table
after a run, and with ``--from-summary`` it takes the times from the ``summary.txt`` of an earlier run. The
summary lists the proofs by name whatever order they ran in.

``make mutants`` runs up to four rows at a time, and the cores are shared between the builds of the models
that still have rows, so the last model's rows build on every core. The rows of the model whose rows take
longest together start first, and within a model the longest row, by their seconds in ``dv/mutant_times.tsv``,
which ``scripts/mutants.py run --write-times FILE`` writes after a run. A row that the table does not list
counts as long. In the run of ``.ci/run`` on this version the three rows of the SVD harness that start
preempted jobs (51, 54 and 55) took 26 minutes in turn on two cores each, the tail of the run. Rows whose suites
share a build (the same model) take turns, each in the one folder of that model (``build/mutants/<build>``, with the log of each
row beside it as ``build/mutants/<id>.log``). Each row runs ``dv/run.py`` with
``--first-failure``: after the first test that fails and is not a known failure of its suite, no further
build or test starts, the tests already running finish, and the tests left are reported as not run. A
row is killed by a failing test, so the verdict of every row is the one that a run of every test would give.
A row whose tests all pass still runs every one of them. The rows share the compiler cache of ``make test``
(``build/ccache``). The runtime library comes from the cache, and because the rows of a model use the same
folder, the location of each assertion names the same source file in every row, so every generated file of the
model that the planted fault leaves unchanged comes from the cache once one row has built it. Verilating the SVD
harness with rows 37, 38 and 51 applied in turn to one copy of ``rtl/`` changed 1, 1 and 7 of its 50 generated
files against the unchanged copy. A build error and a wall-clock time-out are still no kill.

Measured times
~~~~~~~~~~~~~~

``.ci/run`` on a clean clone of the present version, with an empty HOME and no other job on the 8-core build
machine, passed in 38.6 minutes (2,314 s). ``make test`` took 1,265 s of wall-clock time for 7,939 s summed
over its processes, with lint and the gate-level elaboration beside it. In the second step ``make formal`` took
188 s and ``make mutants`` 1,025 s beside the coverage report. The half hour that the requirements aim at is
therefore missed (known issues). Every suite passed apart from the listed known failure, coverage passed at
99.6% of lines and 98.7% of branches with every top-level cover bin hit, all 24 proofs and cover runs passed,
and all 41 planted faults run were killed, with the other 6 settled without a run.

Suites that build the same top level share one instrumented build. Instrumented modules are not inlined,
which makes the top-level build larger than the plain one. Built alone beside one suite
(``top_targets_faults``), the plain build and run took 7 minutes and the instrumented one 13 minutes, or 12
with ``--output-groups 0``, which lets the rotation units of the top level compile in parallel and is
therefore used. The instrumented unit builds cost about the same as the plain ones (``regs``: 58 s against
68 s).

The figures below were measured on the build machine while other jobs (a layout run, a synthesis and other
test runs) kept its load average between 6 and 25, so the wall-clock times are longer than on an idle machine.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - run
     - result
   * - ``make lint``
     - 50 s
   * - ``make elab``
     - 5 s
   * - ``formal/run.py --jobs 1``, every proof one after another
     - 948 s, all 24 proofs and cover runs pass. The longest are dma (254 s), svd_preempt (180 s) and
       dma_filtered_abort (128 s). These are the times of ``formal/run_times.tsv``.
   * - ``scripts/mutants.py run --jobs 2`` (two rows at a time, four slots each), with the first-failure stop
       and the compiler cache, in table order and with a folder for each row, before the rows of a model took
       turns in one folder
     - 2,009 s, 4,803 s of processor time over its processes. Every one of the 38 rows run is killed and the
       other 6 are settled without a run. The longest rows are the three that build the SVD harness (38 at
       594 s, 37 at 556 s and 51 at 459 s).
   * - rows 18, 19 and 20 (``delay_gen``) in that run
     - 241 s, 238 s and 67 s. The third found the model of the first two in the cache.
   * - the same three rows before the change (``scripts/mutants.py run --jobs 1``, one row at a time with eight
       compile jobs)
     - 292 s, 253 s and 225 s
   * - ``scripts/mutants.py run --units fire_sched compound --jobs 2``, the rows of a model taking turns
     - 20 s, all 5 rows killed, and 25 of the 30 compiler calls found in the cache (its runtime library was
       cached by the run above)
   * - ``scripts/mutants.py run --jobs 2`` as ``make mutants`` runs it now, longest first by the times of the
       first run and the rows of a model taking turns, with an empty cache
     - 1,306 s, 3,459 s of processor time over its processes. Every one of the 38 rows run is killed and the
       other 6 are settled without a run. The rows that build a model first are the longest (38 at 520 s, 52
       at 212 s, 18 at 183 s), and the later rows of the same models took 58 s (37), 55 s and 39 s (22, 23),
       and 45 s and 41 s (19, 20). Row 51 of the SVD harness took 449 s. These are the times of
       ``dv/mutant_times.tsv``.
   * - coverage build of ``common_sync`` with an empty cache, then of ``common_fifo``, then of ``common_sync``
       in another build folder (``dv/run.py``, one build at a time)
     - 49 s (48 s of processor time), 8 s (8 s) and 1.6 s (1.4 s). The runtime library of the first build
       serves the second, and the third compiles nothing.

The whole of ``.ci/run`` has not been run in the present order of ``make ci``, so its time is not measured.

Not covered
-----------

The Gram matrix and the Jacobi results are not visible at the top-level ports, so exactness and symmetry of
the Gram store, trace preservation and orthonormality of V are left to the Gram and Jacobi unit tests. Fault
6 (a large group followed by small ones of other contexts) has no top-level test. RestartJobOrder checks the
job order after a restart, but not the lift of the restarted context's virtual time on its own. Because the
least backlogged value is subtracted between jobs, the lift differs from the floor of zero only when the
context that held the least value has left the backlogged set since the last subtraction. The ports show
neither the subtraction nor the cycle in which a context becomes backlogged, so no top-level test isolates
the lift. Sizes beyond one build are not exercised, because the tests take the build configuration as it
stands.

These rules of the specification have no top-level test: the cycle of IRQ_CAUSE and irq relative to their
cause (irq is compared with IRQ_STATUS only where it is sampled), the 256-cycle stream hold limit and a
started frame cut by it, the tile flush bound after a kill (not visible at the ports), the gap bit set on an
image, a second kill of a dead context keeping the first EVENT, the table of requests that meet in one
cycle, REFUSE_CAUSE bits 1 to 6, partial-strobe table writes and DECERR addresses (these three are covered by
the register unit tests), GROUP_WAIT_MAX saturation and counter wrap, and a wake ignored by a program
started with Z = 0. The performance figures are those of the
simulation build and one seed.

Every bin of the top-level cover points is hit by a test of ``make test``, as read from the cover point
files (section Cover points of the top-level tests).

Status
------

Of the 68 model tests (``python -m pytest dv/model/test_model.py``), 67 pass and the phase case at 64 pixels
and N = 32 of test_fixed_chain_phase_at_ordinary_level is an expected failure.
test_small_grid_scene_with_exact_vectors runs the scene of ``svd_filtered`` FilteredSmallGridTest through the integer chain with exact eigenvectors, and
keeps the phase within 0.16 x 2^-8 pi RMS at N = 32 and 0.03 x 2^-8 pi at N = 8. With exact eigenvectors, the
clutter at 3,000 RMS and blood 50 dB below, the integer reconstruction reaches at worst -67.3 dB against the
float64 chain over 20 draws at 64 pixels and N = 8, -67.5 dB at 64 pixels and N = 32, and -67.7 dB at
256 pixels with either N (test_fixed_chain_nrmse_at_ordinary_level).

``.ci/run`` passes on a clean clone of the present version with an empty HOME (section Measured times).
Every suite of ``make test`` passes apart from the listed known failure FilteredSmallGridTest of
``svd_filtered`` (the phase at 64 pixels and N = 32). ``make lint``, ``make elab``, ``make coverage``,
``make formal`` and ``make mutants`` pass.

The slow suites ``top_targets`` (six tests, with FairnessSvdFilteredHeavy and FairnessSvdCutoff) and
``top_isolation_backlog`` pass on the RTL before the store ports were registered (section Measured figures),
and ``jacobi_slow`` passes on the RTL with the registered read word (design chapter on the Jacobi eigensolver).
``top_layout_record`` passed in the run of ``make pnr-top`` on the RTL before Jacobi save and restore (timing
chapter, section Netlist of the reduced top). No other seed was run.

On the RTL with Jacobi save and restore, every test of ``top_preempt`` and of ``svd_preempt`` passes (section
Jacobi save and restore), and so does PreemptFairnessFull of ``top_preempt_slow``. The other slow suites above
have not been run on it.

Of the unit suites of save and restore, ``dma`` passed with the save stream and restore reads (120 test runs
over two seeds, section Formal proofs), and a run of ``jacobi_hold`` measured the cycles of SaveRestoreCycles
that the microarchitecture manual gives (chapter Jacobi eigensolver and SVD store). The plan records no result
of the other tests of ``jacobi_hold``, of ``svd_save`` and ``svd_restore``, or of restore_stream and
restore_cancel of ``svd_gram``.

Three top-level tests stop a filtered job while the last burst of the context's previous job waits for the
write limit (FilteredKillWhilePreviousWaitsForLimit, FilteredGramClearWhilePreviousWaitsForLimit and
FilteredClearWhilePreviousWaitsForLimit). On a copy of the checkout with the fix of the abort in the previous
job's last drain reverted, they pass as well, while the dma unit test test_filtered_abort_after_last_block
fails on both seeds, so no top-level test shows that fault (known issues).

On the RTL of this version, ``dv/run.py top_cutoff`` passes all 17 tests, CutoffRandom and CutoffBesideOthers
with the NRMSE limit inside the accuracy domain of the cutoffs. ``dv/run.py jacobi jacobi_lanes4 --testcase
EigenvalueResolution`` passes. ``dv/run.py svd --testcase PhaseEndStopTest`` passes against the boundary rule of
the SVD engine chapter, section Kill and run clear. The filtered drain tests of ``top`` (FilteredClearWhilePreviousDrains,
FilteredKillWhilePreviousDrains and the three WaitsForLimit tests), FairnessSvdFilteredShort of
``top_targets_faults`` and FairnessSvdFiltered and FairnessSvdFilteredHeavy of ``top_targets`` pass with their
shared kill and setup. On a copy of the checkout whose kill appends one request of the dead context presented
five cycles after it reads dead, FilteredKillWhilePreviousDrains and FilteredKillWhilePreviousWaitsForLimit
each fail on that request alone. The other suites were not run on this version.
