Delay and apodization generator
===============================

The generator walks the pixel grid of every full firing, one pixel per cycle, and gives each of the 128 lanes
its sample index, interpolation fraction, carrier phase, weight and valid bit. In the same cycle it gives the
RF store the two read addresses of every lane and the pixel tag that travels down the acquisition path. All
arithmetic is integer and exact, and the reference model follows it bit for bit.

Units and walk order
--------------------

Lengths are counted in 1/16 of the distance sound travels in one sample period, so a delay in 1/16 sample equals
the transmit plus receive distance in these units. The grid has COLS x ROWS pixels, COLS a multiple of the
column interleave (8). Column i lies at x_i = X0 + i * DX and row j at z_j = Z0 + j * DZ. Element c lies at
xe_c = EX0 + c * PITCH, where EX0, PITCH and FNUM are the fields X0, PITCH and FNUM of the ELEMENTS register.

The grid is walked in groups of eight columns. For group g in 0 to COLS/8 - 1, row j in 0 to ROWS - 1 and k in
0 to 7, the pixel of column i = 8g + k and row j has walk position p = 8 g ROWS + 8 j + k. The pixel field of the
tag carries p, and frames are stored in walk order.

Per-lane quantities
-------------------

For the pixel of column i and row j and the firing's angle a, lane c receives the values below. Shifts written
``>>>`` are arithmetic and round toward minus infinity.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - quantity
     - definition
     - format
   * - receive distance R
     - S = (x_i - xe_c)^2 + z_j^2, R = (isqrt(4 S) + 1) >> 1, that is sqrt(S) rounded half up
     - unsigned, 18 bits
   * - transmit delay T
     - ORIGIN[a] + i * DCOL[a] + j * DROW[a], from the context's angle table
     - signed, 1/256 sample
   * - delay D
     - R + (T >>> 4)
     - signed, 1/16 sample
   * - sample n, fraction f
     - n = D >> 4, f = D & 15
     - 9 bits, 4 bits
   * - valid
     - c < CHANNELS and D >= 0 and n + 1 <= SAMPLES - 1
     - 1 bit
   * - gain G (per row)
     - floor(2^20 * FNUM / z_j)
     - unsigned, 25 bits
   * - window index
     - idx = (\|x_i - xe_c\| * G) >> 18
     - unsigned
   * - weight W
     - WINDOW[idx] if valid and idx < 64, else 0
     - unsigned, 16 bits
   * - phase
     - ((D * DEMOD.STEP) mod 2^16) >> 6
     - 10 bits, turns/1024
   * - read addresses
     - even array (n + 1) >> 1, odd array n >> 1
     - 8 bits each

The index test idx < 64 is the f-number mask. For a lane whose valid bit is clear the weight is 0 and the
sample, fraction, phase and read addresses are undefined. The generator's delay differs from the exact distance
sqrt(S) + T/16 by more than -1.5 and at most +0.5 in 1/16 sample, from rounding R and flooring T.

Ports
-----

All ports are in the one clock domain. Every valid and ready output is low while rst_n is low.

.. list-table::
   :header-rows: 1
   :widths: 24 8 28 40

   * - port
     - dir
     - type
     - use
   * - clk, rst_n
     - in
     - logic
     - rst_n is active low and asynchronous
   * - token_valid, token_ready, token
     - in, out, in
     - logic, logic, token_t
     - firing tokens from the ingress, valid/ready, in grant order
   * - acq_cfg
     - in
     - acq_cfg_t [8] (unpacked)
     - acquisition parameters per context
   * - tbl_rd_valid, tbl_rd_ctx, tbl_rd_is_window, tbl_rd_index
     - out
     - logic, ctx_t, logic, 6 bits
     - table read request to the register block
   * - tbl_rd_angle, tbl_rd_window
     - in
     - angle_entry_t, 16 bits
     - table read data, the cycle after the request
   * - pixel_hold
     - in
     - logic
     - from the compound accumulator, stops new pixels
   * - rd_valid, rd_slot
     - out
     - logic, slot_t
     - RF store read of one pixel
   * - rd_even_addr, rd_odd_addr
     - out
     - [128][8] (packed)
     - read address of each lane's even and odd array
   * - lane_ctl
     - out
     - lane_ctl_t [128] (packed)
     - per-lane controls of the pixel; valid is low in cycles without a pixel
   * - tag_valid, tag
     - out
     - logic, pixel_tag_t
     - pixel tag, or an idle tag for an empty token
   * - slot_release_valid, slot_release_slot
     - out
     - logic, slot_t
     - RF slot free again, to the scheduler

rd_valid, rd_slot, the read addresses, lane_ctl and tag all belong to the same pixel in the same cycle.

Tokens and tags
---------------

Tokens are taken in order. A full token gives the P = COLS x ROWS pixels of its firing in walk order, one per
cycle. Its tag carries the token's context, angle, slot and broken flag, first_angle and last_angle equal to the
token's first and last flags, the walk position, first_pixel on position 0 and last_pixel on position P - 1.
An empty token gives exactly one cycle with tag_valid and idle set, rd_valid low, pixel 0 and first_pixel and
last_pixel clear. Its other tag fields are set as for a full token.

The first pixel of a full firing appears only in an even cycle, where cycle n is the one that follows the n-th
rising clock edge with rst_n high. A firing that would start on an odd cycle waits one more cycle. Because P is
even, consecutive full firings of one group follow each other with no idle cycle when their tokens are
waiting. The cycle after the last pixel of a full token, slot_release_valid is high for one cycle with the
token's slot.

A pixel appears in cycle t + 2 only if pixel_hold was low in cycle t. Every pause of the pixel stream caused by
pixel_hold lasts an even number of cycles, so the walk positions of later pixels keep their parity relative to
the cycle count.

Context parameters
------------------

The parameters of a compound group are loaded when the group's first token (first set, full or empty) is
waiting, into a second bank, while the group before it is still walked. The load reads acq_cfg of the token's
context once, then the 64 window entries and the first ANGLES entries of the angle table of that context
through the table read port, one request per cycle. acq_cfg and the tables of a context must not change
between the load and the group's last token. The parameters must lie within the ranges of the reference model
(Z0 at least 16, DX and DZ from 1 to 31, COLS a multiple of 8, angle indices below ANGLES). The generator does
not check them.

The load takes about 93 cycles. It starts once the last firing of the current group has issued its first row
and the bank is no longer used by pixels in flight. When the next group's first token is waiting, a group
therefore follows the previous one with no idle cycle unless the last firing is short. Measured by ``make
test`` (suite delay_gen), the first pixel of a group came in the cycle after the last pixel of the previous
group with 16x16 and 16x8 grids and three angles (test BackToBack), and 51 cycles after it with 8x8 grids of
one angle (test ContextSwitch).
