Timing
======

Every unit is synthesized at full size (``ysr_pkg::YsrDefaultCfg``) against the ASAP7 RVT standard cells at the
slow corner (SS) and the SRAM macros, with the 600 MHz clock of the requirements (1667 ps period, 50 ps
uncertainty, 500 ps input and output delay). Each unit has a copy of the top-level constraints under its own
name in syn/. The slack is the estimate that synthesis gives after mapping, with wires, clock tree and port
buffers, and it is not a sign-off figure. The flow and the libraries are described in syn/README.rst.

Results
-------

The target for every unit is a worst slack of 0 ps or more at 600 MHz. Area is in square micrometres and
includes the SRAM macros. Cells count standard cells and macros. Every unit of the table was synthesized once
on the RTL before Jacobi save and restore. ysr_gram, ysr_svd_sched and ysr_pd were synthesized again, one at a
time with three threads (``SYNTH_THREADS=3``), after the reconstruction and the velocity unit were added, and
ysr_svd_sched and ysr_pd once more with two and four threads after the filter shift moved into the coefficient
conversion and a run clear was made to wait for the reconstruction of its tile. ysr_gram was synthesized once
more, with four threads, after the Gram write-back and the projection accumulators were split (section Changes
for timing). ysr_svd_sched and ysr_dma were synthesized once more after save and restore were added,
ysr_svd_sched with two threads, and ysr_dma again, with two threads, on the present RTL. Before the save
stream and the restore reads, ysr_dma missed the clock by 17 ps with 137,401 cells in 29,786.4 square
micrometres, and with them by 1 ps with 151,149 cells.

.. list-table::
   :header-rows: 1
   :widths: 16 11 11 10 52

   * - unit
     - cells
     - area
     - worst slack (ps)
     - measured by
   * - ysr_bf_datapath
     - 949,726
     - 125,242.1
     - +2
     - ``make synth TOP=ysr_bf_datapath LIST=rtl/bf_datapath.f``
   * - ysr_compound
     - 10,093
     - 218,070.3
     - +12
     - ``make synth TOP=ysr_compound LIST=rtl/compound.f``
   * - ysr_fire_sched
     - 12,350
     - 1,727.9
     - +1
     - ``make synth TOP=ysr_fire_sched LIST=rtl/fire_sched.f``
   * - ysr_rf_ingress
     - 5,173
     - 773.4
     - +4
     - ``make synth TOP=ysr_rf_ingress LIST=rtl/rf_ingress.f``
   * - ysr_rf_store
     - 19,477
     - 266,862.6
     - +24
     - ``make synth TOP=ysr_rf_store LIST=rtl/rf_ingress.f``
   * - ysr_delay_gen
     - 1,088,213
     - 141,095.0
     - +45
     - ``make synth TOP=ysr_delay_gen LIST=rtl/delay_gen.f``
   * - ysr_dma
     - 152,327
     - 32,084.0
     - +13
     - ``make synth TOP=ysr_dma LIST=rtl/dma.f``
   * - ysr_regs
     - 67,879
     - 10,937.7
     - +5
     - ``make synth TOP=ysr_regs LIST=rtl/regs.f``
   * - ysr_gram
     - 793,216
     - 147,099.2
     - +6
     - ``make synth TOP=ysr_gram LIST=rtl/svd.f``
   * - ysr_svd_sched
     - 16,762
     - 2,425.0
     - +8
     - ``make synth TOP=ysr_svd_sched LIST=rtl/svd.f``
   * - ysr_pd
     - 450,516
     - 90,530.9
     - +8
     - ``make synth TOP=ysr_pd LIST=rtl/svd.f``
   * - ysr_jacobi
     - 885,695
     - 116,050.9
     - +5
     - ``make synth TOP=ysr_jacobi LIST=rtl/jacobi.f``

ysr_compound holds 64 fakeram7_2048x39 macros (the two accumulator buffers) and 9 fakeregfile_64x64 macros (the
output FIFO). ysr_rf_store holds 768 and ysr_gram 128 fakeram7_256x32 macros, ysr_dma 32 and ysr_regs 4
fakeregfile_128x64 macros, and ysr_pd 96 fakeregfile_128x64 macros (the two banks of the coefficient store).
ysr_jacobi holds 20 fakeregfile_128x64 macros (its five rotation copies) and 144,498 registers, and its latest path
runs inside a multiplier of the second rank of a block unit, from the partial product ``s1_low_high`` into
``s2_product``. The latest path of ysr_bf_datapath runs through the last level of its Q adder tree. ysr_gram,
ysr_svd_sched and ysr_pd are parts of the SVD engine and are built from its file list. The latest path of ysr_pd
runs in the velocity unit, from a tag register of stage 2 (``s2_tag``) into an accumulator (``acc_q``), that of
ysr_gram from the pending carry of a projection accumulator into its high half (``acc_carry_re`` to
``acc_high_re``), and that of ysr_svd_sched, with save and restore, from the running job's context
(``u_phase.job_ctx``) into a context's virtual time (``u_vtime.vtime_q``), where the charge is added. The synthesis of ysr_delay_gen takes about 2 minutes with four threads, that of ysr_bf_datapath
about 2 minutes with eight, and that of ysr_gram about 3 minutes and of ysr_pd about 2.5 minutes with three.

ysr_svd, which contains the eigensolver, the Gram accumulator and the power Doppler unit, is not in the table.
``make synth TOP=ysr_svd LIST=rtl/svd.f`` (three threads) misses the clock by 56 ps on the present RTL, with
2,480,506 cells, of which 406,326 are registers, in 812,524.3 square micrometres. The latest path runs inside
the eigensolver, from a read-parity register of the rotation apply unit into a multiplier of a rotation lane
(``read_odd`` to ``s1_low_low``), while ysr_jacobi alone meets the clock (table above). The preemption inputs of the
scheduler are still open at ysr_svd in this run. Two earlier runs missed on paths from the ports into the
scheduler, behind the input delay of 500 ps that ``syn/ysr_svd.sdc`` gives every port. Before the scheduler
registered its settings the run missed by 142 ps (2,451,418 cells), from the port ``svd_cfg`` into a context's
first frame (``u_sched.first_frame_q``), and an earlier release of the RTL by 217 ps on the same path. With the
settings registered it missed by 134 ps (2,522,419 cells), from the port ``frame_valid`` into a context's owed
frame count (``u_sched.owed_q``), through the held count and the add of a run clear. The held count is now
taken from its register in that add, and a frame owed while run is clear is added last (design chapter on the
SVD engine, section Scheduler). The whole design is synthesized in section Full-size synthesis below.

Full-size synthesis
-------------------

``make synth`` synthesizes ``ysr_top`` at full size with the same libraries and constraints. On the present
RTL, the whole design has 4,814,604 cells, of which 842,081 are registers and 2,658 are macros (64
fakeram7_2048x39, 897 fakeram7_256x32, 1,688 fakeregfile_128x64 and 9 fakeregfile_64x64). The estimate meets
the clock with 10 ps to spare, on a path in a rotation unit of the eigensolver from a sine register into a
partial product of a lane's multiplier (``second_sin`` to ``s1_low_low``). The run took 11.9 minutes with
three threads, beside other jobs. On the RTL with Jacobi save and restore, before the busy hand-overs and the
DMA engine's status count, it had 4,784,797 cells and met the clock with 23 ps to spare, on a path from the
delay generator's pitch register into a lane's lateral product.

