Beamforming and compounding
===========================

Every pixel is the sum over 128 lanes of an interpolated, weighted and rotated channel sample. The sums of one
compound group are accumulated over its angles with saturation and written to memory as one frame of 16+16-bit
pixels. All arithmetic below is integer and exact, and the reference model follows it bit for bit. Shifts
written ``>>>`` are arithmetic and round toward minus infinity.

Lane arithmetic
---------------

A lane receives its sample index n, fraction f (4 bits), phase ph (10 bits, turns/1024), weight W (unsigned
16 bits) and valid bit from the delay and apodization generator. Samples s[n] and s[n+1] are 16+16-bit signed
IQ pairs.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - quantity
     - definition
     - format
   * - interpolated sample v
     - s[n] * (16 - f) + s[n+1] * f, per component
     - 20-bit signed
   * - sine table
     - SIN[k] = round(32767 * sin(2 pi k / 1024)), COS[k] = SIN[(k + 256) mod 1024]
     - 16-bit signed
   * - weighted phasor
     - wc = (W * COS[ph]) >>> 16, ws = (W * SIN[ph]) >>> 16
     - 16-bit signed
   * - rotated sample
     - re = (vi * wc - vq * ws) >>> 15, im = (vi * ws + vq * wc) >>> 15
     - 21-bit signed
   * - pixel sum
     - exact sum of re and of im over the 128 lanes
     - 28-bit signed per component

A lane whose valid bit is clear adds exactly zero, whatever its samples, weight and phase. The rotation
multiplies by exp(+j ph), so a carrier of phase -ph in the data is brought to baseband.

Compounding
-----------

Each context has its own SUM_SHIFT (0 to 7) and OUT_SHIFT (0 to 15) in its DEMOD register. For a pixel p with
sum t_a at angle a of a group with angles 0 to A-1:

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - quantity
     - definition
     - format
   * - scaled sum
     - b_a = sat24(t_a >>> SUM_SHIFT)
     - 24-bit signed
   * - accumulator
     - acc_0 = b_0, acc_a = sat24(acc_(a-1) + b_a)
     - 24-bit signed
   * - output pixel
     - sat16(acc_(A-1) >>> OUT_SHIFT)
     - 16-bit signed

sat24 and sat16 clamp to the signed range of 24 and 16 bits. Each component (I and Q) is handled on its own.
A one-angle group gives sat16(b_0 >>> OUT_SHIFT).

Frame layout
------------

A frame holds the grid's P pixels in walk order. Pixel p occupies the 32-bit little-endian word at byte 4p,
with I in bits 15:0 and Q in bits 31:16. The frame is padded with zero pixels to a multiple of 64 pixels
(256 bytes), so it is 4 * ceil(P / 64) beats of 512 bits. On the beat stream to the DMA engine, pixel p is at
bits 32 * (p mod 16) + 31 to 32 * (p mod 16) of beat floor(p / 16). The last beat of a frame, which is a pad
beat when P is not a multiple of 64, carries last.

Groups and dropped frames
-------------------------

A group opens with the first token of its first angle and closes with the last token of its last angle, also
when these tokens are empty. A group that contains an empty or broken token produces no frame and no beat. Its
reserved ring frame is returned to the scheduler as one ring release of count 1 for the group's context, in
the cycle after the group closes. Frames leave in the order in which their groups closed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - group
     - result
   * - every token full and not broken
     - one frame of 4 * ceil(P / 64) beats, last on the final beat
   * - any token empty or broken
     - no beat, one ring release {ctx, 1}
