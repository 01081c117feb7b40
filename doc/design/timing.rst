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
includes the SRAM macros. Cells count standard cells and macros.

.. list-table::
   :header-rows: 1
   :widths: 16 11 11 10 52

   * - unit
     - cells
     - area
     - worst slack (ps)
     - measured by
   * - ysr_bf_datapath
     - 813,019
     - 103,746.7
     - -94
     - ``make synth TOP=ysr_bf_datapath LIST=rtl/bf_datapath.f``
   * - ysr_compound
     - 10,080
     - 218,482.5
     - +8
     - ``make synth TOP=ysr_compound LIST=rtl/compound.f``
   * - ysr_fire_sched
     - 12,178
     - 1,718.6
     - +6
     - ``make synth TOP=ysr_fire_sched LIST=rtl/fire_sched.f``
   * - ysr_rf_ingress
     - 5,198
     - 775.6
     - +28
     - ``make synth TOP=ysr_rf_ingress LIST=rtl/rf_ingress.f``
   * - ysr_rf_store
     - 19,477
     - 266,862.6
     - +24
     - ``make synth TOP=ysr_rf_store LIST=rtl/rf_ingress.f``
   * - ysr_delay_gen
     - 1,057,230
     - 138,922.9
     - +1
     - ``make synth TOP=ysr_delay_gen LIST=rtl/delay_gen.f``
   * - ysr_dma
     - 91,148
     - 22,667.1
     - +1
     - ``make synth TOP=ysr_dma LIST=rtl/dma.f``
   * - ysr_regs
     - 62,980
     - 10,288.2
     - +4
     - ``make synth TOP=ysr_regs LIST=rtl/regs.f``
   * - ysr_gram
     - 799,780
     - 144,390.2
     - +2
     - ``make synth TOP=ysr_gram LIST=rtl/svd.f``
   * - ysr_svd_sched
     - 12,240
     - 1,581.3
     - +3
     - ``make synth TOP=ysr_svd_sched LIST=rtl/svd.f``
   * - ysr_pd
     - 165,163
     - 25,279.7
     - +2
     - ``make synth TOP=ysr_pd LIST=rtl/svd.f``

ysr_compound holds 64 fakeram7_2048x39 macros (the two accumulator buffers) and 9 fakeregfile_128x64 macros
(the output FIFO). ysr_rf_store holds 768 and ysr_gram 128 fakeram7_256x32 macros, ysr_dma 32 and ysr_regs 4
fakeregfile_128x64 macros. ysr_gram, ysr_svd_sched and ysr_pd are parts of the SVD engine and are built from its
file list. ysr_pd holds no macro, and its latest path runs from a scaled projection into the first stage of a
power lane's square. The synthesis of ysr_delay_gen takes about 10 minutes and that of ysr_bf_datapath about 2
minutes, with four threads.

Two units are not in the table, because synthesis stops before mapping: ysr_jacobi, and so ysr_svd, which
contains it. The rotation table rot_cos (2 x BlocksMax words of 32 bits, 8,192 bits) is inferred as a memory above
the 4,096 bits that are built from registers, and rot_sin beside it (16,384 bits) is written the same way. They
are read by every rotation unit, so they belong in packed register banks rather than behind a RAM wrapper. With
the projection banks of ysr_pd behind the RAM wrapper, rot_cos is the only memory that ``make synth TOP=ysr_svd
LIST=rtl/svd.f`` reports.

Paths that miss
---------------

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - unit
     - latest path
     - logic on the path and remedy
   * - ysr_bf_datapath
     - g_lane[127].u_lane.interp_q_s5 to high_qc_s6
     - the high half of a rotation product, the signed 10 bits of v times the 16-bit phasor. Synthesis sizes
       every lane stage to just fit the period, so each one has only a few picoseconds to spare before the wire
       load of the whole block is counted. Splitting v into three parts, or copying the phasor registers, did
       not help (below).

Changes for timing
------------------

The weighted phasor of the beamforming lane, which missed by 138 ps, is now formed as two partial products in
stage 4 (the weight times the upper 7 and the lower 8 bits of the table magnitude) and summed in stage 5,
which before only delayed it (design chapter on the beamforming datapath). The latency stays at 16 cycles,
and the unit has 102,892 registers against 96,492. The phasor paths now meet the clock, and the latest path
of the unit moved to the rotation products of stage 6, with -94 ps. Two further changes were built and not
kept. A split of v into a signed 6-bit part and two unsigned 7-bit parts, with the two lower parts summed in
stage 7, gave -210 ps on a 6 by 16 bit product (``interp_q_s5`` to ``high_qs_s6``). A second copy of the
phasor registers for the low halves of the rotation gave -87 ps, with the latest path back on the phasor
partial products (``sin_s3`` to ``sin_low_s4``).

The -359 ps of the earlier variant is the figure that the line "worst slack" of tools/synth_report.tcl gives
on every build of this unit, so that variant was most likely judged by it. That line times the netlist before
repair, with ideal clocks and wire load by fan-out alone, and it always points at the sine table
(``cos_index_s2`` to ``cos_s3``), with -368 ps on the unsplit lane and -359 ps after the split above. The
results table gives the layout estimate of the synthesis log instead. The variant's other change does make the
unit worse. Rebuilt with the output register taken out and the lane as now, the unit gave -280 ps by the
layout estimate on the same rotation path, and synthesis reported the clock out of reach. The output register
therefore stays.

In the beamforming lane the sine table now gives magnitudes, and the sign is applied after the weighted phasor
product (design chapter on the beamforming datapath). This removed a 16-bit negation behind the table and
turned the 17 by 16 bit signed product into a 16 by 15 bit unsigned one. The selection of s[n] and s[n+1] moved
in front of the sample registers. The latency is unchanged at 16 cycles.

The projection banks of the power Doppler unit (24,576 bits) were a register array above the 4,096 bits that
synthesis builds from registers, so ysr_pd did not synthesize. They are now 16 instances of ysr_ram_1r1w of 1,536
bits, one per drain slot, which the wrapper builds from registers (design chapter on the SVD engine). The
registered read adds one cycle to the power lanes.

The output FIFO of the compound accumulator (64 beats of 517 bits) was built from registers and exceeded the
4,096 bits that synthesis builds from registers, so the unit did not synthesize. It now keeps its entries in a
RAM behind ysr_ram_1r1w (design chapter on the compound accumulator).

In the DMA frame writer, frame_ready missed by 68 ps: in the decide state it waited for the add and compare that
check whether the frame fits the current buffer. frame_ready in the decide state now comes only from the
frame's drop flag and the registered dead state of the context, so frames of a dead context are still taken at
full rate. A frame that is dropped or refused is taken from the cycle after the decision, one cycle later
than before. The unit now meets the clock with 1 ps to spare, and its latest path runs from the record
pointers to frames_written.

In the delay generator's bank load, z0_square is now added to the low partial product of the lateral square
one stage earlier, so the square is a two-operand add of about 36 bits. Synthesized with that change and with
the sixteen start value units of the next section, the loader met the clock, and the latest path ran from the
walk's bank bit through the last-pixel compare and the take decision to the token_ready port, -48 ps with the
500 ps output delay. token_ready now comes from registers alone, because a token is taken only into an empty
waiting register, one cycle after the previous one has left it. This costs no cycle between full firings,
because the walk prepares the waiting token during the firing. The unit now meets the clock with 1 ps to
spare, and its latest path runs from the common pipeline into the lanes' step registers. Its area is 138,922.9
square micrometres, against 148,268.5 before these changes.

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