On the RTL before Jacobi save and restore, with the registered store ports of the eigensolver and the registered image stream
settings of ysr_pd, the whole design has 4,744,229 cells, of which 826,257 are registers and 2,658 are macros
(64 fakeram7_2048x39, 897 fakeram7_256x32, 1,688 fakeregfile_128x64 and 9 fakeregfile_64x64). The estimate
meets the clock with 21 ps to spare. The latest path runs in the Gram multiply array, from a high partial
product of stage 1 into stage 2 (``s1_high`` to ``s2_high_im``). The run took 21 minutes with four threads at
a peak of 15.0 GB on a shared machine. The run before these two changes, with the shared DMA intake, the
registered read word of the eigensolver, the split Gram write-back and the adaptive cutoffs, gave 4,785,373
cells and met the clock with 5 ps to spare, its latest path in a multiplier of an eigensolver rotation lane.
ysr_pd and ysr_svd_sched with the adaptive cutoffs meet the clock alone with 3 ps (487,486 cells, latest path
in the velocity unit's accumulator) and 1 ps (13,114 cells, from the floor tree into a virtual time) to spare,
and ysr_dma alone misses by 17 ps (section Paths that miss).

On the RTL of release 1.0 with the filtered ensemble, the whole design had 4,736,836 cells, of which 794,262 are registers and 2,657 are macros (64
fakeram7_2048x39, 896 fakeram7_256x32, 1,688 fakeregfile_128x64 and 9 fakeregfile_64x64), in 1,596,313.1 square
micrometres. The estimate meets the clock with 39 ps to spare. The latest path runs in the beamforming adder
tree, from a node of level 3 into a node of level 4. The run took 12.9 minutes with three threads on a shared
machine. The DMA engine, which then missed the clock by 75 ps when synthesized alone, has no path within 39 ps of
the period in this run. The run before it, on the RTL with the filter shift at the coefficient
conversion but before the last changes to the DMA stream units, had 4,718,747 cells and met with 6 ps to
spare, from bit 1 into bit 23 of a low accumulator of the Gram multiply array. The one before that, on the RTL
with 3 fraction bits in the coefficients, had 4,757,640 cells and met with 18 ps to spare, its latest path in
the delay generator.

The third run from the end was the fifth of the whole design. The first missed by 123 ps on the delay generator's common pipeline
register ``stage[18]`` into the delay register of lane 44, and the second by 123 ps in the Gram multiply array,
from the pixel operand ``s0_xr`` into the low partial product ``s1_low``. After the changes to the multiply
array and the beamforming lane described below, the third missed by 80 ps, from the delay generator's gain
register into a lane's window index product (4,304,724 cells), and the gain was given one copy per group of 16
lanes. The fourth missed by 42 ps (4,286,729 cells), from the row select of a rotation copy of the eigensolver
into a block unit's multiplier, and the rotation copies were then split by step parity with one registered
select per copy (section Changes for timing). In every run the difference from the units synthesized alone
comes from the wire load that synthesis estimates over the whole block, and a layout of the full design, which
has not been run, is needed to judge it.

Paths that miss
---------------

Of the units of the table, ysr_svd synthesized whole misses the clock by 56 ps (section Results). ysr_dma
meets it on the present RTL with 13 ps to spare in 152,327 cells, with its latest path from an image status
register into the write enable of a frame table macro (``make synth TOP=ysr_dma LIST=rtl/dma.f``), after
misses of 1 ps with the save stream and the restore reads and of 17 ps before them (section Changes for
timing). The whole design meets the clock on the RTL before Jacobi save and restore
(section Full-size synthesis). The margins of the other units are small, from 1 to 45 ps, and the estimate
moved by tens of picoseconds between runs of the same unit, so the layouts of the reduced build (section
Layout results) remain the better judge of a path.

Changes for timing
------------------

The beamforming lane now has ten stages, and ysr_bf_datapath a latency of 18 cycles at 128 lanes (design
chapter on the beamforming datapath). The weighted phasor is summed over stages 5 and 6 in two 22-bit adds,
the interpolation product and its add are in separate stages, and the rotation products are split so that v
times the phasor's high byte is 16 by 8 bits and the top 5 bits of v multiply the whole phasor. Parts are
combined over stages 8 to 10, with no add wider than 25 bits. Built this way with one shared register for v
and one for the phasor, the unit missed by 60 ps, and the worst paths of the lane all started at a phasor
register that drove 39 loads through the digit encoders of the products (``ws_s6`` to ``high_qs_s7``, 921,853
cells). The paths behind the slack were read from the report of ``tools/synth_report.tcl``, and the next were
the weighted phasor partial products of stage 4 (``cos_s3`` to ``cos_middle_s4``).
v and the phasor are now registered once per rotation product pair and kept apart in synthesis, and ``make
synth TOP=ysr_bf_datapath LIST=rtl/bf_datapath.f`` meets the clock with 2 ps to spare in 949,726 cells and
159,018 registers. Its latest path runs through the last level of the Q adder tree, and the latest path in a
lane, with 5 ps to spare, runs from a phasor copy into a high rotation product (``coef_s6`` to ``high_s7``).
The bf_datapath suite passes with the new latency, and so do the compound and delay_gen suites, which do not
depend on it.

In the eigensolver the five rotation copies read with the same step parity, which is the top address bit of
each copy's 256-word RAM wrapper. Synthesis joined the five registered row selects of the wrappers into one,
so a single register (``u_apply.u_row_copy``, ``read_row``) selected the read data of every copy, and the whole
design missed by 42 ps on it. Each copy is now two RAMs of 128 words, one per parity, and the parity select
is registered once per copy and per 32-bit field and kept apart in synthesis. The macro count, the schedule
and the results are unchanged. The jacobi, jacobi_lanes4 and jacobi_fp suites pass, and the 7-sweep job at
N = 32 still takes 26,408 cycles. ``make synth TOP=ysr_jacobi LIST=rtl/jacobi.f`` meets the clock with 5 ps
to spare in 885,695 cells and 144,498 registers, against 37 ps before, with its latest path inside a
second-rank multiplier. The rotation copies are no longer on its latest path.

The low rotation product of the beamforming lane (20 by 9 bits) is now split at bit 15 of v, into a 16 by 9
bit product of the low 15 bits and a 5 by 9 bit product of the high bits, and stage 8 adds three parts in
place of two. The lane stays bit-exact at 16 cycles. The unit then has 866,520 cells and 117,740 registers
and misses by 64 ps, on the interpolation of stage 5 (``frac_s4`` to ``interp_q_s5``). Three other splits were
synthesized the same way. Splitting v at bit 15 for both rotation products, with the phasor whole, made the
low product 16 by 16 bits and gave -95 ps on that product (``ws_s5`` to ``low_qs_s6``, 831,895 cells). Splitting
the low 15 bits of v once more at the phasor's low byte, so that every rotation product is at most 16 by 16
bits, gave -94 ps on the phasor partial product of stage 4 (``sin_s3`` to ``sin_middle_s4``, 874,251 cells),
a stage that the change did not touch. Adding the 5 by 9 bit product into the product of the high byte, which
leaves two parts as before, gave -86 ps on the phasor partial product of stage 4 (``sin_s3`` to ``sin_top_s4``)
with 820,192 cells, fewer than before the split, so the miss does not follow the size of the unit. The split
into three parts is kept. The product of v and the phasor's high byte stays 20 by 8 bits.

In the multiply array of the Gram accumulator, each operand set now has its own copy of the 16-bit operand
register, kept apart in synthesis in the way of the delay generator's transmit delay, and each 16 by 24 bit
product is split into a 16 by 16 bit product of the unsigned low 15 bits and a 16 by 9 bit product of the
signed high 9 bits. The first run of ``make synth TOP=ysr_gram LIST=rtl/svd.f`` with this split missed by 23
ps on the 26-bit join of stage 3 (``s2_high_im`` to ``s3_im``), one bit wider than before. The join now
selects between two sums of its upper half by the carry of its lower half, and the unit meets the clock with 1
ps to spare, on a 16 by 16 bit partial product of stage 1 (``s0_ar`` to ``s1_low``). The adder tree's root,
whose 20-bit high half was built as a carry chain in the layout run, now adds the lower 10 bits of that half
with the carry of the low half and the upper 10 bits one stage later. The tree sums therefore arrive 13 cycles
after the tile row read (MacSumLatency is 12), and the Gram read-modify-write taps follow. The projection
latency is unchanged. The synthesis step of the layout flow (``make -f tools/pnr.mk pnr-synth-ysr_gram``)
now meets the clock with 23 ps to spare at 751,664 cells, on a partial product of stage 1 (``s0_ar`` to
``s1_low``). The layout of ysr_gram has not been run again at 64 pixels, so the root is not yet checked after
clock tree synthesis at that size. The 16-pixel build is routed and meets timing (section Layout results).

Two paths of the Gram accumulator were split after that. The root sum of the adder tree entered the 48-bit add
of the Gram read-modify-write in one stage, with the store's read data. The add now takes the low 24 bits
with their carry in one stage and the high 24 bits in the next, so a Gram write leaves two cycles after the
tree sums instead of one, and the Gram phase ends one cycle later. The reduced top estimated a miss of 89 ps
from the product register of stage 3 into the low half of a projection accumulator (``s3_re`` to
``acc_low_re``, section Netlist of the reduced top). The product registers also feed the adder tree, and the
accumulators now take the products from registers of their own one stage later (``s4_re``), so the
accumulated sums are complete six cycles after the last frame of a pass enters the array (MacAccLatency),
against five before. The suites ``svd_gram``, ``svd_mac``, ``svd`` and ``svd_filtered`` pass with both
changes, except FilteredSmallGridTest, which failed before them with the same figures (known issues).
``make synth TOP=ysr_gram LIST=rtl/svd.f`` then meets the clock with 6 ps to spare in 793,216 cells and
111,895 registers, against 2 ps before, and its latest path runs from the pending carry of a projection
accumulator into its high half (``acc_carry_re`` to ``acc_high_re``). The run took 6.7 minutes at a peak of
3.0 GB with four threads.

The third full-size run of the whole design missed by 80 ps from the delay generator's gain register
(``u_recip.gain``) into the window index product of lane 42 (``index_high``). The reciprocal now registers one
copy of the gain per group of 16 lanes, kept apart in synthesis, and ``make synth TOP=ysr_delay_gen
LIST=rtl/delay_gen.f`` meets the clock with 45 ps to spare, on a gain copy into a lane's ``index_low``.

The weighted phasor of the beamforming lane, which missed by 138 ps, is now formed in stage 4 as three partial
products, the weight times each 5-bit part of the table magnitude, and summed in stage 5, which before only
delayed it. The rotation products of stage 6 now split the phasor instead of v, into its signed high byte and
its unsigned low byte (design chapter on the beamforming datapath). The latency stays at 16 cycles. The unit
has 111,340 registers against 96,492 and misses by 14 ps, on the low rotation product. The steps on the way
were synthesized the same way, with tools/synth_report.tcl. The phasor in two partial products (7 and 8 bits
of the magnitude) moved the latest path to the rotation, at -94 ps. A second copy of the phasor registers for
the low rotation products then gave -87 ps, with the latest path back on the phasor partial products.
Splitting v into three parts gave -210 ps, and the phasor split into 9 and 7 bits for the rotation gave -43
ps, both on rotation products. The next step is a further split of the low rotation product, which is still 20
by 9 bits.

The -359 ps of the earlier variant matches the line "worst slack" of tools/synth_report.tcl, so that variant
was most likely judged by that line. It times the netlist before repair, with ideal clocks and wire load by
fan-out alone, and on the two builds read for this it pointed at the sine table (``cos_index_s2`` to
``cos_s3``), with -368 ps on the unsplit lane and -359 ps with the phasor in two partial products, while the
layout estimate of the same builds gave -138 ps and -94 ps. The results table gives the layout estimate. The
variant's other change does make the unit worse. Rebuilt with the output register taken out and the phasor in
two partial products, the unit gave -280 ps by the layout estimate against -94 ps with the register, and
synthesis reported the clock out of reach. The output register therefore stays.

In the beamforming lane the sine table now gives magnitudes, and the sign is applied after the weighted phasor
product (design chapter on the beamforming datapath). This removed a 16-bit negation behind the table and
turned the 17 by 16 bit signed product into a 16 by 15 bit unsigned one. The selection of s[n] and s[n+1] moved
in front of the sample registers. The latency is unchanged at 16 cycles.

The projection banks of the power Doppler unit (24,576 bits) were a register array above the 4,096 bits that
synthesis builds from registers, so ysr_pd did not synthesize. They are now 16 instances of ysr_ram_1r1w of 1,536
bits, one per drain slot, which the wrapper builds from registers (design chapter on the SVD engine). The
registered read adds one cycle to the power lanes.

With the reconstruction and the velocity unit in place, ``make synth TOP=ysr_pd LIST=rtl/svd.f`` first
stopped on the beat queue of the reconstruction (16 beats of 517 bits), which synthesis took for a memory above
the 4,096 bits that it builds from registers. The queue now has one register per entry, as the design chapter
describes it. The next run missed by 53 ps, from the ``cancel`` input through the owner choice of the image
stream into ``image_valid``, a path from port to port. The power and velocity sources now also give their
valids before the cancel gating, the owner is chosen from those, and ``cancel`` clears ``image_valid`` only at
the output. The unit then met the clock with 3 ps to spare. The 3,072-bit select between the coefficient store
banks and the 48-bit shift of the sample rounding each fit in their one stage, so the reconstruction latency is
unchanged. The filter shift has since moved from the sample rounding into the coefficient conversion, which
takes a coarse shift, a fine shift with the saturation test and the rounding in three steps over 256 values
(design chapter on the SVD engine). The unit then met the clock with 8 ps to spare, with 34,147 more cells. ysr_gram and ysr_svd_sched met the clock at the first run, with 2 ps to spare each.

The output FIFO of the compound accumulator (64 beats of 517 bits) was built from registers and exceeded the
4,096 bits that synthesis builds from registers, so the unit did not synthesize. It now keeps its entries in a
RAM behind ysr_ram_1r1w (design chapter on the compound accumulator).

In the DMA frame writer, frame_ready missed by 68 ps: in the decide state it waited for the add and compare that
check whether the frame fits the current buffer. frame_ready in the decide state now comes only from the
frame's drop flag and the registered dead state of the context, so frames of a dead context are still taken at
full rate. A frame that is dropped or refused is taken from the cycle after the decision, one cycle later
than before. The unit now meets the clock with 1 ps to spare, and its latest path runs from the record
pointers to frames_written.

With the filtered stream, the velocity image and the write turns, ``make synth TOP=ysr_dma LIST=rtl/dma.f``
missed by 105 ps, from the run port through the 24-way descriptor fetch arbiter into the re-read state of a
program. Each later run moved the latest path to another part of the engine, with estimates between -21 ps
and -142 ps, so the paths were taken one at a time:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - latest path
     - change
   * - run port to the re-read state of a program
     - the fetch requests see run one cycle late, and the grant is checked against the port, so no fetch
       starts once run has fallen
   * - record head to the response count
     - the responses left after the head record are formed before the completion grant, which only selects
       the sum, and the check that the head record is answered is registered. It is ignored for a cycle after
       a completion or a close of the context.
   * - grid ports to the pixel count
     - the grid is registered at the port
   * - abort port to the filtered record queue
     - the filtered record and its context are chosen before the abort is seen, which only withholds the push
   * - record head to the ring release count
     - a completed cut frame is added to the ring release a cycle later
   * - frame request to the status data queue
     - a status word enters the data queue a cycle after its issue, with the held word counted as queued
   * - image request to a frame record's response count
     - a discarded burst is counted a cycle after it passes the write select
   * - filtered head to the record queue
     - the intake's record and the job end's record are both formed, and the push selects one
   * - program load arbiter to the slot state
     - the block end and the branch of every slot are decoded ahead of the load grant
   * - filtered request to the window stage
     - the end address is formed behind the window stage register
   * - image intake to image_ready
     - a dropped or undersized image, and a dropped filtered block, are taken from the cycle after the
       decision, as dropped frames already were
   * - filtered intake to the packer page
     - the packers' page registers follow the open ports while no object is open
   * - filtered request to the outstanding count
     - the write select chooses the source of every context beside the context arbiter, which then selects
       one choice

The unit now meets the clock with 6 ps to spare (5 ps before aborted blocks and images drained on their own
context's account), and its latest path runs from the dead state of a context to frame_ready. The synthesis step of the layout build (``make -f tools/pnr.mk pnr-synth-ysr_dma``) meets the
clock with 2 ps to spare at 88,834 cells, with its latest path from the image intake's context into the
velocity page of the image packer. A completion now follows its last write response one cycle later than before, and so do the
ring release of a cut frame, the write data of a status word and the count of a discarded burst.

The filtered intake now counts a refused beat against the stream hold limit only while a burst of the block
waits to be issued. With it the unit meets the clock with 1 ps to spare at 136,979 cells, and its latest path
runs from the frame intake's context to the ring release count. The same condition added to the frame and
image intakes gave a miss of 11 ps, and added to only one of them a miss of 48 ps (frame) or 83 ps (image),
each on a path that the condition does not reach, so it was left out of both. The synthesis step of the layout
build has not been run since.

The two changes met the clock alone, the hold count with 1 ps and the drain of aborted blocks and images with
6 ps to spare, but together the unit missed by 119 ps, from the frame intake's current context into its ring
release count. The release of a frame refused at its decision is now added a cycle later, from a register per
context, and the unit misses by 75 ps at 137,655 cells, from the read pointer of the image burst unit's request
queue through the write turns into the lane of a status beat.

The frame, image and filtered intakes now share one intake module, and the frame and image intakes count a
refused beat against the hold limit only while a burst of theirs waits to be issued, as the filtered intake
did. With both changes the unit meets the clock with 4 ps to spare at 136,316 cells, and its latest path runs
from the dead state of a context to frame_ready. The synthesis took 2.6 minutes with four threads.

Two paths that missed in earlier runs are now registered. The release of a frame refused at its decision was
already added a cycle later (above). The status unit now registers the head word of every context's queue
beside the one-hot pop of the write grant, so the lane of a status beat and the entry of the response queue
are formed from registers a cycle after the grant, and the path from the image burst queue through the write
turns ends at the pop register. The cutoff record of the image path adds a per-context register for the end
of the record, summed from registers, so its decision only compares. On this RTL the unit misses the clock by
17 ps at 137,401 cells, from the read pointer of the frame packer's request queue into its per-context queued
count (known issues, timing of the DMA engine).

Three changes to the burst packer were then tried on this RTL, each synthesized by ``make synth TOP=ysr_dma
LIST=rtl/dma.f``. None met the clock, so none was kept:

.. list-table::
   :header-rows: 1
   :widths: 46 14 12 28

   * - change
     - cells
     - slack (ps)
     - latest path
   * - the per-context queued count takes the push and the pop of the previous cycle from registers and adds
       them back where it is read, so the write grant ends at a one-bit pop register and the readers see the
       same count as before
     - 137,921
     - -54
     - image packer, ``page[0]`` to ``page[23]``
   * - as above, and each page counter's increment is formed a cycle ahead, because a counter steps at most
       once in four beats
     - 137,415
     - -27
     - filtered packer, ``page[0]`` to its increment register
   * - as above, with the increment formed in two halves over two cycles
     - 137,390
     - -58
     - frame packer, request queue read pointer through the write select to a context's outstanding write
       count

As in the earlier runs, each change moved the latest path to one that it does not touch, by more than the
17 ps that it set out to gain. The dma suite and the DMA formal proofs that read the packer passed on the
first and the third variant.

ysr_dma was laid out on this RTL by ``make -f tools/pnr.mk pnr-unit-ysr_dma LAYOUT_CORES=4``, and the layout
table gives the run. Its synthesis step meets the clock with 5 ps to spare at 88,353 cells, 24,124 of them
registers, from the frame intake's context into the page of the frame packer. After routing, setup at WC has
113.5 ps to spare, from ``rst_n`` to ``frame_ready``, and hold at BC 11.2 ps, with no DRC violation and every
net routed. The equivalence check finds the routed netlist equal to the RTL, and the reset check passes with
m_axi_req and tile_rsp unknown after reset.

In the delay generator's bank load, z0_square is now added to the low partial product of the lateral square
one stage earlier, so the square is a two-operand add of about 36 bits. Synthesized with that change and with
the sixteen start value units of the next section, the loader met the clock, and the latest path ran from the
walk's bank bit through the last-pixel compare and the take decision to the token_ready port, -48 ps with the
500 ps output delay. token_ready now comes from registers alone, because a token is taken only into an empty
waiting register, one cycle after the previous one has left it. This costs no cycle between full firings,
because the walk prepares the waiting token during the firing. The unit now meets the clock with 1 ps to
spare, and its latest path runs from the common pipeline into the lanes' step registers. Its area is 138,922.9
square micrometres, against 148,268.5 before these changes.

The eigensolver's rotation tables were registers read by every block unit and stopped synthesis. They are now five
copies behind ysr_ram_1r1w (Jacobi eigensolver and SVD store, section Rotation copies), and the unit synthesizes
at full size. The first runs then missed by up to 434 ps on paths into the store crossbar: the identity writes
formed from the issue stage, the result order select of the block units and the read port choice made from the
item in its read stage. Each of these now comes from registers, and the select in front of the second rank's
multipliers moved behind a register, which adds one cycle to the apply latency. The remaining miss, -91 ps on
the copy of V into A, is taken up in the next paragraph. Between runs the estimate moved by some tens of
picoseconds for the same paths, so the figure is a guide to the size of the miss rather than a bound.

In the eigensolver, one flag selected the copy of V into A in front of the write ports of all 64 banks. It is
now held in one register per bank, and these registers carry the attribute keep, because synthesis joins equal
registers otherwise. With the copy path gone, ``make synth TOP=ysr_jacobi LIST=rtl/jacobi.f`` missed by 45 ps
on the lane writes, from the flag that steers an entry to A or V, which synthesis had joined over 28 entries.
Every write entry, the diagonal write-back included, now registers its bank as a one-hot select for A and one
for V, and the writes of a bank are combined by an OR, so the crossbar holds neither a bank compare nor a
priority chain. The sign of the sine of an edge column item is set by a flag that is registered per block unit
with the rotation read, in place of a decode of the item in front of the first rank's multipliers. No latency
changed, and the 7-sweep job at N = 32 of the jacobi suite still takes 26,408 cycles. The unit now meets the
clock with 6 ps to spare in 6.6% less area. The layout build (``make -f tools/pnr.mk pnr-synth-ysr_jacobi``)
meets with 14 ps to spare in 884,169 cells, and its latest path runs into the sum of the partial products of a multiplier in the parameter unit. The same step on the RTL
before these changes met with 21 ps to spare in 970,399 cells, so the miss of 37 ps from ``item_data`` that
was recorded for an earlier build did not recur.

For the layout, the eigensolver's copy of V into A now registers the word read from V before it is written
into A, which moves the write one cycle later inside the drain that follows the copy. The choice of store for
a read and the copy flag are held in one register per bank in the issue stage, and the choice of store for
the returned words in one register per bank one cycle later, all kept apart in synthesis. The entries of a
read meet in an OR in front of each bank, like the writes. The FP32 multiplier now adds its two outer
partial products, which do not overlap, as one operand, so stage 2 adds three operands instead of four.
Without that change the unit missed the clock by 1 ps at full size, on this sum in a lane's multiplier. At 16
lanes no schedule changed, the jacobi suite gives the same results and cycles as before bit for bit, and
``make synth TOP=ysr_jacobi LIST=rtl/jacobi.f`` meets the clock with 37 ps to spare in 898,296 cells. That
run took 6 minutes 31 seconds at a peak of 3.0 GB with three threads.

The Gram accumulator missed the clock by 199 ps in the synthesis step of the layout flow, on one level of the
adder tree in ysr_mac_array (``tree_im`` level 3 to level 4). Without the smallest cell sizes, synthesis builds
the adds of the MAC array as carry chains that no longer fit the period at 34 bits and more. Splitting the tree
alone moved the latest path to the projection accumulators (-97 ps), then to the 41-bit add of stage 3 (-88 ps,
and -98 ps once the mode select had left it) and to the 34-bit sum of the low partial products in stage 2
(-84 ps). Every add of the array now carries at most 25 bits (design chapter on the SVD engine, section MAC
array). The held operand is conjugated as it is loaded, stage 2 sums the partial products in three slices, the
tree adds the high half of each level one stage after the low half, and each accumulator holds a pending carry.
The tree sums arrive one cycle later than before, 12 cycles after the tile row read, and the projection latency
is unchanged. The synthesis step of the layout flow (``make -f tools/pnr.mk pnr-synth-ysr_gram``) now meets the
clock with 7 ps to spare at 742,166 cells, and its latest path runs from the carry of the low slice in stage 2
into stage 3. At full size the latest path is a 16 by 16 bit partial product of stage 1.

Area of the delay generator
---------------------------

The parts of ysr_delay_gen were synthesized alone, with the same libraries and constraints, to find where its
area goes. The lane was built for Lane = 77, once as it is and once each without the trial subtractions of its
recurrence search and without its window table read, and the loader was built with 32 and with 16 start value
units. Parts built alone are optimized less across their boundaries than the whole unit, so their sum is about
1% above the whole.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - part
     - each (um2)
     - all (um2)
     - share of 148,268.5
   * - recurrence search, per lane (stages 10 to 16)
     - 511.6
     - 65,485
     - 44%
   * - window table read, per lane
     - 68.5
     - 8,768
     - 6%
   * - rest of the lane (registers, delay, phase, window index)
     - 455.8
     - 58,342
     - 39%
   * - start value units with their squares, 32
     - 470
     - 15,039
     - 10%
   * - parameter banks, window and angle tables of the loader
     -
     - 2,288
     - 2%

The recurrence search is nearly half of the unit. It is sized for a lateral step in every cycle, which the
walk needs on a grid of one row, and its span of 512 candidates follows from the largest lateral step of
8 DX = 248 (design chapter on the delay generator). The start value units are needed once per compound group,
and sixteen of them meet the context switch limit on the smallest group, so the loader now has 16 units
instead of 32. Built alone, the loader went from 17,327.4 to 9,807.9 square micrometres and from 34,246 to
19,695 registers.

Layout
------

The release sign-off places and routes the design with the stock OpenROAD flow on the ASAP7 platform, with the
SRAM macros that the RAM wrappers map to. The design is far above the 40,000 cells that a layout run takes
whole, and ``ysr_top`` cannot be reduced below that, because a tile stays at 64 pixels (one 256-byte burst)
and the Gram multiply array and the projection bank of the power Doppler unit scale with the tile alone. The
units are therefore laid out one at a time, each from the reduced build ``ysr_pkg::YsrLayoutCfg``, which the
flow selects through the ``Cfg`` parameter of the unit's top. ysr_gram takes ``ysr_pkg::YsrLayoutGramCfg``,
which differs only in its tile of 16 pixels.

.. list-table:: reduced build for layout
   :header-rows: 1
   :widths: 40 30 30

   * - field
     - full size
     - layout build
   * - num_contexts
     - 8
     - 2
   * - num_channels
     - 128
     - 16
   * - max_pixels
     - 32,768
     - 1,024
   * - max_angles
     - 16
     - 4
   * - max_frames
     - 256
     - 16
   * - ring_frames
     - 512
     - 32
   * - rot_lanes
     - 16
     - 4
   * - num_samples, tile_pixels, rf_slots, column_interleave, out_fifo_depth
     - 384, 64, 3, 8, 64
     - unchanged

The sample count stays at full size so that the RF banks of ysr_rf_store map to SRAM macros, as they do in the
full build. At 128 samples each bank falls below the 4,096 bits above which the RAM wrapper uses a macro.

Each unit is synthesized against the slow-corner RVT libraries with the platform's list of cells not to use,
then placed, given its clock tree, routed and extracted by the flow, and timed at the slow (WC) and fast (BC)
corners. The macros have a single Liberty view, which is used at both corners. The constraints in
``pnr/constraint.sdc`` are shared by every unit and have no timing exception:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - constraint
     - value
   * - clock ``clk``
     - 1667 ps (600 MHz)
   * - uncertainty
     - 50 ps for setup, 20 ps for hold
   * - input delay, every input but ``clk`` (``rst_n`` included)
     - 500 ps maximum against ``clk_port``, 50 ps minimum against ``clk`` at the reference flop
   * - output delay, every output
     - 500 ps maximum against ``clk_port``, 50 ps minimum against ``clk`` at the reference flop

The logic on the other side of a port is clocked from the same tree as the unit, so no port delay is given
against the ideal clock. The maximum delays are given against a virtual clock (``clk_port``) that takes the
insertion delay of the clock tree at each step. It has one latency for both corners, the early one from the
tree at BC and the late one from the tree at WC, which leaves setup at the ports pessimistic at WC. The minimum
delays are given against ``clk`` with the clock pin of one flop of the unit as reference pin, so a hold check
at either corner starts from the arrival of that corner's tree at the flop. The 50 ps minimum delay is meant to
cover the skew between the reference flop and the flop at the other end of a path. ``rst_n`` of a unit comes
from the reset synchronizer of the top, so its recovery and removal checks are timed like any other input.

Before the minimum delays took the reference flop, they were given against the virtual clock as well. Hold at
WC then compared an input launched at the early latency of the BC tree with a register clocked by the WC
tree, and hold repair padded every input that enters a register directly by the difference, 177 ps in ysr_pd.
ysr_pd took 113,243 hold buffers and ysr_jacobi 92,052 (``make -f tools/pnr.mk pnr-unit-UNIT``), which a
chip would not carry.

A unit passes when every net is routed, the router reports no DRC violation, setup and hold slack are 0 ps or
more at both corners, no port lacks a minimum or maximum delay, the equivalence check proves the routed
netlist equal to the RTL of the same build, and the routed netlist leaves reset with every control output
known. ``pnr/check_layout.py`` reads the flow's reports and fails on a missing report or a line that it
cannot parse. It also reports the hold buffers of the unit, the cells named by hold repair, with their share of
the cells, but a share above the target does not fail the unit.

Layout results
~~~~~~~~~~~~~~

Seven units were laid out again on the present RTL, each by its own target (``make -f tools/pnr.mk
pnr-unit-UNIT BUILD=build``). ysr_eigensolver and ysr_pd took ``LAYOUT_CORES=3`` and ysr_regs
``LAYOUT_CORES=2``, and ysr_dma, ysr_delay_gen, ysr_fire_sched and ysr_rf_ingress were run through
``make -k -j2 -f tools/pnr.mk pnr BUILD=build LAYOUT_CORES=3`` with ``LAYOUT_UNITS`` naming those four. The other five
units (ysr_gram, ysr_bf_datapath, ysr_compound, ysr_rf_store and ysr_svd_sched) keep the figures of the run of
``make pnr BUILD=build LAYOUT_CORES=3 -j3`` on the RTL with Jacobi save and restore, and their RTL has not
changed since. The present RTL adds the busy hand-overs of the firing scheduler, the RF ingress, the DMA
engine and the register block, the status write limit and the whole-burst rule of the DMA engine, the
last-tile flag of the power unit and the single ending of the eigensolver. ysr_delay_gen gained only an
elaboration check under the simulation guard, so its netlist and its figures, the run time aside, are those of
the earlier run. No run of ``make pnr`` over all twelve units has been made on the present RTL.

Every unit is routed with no open net and no DRC violation, its routed netlist is proved equal to its RTL by
the equivalence check, it passes the reset check, and it meets every condition of timing. The reset check of
ysr_gram failed in the run of ``make pnr`` on the output ``restore_data``, which the list of data outputs did
not yet name, and it passed on the same routed netlist by its own target (``make -f tools/pnr.mk
pnr-reset-ysr_gram``) once the list named it.

Cells are standard cells after repair (port and hold buffers included, fillers, taps and decaps left out).
Hold buffers are the cells that hold repair added, with their share of the cells, and the target for every
unit is a share under 5%. Area is the standard-cell area and the die area in square micrometres. Slack is in
picoseconds after extraction of the routed layout. The run time is that of the layout flow from floorplan to
final report. Every layout ran on a machine loaded by other jobs, and the seven units of the present RTL
shared it with test runs and other layouts, so their times compare with those of the other five only as a
rough guide.

.. list-table::
   :header-rows: 1
   :widths: 14 9 9 6 13 8 8 8 8 5 8 6

   * - unit
     - cells
     - hold buffers
     - macros
     - area (cells / die)
     - setup WC
     - hold BC
     - setup BC
     - hold WC
     - DRC
     - nets routed
     - minutes
   * - ysr_eigensolver
     - 1,335,033
     - 53,600 (4.0%)
     - 0
     - 128,234 / 234,692
     - +10.0
     - +11.5
     - +184.2
     - +22.4
     - 0
     - 878,000
     - 20.4
   * - ysr_pd
     - 974,616
     - 21,617 (2.2%)
     - 96
     - 91,306 / 221,485
     - +47.5
     - +13.9
     - +239.4
     - +26.4
     - 0
     - 658,795
     - 13.1
   * - ysr_gram
     - 352,670
     - 1,214 (0.3%)
     - 32
     - 33,652 / 91,588
     - +71.6
     - +9.4
     - +206.6
     - +21.3
     - 0
     - 262,284
     - 28.6
   * - ysr_bf_datapath
     - 191,637
     - 3,879 (2.0%)
     - 0
     - 18,956 / 38,746
     - +119.3
     - +6.9
     - +891.1
     - +18.3
     - 0
     - 143,369
     - 18.9
   * - ysr_delay_gen
     - 268,204
     - 1,320 (0.5%)
     - 0
     - 26,351 / 53,795
     - +143.8
     - +9.3
     - +767.2
     - +28.8
     - 0
     - 187,754
     - 3.5
   * - ysr_dma
     - 177,024
     - 134 (0.1%)
     - 0
     - 17,991 / 36,470
     - +211.9
     - +13.3
     - +363.1
     - +28.0
     - 0
     - 118,782
     - 2.4
   * - ysr_regs
     - 45,020
     - 1 (0.0%)
     - 0
     - 4,356 / 9,032
     - +166.0
     - +14.0
     - +447.2
     - +25.6
     - 0
     - 29,673
     - 1.2
   * - ysr_compound
     - 22,146
     - 247 (1.1%)
     - 25
     - 1,890 / 21,575
     - +323.4
     - +7.3
     - +372.7
     - +24.6
     - 0
     - 13,224
     - 2.5
   * - ysr_rf_store
     - 28,228
     - 1,479 (5.2%)
     - 96
     - 1,336 / 77,858
     - +198.5
     - +15.7
     - +450.8
     - +16.1
     - 0
     - 11,517
     - 3.0
   * - ysr_svd_sched
     - 12,681
     - 32 (0.3%)
     - 0
     - 1,258 / 2,729
     - +127.4
     - +10.5
     - +527.7
     - +14.5
     - 0
     - 9,251
     - 2.1
   * - ysr_fire_sched
     - 6,613
     - 4 (0.1%)
     - 0
     - 674 / 1,600
     - +101.3
     - +9.6
     - +593.0
     - +14.5
     - 0
     - 4,721
     - 0.6
   * - ysr_rf_ingress
     - 8,566
     - 512 (6.0%)
     - 0
     - 827 / 1,684
     - +209.1
     - +12.6
     - +643.2
     - +11.9
     - 0
     - 6,283
     - 0.5

The run of ``make pnr`` on the RTL with save and restore took 113 minutes with three units at a time, and its
largest process reached 13.4 GB. Of its units, the table keeps ysr_gram, ysr_bf_datapath, ysr_compound,
ysr_rf_store and ysr_svd_sched. The strict equivalence check of ysr_eigensolver decides, since no register of
the unit drives an asynchronous clear (section Layouts that miss).

ysr_jacobi is no longer in the default list of ``make pnr``. ysr_eigensolver lays out the solver together with
its store, so the 27,726 store port bits of ysr_jacobi are internal nets there, while a layout of ysr_jacobi
alone needs a die sized for those ports (section Layouts that miss). It keeps a target of its own (``make -f tools/pnr.mk
pnr-unit-ysr_jacobi``) and has not been laid out on this RTL. The default list now starts with the units that
take longest, so that a run with two units at a time ends soonest. Each unit's synthesis, layout, checks,
equivalence check and reset check still run one after another.

Two units miss the target for hold buffers. ysr_rf_ingress has 512 (6.0%), each between a bit of
``beat_data`` and the same bit of ``wr_data``, two registers joined by one inverter. The clock tree of the unit
has a skew of 1.6 ps after clock tree synthesis, and before repair these paths meet hold with 0.8 ps to spare
against the 20 ps uncertainty. The buffers are added for the repair margin of 10 ps, which ``pnr/config.mk``
sets to cover the step from estimated to extracted wires, not for skew, so no setting of the tree can remove
them. Two settings of the sink clusters were tried on the unit alone
(``make -f tools/pnr.mk pnr-unit-ysr_rf_ingress LAYOUT_CORES=2`` with the flow variables
``CTS_CLUSTER_SIZE`` and ``CTS_CLUSTER_DIAMETER``), and ``pnr/config.mk`` was left unchanged.

.. list-table:: clock tree settings tried on ysr_rf_ingress
   :header-rows: 1
   :widths: 34 16 20 30

   * - sink clusters
     - skew
     - hold before repair
     - hold buffers
   * - flow default
     - 1.6 ps
     - +0.8 ps
     - 512 (6.0%)
   * - 40 sinks, 100 um
     - 1.3 ps
     - +1.3 ps
     - 512 (6.0%)
   * - 10 sinks, 15 um
     - 3.5 ps
     - -0.1 ps
     - 513 (5.9%)

Each of the three layouts passed every other check. A layout with fewer of these buffers needs more delay
between the two registers in the RTL or a smaller repair margin, and neither was tried.

ysr_rf_store has 1,479 hold buffers (5.2%). Its port ``wr_data`` goes straight into the write data of its 96
macros, whose hold time is 50 ps. The macros are spread over a die of 77,858 square micrometres, and the clock tree
reaches its sinks between 245.5 and 539.1 ps at WC after clock tree synthesis. On the tightest path the macro takes
the clock 34.9 ps after the register that the minimum input delays refer to, at BC, so the 50 ps minimum input
delay falls short of the hold time, that skew and the 20 ps uncertainty together. Before repair, hold missed by
50.6 ps into the write data of a macro, and after repair hold at BC is tightest from ``wr_data`` into a macro, with
15.7 ps to spare. The other ten units stay between 0.0% and 4.0%. ysr_pd has 21,617 hold buffers (2.2%),
against 113,243 in its last layout under the earlier port constraints, and ysr_dma 134 (0.1%) against 16,224.

A unit's target, with synthesis, the equivalence check and the reset check, took from under 2 minutes
(ysr_rf_ingress, ysr_fire_sched) to 65 minutes (ysr_pd). The routed netlist of each unit was checked as follows.

.. list-table:: checks of the routed netlists
   :header-rows: 1
   :widths: 20 20 60

   * - unit
     - equivalence
     - reset from X
   * - ysr_eigensolver
     - equal
     - pass
   * - ysr_pd
     - equal
     - pass
   * - ysr_gram
     - equal
     - pass
   * - ysr_bf_datapath
     - equal
     - pass
   * - ysr_delay_gen
     - equal
     - pass
   * - ysr_dma
     - equal
     - pass
   * - ysr_regs
     - equal
     - pass
   * - ysr_compound
     - equal
     - pass
   * - ysr_rf_store
     - equal
     - pass
   * - ysr_svd_sched
     - equal
     - pass, with ``image_start_record_beats`` listed as data (the run failed on it)
   * - ysr_fire_sched
     - equal
     - pass
   * - ysr_rf_ingress
     - equal
     - pass

The equivalence check proves the routed netlist of every unit equal to its RTL (registers free to be merged or
moved, and an x of the RTL, from a read past the end of an array, taken as any value).

ysr_bf_datapath, ysr_dma, ysr_delay_gen and ysr_pd stay above 40,000 cells at the layout build. They are laid out
all the same, because their lanes and contexts are repeated logic. The synthesis step of the beamforming datapath
estimates a miss of 40 ps, on the low rotation product of a lane (``interp_q_s5`` to ``low_qs_s6`` of lane 11).
After routing, the same stage of lane 12 (``interp_i_s5`` to ``low_ic_s6``) met the clock with 97.6 ps to spare
at 16 lanes. With the low rotation product split at bit 15 of v, the layout in ``make pnr`` meets it with 127.2
ps to spare, and its latest path runs from ``value_s6`` to ``top_s7`` of lane 8. The adder tree over 128 lanes
and the wires of the full-size block are not covered by this build.

ysr_dma was laid out twice with the filtered program and stream, and both runs pass. The first, before the
pipelining of its late paths, gave 163,339 cells and met setup with 38.1 ps to spare at WC, from the
``grid_cols`` port through the product of a context's columns and rows into its pixel count (``pixels[1][17]``),
and hold with 10.8 ps at BC. The second, under the earlier port constraints, had 88,834 cells after synthesis,
24,356 of them registers, and the flow added 16,224 hold buffers. Its latest path at WC ran from ``rst_n`` to the
output ``frame_ready``. The unit grew from 118,047 cells before the filtered stream. In ``make pnr``, on the RTL
with the shared intake and the cutoff record, the synthesis step gives 88,353 cells, 24,124 of them registers,
the flow adds 115 hold buffers, and the latest path at WC runs from the input ``filt_abort_ctx`` to the output
``filt_ready``.

ysr_rf_store holds 96 fakeram7_256x32 macros, an even and an odd bank for each of the 16 channels in each of
the 3 slots. They take 33,708 of the 77,858 square micrometres of its die.

ysr_pd had 13,163 ports before the reconstruction, more than the 10,464 places that every second track left along
its die edge, and with the flow's default the run stopped at pin placement. ``pnr/config.mk`` therefore places the
pins of this unit on every track (``PLACE_PINS_ARGS``). With the reconstruction it has 16,888 port bits, of which
12,288 are ``proj_acc``, and the macros of the coefficient store line two of its edges.

The layout of ysr_pd with the reconstruction was first tried when the filtered beat queue of ysr_pd_recon
(``fifo_q``, 16 entries of 517 bits) was still a register array, and the synthesis step stopped at once, because
the queue's 8,272 bits are above the 4,096 bits that synthesis builds from registers. The queue now has one
register per entry. The synthesis step then gives 483,784 cells, of which 113,984 are registers and 96 are
fakeregfile_64x64 macros (48 for each bank of the coefficient store), in 92,186.6 square micrometres, and meets
the clock with 35 ps to spare by its estimate, from ``s2_tag`` to ``acc_q`` in the velocity unit. At the core
utilization of 45% the die is 457 micrometres on a side.

The unit was then laid out twice by ``make -f tools/pnr.mk pnr-unit-ysr_pd LAYOUT_CORES=3``. In the first run the
flow's macro placer put the macros along the edges of the die, but left some of the pairs that hold the same
column in both banks far apart. The two macros of column 3 ended 338 micrometres apart on the left edge. The bank
select of such a ``coef_row`` bit lay beside one macro of its pair, and the read data of the other crossed the die
to it. The run was routed with no violation and its netlist was proved equal to the RTL, but it missed timing.

.. list-table:: first run of ysr_pd with the reconstruction
   :header-rows: 1
   :widths: 40 60

   * - figure
     - value
   * - cells after repair, hold buffers among them
     - 1,037,792, 195,629
   * - area (cells / die)
     - 98,457 / 208,918
   * - nets routed, open, DRC
     - 773,130, 0, 0
   * - setup WC
     - -39.6, from the read data of column 3 of bank 1 to ``coef_row[2864]``, with 631 ps of wire between the
       macro and the select
   * - hold BC
     - -3.2, from ``job_ctx[0]`` to ``image_beat[514]``, and -3.1 to ``filt_beat[514]``
   * - setup BC, hold WC
     - +189.2, +36.3
   * - layout flow
     - 43.0 minutes

For the second run, ``pnr/ysr_pd_macros.tcl`` places the macros through the flow's ``MACRO_PLACEMENT_TCL``. The
two macros of a column are stacked, bank 0 at the die edge, with columns 0 to 23 along the bottom edge and 24 to
47 along the top. Each stack has its pins towards a gap of about 10 micrometres on its west side, where the bank
select can stand, and 2,759 of the 3,072 ``coef_row`` pins lie on the top and bottom edges. Hold is also repaired
20 ps past zero for this unit (``HOLD_SLACK_MARGIN``) rather than 10, because the two feedthroughs of ``job_ctx``
to the ``ctx`` fields of the beats missed hold in the first run. The second run passed every check (setup
+48.6 ps at WC, hold +16.6 ps at BC, 1,001,808 cells). Its latest path at WC runs in the accumulator of a power lane (``s1_shift`` to
``s2_sum``), and hold at BC is tightest between the two registers of a power bank word (``mem`` to ``rdata``). The
clock tree has 8 levels and a latency of 443 to 460 ps at WC after clock tree synthesis, against 12 levels and 555
to 576 ps in the first run, and the flow adds 113,243 hold buffers. The layout flow took 21.0 minutes at a peak of
8.0 GB.

After the filter shift moved into the coefficient conversion and the run clear came to wait for the tile's block,
ysr_pd was laid out a third time with the same settings and ysr_svd_sched once more, each by its own target. Both
passed every check, and both routed netlists were equal to their RTL. The results table gave their figures until
the run of ``make pnr`` above, in which ysr_pd misses setup (section Layouts that miss). The latest path of ysr_pd
at WC then ran from the read pointer of the filtered beat queue to the ``filt_beat`` port (+33.8 ps), and the whole
target took 25.6 minutes. ysr_svd_sched had its latest path from ``run_set`` into the ready count of a context.

The virtual clock of the ports takes one latency for both corners, the early one from the tree at BC and the late
one from the tree at WC, so hold repair pads an input that enters a register directly by the difference at WC. In
the first run, hold repair after clock tree synthesis found 47,862 endpoints that missed and stopped at its limit
of 114,737 buffers, with inputs still missing by up to 218 ps (``p_rd_a[31]`` into ``s1_sign`` of a coefficient
converter). The shorter tree of the second run narrows the difference from 220 to 177 ps, and the same repair
then ends within its limit, with 101,132 buffers.

The output FIFO of ysr_compound is placed as nine fakeregfile_64x64 macros, because the RAM wrapper takes
the 64-word register file macro for a one-read, one-write RAM of up to 64 words. It was placed as nine
fakeregfile_128x64 macros before, and their pins could not be routed cleanly. With the platform's layers (M2
to M7) the router left 1,583 violations, 1,578 of them within 0.2 um of the pin edge of eight of the nine
macros. Most were M4 spacing, end-of-line and corner violations against the macro's power straps (1,032) or
its other shapes (469). Each signal pin of the macro is a 0.024 um square of M4 at its edge, and the M4 power
straps begin 0.024 um further in. A wire that enters the pin on M4 from outside the macro is clean, but a via
dropped from M5 onto the pin has an M4 pad 0.046 um wide, which overhangs the pin towards the strap, and the
router drops such vias where a net arrives over the macro. A 10 um halo with 30% core utilization and a
placement density of 0.5 left 1,842 violations. Of the flow settings tried on a test design of one such macro
outside the repository (via-in-pin layers of M4 or M5, off-track routing, the platform's power grid for
blocks, a macro grid with M5 obstructions or with an M5 strap of its own near the pin edge, and a top routing
layer of M4), only the last removed the violations and left the macro connected to the power grid.

With signal routing held to M2 to M4 the router left no violation, but hold missed at both corners, by 61.3 ps
at BC on the frame outputs (``u_pack.u_fifo.u_head.storage[2][75]`` to ``frame[75]``) and by 8.4 ps at WC
(``ctl_s2[2]`` to ``ctl_s3[2]``). The clock nets were then routed and estimated on M3 and M4 alone. Hold
repair after global routing found 727 endpoints that missed and stopped at its buffer limit after 4,239
buffers. This run was repeated on the RTL before the change, with the same figures.

The pins of fakeregfile_64x64 have the same shape, but its power straps begin 0.072 um inside the pin, and
the router leaves no violation on the platform's layers. The cap on the routing layers is therefore gone.
Hold repair after global routing finds 307 endpoints that miss, and the routed unit meets hold with 2.6 ps
to spare at BC, into the write data of an accumulator bank (``sum_s3[31]``). The 64-word macro also takes
less area than the 128-word one, of which the FIFO used half the words.

Two other ways were weighed. A FIFO built from registers, nine slices of 64 entries of at most 64 bits behind
the RAM wrapper, was laid out by the same target and passed, with hold met by 8.8 ps at BC. It took 21,770
square micrometres of standard cells and a die of 56,535 at the layout build, against 2,051 and 21,575 with
the macros, and at full size the synthesis of the unit (``make synth TOP=ysr_compound LIST=rtl/compound.f``)
then estimated a miss of 160 ps on the accumulate of stage 3 (``scaled_s2`` to ``sum_s3``), against 12 ps to
spare with the macros. A registered frame output was not tried, because the failing paths started at the
head registers of the FIFO already and the slow-corner miss lay between two pipeline registers.

ysr_jacobi holds 20 fakeregfile_128x64 macros at full size, 256 words deep, and is likely to meet the same
violations, but at the layout build its rotation copies stay in registers.

Reset from an unknown state
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each routed netlist is simulated with the platform's cell models and without timing, from X on every net,
with ``rst_n`` low for 10 clock cycles and every other input at 0, and then two cycles out of reset. Every
output must then be known, except the data outputs listed in ``pnr/reset_data_outputs.txt``, each of which is
qualified by a valid signal that is known. The SRAM macros are simulated by the behavioural models in
``pnr/macro_models.sv``. Every unit of the table passes, and so did ysr_jacobi in its last layout.

ysr_rf_store has no valid output of its own. Its read data (``rd_even``, ``rd_odd``) come from macros that hold
X until written, and the beamforming lanes take them only under the valid bit of their ``lane_ctl``, so both
ports are listed as data. The image beat of ysr_pd is qualified by ``image_valid``, and the columns of its
projection read by ``p_rd_valid``, both of which are known after reset. These five ports were added to the
list after the first run of each unit failed on them, and the check was then run again on the same routed
netlists (``make -f tools/pnr.mk pnr-reset-UNIT``).

The filtered beat of ysr_pd (``filt_beat``) is qualified by ``filt_valid``. Its coefficient row (``coef_row``) is
read data of the coefficient store, which the MAC array of ysr_gram takes only a fixed number of cycles after its
own ``recon_req_valid``. Both were listed after the first run with the reconstruction failed on them, and the
check then passed on the same routed netlist (``make -f tools/pnr.mk pnr-reset-ysr_pd``) and on the second run.

The Gram write data of ysr_gram (``g_wr_data``) is qualified by ``g_wr_valid``, and its projection
accumulators (``proj_acc``) are written to the power bank of ysr_pd only under ``proj_valid``. Both were
listed after the first run of the 16-pixel build failed on them, and the run in the table passes.

ysr_svd_sched failed on four outputs that came with the reconstruction. ``image_start_velocity`` and
``filt_start_frames`` are qualified by ``image_start_valid`` and ``filt_start_valid``, and ``job_tail`` is
compared only with the pixels of a job's last tile. ``job_filter``, the filter settings of the selected job,
had no reset then, like the other job fields, and it is read outside a start. ysr_gram takes it at
``gram_start``, and ysr_pd reads it beside the valid of a reconstruction beat or an image beat, and in
``recon_tile_ready`` beside the velocity unit's ``tile_ready``, which is 1 after reset. The four ports were
listed and the check was run again on the same routed netlist (``make -f tools/pnr.mk
pnr-reset-ysr_svd_sched``), which then passed. ``job_filter`` is now reset and no longer listed, and in
``make pnr`` it is known after reset.

In ``make pnr`` the unit failed on ``image_start_record_beats`` (bits 5 to 2), the record length of the adaptive
cutoffs. It is a field of the image start, and the DMA engine takes it into its record pages only under
``image_start_valid``, which is known after reset. The port was listed as data and the check was run again on the
same routed netlist (``make -f tools/pnr.mk pnr-reset-ysr_svd_sched``), which then passes.

Layouts that miss
~~~~~~~~~~~~~~~~~

ysr_pd misses setup at WC in ``make pnr`` on the RTL with the adaptive cutoffs. The layout is routed with no
violation, meets hold at both corners, is equal to its RTL and passes the reset check, but 514 endpoints miss
setup at WC, with a total of -17,551 ps. The worst three paths all run from the input ``adaptive`` to bits of
the output ``image_beat`` (-56.8 ps into bit 400), and the worst path between registers meets with 19.6 ps to
spare in the velocity unit (``s0_before`` to ``s1_bc``). The repair after global routing ended with 4.0 ps to
spare on ``image_beat`` by its estimate, and extraction took that away.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - ysr_pd, ``make pnr``
   * - cells after synthesis, registers
     - 518,957, 116,722 (estimate meets the clock with 13 ps to spare)
   * - cells after repair, hold buffers among them
     - 962,081, 11,190
   * - area (cells / die)
     - 91,188 / 221,370
   * - nets routed, open, DRC
     - 644,848, 0, 0
   * - setup WC
     - -56.8, from the input ``adaptive`` to the output ``image_beat[400]``
   * - hold BC
     - +15.3, between two accumulators of the velocity unit (``acc_q``)
   * - setup BC, hold WC
     - +164.3, +10.1
   * - layout flow, whole target
     - 54.1 minutes at a peak of 7.8 GB, 65.3 minutes

``adaptive`` is the record setting of the job (``record_on`` of ysr_pd_image), and it picks the owner of the
image stream in the same cycle, so it steers the select of every bit of ``image_beat`` from a port to a port.
The two port delays of 500 ps leave this path about 400 ps of the cycle at WC, less than it takes to fan the
select out to 517 bits. The setting is constant during a job, so it can be taken into a register of ysr_pd at
the start of the image stream, which removes the path from port to port.

ysr_pd now takes the record setting and the velocity setting of the image stream into registers of its own,
one cycle after the scheduler's job settings, and an assertion checks that both copies equal their inputs
while the image stream is valid. The second run (``make -f tools/pnr.mk pnr-unit-ysr_pd LAYOUT_CORES=3``) on
that RTL is routed with no violation and no open net, and meets setup at WC with 63.2 ps to spare, in the
velocity unit (``s0_before`` to ``s1_bc``), and hold at BC with 16.0 ps, between two accumulators of the same
unit. Its synthesis step gives 520,594 cells, of which 116,764 are registers, and meets the clock with 4 ps to
spare by its estimate. Hold repair added 9,800 buffers (1.0%). The disk of the machine filled while the flow
wrote its final netlist, so the final report step was run again from the saved layout, and the check, the
equivalence check and the reset check were run by their own targets on its result. The routed netlist is
equal to its RTL and leaves reset with every output known but the data outputs listed for the unit. The flow
stages took 29 minutes in all.

ysr_jacobi was laid out a third time, on the RTL with 4 rotation lanes, by ``make -f tools/pnr.mk
pnr-unit-ysr_jacobi LAYOUT_CORES=4``. It is routed with no violation, the equivalence check proves it equal to
its RTL and it leaves reset with every output known, but setup misses at WC and hold at BC. The table gives
the figures in the units of the layout results table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - ysr_jacobi, 4 lanes
   * - cells after synthesis, registers
     - 343,798, 65,153 (estimate meets the clock with 42 ps to spare)
   * - cells after repair, hold buffers among them
     - 755,836, 92,052
   * - area (cells / die)
     - 68,279 / 167,324
   * - nets routed, open, DRC
     - 541,786, 0, 0
   * - setup WC
     - -152.3, from ``u_access.read_from_v[24]`` to ``u_access.data[418]``
   * - recovery of ``rst_n`` at WC
     - -81.3, into ``u_access.copy_write[42]``
   * - hold BC
     - -3.5, from ``u_access.copy_word[4][25]`` to the output ``a_req[409]``
   * - setup BC, hold WC
     - +332.0, +17.7
   * - layout flow, whole target
     - 25.9 minutes at a peak of 6.4 GB, 32.7 minutes

The store ports keep 27,726 bits at 4 lanes, because they are set by the 64 banks of A and V. With every second
track the die edge at the default utilization holds far fewer places, so ``pnr/config.mk`` gives this unit a
core utilization of 30% and places its pins on every track. The die is then 409 micrometres on a side, with
33,968 places.

The setup miss comes from the shape of the read crossbar. Bit j of every bank feeds the same 64-to-1 mux of a
slot's read word, so pin placement puts bit j of all 128 read words together (bit 34 lies within 25
micrometres of the north edge), and the 96 bits of one bank end up on all four edges. The select between A
and V of a bank (``read_from_v``) drives a mux at every one of those bits, and on the latest path it passes 21
inverters and buffers, 1.01 ns, before the five levels of the crossbar. The recovery miss is on the same
per-bank flags, which are spread over the die with their loads and take ``rst_n`` with a 500 ps input delay.
Both paths have since been changed in the RTL. Each bank's selected word (``read_word``) is now registered
between the select and the crossbar, so ``read_from_v`` has a cycle for the wire and the select alone (on the
latest path above the select ended 0.37 ns before the required time). The per-bank flags of the read side and of
the copy (``read_from_v``, ``copy_read_done``, ``copy_write`` and the read flags of the issue stage) are reset
from a copy of ``rst_n`` made by ysr_sync in ysr_jacobi, so their recovery path starts at a register. The copy
is released two cycles after ``rst_n``, and ``start_ready`` follows it one cycle later. The added read cycle
would add one cycle to every step of a sweep at small N, so the first element of a feeding item now enters the
parameter unit straight from the lane results, one cycle earlier than through the feed queue. At 16 lanes the
7-sweep job at N = 32 takes 26,424 cycles against 26,408 before (``dv/run.py jacobi``, RandomEnsemble32).
ysr_jacobi alone has not been laid out on this RTL. Its layout is replaced by that of ysr_eigensolver below,
in which the store ports are internal nets.

