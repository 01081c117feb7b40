Adaptive cutoffs
================

A context can let each SVD job choose its own blood subspace [lo, hi) from the eigenvalue curve and from the
Doppler content of the temporal eigenvectors, instead of using CUTOFF.LO and CUTOFF.HI as they are. The
extension is on for a job when any of the three test enables of CUTOFF_ADAPT is set. LO and HI then become
bounds: lo is chosen in [LO, LO_MAX] and hi in (lo, HI]. The chosen lo and hi drive the projection, the power
image, the reconstruction and the velocity image exactly as fixed cutoffs do, and the job writes a cutoff
record behind its images from which the host can rerun the decision. With every enable clear a job, its image
stream, its image buffer and every register behave exactly as without the extension, except that
CUTOFF_CHOSEN reports LO and HI.

Registers
---------

The settings are configuration registers (cfg in the register tables), so they are written only while the
context is stopped, and a write while the context is running or active is refused with SLVERR and has no
effect. A running job therefore never changes mode. Offsets and reset values are given in the register
tables. Every level is an unsigned integer.

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - register
     - field
     - meaning
   * - CUTOFF_ADAPT
     - DEPTH [0], DOPPLER [1], FLOOR [2]
     - enables of the clutter depth, Doppler and noise floor tests
   * - CUTOFF_ADAPT
     - LO_MAX [24:16]
     - largest lo that the clutter tests can choose
   * - CUTOFF_CURVE
     - CLUTTER_DEPTH [11:0]
     - depth below code(lambda_0) that ends the clutter, in log2 code units
   * - CUTOFF_CURVE
     - FLOOR_DEPTH [27:16]
     - deepest floor below code(lambda_0), in log2 code units
   * - CUTOFF_LEVELS
     - NOISE_MARGIN [11:0]
     - margin above the floor, in log2 code units
   * - CUTOFF_LEVELS
     - DOPPLER_THRESHOLD [31:16]
     - phase magnitude with pi at 2^15
   * - CUTOFF_CHOSEN (ro)
     - LO [8:0], HI [24:16]
     - lo and hi of the context's last completed job
   * - RECORDS_SKIPPED (ro)
     - [31:0]
     - cutoff records skipped for lack of buffer space
   * - IRQ_CAUSE, IRQ_ENABLE
     - RECORD_SKIPPED [11]
     - record-skipped cause and its enable

Run set is refused, with REFUSE_CAUSE.CUTOFF, when any of the following holds. Note that the first condition
is the rule without the extension, so a context with every enable clear is refused exactly as before, whatever
LO_MAX and the levels hold.

* LO < HI <= ENSEMBLE.FRAMES does not hold.
* A test is enabled and LO <= LO_MAX < HI does not hold.
* FLOOR is enabled and FLOOR_DEPTH is above 320.

CUTOFF_CHOSEN is written when a job of the context completes, in the cycle of its JOBS_DONE count, with the
lo and hi that the job used. A job with every enable clear writes LO and HI. An aborted or abandoned job
leaves it unchanged, and so does COUNTER_CLEAR, which clears RECORDS_SKIPPED with the other counters of the
context.

Log2 code
---------

The curve tests compare eigenvalues through a 12-bit log2 code taken from the FP32 bits alone. For an
eigenvalue x with sign bit 0 and exponent field e of at least 1, code(x) = x[30:19], which is the exponent
field followed by the top four mantissa bits. By Mitchell's approximation this is 16 (log2 x + 127),
truncated, so one code unit is 1/16 octave (0.19 dB of power). Every other value, that is zero, a subnormal
value or any value with sign bit 1 (negative zero included), gives code 0, the smallest code. The rule looks
at the bits alone, so a positive infinity gives 4080, a NaN with sign bit 0 gives its bits 30 to 19, and a
negative infinity or NaN gives 0.

Eigenvalues are taken in rank order, rank 0 the largest, exactly as the power image ranks them (section Image
stream of the SVD engine chapter). lambda_k is the eigenvalue of rank k, and N = ENSEMBLE.FRAMES.

Doppler content
---------------

For every candidate rank k in [LO, LO_MAX] the lag-one product of its eigenvector is accumulated exactly:

.. code-block:: text

   r_k = sum over t from 0 to N-2 of v_k[t+1] * conj(v_k[t])

v_k[t] is the eigenvector entry of frame t and rank k in the 16-bit form V16 of the reconstruction (section
Reconstruction of the Filtered ensemble and velocity chapter), so r_k is an exact integer whose LSB is
2^-30. phase_k is taken from r_k as the velocity phase is taken from R[p] (section Lag-one velocity of that
chapter): a signed 16-bit value with pi at 2^15, within 2 LSB of round(atan2(Im r_k, Re r_k) * 2^15 / pi)
modulo 2^16, and exactly 0 when r_k = 0. Ranks outside [LO, LO_MAX] have phase_k = 0.

