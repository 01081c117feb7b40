Register block
==============

ysr_regs holds the global registers, every context's configuration, control, interrupt and counter
registers, and the angle and window tables. It presents the configuration to the units as per-context
arrays and collects their busy flags, kill events, counter pulses and interrupt causes. The behaviour seen by
software is given in the interface chapters on registers and on context control.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - job
   * - ysr_regs
     - address decode, global registers and counters, interrupt output, read multiplexer
   * - ysr_regs_ctx
     - one per context: configuration words, ContextControl, run checks, interrupt causes and enables,
       counters, Jacobi result
   * - ysr_regs_pkg
     - configuration word indices, writable masks, reset words and bit positions shared by the two
   * - ysr_regs_axil
     - AXI4-Lite front end: one write and one read in flight, registered responses
   * - ysr_regs_tables
     - angle and window tables behind ysr_ram_1r1w, read port arbitration
   * - ysr_regmap_pkg
     - offsets and reset values, generated from the register description by scripts/gen_regs.py

The front end registers each request before the core sees it. A write is executed in one cycle and its
response registered. Between two executed writes there are at least two idle cycles, because the next write
is taken only after the B handshake. The run checks use this gap. They are computed for every context from
the stored configuration into registers (the pixel product COLS x ROWS, 9 x 9 bits, and the compare results
of every field), so a run set sees checks that are one cycle old, and the configuration cannot have changed
within that cycle.

The save check of a preemptible context (REFUSE_CAUSE.SAVE) takes one more stage. The size of the save area
in 256-byte chunks is registered from ENSEMBLE.FRAMES by ``ysr_svd_pkg::save_chunks``, and the check then
compares SAVE_BASE / 256 plus that size with WINDOW_LIMIT / 256 in 25 bits, so that an area whose end passes
2^32 is refused and not wrapped into the window. The check is two cycles old at a run set, which the two idle
cycles between executed writes allow. An assertion in ysr_regs holds the front end to that gap.

A unit learns of a run clear only from the registered run_clear pulse, and the SVD engine answers it with
busy from its stopping flag one cycle later. ACTIVE is therefore held at the edge that clears RUN and for
``StopBusyLatency`` (1) further edges by a small down-counter in ysr_regs_ctx, so that it falls once and the
stopped cause is set once. Run sets, wakes and dead clears need no hold, because RUN already keeps ACTIVE set
or the units ignore them while the context is stopped.

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - item
     - organization
     - kept in
   * - configuration words
     - 25 x 32 bits per context, unused bits constant
     - flops, reset
   * - control, causes, enables, refuse causes, Jacobi result
     - per context
     - flops, reset
   * - counters
     - 17 x 32 bits per context, 3 x 32 global
     - flops, reset
   * - angle table
     - three arrays of (contexts x 16) x 24 bits, one per word
     - ysr_ram_1r1w, not reset
   * - window table
     - (contexts x 64) x 16 bits, 8,192 bits at full size
     - ysr_ram_1r1w, not reset

The angle table is split by word so that a host write of one 32-bit word needs no read-modify-write. Each of
the three arrays holds 3,072 bits at full size and stays in flops behind the wrapper. The window table maps
to an SRAM macro.

The delay generator's read port has priority over host reads of the tables. The host read is issued in the
first cycle without a generator request and answered the next cycle. The generator reads the tables of a
group only while it loads the group's bank (64 window entries and up to 16 angle entries, one per cycle), so
a host read waits at most for the rest of one bank load while groups are walked. Host writes use the write
port and never disturb the read port. A context's tables cannot be written while it is running or active,
so a host write never hits an entry that the generator reads.

Ports
-----