The hold miss at BC is on an output fed from a register through one mux. Hold repair at clock tree synthesis
stopped at its buffer limit (84,990 buffers), and the virtual clock of the ports takes one latency for both
corners, which the flow reports as reading port paths worse than they are. A layout setting that raises the
buffer limit was not tried, because this run was the unit's last attempt at this release.

The two earlier runs kept the full multiply arrays and store ports at the layout build, because the tile
stayed at 64 pixels and the eigensolver's lanes and banks did not then scale with the configuration. Neither
reached a routed result (``make -f tools/pnr.mk pnr-unit-UNIT LAYOUT_CORES=3``). The figures below are the
flow's own estimates at the step where each run stopped, not sign-off figures. ysr_svd, which contains both
units, and ``ysr_top`` are not laid out.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - unit
     - result
   * - ysr_gram, 64 pixels
     - The synthesis step meets the clock with 7 ps to spare (742,166 cells, 98,798 registers). After clock tree
       synthesis the layout holds 1,007,974 instances, 157,469 of them hold buffers, in 173,028 square
       micrometres. Setup misses by 342 ps at the slow corner, from the ``tiles`` port into ``pending_q`` of
       ysr_tile_fetch, and by 297 ps between registers, on the 20-bit high half of the adder tree's root in
       ysr_mac_array, which the flow builds as a chain of full adders. Hold misses by 164 ps at the fast
       corner on port paths. The run was stopped after global routing (1,104,174 nets, overflow on 280
       edges), because the machine ran short of memory.
   * - ysr_jacobi, 16 lanes
     - The synthesis step meets the clock with 14 ps to spare (884,169 cells, 134,364 registers). The unit has
       no macro at the layout build, because its rotation copies of 1,536 bits stay in registers. Pin
       placement fails at the default utilization (27,727 port bits against 22,004 places), so a second run
       used a core utilization of 27%. The router then reached no violation in its fifth iteration, and the
       step after routing ran out of the machine's memory at 23.7 GB. At global routing, setup missed by 968
       ps at the slow corner, from ``u_access.copy_write[14]`` to the output ``a_req[1435]``, and by 726 ps
       between registers (``u_access.item_data_next_is_v`` to ``data[2965]``). Hold missed by 149 ps at the
       fast corner on the combinational copy from ``v_rsp`` to ``a_req``, with 65,514 hold buffers added.

