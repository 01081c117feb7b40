Delay and apodization generator
===============================

ysr_delay_gen issues one pixel per cycle to the RF store and the beamforming datapath. A walk sequencer turns
tokens into walk steps, a common pipeline carries each step and its tag, and 128 lane units compute the
per-lane delay, validity, phase and weight. A shared reciprocal unit supplies the gain of the pixel's row, and a
loader fills the parameter bank of the next compound group while the current one is walked. The numeric rules
and the port timing are given in the interface chapter on the delay and apodization generator.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - module
     - contents
   * - ysr_delay_gen
     - common pipeline, bank selection, output stage, slot release
   * - ysr_delay_walk
     - token intake, walk counters, running geometry, parity and stall control, load requests
   * - ysr_delay_load
     - parameter banks (configuration, window, angles), table reads, start values for every lane
   * - ysr_isqrt
     - pipelined square root rounded half up, with the residue S - R^2
   * - ysr_recip
     - pipelined gain floor(2^20 FNUM / z) by table seed, two Newton steps and a final correction
   * - ysr_delay_lane
     - receive distance recurrence, delay, validity, phase, window index and weight of one lane
   * - ysr_delay_pkg
     - internal widths, bank and walk step types

Receive distance recurrence
---------------------------

Each lane keeps, for every one of the eight interleaved columns, the rounded distance R and the residue
e = S - R^2. R is the rounded root of S exactly when -R < e <= R. A step adds the exact change of S and then
searches the new R. Down a column the change is 2 z DZ + DZ^2, common to all lanes and stepped in the sequencer.
From row 0 of column i - 8 to row 0 of column i it is 2 u DELTA + DELTA^2 with DELTA = 8 DX and
u = x_(i-8) - xe_c. The sequencer steps the common part 16 DX (X0 - EX0 + (i-8) DX) + 64 DX^2 and each lane
subtracts its constant 16 DX PITCH c. A step down a column raises R by 0 to DZ, a lateral step changes it by at
most DELTA = 248, so the search covers 512 candidates from a base below the old R.

For R >= 256 the base is R - 256, and S - base^2 = e + dS + 512 (R - 128) needs no multiply. Below 256 the base
is 0 and the lane squares the low 8 bits of R. The search keeps r = S - x^2 + x - 1 for the candidate x, which
stays non-negative exactly while x is at most the rounded root. It decides one bit (256), then four radix-4
digits, each with three trial subtractions r - m 2^b (2x + m 2^b - 1) for m = 1, 2, 3. The residue of the
result is r - x + 1.

The row-0 values of each column are kept in eight side registers per lane and feed the lateral step of the next
column group. A grid of one row has no depth steps, so its lateral steps take the value straight from the loop.
The first column group of every firing starts from start values that the loader computes when the group's
parameters are loaded: R and e of row 0 of columns 0 to 7 for every lane. Sixteen ysr_isqrt units (eight lanes
each) produce them in 64 cycles plus their latency. The start registers are single-banked. The loader writes
them only after the last firing of the current group has passed its first row.

The start values are needed once per compound group, so their units are sized by the smallest group, one
firing of a 64-pixel grid. Its load starts about 22 cycles into the firing, when the other bank is free, and
the next group must start within 64 cycles of the firing's end to keep the context switch within the limit
of the requirements. That leaves about 105 cycles for the load. Sixteen units take about 93, eight would take
about 157. The recurrence search, in contrast, is sized by the column rate. A grid of 64 columns and one row
makes every walk step a lateral step, so every lane takes a lateral step of up to 8 DX = 248 in every cycle,
and the search has to cover 512 candidates.

Pipeline
--------

