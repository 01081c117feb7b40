Yser-fUS microarchitecture
==========================

The block is one clock domain with one reset, synchronized on release by ``ysr_sync``. ``ysr_top`` joins nine
units. The acquisition path (firing-credit scheduler, RF ingress, RF store, delay and apodization generator,
beamforming datapath, compound accumulator) runs at one pixel per cycle. The SVD engine ``ysr_svd`` runs one
ensemble at a time and contains four more units (Gram accumulator, Jacobi eigensolver, subspace select and
power Doppler, SVD job scheduler). The DMA context engine joins the two through host memory, and the register
block holds the context table that both read.

.. code-block:: text

                 s_axil                                                    irq
                    |                                                       ^
               +----v-----+   configuration, run, dead, tables              |
               | ysr_regs |-----------------------------------------------+
               +----------+
   fire <--- ysr_fire_sched --issue--> ysr_rf_ingress <--- s_axis_rf
                  ^    ^                    |  write
                  |    |  slot release      v
                  |    +------------- ysr_rf_store
                  |                         |  sample pairs
                  |   tokens          +-----v---------+     +-----------------+
                  |  ---------------> | ysr_delay_gen |---->| ysr_bf_datapath |
                  |                   +---------------+     +--------+--------+
                  |                                                  | pixels
                  |  ring release                           +--------v-------+
                  +-----------------------------------------|  ysr_compound  |
                  |                                         +--------+-------+
                  |                                                  | frame beats
                  |                 +-----------+                    v
                  +-----------------|  ysr_svd  |<--tiles--->  ysr_dma  <---> m_axi
                    ring release    +-----------+---images--->
                                                 ---filtered->

Shared types, the configuration struct ``ysr_cfg_t`` and the fixed latencies that units agree on are in
``ysr_pkg``. Memories sit behind ``ysr_ram_sp`` and ``ysr_ram_1r1w``, which map arrays above 4,096 bits to the
PDK's SRAM macros at synthesis (through ``ysr_sram_sp_tiles`` and ``ysr_sram_1r1w_tiles``) and use behavioural
arrays in simulation. In both forms the read data is valid after the edge that takes the read, and a read and
a write of one address in one cycle of ``ysr_ram_1r1w`` or ``ysr_sram_1r1w_tiles`` return the data before the
write. The other common cells are the reset synchronizer ``ysr_sync``, the FIFO ``ysr_fifo``, the skid buffer
``ysr_skid`` and the round robin arbiter ``ysr_rr_arb``. The skid buffer holds two entries behind registered
outputs, passes one transfer per cycle and offers an entry at its output in the cycle after the one that takes
it.

.. include:: design/fire_sched.rst

.. include:: design/rf_ingress.rst

.. include:: design/delay_gen.rst

.. include:: design/bf_datapath.rst

.. include:: design/compound.rst

.. include:: design/dma.rst

.. include:: design/svd.rst

.. include:: design/cutoff.rst

.. include:: design/jacobi.rst

.. include:: design/preempt.rst

.. include:: design/models.rst

Memories at full size
---------------------

.. list-table::
   :header-rows: 1

   * - memory
     - organization
     - bits
   * - RF store
     - 3 slots x 128 channels x 2 arrays of 192 x 32, single-port
     - 4.7 M
   * - compound buffers
     - 2 x 32,768 x 48, even and odd banks, single-port
     - 3.1 M
   * - tile buffer
     - 2 x 256 x 2,048, single-port
     - 1.0 M
   * - Gram and eigenvalue store A
     - 256 x 256 x 96, banked
     - 6.3 M
   * - eigenvector store V
     - 256 x 256 x 64, banked
     - 4.2 M
   * - frame table
     - 8 x 512 x 25 (page and gap-before bit), one read and one write port
     - 0.1 M
   * - compound output FIFO
     - 64 x 517, one read and one write port
     - 33 K
   * - coefficient store (filtered ensemble)
     - 2 banks x 128 x 3,072 (64 pixels of 24+24 bits), one read and one write port each
     - 0.8 M
   * - window table
     - 8 x 64 x 16, one read and one write port
     - 8 K

Budgets
-------

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - beamformer load, five full-rate contexts
     - 5 x 5,500 firings/s x 20,480 pixels = 563 M pixels/s, 94% of 600 M cycles
   * - RF per full firing
     - 128 x 384 x 4 B = 3,072 beats, 14% of the ingress port at five contexts
   * - compound frame
     - 20,480 pixels = 1,280 beats at 16 pixels per beat
   * - Gram per ensemble (N = 200, P = 20,480)
     - 200 x 201 / 2 x 20,480 / 128 = 3.2 M cycles
   * - power Doppler (K = N = 200)
     - 20,480 x 200 x 200 / 128 = 6.4 M cycles
   * - reconstruction (K = N = 200), filtered ensemble or velocity on
     - ceil(N/2) x max(K, 8, 128) x 320 tiles = 6.4 M cycles per job, 4.1 M at K = 1
   * - context switch
     - at most 64 cycles per compound group