Between the second and third runs of ysr_jacobi, the copy from ``v_rsp`` to ``a_req`` was registered, so no
path runs from one store port to another. The read-side selects (``item_data_next_is_v``, ``read_to_v`` and
``read_live`` of the second run) are held in one register per bank, and the words of A and V are selected per
bank before the crossbar to the block units. The number of rotation lanes follows ``rot_lanes``, which is 4 at
the layout build (Jacobi eigensolver and SVD store). The synthesis step of the layout flow then met the clock
with 42 ps to spare in 343,798 cells, against 884,169 cells and 134,364 registers with 16 lanes.

ysr_eigensolver, the solver with its store, is laid out from the layout build by ``make -f tools/pnr.mk
pnr-unit-ysr_eigensolver LAYOUT_CORES=4``, so the 27,726 store port bits of ysr_jacobi become internal nets and
the unit has 873 port bits. It takes the flow's common settings (45% core utilization, pins on every second
track), and ``pnr/config.mk`` has no entry for it. At the layout build every bank of the store holds 8 words, 768
bits in A and 512 in V, below the 4,096 bits from which the RAM wrapper takes a macro, so the store is built from
registers and the unit has no macro. The synthesis step gives 651,904 cells, of which 164,500 are registers, in
100,502.7 square micrometres, and meets the clock with 1 ps to spare by its estimate, on a multiplier of the
second rank of a block unit (``s1_low_high`` to ``s2_product``). The RTL of the run has the registered read word
and the reset copy described above.