A walk step issued in cycle W reaches the outputs in cycle W + 21. Stage numbers are cycles after issue.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - stage
     - work
   * - 1
     - walk step register: kind (start, lateral, depth), column slot, bank, T, column offset, depth, steps, tag.
       The reciprocal starts from z_j and FNUM.
   * - 9
     - lane preparation: start or side value of the slot, lane step dS
   * - 10 to 17
     - recurrence: base and correction, initial r, bit 8, four radix-4 digits, result written to the loop and
       side registers. The same slot enters again eight cycles later, so the eight columns share one loop.
   * - 17
     - aperture offset \|column offset - PITCH c\|
   * - 18
     - D = R + (T >>> 4), gain from the reciprocal, two halves of offset x gain
   * - 19
     - validity, sample and fraction, phase product, window index and mask
   * - 20
     - window lookup from the bank of the pixel, read addresses
   * - 21
     - outputs

A pause holds every register of the sequencer, the common pipeline, the reciprocal and the lanes. pixel_hold is
registered before it reaches them, and every pause is stretched to an even length, so the parity of a pixel at
the outputs is that of its issue cycle plus 21. The sequencer therefore starts a full firing only in cycles of
odd parity. The output stage shows a pixel only in the cycle after the registers advanced, so a held output is
never shown twice. The advance enable comes from three registers and reaches every register of the generator, so
its buffer tree has the whole cycle.

The widest logic per stage is a 32-bit sum of four terms (initial r), three parallel 32-bit trial subtractions
with a priority select (radix-4 digit), a 16x16 multiply (phase) and a 64-to-1 selection of 16 bits (window).
The offset x gain product (18 x 25 bits) and the loader's squares are split into partial products in one stage
and summed in the next.

Reciprocal
----------

The depth z (17 bits, at least 16) is normalized to zn in [2^16, 2^17) by a shift of s bits. A 256-entry seed
table indexed by zn[15:8] gives 2^26 / zn to about 10 bits. Two Newton steps y (2 - zn y) give y1, about 2^37 /
zn, and y2, about 2^47 / zn. Each step is computed as y << k plus y times the small error term, which keeps the
multipliers narrow. The estimate q = (FNUM y2) >> (27 - s) is the exact quotient or one less, and the last stage
adds 1 when 2^20 FNUM - q z >= z. Every multiplier has one operand of at most 13 bits, and products wider than
16 x 16 are formed as two halves in one stage and summed in the next. The latency is 17 cycles at one result per cycle. The gain is registered as one copy per
group of 16 lanes, kept apart in synthesis, because a single register in front of every lane's offset x gain
product misses the clock in the full design. The unit test compares it with integer division
for every depth from 16 to 2^17 - 1 at FNUM 255 and for 30,000 random pairs (suite delay_recip).

Banks and loading
-----------------

The bank holds the context's acquisition parameters with derived constants (X0 - EX0, the first depth step, the
lateral step terms), the 64 window entries, the angle entries and, in every lane, PITCH c and 16 DX PITCH c. A
walk step carries its bank bit, and every stage reads the bank of its own step. No stage after 19 reads the
bank. The loader starts on the first
token of a group, when the other bank is no longer used by any step in flight and the start registers are free.
It captures acq_cfg, then reads the window table and the used angle entries, one per cycle, while the start
value units run. The load finishes about 93 cycles after it starts, when the last start value is written.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - figure
     - value
   * - latency from walk step to outputs
     - 21 cycles
   * - reciprocal latency
     - 17 cycles
   * - start value units
     - 16, 19 stages each
   * - cycles from the last pixel of a group to the first of the next, 16x16 and 16x8 grids, three angles,
       tokens waiting
     - 1 (``make test``, test BackToBack)
   * - the same with 8x8 grids of one angle
     - 51 (``make test``, test ContextSwitch)
   * - registers, by count of register bits in the RTL
     - about 1,470 per lane, about 220,000 in all

The register count is taken from the declarations and has not been checked against a synthesized netlist.

Assertions
----------

Every lane checks that each search of a pixel's pass starts at or below the rounded root and that its result
satisfies -R < e <= R, and every start value unit checks the same interval for its output. The sequencer checks
that a firing starts on the correct parity, that a group never starts before its bank has
loaded, and that a pixel and an idle tag are never issued together. The top level checks that a read is always
tagged, that an idle tag carries no read, that a bank is never reloaded while a step in flight uses it, and that
start values are never written while a start step is in flight. The loader checks that a load never starts while
one runs and that table reads happen only during a load.