A column's unit phase factor cancels in r_k, so phase_k does not depend on the eigensolver's choice of it. The
direction of flow that gives a positive phase_k depends on the conjugation in the Gram matrix, so the test
uses the magnitude abs(phase_k), which runs from 0 to 32768 and is held in 17 bits. A phase of -32768 (a vector
alternating in sign, blood at the aliasing velocity) has magnitude 32768.

Tests and decision
------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - test
     - rank k passes when
   * - clutter depth (DEPTH)
     - code(lambda_0) - code(lambda_k) >= CLUTTER_DEPTH
   * - Doppler (DOPPLER)
     - \|phase_k\| >= DOPPLER_THRESHOLD
   * - noise floor (FLOOR)
     - code(lambda_k) <= floor + NOISE_MARGIN, with floor = max(code(lambda_{N-1}), code(lambda_0) -
       FLOOR_DEPTH)

All differences and sums are taken as signed integers wide enough not to wrap, so a negative second term of
the floor loses to the first.

lo is the first rank k in [LO, LO_MAX] that passes every enabled clutter test (depth and Doppler). It is
LO_MAX if no rank passes, and LO when neither clutter test is enabled. hi is the first rank k in [lo + 1,
HI - 1] that passes the noise floor test when FLOOR is set. It is HI when no rank passes or FLOOR is clear.
Since LO_MAX < HI, lo < hi always holds.

Eigenvalue resolution
---------------------

The eigensolver resolves eigenvalues down to 2^-20 of lambda_0, which is 320 code units below code(lambda_0),
and FLOOR_DEPTH is limited to that depth. Below 2^-20 lambda_0 the eigenvalues are not resolved. They scatter
around zero and can be negative, and such eigenvalues map to code 0. lambda_{N-1} alone would then put the
floor at code 0, so that only unresolved ranks could pass the noise floor test and hi would fall among them
or to HI. The second term of the floor keeps it within the resolved part of the curve.