The first run was stopped for lack of time in global routing, 106 minutes into the layout flow and 118 minutes
into the whole target, so it has no routed result, equivalence check or reset check. The machine was shared with
other runs throughout. The core is 223,129 square micrometres at 45%. Global placement took 37.6 minutes at a
peak of 5.3 GB, and clock tree synthesis with its repair 41.0 minutes at a peak of 7.4 GB. The clock tree has
8,715 buffers in 10 levels, with a latency of 482 to 491 ps at WC. The figures below are the flow's estimates
after placement and repair (``3_resizer.rpt``), not sign-off figures. After clock tree synthesis
(``4_cts_final.rpt``) setup misses by 377.4 ps at WC with 21,297 endpoints that miss, at the read register of an
A bank (``u_store.g_bank[63].u_a.rdata[35]``). Hold repair inserted 11,459 buffers for 9,407 endpoints, did not
reach its 10 ps margin everywhere, and left no hold violation by the flow's count. Global routing had overflow
on 64,605 edges in its third extra iteration when the run was stopped.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - figure
     - ysr_eigensolver, 4 lanes, after placement and repair
   * - setup WC
     - -589.8, from the input ``p_rd_col_b[2]`` to the read register of an A bank
       (``u_store.g_bank[28].u_a.rdata[29]``)
   * - setup WC between registers
     - -408.9, from the column reversal flag (``u_jacobi.done_sweeps[0]``, which synthesis joined with
       ``map_reverse``) to the read register of a V bank (``u_store.g_bank[34].u_v.rdata[40]``)
   * - recovery of ``rst_n`` at WC
     - -5.2, into ``u_jacobi.stat_skips[4]``
   * - recovery of the per-bank flags at WC
     - +1,281.5, from the reset copy ``u_jacobi.u_bank_reset`` into ``u_access.copy_write[12]``
   * - endpoints that miss setup
     - 41,385

