Yser-fUS interface specification
================================

Yser-fUS is a 128-channel plane-wave compounding beamformer with a singular value decomposition (SVD) clutter
filter for functional ultrasound. One instance serves up to eight acquisition contexts. Each context has its
own configuration, descriptor programs, address window, counters and interrupt causes, and no context can
corrupt, stall or starve another. The block runs on one clock at 600 MHz.

A context fires compound groups. A group is one firing at each of the context's angles. The receive board
sends each granted firing on the RF stream, the beamformer forms one pixel per cycle, and the compound
accumulator sums the angles into one compound frame. The DMA engine writes the frame into the context's ring
in host memory. When a context has written the frames of an ensemble, the SVD engine reads them back as tiles,
forms the Gram matrix, diagonalizes it, and writes one power Doppler image per ensemble.

This document gives what is seen at the ports and registers. The units, pipelines and memories are described in
the microarchitecture manual.

Ports
-----

All ports are synchronous to ``clk``. AXI signals follow the AMBA AXI4, AXI4-Lite and AXI4-Stream
conventions and are named so that standard bus models connect by name.

.. list-table::
   :header-rows: 1
   :widths: 22 10 8 60

   * - signal
     - direction
     - width
     - description
   * - clk
     - in
     - 1
     - clock, 600 MHz
   * - rst_n
     - in
     - 1
     - reset, active low, asserted asynchronously and released through a two-flop synchronizer
   * - irq
     - out
     - 1
     - level interrupt, the OR over contexts of enabled causes
   * - s_axil_*
     - slave
     - 32 data, 16 address
     - AXI4-Lite register port: awaddr awprot awvalid awready wdata wstrb wvalid wready bresp bvalid bready
       araddr arprot arvalid arready rdata rresp rvalid rready
   * - s_axis_rf_*
     - slave
     - 512 data, 7 user
     - AXI4-Stream channel data: tdata tuser tlast tvalid tready. TUSER bits 6:4 carry the context and bits
       3:0 the angle.
   * - fire_valid, fire_ready
     - out, in
     - 1, 1
     - firing grant handshake to the receive board's sequencer
   * - fire_ctx, fire_angle
     - out
     - 3, 4
     - context and angle of the granted firing, stable while ``fire_valid`` is high
   * - m_axi_*
     - master
     - 512 data, 32 address, 6 ID
     - AXI4 master for descriptors, status, compound frames, tiles, images and filtered ensembles: awid awaddr awlen awsize
       awburst awcache awprot awvalid awready wdata wstrb wlast wvalid wready bid bresp bvalid bready arid
       araddr arlen arsize arburst arcache arprot arvalid arready rid rdata rresp rlast rvalid rready. The ID
       is {context, traffic class}.

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-flop synchronizer, so the block leaves reset
at the second rising edge of ``clk`` with ``rst_n`` high. Until then ``irq`` and every ready and valid output
of the block are low, so no port accepts or offers a transfer. All registers return to their reset values,
every context is stopped with run, active and dead clear, and every credit and count is at its initial value.
TREADY of the RF stream rises at the third rising edge with ``rst_n`` high, and a beat or register request
presented at the third edge or earlier is taken at the fourth. The readies of the register port are high only
in the cycle that takes a request. No context runs after reset, so no grant and no bus request is offered
until software sets run. Reset is the only way to clear the block as a whole. There is one clock domain, so no
part of the block is reset alone.

.. include:: interface/registers.rst

.. include:: interface/control.rst

.. include:: interface/acquisition_front.rst

.. include:: interface/delay.rst

.. include:: interface/beamforming.rst

.. include:: interface/dma.rst

.. include:: interface/svd.rst

.. include:: interface/svd_numerics.rst

.. include:: interface/filtered.rst

.. include:: interface/cutoff.rst

.. include:: interface/preempt.rst

Errors and isolation
--------------------

A context's results never depend on another context. Buffers and accumulators are written before they are
read in every group and job.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - event
     - effect
   * - packet matching no outstanding grant (flood, wrong angle)
     - discarded and counted against its TUSER context in PACKETS_DISCARDED, no grant consumed
   * - short or overlong packet, a grant that times out before its packet starts, or a packet that stops for
       FIRE_TIMEOUT cycles
     - grant retired, slot released, empty broken token, and the packet's beats dropped. The group closes,
       its frame is dropped and its ring frame returned. FIRINGS_LOST counts the firing, and PACKETS_DISCARDED
       also counts a short or overlong packet.
   * - ring full
     - context not admitted, others continue
   * - ring program ended
     - frame dropped and counted in FRAMES_DROPPED, ring frame returned
   * - image program ended, or image larger than its buffer
     - image dropped and counted in IMAGES_DROPPED, ring frames still released
   * - filtered program ended, or a filtered block held past the stream hold limit
     - the job's remaining filtered blocks dropped and counted in BLOCKS_DROPPED. The job, its image and its
       ring release go on.
   * - image buffer too small for the velocity image
     - velocity image skipped, flagged in the image status and counted in VELOCITIES_SKIPPED
   * - image buffer too small for the cutoff record
     - images and their status written, record skipped, flagged in the image status and counted in
       RECORDS_SKIPPED
   * - window violation, program error, bus error response
     - context dead with its event code. Pending bus work is finished locally and discarded, its SVD job is
       aborted at once, and the remaining angles of its group are issued as empty tokens. Other contexts are
       not affected.
   * - run cleared
     - no new groups, admitted groups finish, a running SVD job of the context is abandoned at the next tile
       or phase boundary, held ring frames are released, and active clears when the context holds no work and
       no outstanding transaction
   * - run set with an invalid configuration
     - refused, run does not take effect, and REFUSE_CAUSE records why
   * - configuration write to a context that is running or active
     - refused with SLVERR, no effect
   * - save cut by the stream hold limit
     - preemption cancelled, the job continues in place and is not preempted again, SAVES_CUT counts
   * - save write error, restore read error, save or restore request outside the window, save header
       mismatch at restore
     - context dead with its event code (chapter Jacobi save and restore), its job or suspended job lost.
       Other contexts are not affected.
