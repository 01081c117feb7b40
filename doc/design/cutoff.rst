Adaptive cutoff unit
====================

The adaptive cutoff unit (ysr_pd_cutoff) chooses the blood subspace [lo, hi) of a job from the ranked eigenvalues and the Doppler content of the candidate eigenvectors, and later streams the job's cutoff record. ysr_pd starts it after ranking. The unit first runs the Doppler pass, which reads the V columns of the ranks LO to LO_MAX and turns the lag-one sum of each into a phase. It then runs the scan, which copies the eigenvalues into an array of its own and applies the three tests of the specification in the same stream. The chosen lo and hi are presented with ``done``, and the record leaves on request from the two arrays, so it does not depend on the Gram store after ranking.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ysr_pd_cutoff
     - pass and scan sequencing, eigenvalue and phase arrays, floor, tests and first matches, record beats
   * - ysr_pd_cutoff_lag
     - previous-frame entries, lag-one products and accumulators of two ranks, fold into the CORDIC
   * - ysr_cordic
     - shared with the velocity unit, 40-bit input, one phase per cycle

Ports
-----

Widths come from ysr_pkg and ysr_svd_pkg. The unit has no type parameters, so it elaborates alone as a simulation top with the default configuration.

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - port
     - dir
     - use
   * - ``cancel``
     - in
     - back to idle in the same cycle, with no ``done`` and no further request or beat
   * - ``start``
     - in
     - one-cycle pulse, accepted when idle or after ``done``; ``frames``, ``lo_bound``, ``hi_bound`` and ``adapt`` are held until ``done``
   * - ``frames``, ``lo_bound``, ``hi_bound``
     - in
     - N, LO and HI of the job
   * - ``adapt``
     - in
     - ``adapt_cfg_t``: the three test enables, LO_MAX and the four levels
   * - ``v_req_valid``, ``v_req_rank[2]``, ``v_req_frame``
     - out
     - one V read of two ranks at one frame per cycle
   * - ``v_rsp_valid``, ``v_rsp[2]``
     - in
     - the two 16-bit entries (``iq16_t``), in request order at a fixed latency
   * - ``eig_req_valid``, ``eig_req_rank``
     - out
     - one eigenvalue read by rank per cycle: ranks 0 and N - 1 in the first two cycles of the pass, then ranks 0 to N - 1 in the scan
   * - ``eig_rsp_valid``, ``eig_rsp``
     - in
     - the FP32 eigenvalue, in request order at a fixed latency
   * - ``pass_done``
     - out
     - one cycle after the last phase is written
   * - ``done``
     - out
     - one cycle at the end of the scan; ``lo`` and ``hi`` are valid from this cycle to the next ``start``
   * - ``lo``, ``hi``
     - out
     - the chosen cutoffs
   * - ``record_start``
     - in
     - one-cycle pulse in the ``done`` cycle or later, before the next ``start``
   * - ``record_valid``, ``record_ready``, ``record_data``, ``record_last``
     - out, in, out, out
     - record beats of 512 bits, ``last`` on the final beat; a beat is held until taken

Doppler pass
------------

The pass walks the rank pairs (LO, LO + 1), (LO + 2, LO + 3) and so on while the first rank of the pair is at most LO_MAX, and requests frames 0 to N - 1 of each pair, one request per cycle with no gap between pairs. The pass therefore issues ceil((LO_MAX - LO + 1) / 2) x N requests. The second rank of the last pair can lie above LO_MAX. It is still requested with its own number when it is below N, and otherwise as a copy of the first rank, so no request names a rank at or above N. Its phase is not written.

Responses are counted in arrival order, which gives each its pair and frame without a tag on the port. ysr_pd_cutoff_lag keeps the previous entry of both ranks and processes one response per cycle:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - 1
     - current and previous entry of both ranks registered
   * - 2
     - four 16x16 products of v[t+1] conj(v[t]) per rank
   * - 3
     - real part ac + bd and imaginary part bc - ad, each as a 17-bit low slice and a 17-bit high slice
   * - 4
     - accumulate, or clear on frame 0
   * - fold
     - on the pair's last frame both sums are resolved to 40 bits and registered, and the CORDIC takes the first rank, then the second in the next cycle

Each accumulator component is a 16-bit low half, a 24-bit high half and a 2-bit pending carry, as in the velocity unit, and no add is wider than 25 bits. Every term is below 2^31 in magnitude, so the sum of at most 255 terms is below 2^39 and the 40-bit sum is exact. Frame 0 clears the accumulators instead of adding, so a pair needs no clearing and N = 1 gives r = 0, which the CORDIC turns into phase 0. The last frames of two pairs are at least two cycles apart for N >= 2, and the fold register is free again after one cycle. An assertion checks that two folds never overlap.

The CORDIC is the velocity unit's ysr_cordic at an input width of 40 bits, with a latency of 20 cycles. Its output is written into the phase array at the rank's address. Ranks above LO_MAX are not written, and the scan and the record read a phase only for ranks in [LO, LO_MAX] and take 0 elsewhere, so the array needs no clearing between jobs.

Scan
----