Both setup misses lie on the Gram and projection ports of the store, which had not been laid out before. A port
request reaches the read registers of the banks in one cycle through the column reversal of the projection port
(``map_size - 1 - col``), the bank and address of the entry and the request of each of the 64 banks, which are
spread over the die. The path takes about 2.0 ns from a register, and the input delay of 500 ps leaves 1,117 ps
from a port. Registering the port requests alone would therefore not close it. The store's own ports need the
pipeline of the solver side: the entry's bank formed and registered as a one-hot request per bank, with its
address, before the banks. This adds at least one cycle to the read latency of the Gram and projection ports
and changes the timing that ysr_gram and ysr_pd rely on. The read crossbar of the solver, on which ysr_jacobi
missed, is not on the worst path of either group in this report, which lists one path per group.

For the second run the store registers the requests of the Gram, projection and eigenvalue ports twice before
its banks (Jacobi eigensolver and SVD store, section Ports). The first stage forms the bank and address of each
entry, with the column reversal taken from copies of ``map_reverse`` and ``map_size`` that the store registers
itself. The second stage holds a request flag and an address per bank, and the bank's own flag selects between
the port request and the solver's. A port path therefore ends in the first stage, and the reversal flag reaches
only the decode of that stage. The address registers that every bank loads alike are kept apart per bank,
because synthesis otherwise joins them into one register that drives the word selects of all 64 banks. The
write data of a Gram write is not kept apart, and synthesis holds it in one register per half. The read
latency of the three ports grows from 2 to 4 cycles (``GramReadLatency`` in ysr_svd_pkg), and a Gram write
reaches its bank 2 cycles after the port. ysr_gram issues its store read two cycles earlier in its side
pipeline, the coefficient latency grows from 5 to 7 cycles, and the Doppler pass and the scan of the cutoff
unit take two cycles more each. ysr_jacobi is unchanged, and RandomEnsemble32 takes 26,424 cycles as before
(``dv/run.py jacobi``).

