Context control and interrupts
==============================

Each context is started, woken, stopped and recovered through its ContextControl word, after the model of
the "1394 OpenHCI DMA Overview", section Common Context Registers. The word is read at CONTROL_SET and at
CONTROL_CLEAR. Software sets bits by writing ones to CONTROL_SET and clears them by writing ones to
CONTROL_CLEAR. The register map, offsets and reset values are given in the register tables.

ContextControl
--------------

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - bits
     - field
     - meaning
   * - 15
     - RUN
     - set by a one written to CONTROL_SET if the run checks pass, cleared by a one written to CONTROL_CLEAR
   * - 12
     - WAKE
     - a one written to CONTROL_SET wakes every descriptor program of the context; the bit reads 0
   * - 11
     - DEAD
     - set by a kill event from a unit; cleared by a one written to CONTROL_CLEAR while RUN and ACTIVE are 0
   * - 10
     - ACTIVE
     - RUN, or any unit still holds work or an outstanding transaction of the context
   * - 4:0
     - EVENT
     - event code of the kill that set DEAD; 0 while DEAD is clear

Every kill comes from the DMA engine, and EVENT holds one of its codes: 0x01 descriptor read, 0x02 data read,
0x03 data write, 0x04 status write, 0x05 window and 0x06 program (chapter Descriptor programs and host memory,
section Errors and kill). Bits 14:13 and 9:5 read zero.

Normal operation
----------------

Software writes the configuration registers, the angle table, the window table and the command pointers
while the context is idle, and then writes RUN to CONTROL_SET. The register block checks the stored
configuration. If every check passes, RUN is set, REFUSE_CAUSE is cleared, and the context's run_set output
pulses for one cycle, which makes the DMA engine load its command pointers and the scheduler refill the
context's ring count from RING_FRAMES. ACTIVE rises with RUN. RUN and the run_set pulse are seen by the units
from the rising edge that ends the write's execute cycle.

After appending descriptor blocks, software writes WAKE to CONTROL_SET. Every such write gives one wake pulse,
whatever the state of RUN. The DMA engine ignores a wake pulse of a context that is not running. A write of
RUN and WAKE together gives both pulses.

To stop, software writes RUN to CONTROL_CLEAR. RUN clears and the run_clear output pulses. Units finish the
context's admitted work, and ACTIVE stays set until every unit reports the context idle. ACTIVE falls at the
second rising edge after the one that clears RUN at the earliest, which gives a unit the cycle after the
run_clear pulse to report busy. When ACTIVE falls, IRQ_CAUSE bit 7 (stopped) is set. A write of RUN to
CONTROL_CLEAR while RUN is already clear has no effect and gives no pulse. A write of RUN to CONTROL_SET while
RUN is set has no effect, gives no pulse and leaves REFUSE_CAUSE unchanged.

Run checks
----------

A run set is refused when any check below fails. RUN then stays clear, no run_set pulse is given, REFUSE_CAUSE
holds every failing check of that attempt, and IRQ_CAUSE bit 6 (run refused) is set. N is ENSEMBLE.FRAMES, H
is ENSEMBLE.HOP, R is RING_FRAMES and P is COLS x ROWS. The build limits are those of the configuration
struct. At full size they are 8 contexts, 256 frames, 128 channels, 384 samples, 16 angles, 512 ring frames
and 32,768 pixels, and in the reduced layout build 2 contexts, 16 frames, 16 channels, 384 samples, 4 angles,
32 ring frames and 1,024 pixels.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - bit
     - name
     - refused when
   * - 0
     - RING
     - R < N + H
   * - 1
     - HOP
     - H = 0 or H > N
   * - 2
     - SIZE
     - N < 2 or N above the build, CHANNELS zero, not a multiple of 16 or above the build, SAMPLES < 2 or
       above the build, ANGLES zero or above the build, R above the build, or P above the build
   * - 3
     - CUTOFF
     - not LO < HI <= N, or a check of the adaptive cutoffs fails (chapter Adaptive cutoffs, section
       Registers)
   * - 4
     - WINDOW
     - WINDOW_BASE >= WINDOW_LIMIT
   * - 5
     - GRID_MIN
     - P < 64
   * - 6
     - GEOMETRY
     - COLS not a multiple of 8, DX = 0, DZ = 0, or Z0 < 16 (DX and DZ are 5-bit fields, so 1 to 31 is the
       only other range)
   * - 7
     - DEAD
     - the context is dead
   * - 8
     - ACTIVE
     - RUN is clear but ACTIVE is still set from an earlier run
   * - 9
     - SAVE
     - PREEMPT_CFG.PREEMPTIBLE is set and a check of the chapter Jacobi save and restore (section Registers)
       fails

Configuration writes
--------------------

Registers and tables marked cfg belong to the context's configuration. A write to them while the context's RUN
or ACTIVE bit is set is answered with SLVERR and changes nothing. Other registers of the context (IRQ_CAUSE,
IRQ_ENABLE, CONTROL_SET, CONTROL_CLEAR) and every other context's registers are written as usual. Byte strobes
apply to registers. Table entries must be written whole: a table write with any strobe bit clear is answered
with SLVERR and changes nothing. Table entries read back zero-extended from their width. Addresses outside the
register map, including word 3 of an angle entry, angle entries at or above the build's angle count and
contexts above the build, answer DECERR, and reads of them return zero. Writes to read-only registers are
ignored and answered OKAY.