The floor needs code(lambda_0) and code(lambda_{N-1}), and the last of them would arrive only at the end of a scan in rank order. The unit therefore reads these two eigenvalues in the first two cycles of the Doppler pass, while the eigenvalue port is otherwise idle, and registers the floor, max(code(lambda_{N-1}), code(lambda_0) - FLOOR_DEPTH) with the second term signed, and the limit floor + NOISE_MARGIN over the next three cycles. The pass does not end before both reads have returned. An empty pass, with LO above LO_MAX, is possible only with every test disabled, and then ends when they have.

The scan requests the eigenvalues of ranks 0 to N - 1, one per cycle, and numbers the responses in arrival order. Each response is registered, written into the eigenvalue array at its rank in the next cycle, and passed on with the phase of the same rank, which is read from the phase array in the cycle of the response. The tests are decided in a pipeline with no search over an array:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - response
     - eigenvalue registered, phase array read at the rank
   * - 1
     - eigenvalue and phase registered, eigenvalue written into the array
   * - 2
     - code(lambda_k) from bits 30 to 19 (0 for a negative, zero or subnormal value), the 17-bit phase magnitude (0 outside [LO, LO_MAX]), rank windows
   * - 3
     - clutter depth, Doppler and noise floor tests, the enabled clutter tests combined
   * - 4
     - first matches

At ``start``, lo is preset to LO_MAX when a clutter test is enabled and to LO otherwise, and hi to HI. Stage 4 replaces lo with the first rank in [LO, LO_MAX] that passes every enabled clutter test. It replaces hi with the first rank below HI that passes the noise floor test, when FLOOR is enabled and lo is already decided, that is when lo was matched at an earlier rank or the rank lies above LO_MAX. Because the ranks arrive in order, a match for hi is always above lo, and the presets give the results for no match. With neither clutter test enabled, rank LO passes at once, which gives lo = LO.

Cutoff record
-------------

After ``record_start`` the unit sends the record as record_bytes / 64 beats, where record_bytes = 256 x ceil((64 + 8N) / 256). Beat 0 is the header (word 0 lo, word 1 hi, word 2 N, the rest zero). Beat b from 1 carries ranks 8(b - 1) to 8(b - 1) + 7, each as the FP32 eigenvalue in the low word and the phase sign-extended to 32 bits in the high word of its 64-bit entry. Ranks at or above N and the beats after the last rank are zero. A data beat is filled by eight reads of both arrays into the output register, and is shown when complete. ``record_valid`` falls in the cycle of a cancel, and the unit returns to idle after the beat with ``record_last`` is taken.

Arrays
------

.. list-table::
   :header-rows: 1

   * - array
     - organization
     - implementation at full size
   * - eigenvalues
     - 256 x 32, single port, written by the scan, read by the record
     - ysr_ram_sp, one fakeram7_256x32 macro
   * - phases
     - 256 x 16, single port, written by the CORDIC, read by the scan and the record
     - ysr_ram_sp, flip-flops (4,096 bits)

The depth is ``Cfg.max_frames``. No array is read and written in the same cycle, because the pass, the scan and the record follow each other and the scan only writes the eigenvalue array and only reads the phase array.

Cycle counts
------------

The figures are in cycles of the clock, for record_ready held high. Lv is the latency of a V read and Le that of an eigenvalue read, from the request cycle to the response cycle, both set by ysr_pd. The cycle of ``start`` is cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - event
     - cycle
   * - first V request
     - 1
   * - ``pass_done``
     - ceil((LO_MAX - LO + 1) / 2) x N + Lv + 27, which is 27 cycles after the last V response, and Le + 4 for an empty pass
   * - reads of lambda_0 and lambda_{N-1}
     - 1 and 2
   * - first scan request
     - ``pass_done`` + 1
   * - ``done``
     - ``pass_done`` + N + Le + 5
   * - first record beat offered
     - ``record_start`` + 2
   * - header and zero beats
     - 2 cycles each
   * - data beats
     - 11 cycles each, ceil(N / 8) of them

For N = 200, LO = 3 and LO_MAX = 53 the pass takes 26 x 200 + Lv + 27 cycles and the scan 200 + Le + 5, 5,432 + Lv + Le cycles in all. The record of N = 256 (36 beats) takes 360 cycles. The stream hold limit of the DMA counts only beats that are offered and refused, so the gaps between record beats do not count against it.

The unit takes V responses only during the pass and eigenvalue responses only during the pass and the scan, so responses that arrive after a cancel are dropped while it is idle. ysr_pd must not start a new job while responses of a cancelled one are in flight, which holds because every job ranks its eigenvalues first.

Timing
------

``make synth TOP=ysr_pd_cutoff LIST=rtl/svd.f`` synthesizes the unit alone at full size with a copy of the top-level constraints (syn/ysr_pd_cutoff.sdc). The estimate meets 600 MHz with 31 ps to spare in 26,095 cells, of which 7,120 are registers and one is the eigenvalue macro, in 4,196.2 square micrometres. The latest path is a 16x16 product of stage 2 of the Doppler pass (``s1_before`` to ``s2_ac``). Synthesis trades spare time for area, and its guess without wire loads gives some 390 ps to spare for a build for speed, so the small margin does not point to a long path.