The synthesis step of the second run (``make -f tools/pnr.mk pnr-synth-ysr_eigensolver LAYOUT_CORES=4``)
gives 658,224 cells, of which 165,729 are registers, in 100,579.4 square micrometres, and meets the clock with
27 ps to spare by its estimate, on a multiplier of the first rank of a block unit (``read_odd`` to
``s1_low_low``).

The second run of ``make -f tools/pnr.mk pnr-unit-ysr_eigensolver LAYOUT_CORES=4`` finished clock tree
synthesis 34 minutes into the layout flow and global routing with its repair after 46 minutes, on a machine
loaded well beyond its cores. The first run was stopped in global routing after 106 minutes. Global placement took 9.1 minutes at a peak of 5.5 GB, and clock tree synthesis with its repair 18.2
minutes at a peak of 7.7 GB. The clock tree has 8,838 buffers, with a latency of 486 to 497 ps at WC. The
table gives the flow's estimates after each step, not sign-off figures. The port paths of the store no longer
appear: after placement the latest path runs on the solver side, from an issue register of the solver
(``u_jacobi.u_issue.read_entry``) through its bank decode to the read register of an A bank, and the output
``g_rd_data`` meets with 226 ps to spare. After clock tree synthesis and after global routing setup and hold
meet. Global routing ended its seventh extra iteration with overflow on 39,504 edges (43,023 tracks) and no
edge short of tracks, and the flow reports 11.2% of the die above what detailed routing can fill.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - figure, ysr_eigensolver, 4 lanes
     - after placement and repair (``3_resizer.rpt``)
     - after clock tree synthesis (``4_cts_final.rpt``)
     - after global routing (``5_global_route.rpt``)
   * - setup WC
     - -99.4, ``u_jacobi.u_issue.read_entry[130]`` to ``u_store.g_bank[32].u_a.rdata[87]``
     - +7.2, ``u_jacobi.u_issue.read_entry[79]`` to ``u_store.g_bank[49].u_a.rdata[26]``
     - +37.7, inside the reciprocal square root of the parameter unit
   * - endpoints that miss setup
     - 56
     - 0
     - 0
   * - recovery of ``rst_n`` at WC
     - -18.5, into ``u_jacobi.u_issue.item_return[1]``
     - +60.8
     - +106.7
   * - hold BC
     - no violation
     - +10.0, at the repair margin
     - +10.0, at the repair margin
   * - instances, hold buffers added
     - 783,556
     - 799,263, 7,167
     - 3,555 more

Detailed routing took 6.0 minutes at a peak of 10.7 GB and left no violation from its sixth iteration on. After
extraction of the routed layout setup meets at WC with 32.6 ps to spare, from ``u_jacobi.u_issue.read_entry[30]``
to the read register of a V bank (``u_store.g_bank[20].u_v.rdata[45]``), and hold at BC with 8.2 ps, inside the
reciprocal square root of the parameter unit. The layout flow took 56.2 minutes. The reset check passes, with
``g_rd_data``, ``p_rd_a``, ``p_rd_b`` and ``p_diag`` unknown after reset and listed as data. The equivalence check ends undecided (exit 2) on its control rule. It finds no
partner of its own in the reference for ``u_jacobi.u_bank_reset.stages[1]``, the second stage of the reset copy
of ysr_jacobi (a ysr_sync), whose first stage the routed netlist holds twice, one copy added in layout. The
same job with the control rule off, run by hand on the same netlists, proves the routed netlist equal to its RTL
(exit 0, 21 minutes). That rule looks for pulses on clocks and clears that the reference lacks, so glitches on
the copied reset stage are not checked.

The routed netlist does not in fact hold a copy. The synthesized netlist of the unit has one flop for each of
the two stages of ``u_jacobi.u_bank_reset``, and so has the routed netlist of a third layout in ``make pnr
BUILD=build LAYOUT_CORES=3 -j2``, which was made with both flops marked by ``set_dont_touch`` after the
floorplan. Its equivalence check still ends undecided (exit 2) with the same finding, after 26 minutes at a
peak of 14.1 GB. A small design with one ysr_sync whose output clears 16 flops, compared with its own
synthesized netlist and with no layout at all, ends the same way in one second, also with the two stages
written as two separate registers and with every job setting that concerns clears and synchronizers. The
same design with the 16 flops cleared at the clock edge by the synchronizer's output is proved equal. The
undecided check therefore comes from a register inside the unit that drives asynchronous clears, which the
check cannot pair with the reference, where such a register is a word cell with a generated name. The marking
was taken out of the layout settings again.

The third layout is routed with no violation and no open net and passes the reset check, but it misses setup
at WC by 10.5 ps, from the bank select of the projection return (``u_store.proj_bank_held``) to ``p_rd_b[6]``.
Hold is met at BC with 7.4 ps and at WC with 1.0 ps to spare, and hold repair added 10,567 buffers (0.9%). Its
synthesized netlist is the one of the second run, which met setup with 32.6 ps to spare. The third run differs
from it in the marked flops and in three cores in place of four. The layout flow took 138.9 minutes on a
machine loaded well beyond its cores.

Two changes in the RTL follow from these runs. The per-bank flags of the solver's read side and copy are now
cleared at the clock edge while the reset copy is low (chapter Jacobi eigensolver and SVD store, section Store access), so no
register of the unit drives an asynchronous clear and the flags still have no recovery path from the port. The
returns of the Gram and projection ports of ysr_svd_store now hold their bank as one pick flag per bank and per
return, registered one cycle before the data and kept apart in synthesis, in place of one bank index in front
of the 64-to-1 select of every bit. The select is an AND-OR of the bank words with their pick flags, and the
return latency is unchanged.

Hold of ysr_eigensolver is repaired 20 ps past zero, as for ysr_pd (``HOLD_SLACK_MARGIN`` in
``pnr/config.mk``), because with the common margin of 10 ps an input into the Gram write data register of the
store (``g_wr_data`` to ``u_store.gram_wr_data_q``) fell short of hold at WC. The layout on the present RTL
(``make -f tools/pnr.mk pnr-unit-ysr_eigensolver BUILD=build LAYOUT_CORES=3``) is routed with no violation and
meets hold at WC with 22.4 ps and setup at WC with 10.0 ps to spare. Its latest path at WC lies inside the
FP32 adder of a rotation lane (``u_add.s1_shift`` to ``s2_sum``), and hold repair adds 53,600 buffers (4.0%).
The strict equivalence check proves the routed netlist equal to its RTL (exit 0). The reset check passes with
``g_rd_data``, ``p_diag``, ``p_rd_a``, ``p_rd_b``, ``save_data`` and ``save_last`` unknown after reset, which
are listed as data outputs, each qualified by its valid.