While the context is inactive, RING_CMDPTR, IMAGE_CMDPTR and FILTER_CMDPTR read the DMA engine's current command pointer of
that program once the context has run. After a write to a command pointer and before the next accepted run
set, the register reads the value written. While the context is active the read value is the DMA engine's
and may change from one read to the next.

Interrupts
----------

IRQ_CAUSE holds twelve sticky causes per context. Bits 0, 1, 2, 4, 5 and 8 to 11 are set by pulses from the
DMA engine and the ingress, bit 3 when a kill sets DEAD, bit 6 on a refused run set and bit 7 when ACTIVE falls. A one
written to IRQ_CAUSE clears that bit. IRQ_STATUS bit c is the OR of context c's causes under its IRQ_ENABLE
mask, and the irq output is the OR of IRQ_STATUS. irq is driven from a register that is updated with the
causes and enables, so it equals the OR of IRQ_STATUS in every cycle. A cause pulse in cycle t is seen in
IRQ_CAUSE and on irq from the rising edge that ends cycle t.

Counters
--------

The per-context counters, CYCLES, BF_BUSY and SVD_BUSY are 32 bits wide and wrap. A write of 1 to
COUNTER_CLEAR clears all of them. GROUP_WAIT_MAX is kept by the scheduler and clears one cycle after the other
counters, so a read issued after the write's response finds it cleared. A wait in progress is not restarted by
the clear and is recorded at its admission. PIXEL_FIRINGS adds COLS x ROWS for every grant served, and every
other counter adds 1 per event. GROUPS_DONE counts the context's compound groups that have closed, whether
they gave a frame or were broken. PACKETS_DISCARDED, FIRINGS_LOST and GROUPS_DONE take at most one count per
cycle, so events of a context that come faster are counted over the following cycles. The causes of discarded
packets and lost firings are set at once. JACOBI_RESULT and JACOBI_OFFDIAG hold the result of the context's
last job whose eigensolver finished, even if the job was then stopped in a later phase, and are not
cleared by COUNTER_CLEAR.

Simultaneous requests
---------------------

A write takes effect at the rising edge that ends its execute cycle, and a unit input at the edge that ends
the cycle in which it is asserted. When both meet at one edge the outcome is as follows.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - requests in the same cycle
     - outcome
   * - COUNTER_CLEAR and a counter increment
     - the counter holds the increment (1, or COLS x ROWS for PIXEL_FIRINGS), so no event is lost; CYCLES
       reads 1 after the edge
   * - IRQ_CAUSE clear and a new cause of the same bit
     - the new cause wins and the bit stays set
   * - run clear and a kill of the same context
     - both take effect: RUN clears, DEAD sets and EVENT records the kill
   * - accepted run set and a kill of the same context
     - both take effect: the context runs and is dead, and the kill's event is recorded
   * - dead clear and a kill of the same context
     - the kill wins: DEAD stays set and EVENT records the new kill
   * - kill of a context that is already dead
     - ignored; EVENT keeps the first code
   * - kills of two contexts
     - the DMA engine reports them one per cycle, lowest context first, and each context records its own
       code
   * - COUNTER_CLEAR and an admission that ends the longest wait
     - GROUP_WAIT_MAX is cleared in the cycle after the other counters, and an admission in that cycle is
       not recorded
   * - configuration write and a unit raising busy
     - the write is checked against ACTIVE as it stood before the edge. Units raise busy only for a running
       context, so this does not occur in operation.
   * - configuration write, run set or dead clear in the cycle in which ACTIVE falls
     - the write is checked against ACTIVE as it stood before the edge, so the configuration write is
       refused with SLVERR, the run set is refused with REFUSE_CAUSE.ACTIVE, and the dead clear has no
       effect
   * - table read by the delay generator and a host table read
     - the delay generator is served; the host read waits for a cycle without a generator request
   * - register read and write of the same register
     - the read returns the value before the write
   * - host read and host write of the same table entry
     - the read returns the entry before the write when it reaches the table in the write's execute cycle,
       and the entry written when the delay generator has held it back

Bus timing
----------

The register port takes a write when AWVALID and WVALID are both high, and holds one write and one read in
flight. A write is executed in the cycle after its handshake and its response is valid from the next edge. The
next write is taken in the cycle after the B handshake. A register read samples the register in the cycle
after its handshake, so a read taken in a write's execute cycle returns the value written. RVALID rises at the
edge that ends that cycle. A table read returns RVALID at least one edge later than a register read, and later
still while the delay generator uses the table port. Reads and writes proceed independently.

Reset
-----

While the block is in reset (rst_n low and the two cycles of its synchronizer), AWREADY, WREADY and ARREADY
are low, BVALID and RVALID are low, irq is low, and every control output (run, dead, active and the pulses) is
low. A transfer in flight when reset is asserted is lost and gets no response. Every register takes its reset
value from the register tables. The angle and window tables are not reset and must be written before a context
that uses them is run. The port takes no request in the first cycle after the block leaves reset, so a request
presented in that cycle is taken at the second edge. AWREADY and WREADY are high only in a cycle that takes a
write, and ARREADY only in a cycle that takes a read. CYCLES counts the rising edges from the first one after
the block leaves reset.