This resolution is the one for which the noise floor test is specified on a converged job. It is not
implied by the eigenvalue bound of section Accuracy of the Eigensolver numerics chapter, which is a worst case
that adds the error of every rotation in the same direction (about 2^-10 ||G||_2 at 10 sweeps and N' = 200).
hi is therefore predicted from the scene only when the noise eigenvalues lie above 2^-20 lambda_0 (about
30 dB between clutter and blood, with the noise 10 dB below the blood). At a larger clutter-to-blood ratio
only lo is predicted from the scene, and hi is checked against the record.

Phase accuracy
--------------

On a scene with distinct eigenvalues the record's phases are bounded against the phases of the float64
eigenvectors of the same Gram matrix, taken with the same rank order. The bound follows from the accuracy of
section Accuracy of the Eigensolver numerics chapter, with u = 2^-24, S the sweeps used, N' the padded size,
E the eigenvalue bound and R = 16 S N' u ||G||_2 + N' JACOBI_OFFDIAG the residual bound of that section.

For rank k let g_k be the distance from the float64 eigenvalue lambda_k to the nearest other float64
eigenvalue, less 2E. When g_k > 0, the returned column lies within e_k = sqrt(2 N') R / g_k + 8 S N' u of
the float64 unit eigenvector times some unit phase factor, in 2-norm (the residual over the gap bounds the
sine of their angle, and the norm of the returned column is within 8 S N' u of one). The 16-bit conversion
moves each entry by at most 2^-15 in each part, so the converted column lies within
d_k = e_k + sqrt(2N) 2^-15 of it. The lag-one product of two vectors w and w' differs by at most
||w - w'|| (||w|| + ||w'||), so with rho_k the lag-one product of the float64 eigenvector,

.. code-block:: text

   |r_k / 2^30 - rho_k| <= D_k = d_k (2 + d_k)
   |phase_k - round(arg(rho_k) * 2^15 / pi)| <= 2 + (2^15 / pi) asin(D_k / |rho_k|)   modulo 2^16

The bound holds for every rank k in [LO, LO_MAX] with g_k > 0 and D_k < abs(rho_k). Other ranks, including
ranks with equal or nearly equal eigenvalues, have no predicted phase. Their eigenvectors are fixed only up
to the span they share, so their phases, and a decision that rests on them, can differ from float64 and still
be correct. The bound is useful for ranks whose gap is a sizable fraction of ||G||_2. For the weak ranks of a
full-size scene it exceeds pi, and their phases are checked only through the decision rerun on the record.

Power image accuracy
--------------------

The power image of a job at its recorded lo and hi is within an NRMSE of -50 dB of the float64 power image at
the same cutoffs (eigenvectors of the same Gram matrix, taken in the same rank order) when the selection is
clear of its neighbouring ranks. The condition is stated on the float64 eigenvalues, for a job that stops by
its tolerance, with the relative gaps g_lo = (lambda_{lo-1} - lambda_lo) / lambda_0 at lo > 0 and g_hi =
(lambda_{hi-1} - lambda_hi) / lambda_0 at hi < N.

.. code-block:: text

   g_lo >= g_min                when lo > 0
   g_hi >= g_min                when hi < N
   lambda_lo / lambda_0 >= g_min
   g_min = 2^-19 + (2 + 2 sqrt(2)) 10^2.5 (2^-24 + JACOBI_THRESHOLD x trace / lambda_0)

With JACOBI_THRESHOLD at zero, g_min is 9.29e-5, or 97 times the eigenvalue resolution. The third line
follows from the second when hi < N, and it matters only for selections that end at N. A selection outside
the condition has no stated image accuracy.

The condition is derived as follows.

* The returned eigenvalues lie within delta = 2^-20 lambda_0 of float64 (section Eigenvalue resolution). Two
  ranks closer than 2 delta can be returned in either order and mixed by any rotation, so a boundary is
  determined only where its gap exceeds 2 delta, and the gap less 2 delta is used below, as in section Phase
  accuracy.
* The residual bound of section Accuracy of the Eigensolver numerics chapter adds the rounding of every
  rotation in the same direction and is larger than the gaps of blood ranks. A returned column is coupled to
  its neighbouring rank by one off-diagonal element of the final matrix. The last sweep of a job that stops
  by its tolerance rotates every pair above JACOBI_THRESHOLD x trace, which sets the element to zero up to
  the FP32 rounding of entries of at most lambda_0, and the later rotations of that sweep bring it back only
  at second order in JACOBI_OFFDIAG. The residual that couples two ranks is therefore taken as rho = 2^-24
  lambda_0 + JACOBI_THRESHOLD x trace. Like the resolution, it is a figure for a converged job and not a
  worst case.
* By the Davis-Kahan theorem the sine of the angle between a returned boundary column and its float64
  eigenvector is at most rho over the gap less 2 delta.
* A selected column turned by an angle theta toward a rank of eigenvalue lambda' moves the power of a pixel
  by about 2 theta abs(a) abs(b), where a and b are the pixel's projections on the two ranks, so the image
  moves by about 2 theta sqrt(lambda' / lambda_lo) of its own size. At hi the neighbour is the weaker rank,
  which gives 2 theta. At lo, with the gap less 2 delta at least (g_min - 2^-19) lambda_0 and lambda_lo
  at least g_min lambda_0, sqrt(lambda_{lo-1} / lambda_lo) over the gap less 2 delta is at most sqrt(2) over
  (g_min - 2^-19) lambda_0, which gives 2 sqrt(2) theta at that gap. Both together stay within 10^-2.5 (-50 dB) when (g_min - 2^-19)
  lambda_0 is at least (2 + 2 sqrt(2)) 10^2.5 rho.

The rounding of the columns, to FP32 in the solver and to 24 bits in the projection, moves each entry by
about 1.5 x 2^-23 and the image by at most about 3 x 2^-23 sqrt(2N lambda_0 / lambda_lo), which is -61.5 dB at
N = 256 and lambda_lo = g_min lambda_0.

Cutoff record
-------------

A job with the extension on writes a record into its image buffer behind the power image and, with
FILTER.VELOCITY set, behind the velocity image as well. The record starts at record_offset = frame_bytes +
velocity_bytes (velocity_bytes counted only with FILTER.VELOCITY set) and takes record_bytes = 256 *
ceil((64 + 8N) / 256) bytes. It is made of little-endian 32-bit words.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - byte offset
     - content
   * - 0
     - lo
   * - 4
     - hi
   * - 8
     - N
   * - 12 to 63
     - zero
   * - 64 + 8k, for k = 0 to N-1
     - lambda_k, FP32 as the solver left it
   * - 68 + 8k, for k = 0 to N-1
     - phase_k, sign-extended to 32 bits
   * - 64 + 8N to record_bytes - 1
     - zero

The record is written from arrays that the cutoff unit fills during its own pass and scan, so its
eigenvalues are those the decision used even when the coefficient store of the filtered ensemble reuses the
Gram store. The host can rerun the decision on the record with the job's settings and must find the recorded
lo and hi.

On the image stream the record follows every power and velocity beat of the image as record_bytes / 64
beats with ``record`` set, byte b of the record in bits 8(b mod 64)+7:8(b mod 64) of beat floor(b / 64).
``last`` is set on the final record beat and on no other beat of the image. ``image_start_record`` is set
with ``image_start_valid`` when the image carries a record, and ``image_start_record_beats`` gives its beat
count (at most 36 at N = 256).

Image buffer with a record
--------------------------

The DMA engine places the record from the image start alone, at record_offset and over 64 bytes per beat
announced in ``image_start_record_beats``. The buffer decides the outcome.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - buffer size (req_count)
     - outcome
   * - at least record_offset + record_bytes
     - the images and the record are written. res_count = req_count - record_offset - record_bytes.
   * - less than that, and at least frame_bytes + velocity_bytes
     - the images and their status are written as without the record. Status bit 28 (record skipped) is
       set, the skip is counted in RECORDS_SKIPPED and raises the record-skipped cause. res_count is as
       without the record.
   * - less than that, and at least frame_bytes, with FILTER.VELOCITY set
     - the power image and its status are written. Status bits 27 (velocity skipped) and 28 (record
       skipped) are both set and both skips are counted. res_count = req_count - frame_bytes.
   * - less than frame_bytes
     - the image is dropped as without the extension, and the velocity image and record with it. Bit 28 is
       not set and no record skip is counted.

A record skip is counted, and its cause raised, when the write response of the image's status arrives,
together with IMAGES_WRITTEN (and with VELOCITIES_SKIPPED when the velocity image is skipped as well). A
buffer that does not take the record takes its beats at full rate and discards them. An image without a
record is placed exactly as without the extension. Status bit 28 is zero in every status word of an image
without a record and in every status word of the ring and filtered programs.

Job timing
----------

With the extension on, a job runs Gram accumulation, conversion and the Jacobi sweeps, ranking, the Doppler
pass, the scan and the selection, and then the projection phase. The tile reads of the first projection
tile overlap the pass, the scan and the selection. The image and, with FILTER.ENSEMBLE set, the filtered
ensemble are announced in the first cycle of the projection phase, after the selection.

The pass reads the vectors of two ranks per cycle, frames 0 to N-1 in order for each pair of ranks. The scan
then takes one eigenvalue per cycle in rank order, and the column selection at the chosen cutoffs takes one
column per cycle, in the same column order as at fixed cutoffs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - phase
     - cycles
   * - Doppler pass
     - ceil((LO_MAX - LO + 1) / 2) * N + 35, starting in the cycle after ranking ends
   * - scan and selection
     - 2N + 14, starting in the cycle after the pass and ending before the first cycle of the projection
       phase

Both figures are exact. At N = 200 and LO_MAX - LO = 50 the pass, scan and selection take 5,649 cycles,
under 0.1% of a full-size job. The record adds record_bytes / 64 image beats at the end of the image, one
beat in 11 cycles or faster while the image stream takes them. The cycles of the pass, the scan, the
selection and the record beats are charged to the context's virtual time and counted in SVD_CYCLES like the
rest of the job.

Kill, run clear and reset
-------------------------

A kill of the context aborts the job at once in the pass, the scan and the selection. A run clear that
arrives in the pass abandons the job at the end of the pass, and one that arrives in the scan or the
selection abandons it at the end of the selection (section Kill and run clear of the SVD engine chapter).
Neither the image nor the filtered ensemble has been announced then, so a job stopped in these phases
writes no image, no filtered block and no record, pulses no abort and leaves CUTOFF_CHOSEN unchanged.
JACOBI_RESULT and JACOBI_OFFDIAG have already been written. Its cycles are charged like those of any stopped
job.

Once the image is announced, the job is stopped as without the extension. The record beats belong to the
image, so a kill during them aborts the image with ``image_abort_valid``, and no status and no record skip
are written for it. A run clear that arrives after the last tile, and its reconstruction when there is one,
has ended lets the job complete with its record.

Reset stops the job in progress in whatever phase, the pass and the scan included, and returns the cutoff
registers, CUTOFF_CHOSEN and RECORDS_SKIPPED to their reset values.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - case
     - outcome
   * - kill and run clear of the context in the same cycle, during the pass, the scan or the selection
     - the kill aborts the job at once
   * - record skip and velocity skip on one image
     - status bits 27 and 28 are both set, and VELOCITIES_SKIPPED, RECORDS_SKIPPED, IMAGES_WRITTEN and both
       causes are updated in the same cycle
   * - RECORDS_SKIPPED increment and COUNTER_CLEAR, or the record-skipped cause and its clear in IRQ_CAUSE
     - as for every counter and cause (section Simultaneous requests of the Context control and interrupts
       chapter)
   * - jobs of two contexts
     - the engine runs one job at a time and jobs are never preempted, so the pass, the scan and the record
       of one job never meet those of another