In the tile fetch of ysr_gram, the tile count is now taken into a register at the start of a job, and issues
and returns are registered before they reach the pending count of their tag, so no port reaches
``pending_q`` through logic. A tag still shows as pending from the cycle after its first issue, and it shows
as idle one cycle later than before after its last return (design chapter on the SVD engine, section Tile
fetch and buffer). The suites ``svd_gram``, ``svd`` and ``svd_pd`` pass with this change.

ysr_gram is now laid out from ``ysr_pkg::YsrLayoutGramCfg``, the layout build with a tile of 16 pixels, which
cuts the multiply array and the tile rows to a quarter. ``tools/pnr.mk`` gives a unit its own configuration
through ``LAYOUT_UNIT_CFGS``, and every other unit keeps ``YsrLayoutCfg``. The synthesis step
(``make -f tools/pnr.mk pnr-synth-ysr_gram``) gives 184,142 cells, of which 25,411 are registers and 32 are
fakeram7_256x32 macros, in 37,560.2 square micrometres, against 742,166 cells at 64 pixels. It meets the clock
with 1 ps to spare by its estimate, and the latest path runs in the multiply array from ``s2_high_im`` into
``s3_im``.

The layout of the 16-pixel build was run twice by ``make -f tools/pnr.mk pnr-unit-ysr_gram LAYOUT_CORES=4``. The
first run, on the RTL before the split multiply array and the reconstruction, was routed with no violation, met
setup with 10.9 ps to spare at WC (``acc_high_im`` of a projection accumulator) and hold with 5.8 ps at BC, and was
equal to its RTL, but failed the reset check on two data outputs (section Reset from an unknown state). The second
run, on the RTL with both changes, passed every check. Its synthesis step gives 193,345 cells, of which 26,168 are
registers, in 38,539.4 square micrometres, and meets the clock with 11 ps to spare by its estimate. The flow adds
28,840 hold buffers. The latest path at WC runs from the high half of a projection accumulator (``acc_high_re``) to
the output ``proj_acc``, and hold at BC is tightest into the write data of a tile buffer macro. The layout flow
took 11.5 minutes at a peak of 3.7 GB, and the whole target 15 minutes.

A third run, on the RTL with the split Gram write-back and the accumulator stage and with the minimum port delays
at the reference flop, gave the figures of the layout results table before the run of ``make pnr`` above. Its
synthesis step gives 201,267 cells, of which 29,073 are registers, in 39,757.3 square micrometres, and meets the
clock with 3 ps to spare by its estimate. The flow adds 1,819 hold buffers (0.5% of the cells), against 28,840 in
the second run, and 351 of them at clock tree synthesis. The latest path at WC runs from a pixel operand into a low
partial product of stage 1 (``s0_xr`` to ``s1_low``), and hold at BC is tightest from the low half of the
write-back into the Gram write data (``rmw_low_im`` to ``g_wr_data``). The layout flow took 31.8 minutes at a peak
of 3.6 GB on a machine loaded well beyond its cores. The routed netlist is equal to its RTL and leaves reset with
every output known but ``g_wr_data`` and ``proj_acc``, which are listed as data. The whole target took 40 minutes,
with 6.3 GB in its largest step. In ``make pnr`` the synthesis step gives 201,735 cells and meets the clock with 20
ps to spare by its estimate, the flow adds 2,637 hold buffers (0.8%), and the latest path at WC runs from a pixel
operand into a low partial product of stage 1 (``s0_xi`` to ``s1_low``, +70.1 ps). The layout flow took 22.4
minutes at a peak of 3.5 GB.

Netlist of the reduced top
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr-top`` takes ``ysr_top`` at the layout build through synthesis, a reset check, a record of the
end-to-end test and its replay on the netlist. It ran in 11 minutes 44 seconds at a peak of 14.5 GB on the RTL of
this release, and every step passed. The netlist is not placed. The figures of this section were taken while
the layout build still had 16 rotation lanes, and ``make pnr-top`` has not been run with 4. On the RTL with 4
lanes, EndToEnd at the layout build passes (``dv/run.py top_layout_record --slow``, 341 s).

On the present RTL, with the registered store ports and the split Gram write-back, ``make pnr-top`` ran in 16
minutes. Its synthesis step gives 2,386,919 cells, of which 480,238 are registers, and estimates a miss of 9 ps
on the low half of a projection accumulator (``acc_low_re``), against 89 ps before the split. The reset check
passes, and the replay of EndToEnd on the netlist runs 22,251 cycles with no mismatch (137 s at a peak of 4.0
GB). The replay on the RTL also matched every cycle, but the simulator reported 64 failures of the store
assertion port_requests_follow_port, in eight bursts of eight consecutive cycles, so that step and the target
failed.

The first failure came at 21,131 ns, two cycles after a projection read whose second column (``p_rd_col_b``)
was unknown. Every failure followed such a read. Each burst is the last pair of a projection pass over an odd
selection of 7 columns, whose second slot lies past the selection count (``column_b_valid`` low). ysr_pd_rank
took the column of that slot from an entry of its column list that no job had written, so the four-state
simulator carried X through the bank decode of the store into the read flag of every A bank
(``port_a_rd_q``), and the assertion found no bank read. Verilator gives the entry a value, so one bank was
read and its word was dropped by the coefficient path. The assertion states the projection port as
it is specified (Jacobi eigensolver and SVD store, section Ports), where every request reads both columns, and
it was not changed. ysr_pd_rank now names column 0 for a slot past the selection count, so every projection
request carries a known column. ``dv/run.py svd_pd`` and ``dv/run.py svd`` pass with this change.

The assertion still catches a fault in the store's port stages. A copy of ysr_svd_store with one deliberate
test fault, the V read flag of every odd-numbered bank held low in the second port stage, was replayed by hand
with the command of ``pnr-top-replay-rtl`` against the record of EndToEnd. The assertion failed from 21,023 ns
on, and the replay reported its first mismatch on ``m_axi_wdata`` in cycle 17,610.

``make pnr-top BUILD=build`` then passed on the RTL with this change and before Jacobi save and restore, in 94 minutes on a machine loaded far
beyond its cores. The synthesis step gives 2,366,913 cells, of which 480,238 are registers, and estimates a miss
of 29 ps on the low half of a projection accumulator (``acc_low_im``), and its largest resident size was 13.4
GB when read. The reset check passes, and the rate runs give 267.5 cycles per second out of reset. The suite
``top_layout_record`` passes and records 22,251 cycles. The replay on the RTL matches every cycle with no
assertion failure (13 s, 0.7 GB), and the changed, the short and the missing record each fail with their own
message (the planted change on ``m_axi_wdata`` in cycle 5083). The replay on the netlist runs all 22,251 cycles
with no mismatch, in 684 s at a peak of 4.6 GB.

``make pnr-top BUILD=build`` was run once more after the last run of ``make pnr``, on the same RTL, and failed.
Its synthesis step was stopped by the kernel for lack of memory after 3 minutes, at 12.3 GB resident, while
another run on the shared machine held about 9 GB, so the reset check, the rate and the replay on the netlist
have no result. In the same run ``pnr-top-record`` failed. The suite ``top_layout_record`` selects its test by
the name ``EndToEnd``, which also selects ``FilteredEndToEnd``. EndToEnd passed (22,240 cycles by the
testbench's count), but FilteredEndToEnd ran after it on the same build, failed after 801 ns because the run of
context 0 was refused (cause 0x4), and left a record of only 399 cycles. ``pnr-top-replay-rtl`` replayed that
record on the RTL with no mismatch, but found no cycle after 5,000 in which to plant a change, and failed.

On the RTL with Jacobi save and restore, ``make pnr-top`` first stopped in synthesis, because the beat buffer
of the eigensolver's save read-out held 8 beats of 513 bits in flops, 4,104 bits, over the limit of 4,096 bits
for a memory that synthesis keeps in registers. The last flags now have a buffer of their own beside the 512-bit
beats (assertion beat_buffers_in_step). The run after that change passed every step in 102.5 minutes on a
machine loaded far beyond its cores. Synthesis gives 2,425,928 cells, of which 493,488 are registers, and
estimates a miss of 11 ps on the low half of a projection accumulator (``acc_low_im``). The reset check passes
with the same 11 AXI payloads unknown, and the netlist runs 110.0 cycles per second out of reset.
``top_layout_record`` passes and records 22,251 cycles. The replay on the RTL matches every cycle with no
assertion failure (30 s, 0.7 GB), the planted change on ``m_axi_wdata`` is reported in cycle 5083, and the short
and the missing record are refused. The replay on the netlist runs all 22,251 cycles with no mismatch, in
1,006 s at a peak of 4.1 GB.

On the present RTL, with the busy hand-overs, the wider group count of ``ysr_top`` and the mends of the DMA
engine, the power unit and the eigensolver, ``make pnr-top BUILD=build TOP_CORES=3`` passed every step.
Synthesis gives 2,443,530 cells, of which 493,350 are registers, and meets the clock with 17 ps to spare by its
estimate, on the same projection accumulator (``acc_low_im``). The reset check passes with the same 11 AXI
payloads unknown. ``top_layout_record`` passes and records 22,251 cycles, the replay on the RTL matches every
cycle, the planted change on ``m_axi_wdata`` is reported in cycle 5083, the short and the missing record are
refused, and the replay on the netlist runs all 22,251 cycles with no mismatch (286 s at a peak of 5.0 GB).

The synthesis step of the layout flow gives 2,494,188 cells, of which 449,631 are registers, and 249 macros
(240 fakeram7_256x32 and 9 fakeregfile_128x64), in 448,418.0 square micrometres. It estimates that the netlist
misses the clock by 89 ps, on the low half of a projection accumulator in ysr_mac_array (``s3_re`` to
``acc_low_re``), a path that meets with 7 ps to spare when ysr_gram is synthesized alone.
The accumulators now take the products from registers of their own one stage later (section Changes for
timing), and ``make pnr-top`` has not been run since, so the reduced top has not been checked with that
change.

These figures come from the RTL before the changes described above to the compound output FIFO, the RAM
wrapper and the tile fetch, and ``make pnr-top`` has not been run since. Its nine fakeregfile_128x64 macros
are the compound output FIFO, which now takes fakeregfile_64x64.

The netlist is simulated with the platform's cell models without timing and the behavioural models of the SRAM
macros, with every net starting at X. From reset it leaves every control output known, and the 11 outputs that
stay unknown are AXI payloads beside a valid at 0, listed in ``pnr/reset_data_outputs.txt``
(step ``pnr-top-reset``).

The end-to-end test runs on the netlist as a replay at the ports. EndToEnd is first run on the RTL of the same
build, where it passes against the reference model, and the testbench writes every input and output of
``ysr_top`` once a cycle at the falling clock edge (step ``pnr-top-record``, 21,995 cycles). The replay
testbench ``ysr_top_replay_tb`` drives the netlist with the recorded inputs and compares ``irq`` and every
valid and ready in every cycle, and each payload while its valid is high. An unknown bit is a mismatch. The
replay runs on the RTL against its own record with no mismatch, and fails as it should on a record with one
output changed, a record cut short and a missing record (step ``pnr-top-replay-rtl``). On the netlist it runs
all 21,995 cycles with no mismatch, in 115 s at a peak of 4.7 GB (step ``pnr-top-replay``). The replay compares
the netlist with the RTL at the ports, and timing is not simulated. The Python testbench cannot run on the
netlist directly, because the simulator runs out of memory once the interpreter starts in its process
(``make -f tools/pnr.mk pnr-top-test``, which ``make pnr-top`` does not run).
