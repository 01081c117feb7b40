Eigensolver numerics
====================

The eigensolver receives the exact Gram matrix of an ensemble of N frames, converts it to FP32 and diagonalizes it with a two-sided complex Hermitian Jacobi method. It leaves the eigenvalues on the diagonal of A and the eigenvectors in the columns of V, where V[t][k] is component t of eigenvector k. The eigenvalues are not sorted. The power Doppler unit ranks them.

FP32 arithmetic
---------------

Every floating-point result in the eigensolver is an IEEE 754 single-precision value computed by the cells listed in the Jacobi design section.

* Addition, subtraction and multiplication are correctly rounded to nearest even.
* A subnormal operand is read as a zero of the same sign.
* A result whose exponent before rounding lies below the normal range is flushed to zero of the same sign.
* A result above the largest finite value is infinity.
* A NaN operand, infinity minus infinity and zero times infinity give 0x7FC00000.
* The reciprocal and the reciprocal square root are within 2 ulp of the exact value. Note that they are not correctly rounded.

Conversion
----------

A job starts from the Gram store holding G[i][j] for j >= i as 48-bit signed real and imaginary parts. Each part is converted to FP32 with rounding to nearest even. The imaginary part of a diagonal entry is set to zero. When N is odd, the matrix is padded to N + 1 with a zero row and column, and the padded index never takes part in a rotation because its off-diagonal elements are zero.

The trace used by the threshold and the tolerance is the exact integer sum of G[i][i] for i < N, converted once to FP32 with rounding to nearest even. It is not recomputed during the job.

Rotation
--------

A pair (p, q) with d = a_qq - a_pp and r = |a_pq| receives the unitary rotation

.. code-block:: text

   U = [ c            s e^(i phi) ]      t = sign(d) 2r / (|d| + sqrt(d^2 + 4r^2)),  sign(0) = +1
       [ -s e^(-i phi)  c         ]      c = 1 / sqrt(1 + t^2),  s = t c,  e^(i phi) = a_pq / r

and A becomes U^H A U on the pair's rows and columns, so a_pp becomes a_pp - t r, a_qq becomes a_qq + t r and a_pq becomes zero. V becomes V U. When a_pp equals a_qq exactly, c and s are both the FP32 value of 1/sqrt(2) (0x3F3504F3) and the shifts are exactly r, an exact 45-degree rotation. After each rotation the two indices exchange places, which is part of the ordering described in the Jacobi design section.

Threshold and tolerance
-----------------------

Both are FP32 values from the context registers, applied relative to the trace.

.. list-table::
   :header-rows: 1

   * - setting
     - rule
   * - JACOBI_THRESHOLD
     - A pair is skipped when r is zero or r < threshold x trace. A skipped pair keeps a_pp, a_qq and a_pq unchanged and does not rotate V, and it is counted as a skip.
   * - JACOBI_TOLERANCE
     - After each sweep the solver stops when the largest r seen in that sweep (taken before each rotation) is zero or below tolerance x trace.
   * - JACOBI_SWEEPS
     - The solver also stops when the number of sweeps reaches this limit. A limit of 0 acts as 1.

The products threshold x trace and tolerance x trace are rounded once to FP32, and r is compared with them as an FP32 value. A threshold of zero skips only pairs whose off-diagonal element is exactly zero. Note that a threshold above the tolerance can leave pairs above the tolerance unrotated, so the job then runs to the sweep limit.

Results
-------

.. list-table::
   :header-rows: 1

   * - register
     - content
   * - JACOBI_RESULT [4:0]
     - sweeps used by the last job, 1 to the sweep limit
   * - JACOBI_OFFDIAG
     - FP32 largest r of the last sweep of the last job

Both registers are written when the eigensolver of a job finishes. A job stopped by a kill or by clearing run before that point gives no result, so both registers keep the values of the job before. A job stopped later, in the phases of the adaptive cutoffs or during projection and power, has already written its result.

Accuracy
--------

With u = 2^-24, S sweeps and padded size N', the solver keeps the following bounds, which the eigensolver testbench checks against numpy.linalg.svd and scipy.linalg.eigh in float64.

.. list-table::
   :header-rows: 1

   * - quantity
     - bound
   * - max |V^H V - I|
     - 8 S N' u
   * - |sum of the returned eigenvalues - trace|
     - 8 S N' u x trace
   * - every eigenvalue, against float64 (both sorted)
     - 8 S N' u x ||G||_2 + N' x JACOBI_OFFDIAG
   * - max |G V - V diag(lambda)|
     - 16 S N' u x ||G||_2 + N' x JACOBI_OFFDIAG

The error of a small eigenvalue is bounded relative to the largest one. On an ensemble with 50 dB between clutter and blood, the blood eigenvalues carry a relative error near 1%, which the power Doppler unit must tolerate.
