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
     - 790,897
     - 100,673.0
     - -138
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
     - 1,143,527
     - 148,268.5
     - -4, before the change below; not measured since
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
   * - ysr_jacobi
     - 1,051,360
     - 130,611.8
     - -91
     - ``make synth TOP=ysr_jacobi LIST=rtl/jacobi.f``

ysr_compound holds 64 fakeram7_2048x39 macros (the two accumulator buffers) and 9 fakeregfile_128x64 macros
(the output FIFO). ysr_rf_store holds 768 and ysr_gram 128 fakeram7_256x32 macros, ysr_dma 32 and ysr_regs 4
fakeregfile_128x64 macros. ysr_jacobi holds 20 fakeregfile_128x64 macros (its five rotation copies) and
138,923 registers. ysr_gram and ysr_svd_sched are parts of the SVD engine and are built from its file
list. The synthesis of ysr_delay_gen takes about 24 minutes and that of ysr_bf_datapath about 5 minutes.

Two units are not in the table, because synthesis stops before mapping:

- ysr_pd: the projection bank pair bank_q of ysr_pd_power (24,576 bits) is inferred as a memory in registers.
  It has to move behind ysr_ram_1r1w or ysr_ram_sp, or be cut below the limit.
- ysr_svd, which contains ysr_pd. It has not been synthesized since ysr_jacobi was changed.

Paths that miss
---------------

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - unit
     - latest path
     - logic on the path and remedy
   * - ysr_bf_datapath
     - g_lane[41].u_lane.weight_s3 to wc_s4
     - the weighted phasor, a 16 by 15 bit product with its sign. Every lane stage is built to just fit the
       period, and the miss comes from the wire load that is estimated over the whole 100,000 square micrometre
       block. Timed without wire load, the same netlist meets the clock. A layout of the unit, where each lane
       is placed together, is needed to decide whether a further stage is worth its registers.
   * - ysr_jacobi
     - u_access.copy_write to a_req (write data of every bank)
     - the copy of V into A at the end of a job writes every bank of A, so this one flag selects the copy in
       front of all 64 write ports, behind the write crossbar and the 500 ps output delay of the unit. Every
       other writer now reaches the crossbar from registers. A copy flag replicated per bank group, or a copy
       that goes through the registered lane write entries, would remove the fan-out.
   * - ysr_delay_gen
     - u_load.z0_square to u_load.g_unit[23].square_d
     - a three-operand add of about 36 bits, with z0_square read by every unit, measured before the change
       below that leaves a two-operand add. The slack after the change has not been measured.

Changes for timing
------------------

In the beamforming lane the sine table now gives magnitudes, and the sign is applied after the weighted phasor
product (design chapter on the beamforming datapath). This removed a 16-bit negation behind the table and
turned the 17 by 16 bit signed product into a 16 by 15 bit unsigned one. The selection of s[n] and s[n+1] moved
in front of the sample registers. The latency is unchanged at 16 cycles. A variant that split the phasor and
the rotation products further (latency still 16, with the output register removed) gave 129,844 registers
instead of 96,492 and a worst slack of -359 ps, so it was not kept.

The output FIFO of the compound accumulator (64 beats of 517 bits) was built from registers and exceeded the
4,096 bits that synthesis builds from registers, so the unit did not synthesize. It now keeps its entries in a
RAM behind ysr_ram_1r1w (design chapter on the compound accumulator).

In the DMA frame writer, frame_ready missed by 68 ps: in the decide state it waited for the add and compare that
check whether the frame fits the current buffer. frame_ready in the decide state now comes only from the
frame's drop flag and the registered dead state of the context, so frames of a dead context are still taken at
full rate. A frame that is dropped or refused is taken from the cycle after the decision, one cycle later
than before. The unit now meets the clock with 1 ps to spare, and its latest path runs from the record
pointers to frames_written.

In the delay generator's bank load, z0_square is now added to the low partial product of the lateral square one
stage earlier, so the square is a two-operand add of about 36 bits. The new slack of ysr_delay_gen has not been
measured (its synthesis takes about 24 minutes); the table still gives the figure from before the change.

The eigensolver's rotation tables were registers read by every block unit and stopped synthesis. They are now five
copies behind ysr_ram_1r1w (Jacobi eigensolver and SVD store, section Rotation copies), and the unit synthesizes
at full size. The first runs then missed by up to 434 ps on paths into the store crossbar: the identity writes
formed from the issue stage, the result order select of the block units and the read port choice made from the
item in its read stage. Each of these now comes from registers, and the select in front of the second rank's
multipliers moved behind a register, which adds one cycle to the apply latency. The remaining miss is the copy
path given above. Between runs the estimate moved by some tens of picoseconds for the same paths, so the figure is
a guide to the size of the miss rather than a bound.
