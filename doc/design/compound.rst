Compound accumulator
====================

ysr_compound adds the pixel sums of a group's angles into one of two accumulator buffers and streams the last
angle's results, shifted, saturated and packed, to the DMA engine. Alternate groups use alternate buffers. The
last angle never writes back, so a buffer is free again as soon as its group's last pixel has passed, and no
drain has to finish before the next group can use it. The numeric rules are given in the interface chapter on
beamforming and compounding.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 10 30 36

   * - port
     - direction
     - type
     - use
   * - clk, rst_n
     - in
     - logic
     - rst_n is active low and asynchronous
   * - in_valid, in_tag, in_sum
     - in
     - logic, pixel_tag_t, iq_tree_t
     - pixel stream from the beamforming datapath, no backpressure
   * - acq_cfg
     - in
     - acq_cfg_t [Cfg.num_contexts-1:0] (packed)
     - sum_shift and out_shift of each context are read
   * - frame_valid, frame_ready, frame
     - out, in, out
     - frame_beat_t
     - frame beats to the DMA engine, drop is always 0
   * - pixel_hold
     - out
     - logic
     - asks the delay generator to stop issuing pixels
   * - ring_release_valid, ring_release
     - out
     - logic, ring_release_t
     - one-cycle pulse {ctx, 1} when a broken group closes

During reset frame_valid and ring_release_valid are low and pixel_hold is high.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - 0
     - inputs registered, group control, accumulator read issued (angles after the first)
   * - 1
     - tree sum shifted by SUM_SHIFT of the tag's context
   * - 2
     - saturation to 24 bits, read data registered
   * - 3
     - accumulate with saturation, written back unless last angle
   * - 4
     - last angle only: shift by OUT_SHIFT
   * - 5
     - saturation to 16 bits
   * - 6
     - pixel placed in its beat, full beats and pad beats pushed into the output FIFO

The read-modify-write latency is 3 cycles (read in stage 0, write in stage 3). It must be odd, and it must be
below MinGridPixels (64) so that the first pixels of an angle never read a sum that is still in flight. Both
conditions are checked at elaboration.

Buffers and banks
-----------------

Each buffer holds Cfg.max_pixels sums of 24+24 bits in two single-port banks (ysr_ram_sp) of max_pixels / 2
words. The four banks of the two buffers are kept in ysr_compound_buffer. A pixel lives in the bank given by
the parity of its walk position, at word position / 2. A read and a write can therefore share a cycle only if
they address different banks.

Within a firing, the pixel read in a cycle and the pixel written in the same cycle are 3 walk positions apart,
so they fall in different banks. Between firings of one group this holds if every pixel p of the group enters
on a cycle whose parity is that of p plus a constant of the group. The delay generator keeps this rule: a full
firing starts only on an even cycle of its free-running parity bit (grids have an even pixel count), and a
pause for pixel_hold must last an even number of cycles. A firing that starts one idle cycle after the previous
one ends is thus held back one more cycle. Between groups no rule is needed, because consecutive groups use
different buffers.

Group control
-------------

A token starts at a tag with idle or first_pixel set and ends at a tag with idle or last_pixel set. A token
start with first_angle opens a group in the other buffer than the previous group, and a token end with
last_angle closes it. An idle tag (an empty token) marks the group broken, as does a tag with broken set. The
last angle of a broken group is read but not emitted, so the group gives no beat, and its close raises
ring_release_valid for one cycle with {ctx, 1}. Tags outside an open group are ignored.

Output packing and hold
-----------------------

Stages 4 to 6 and the output FIFO are in ysr_compound_pack. A beat collects pixels by position mod 16 and is
pushed when slot 15 or the frame's last pixel is filled. A pixel in slot 0 clears the rest of the beat, so the
unused slots of a final partial beat are zero. After the last pixel, 3 - (floor(p_last / 16) mod 4) zero beats
follow, and the final beat of the frame carries last.

The output FIFO (ysr_compound_fifo) has Cfg.out_fifo_depth entries of 517 bits. They are kept in a
one-read, one-write RAM (ysr_ram_1r1w), because at full size the FIFO holds 33,088 bits, far above the 4,096 bits
that are built from registers. The RAM is placed as nine fakeregfile_64x64 macros. Three head registers (a ysr_fifo) are filled ahead from the RAM, so the head
beat is held steady while frame_ready is low and a beat can leave every cycle. A beat pushed in cycle t is
offered to the DMA engine in cycle t + 3 at the earliest. The entry count covers the RAM, the read in flight
and the head registers. pixel_hold is a register that is set while fewer
than HoldSpareBeats (8) entries are free, counting owed pad beats and the beat pushed in the same cycle as
taken. After pixel_hold rises, at most BfPipeMax (48) pixels still arrive, and with the hold register and the
six pipeline registers before the FIFO at most 55 pixels are still to be packed. 55 consecutive pixels complete at most 7 beats
including a frame end with its pad beats, which fits in the 7 entries free when the hold starts. The FIFO never
refuses a beat, and an assertion checks it.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - property
   * - no_bank_conflict
     - no bank is read and written in the same cycle (every bank, every cycle)
   * - pixel_parity_kept
     - within a group, walk position parity xor cycle parity stays constant
   * - open_once, close_once
     - a buffer is opened only when closed and closed only when open
   * - one_group_at_a_time, pixels_inside_group
     - groups do not overlap and every token belongs to an open group
   * - never_refused, pads_before_next_frame
     - the output FIFO accepts every beat, and pad beats leave before the next frame's beats
   * - head_never_full, count_within_depth
     - a word read from the FIFO RAM always finds a free head register, and the entry count stays within the
       depth

Verification
------------

The testbench (dv/compound) drives tags and sums as the delay generator and datapath would, keeping the
parity rule and honouring pixel_hold 48 cycles late. Expected beats come from the reference model
(compound_group for the values, frame_beats for the layout), and the test compares every beat, its context and
its last flag, and the ring releases. Suite compound runs with assertions on, from a random initial state, with
seeds 1 and 2. Suite compound_conflict is built without assertion checking, so that a bank collision runs on
and can be seen in the frame.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - test
     - stimulus and check
   * - OneAngleGroups
     - one-angle groups of 64 to 200 pixels, including grids that need pad beats
   * - ThreeAngleGroups
     - three-angle groups on random contexts with random even gaps
   * - Saturation
     - sums that saturate at 24 bits and outputs at 16 bits, with shifts 0 and the maximum
   * - AlternateBuffers
     - groups of 512 and 64 pixels back to back in alternate buffers
   * - BrokenGroups
     - an empty token at the first, middle and last angle, an empty one-angle group and an all-empty group,
       each followed by an intact group, no beats and one release per broken group
   * - OddGapRespected
     - firings requested one idle cycle after the previous one ends start one cycle later, sums correct
   * - Backpressure
     - sink ready 2% of cycles, pixel_hold engages and no beat is lost
   * - StalledSink
     - sink not ready for 3,000 cycles, FIFO fills to the hold limit, every frame arrives afterwards
   * - ResetMidGroup
     - reset in the second angle of a group, a new group's first pixel in the first cycle after reset
   * - OddDistanceConflict
     - second angle started an odd number of cycles after the first, a bank sees a read and a write in one
       cycle (the condition of no_bank_conflict) and the frame differs from the model