Per-context arrays are indexed by context. Single-bit per-context signals are packed vectors, wider
per-context signals are unpacked arrays [Cfg.num_contexts].

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - port
     - dir
     - description
   * - axil_req, axil_rsp
     - in, out
     - AXI4-Lite slave as request and response structs (type parameters axil_req_t, axil_rsp_t)
   * - irq
     - out
     - registered OR of the enabled causes
   * - run, dead, active
     - out
     - ContextControl bits per context
   * - run_set, run_clear, wake
     - out
     - one-cycle pulses per context, from the edge that executes the write
   * - unit_busy
     - in
     - [BusyPorts][contexts] packed; any bit keeps the context active
   * - kill_valid, kill_ctx, kill_event
     - in
     - KillPorts kill events; port 0 is recorded first
   * - acq_cfg
     - out
     - acq_cfg_t per context
   * - weight_acq, weight_svd
     - out
     - WEIGHT fields per context
   * - quantum, fire_timeout
     - out
     - global, 24 bits
   * - ring_cmdptr, image_cmdptr, window_base, window_limit
     - out
     - 32 bits per context; the window registers carry zero in bits 7:0
   * - bus_reads, bus_writes, ring_frames
     - out
     - BUS_LIMITS fields and RING_FRAMES per context
   * - dma_ring_cmdptr, dma_image_cmdptr
     - in
     - CommandPtr readback from the DMA engine per context
   * - svd_frames, svd_hop, svd_cut_lo, svd_cut_hi
     - out
     - ENSEMBLE and CUTOFF fields per context
   * - jacobi_threshold, jacobi_tolerance, jacobi_sweeps
     - out
     - Jacobi settings per context
   * - jacobi_done_valid, jacobi_done_ctx, jacobi_done_sweeps, jacobi_done_offdiag
     - in
     - result of a completed job
   * - preempt_enable, preempt_slack
     - out
     - PREEMPT fields, to the SVD engine
   * - preemptible, save_base
     - out
     - PREEMPT_CFG.PREEMPTIBLE per context to the SVD engine, SAVE_BASE per context to the DMA engine
   * - suspended
     - in
     - per context, read as PREEMPT_STATUS.SUSPENDED
   * - job_suspended, job_resumed, save_cut_count
     - in
     - one-cycle pulses per context, counted in JOBS_SUSPENDED, JOBS_RESUMED and SAVES_CUT
   * - count_inc
     - in
     - [contexts][13] packed pulses in the order of the counter registers from FRAMES_WRITTEN to
       VELOCITIES_SKIPPED, without GROUP_WAIT_MAX
   * - served_valid, served_ctx, served_pixels
     - in
     - adds COLS x ROWS to PIXEL_FIRINGS
   * - group_wait_max
     - in
     - per context, read as GROUP_WAIT_MAX
   * - counter_clear_pulse
     - out
     - one-cycle pulse one edge after a COUNTER_CLEAR write
   * - bf_busy_inc, svd_busy_inc
     - in
     - BF_BUSY and SVD_BUSY increments
   * - cause_set
     - in
     - [contexts][12] packed interrupt cause pulses
   * - tbl_rd_valid, tbl_rd_ctx, tbl_rd_is_window, tbl_rd_index
     - in
     - table read request
   * - tbl_rd_angle, tbl_rd_window
     - out
     - table read data, the cycle after the request

Parameters are Cfg (ysr_cfg_t), axil_req_t, axil_rsp_t, BusyPorts (4) and KillPorts (2). ysr_top sets
BusyPorts to 5 (scheduler, ingress, DMA engine, SVD engine and the group count of the acquisition path) and
KillPorts to 1, because every kill comes from the DMA engine.

The group count of a context rises when the delay generator takes the token of a group's first angle and
falls when the DMA engine takes the last beat of the group's frame, or when the compound accumulator returns
the ring frame of a broken group. The DMA engine counts a frame as its own from the cycle after the frame is
first offered, so the two overlap. The count is sized in ysr_top for GroupsInFlightMax groups: the two tokens
of the delay generator, one group per stage of a tag pipeline of at most twice BfPipeMax stages plus six
compound stages, both accumulator buffers and the one-tile frames that fill the output FIFO (122 groups and
7 bits at every build with a 64-beat FIFO). The assertion groups_within_bound checks the bound.

Assertions
----------

ysr_regs checks that irq equals the OR of IRQ_STATUS, that a run_set pulse only comes with RUN, that RUN
implies ACTIVE, that two idle cycles follow every executed write, and that a configuration write to an active
context is answered with SLVERR. ysr_regs_ctx
checks that run_set only follows a clear RUN, that DEAD only clears while RUN and ACTIVE were clear, that
EVENT is zero while DEAD is clear, that no unit reports busy for a context that is not active unless a run
set is being taken (with a separate check for the cycle after the run clear hold), and that no configuration
word is written while the context is active. The
front end checks that B and R hold while not accepted, that executed writes are never back to back, and that
no ready or valid is high in reset. The table block checks the unit's table index and that a host read is
issued once.
