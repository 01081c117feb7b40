Jacobi save and restore
=======================

The SVD engine can preempt a job in its eigensolver phase at the end of a sweep, write the solver's state to
the context's save area in host memory, run other contexts' jobs, and later read the state back and finish
the job. A preempted job gives eigenvalues, JACOBI_RESULT, JACOBI_OFFDIAG, power image, filtered ensemble,
velocity image and cutoff record bit-identical to the same job run without preemption. The Gram phase, the
conversion and every phase after the last sweep stay non-preemptive.

With PREEMPT.ENABLE clear, or with PREEMPT_CFG.PREEMPTIBLE clear in every context, no job is preempted, and
every output, every register and the job order are exactly as without the extension.

Registers
---------

PREEMPT is a global register and may be written at any time. PREEMPT_CFG and SAVE_BASE are configuration
registers of the context (cfg in the register tables), so a write to them while the context's RUN or ACTIVE
bit is set is refused with SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - register
     - field
     - meaning
   * - PREEMPT
     - ENABLE [0]
     - preemption allowed
   * - PREEMPT
     - SLACK [31:8]
     - slack in cycles of the running context's own service (see Decision)
   * - PREEMPT_CFG
     - PREEMPTIBLE [0]
     - jobs of the context may be preempted
   * - SAVE_BASE
     - [31:0]
     - byte address of the save area, 256-byte aligned
   * - PREEMPT_STATUS (ro)
     - SUSPENDED [0]
     - the context holds a suspended job
   * - JOBS_SUSPENDED (ro)
     - [31:0]
     - jobs whose store was handed over after a save
   * - JOBS_RESUMED (ro)
     - [31:0]
     - suspended jobs whose restore started
   * - SAVES_CUT (ro)
     - [31:0]
     - saves cut by the stream hold limit

The three counters are cleared by COUNTER_CLEAR like the other context counters. PREEMPT_STATUS is not a
counter and is not changed by COUNTER_CLEAR.

To make a context preemptible, software writes SAVE_BASE and PREEMPT_CFG.PREEMPTIBLE with the rest of the
context's configuration while the context is inactive, and then sets RUN. PREEMPT.ENABLE can be set before or
after the run set. Clearing it stops further preemptions, and a job that is already suspended is still resumed
and finished. The save area must lie inside the context's window and apart from its rings, buffers and
descriptors and from the save areas of other contexts, because the block checks it only against the window.
The block may write and read the area from the run set until ACTIVE falls, and software must not write it in
that time.

With PREEMPTIBLE set, run set is refused with REFUSE_CAUSE.SAVE (bit 9) when any of the following holds:

* SAVE_BASE is not a multiple of 256.
* The save area of ENSEMBLE.FRAMES (section Save image) does not lie inside the window, that is
  WINDOW_BASE <= SAVE_BASE and SAVE_BASE + save_bytes <= WINDOW_LIMIT, computed without overflow.
* BUS_LIMITS.WRITES is below 2 (SaveWritesMin). The reason is given in section Save pacing.

Because the window, SAVE_BASE and N cannot change while the context runs, a save or restore request outside
the window cannot be produced through the registers. The DMA engine still checks every save and restore
request against the window, and a violation kills the context.

Decision
--------

Let c be the context of the running job, V(c) its virtual time, Q its live charge (the virtual time that the
job has used since it started or last resumed, round(65536 / WEIGHT.SVD) per cycle as in the SVD engine
chapter, section Job order) and S(c) its stride round(65536 / WEIGHT.SVD). V(c) itself changes only as
before, and Q is applied at the job's end or at its suspension.

A preemption point is the end of a sweep of the job after which another sweep follows, that is the stop test
failed and the sweep count is below JACOBI_SWEEPS. At a preemption point the job is preempted when all of
these hold:

* PREEMPT.ENABLE is set and context c has PREEMPTIBLE set.
* No save of this job has been cut.
* Some other context d is selectable, and V(d) + SLACK x S(c) < V(c) + Q.

A context d is selectable when it could be selected if the engine were free (run set, not dead, not stopping,
its virtual time settled, and a ready ensemble or a resumable suspended job). The comparison is made on
values that are at most 8 cycles old at the preemption point, so a context that becomes selectable, or a
value that changes, within 8 cycles of the point may or may not count. A job that is not preempted at a
point continues with its next sweep at once, and the decision costs no cycle.

A context holds at most one suspended job. While it holds one, it is selectable only once that job is
resumable, and its selection resumes that job before any of its ready ensembles. The context counts as
backlogged while it holds the job, whether or not it has a ready ensemble.

Save
----

At a preemption point that preempts, the eigensolver stops with no rotation in flight and every store write
landed, and the save phase begins. The engine announces the save to the DMA engine and sends the save image
(section Save image) as a stream of 512-bit beats. The DMA engine writes it to SAVE_BASE onward in 256-byte
bursts of the save class. The store is kept for the job until the last burst of the save has been issued.
Then the store is handed over: the job is suspended, PREEMPT_STATUS.SUSPENDED is set, JOBS_SUSPENDED counts,
the charge Q is added to V(c), and the engine is free for the next selection. The suspended job becomes
resumable when the last write response of its save has returned without error.

The ring frames of a suspended job stay held, so its context may be refused admission by the firing-credit
scheduler when its ring is full. The rule R >= N + H keeps this free of deadlock, because the frames of the
suspended ensemble and of the next one fit in the ring together.

Save pacing
-----------

The save's bursts share the context's write limit with its frames and status words. A burst of the save is
counted against the stream hold limit (chapter Descriptor programs and host memory, section Stream hold limit)
from the cycle its four beats are at the intake until it is issued, and only cycles in which it waits for the
context's BUS_LIMITS.WRITES limit count. Each burst has its own count. While a burst waits for the write
limit, the DMA engine takes at most one more beat of the save, so the next burst is completed, and starts its
count, only once the waiting burst has been issued. When one burst has waited 256 such cycles the save is cut:
its remaining bursts are never issued, the rest of its beats are taken and discarded, SAVES_CUT counts, the
preemption is cancelled, and the job continues in place with its next sweep. The store is intact, because the
save only reads it. A job whose save was cut is not preempted again.

A save burst waits for the write limit behind at most the context's own outstanding bursts and status words,
and the write requests of one context take turns one request each. With WRITES >= 2 one of the writes that
the save burst waits for was issued before it, so the wait ends with that write's response. A save is
therefore cut only when a write response of the context takes more than about 250 cycles, which is a fault of
the memory system and not an ordinary latency. With WRITES = 1 a save burst can wait for a frame burst's
response and then for its own turn, and a save would be cut at half that latency.

Save image
----------

With N = ENSEMBLE.FRAMES, N' = N rounded up to even and B = N' / 2, the save image is a 256-byte header
followed by the blocks of the store, 32 bytes each:

* the blocks (a, b) of A with a <= b, row by row (a from 0 to B - 1, and b from a to B - 1), B (B + 1) / 2
  blocks,
* then every block (a, b) of V, row by row, B^2 blocks.

Blocks are packed two per 64-byte beat with no gap, the first in the low half of the beat, and the image is
padded with zero bytes to a multiple of 256 bytes. The save area therefore takes

   save_bytes = 256 + 256 x ceil((B (B + 1) / 2 + B^2) / 8)

bytes, which is 481,792 + 256 = 482,048 at N = 200 (the unpadded image is 481,856 bytes) and 788,736 at
N = 256. At N = 32 (B = 16) the store has 136 blocks of A and 256 of V, 392 blocks or 12,544 bytes, which
fill 49 chunks of 256 bytes, so save_bytes = 256 + 256 x 49 = 12,800 bytes, or 50 chunks and 200 beats. At
N = 17 (N' = 18, B = 9) the 45 + 81 = 126 blocks take 16 chunks with 64 bytes of padding, and save_bytes is
4,352. Block (a, b) holds the entries (2a + r, 2b + s) of the store for r and s in {0, 1}, the entry with
quarter index 2r + s at bytes 8 (2r + s) to 8 (2r + s) + 7 of the block, with the FP32 real part in the low
four bytes and the imaginary part in the high four. The blocks are stored by store position. After an odd
number of sweeps the store holds the indices in reverse order (microarchitecture manual, chapter Jacobi
eigensolver and SVD store, section Ordering), and the image holds them as the store does. The lower quarter
(r = 1, s = 0) of a diagonal block of A is written as zero and is not read back.

The header holds 32-bit little-endian words. Words not listed are zero when written and are not checked.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - offset
     - name
     - content
   * - 0x00
     - CONTEXT
     - context number in bits 2:0
   * - 0x04
     - ENSEMBLE
     - number of the ensemble's first frame (kH for ensemble k, as in the image status)
   * - 0x08
     - FRAMES
     - N
   * - 0x0C
     - SWEEPS
     - sweeps completed
   * - 0x10
     - TRACE
     - FP32 trace of the converted Gram matrix
   * - 0x14
     - SKIP_LEVEL
     - FP32 JACOBI_THRESHOLD x trace
   * - 0x18
     - STOP_LEVEL
     - FP32 JACOBI_TOLERANCE x trace
   * - 0x1C
     - STEPS
     - steps applied so far
   * - 0x20
     - SKIPS
     - pairs skipped so far
   * - 0x24
     - EQUAL
     - exact 45-degree rotations so far

Restore
-------

A resumed job runs a restore phase in place of its Gram phase and its conversion. JOBS_RESUMED counts and
PREEMPT_STATUS.SUSPENDED clears when the restore starts. The job takes a fresh tag under the same rule as a
start (section Job order of the SVD engine chapter), and reads the save area through the tile port in
256-byte requests of the restore class, in address order, with the context's read limit. Request r of the
restore reads SAVE_BASE + 256 r.

The header words CONTEXT, ENSEMBLE, FRAMES and SWEEPS are compared in full with the scheduler's record of the
suspended job. A mismatch kills the context with event code 0x0B (EvtSaveHeader), and the job ends as killed.
Otherwise the store is written back from the blocks, the solver takes TRACE, SKIP_LEVEL, STOP_LEVEL, STEPS,
SKIPS and EQUAL from the header, and the sweeps continue from sweep SWEEPS + 1. The other header words and the
blocks are taken as they are, so a change to them after the save goes undetected, and the job's outputs then
differ from those of a run without preemption. Ranking, the cutoff phase, the projection and the
reconstruction then run as in a job that was never preempted. The job releases its ring frames at its end as
any job does. It can be preempted again at a later preemption point.

Timing
------

W and R are the context's BUS_LIMITS.WRITES and BUS_LIMITS.READS as they act (a limit of 0 acts as 1, and a
read limit above 16 as 16, chapter Descriptor programs and host memory, section Bus use), and L is the
memory latency from a request's issue to its response. The save sends beats_s = save_bytes / 64 beats (7,532
at N = 200) and the restore reads as many. Each direction moves one beat per cycle unless its limit holds it,
and the limit allows W (or R) bursts of four beats per L + 4 cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - figure
     - cycles
   * - preemption point to hand-over
     - at most beats_s x max(1, (L + 4) / (4 W)) + 2 L + 64, when no other context uses the bus
   * - restore, from the selection to the first step of the next sweep
     - at most max(beats_s x max(1, (L + 4) / (4 R)) + L, B (B + 1) / 2 + B^2) + 2 L + 128, when no other
       context uses the bus
   * - restore, lower bound
     - B^2, because the store takes at most one block of V per cycle

At N = 200 with W = R = 8 and L = 100, the save takes about 24,700 cycles and the restore about 24,900, so one
preemption costs some 49,600 engine cycles, about 10% of a 510,000-cycle sweep. At N = 32 with W = R = 8 and
L = 6 the two figures are 276 and 532 cycles. Preemption happens only when another context lies more than
SLACK x S(c) behind, so the running context has used at least SLACK cycles beyond its share before each
preemption. With SLACK at least 20 times the save and restore cycles (about one million cycles at N = 200 with
these limits) the overhead stays under 5% of the engine's time.

Accounting and wait bound
-------------------------

The cycles of the save and the restore are cycles of the preempted job. They count in SVD_CYCLES and SVD_BUSY
and are charged to its context: the charge up to the hand-over is applied then, and the rest at the job's end,
so the total equals the job's engine cycles.

A context d that is selectable with V(d) + SLACK x S(c) < V(c) + Q waits for the running job of c at most

   T_wait = max(T_first, T_sweep + T_save, T_last) + T_select

where T_first is the job's Gram phase, conversion and first sweep (or its restore and first sweep after a
resume), T_sweep is one sweep, T_save is the time from a preemption point to the hand-over, T_last is the
last sweep with ranking, the cutoff phase, the projection and the reconstruction, and T_select is 16 cycles.
A job with one sweep, a job whose save was cut and a job of a context that is not preemptible have no
preemption point, and the bound is then the whole job as without the extension. At full size the last term
dominates: about 6.9 M cycles, or 13.3 M with the reconstruction.

Kill, run clear and reset
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - state of the context's job
     - kill event of the context
     - run cleared
   * - save phase (before the hand-over)
     - the save stops at once and its stream is aborted. The job is lost and writes no image.
     - as for a kill, and the context's frames are released as for any run clear
   * - suspended, save writes outstanding
     - the job is dropped. Outstanding writes are absorbed as for any kill.
     - the job is dropped once the save's writes have been answered, then the frames are released
   * - suspended and resumable
     - the job is dropped without reading the save area
     - the job is dropped without reading the save area, then the frames are released
   * - restore phase
     - aborted at once, restore reads flushed as for tiles
     - aborted at once, restore reads counted down by tag before the frames are released

A dropped or aborted job clears PREEMPT_STATUS.SUSPENDED, writes no image, and its frames are released when
run is cleared, as for any stopped job. A kill clears PREEMPT_STATUS.SUSPENDED at once, and a run clear once
the save's writes have been answered. JOBS_SUSPENDED and JOBS_RESUMED keep their counts, and the job is not
counted in JOBS_DONE. Once ACTIVE has fallen the context holds no suspended job, the block no longer writes or
reads its save area, and a later run starts with no job to resume. A write error on the save kills the context
with EvtSaveWrite, a read error on the restore with EvtRestoreRead, a save request outside the window with
EvtSaveWindow and a restore request outside the window with EvtRestoreWindow. In every case the other
contexts' outputs are the same as in their solo runs. Reset (rst_n) clears every suspended job, and every
register of this chapter returns to its reset value of zero. A save area written before the reset is never
read after it.

Event codes
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 20 66

   * - code
     - event
     - cause
   * - 0x07
     - EvtSaveWrite
     - error response to a save write
   * - 0x08
     - EvtRestoreRead
     - error response to a restore read
   * - 0x09
     - EvtSaveWindow
     - a save request outside the window. The request is not issued.
   * - 0x0A
     - EvtRestoreWindow
     - a restore request outside the window. The request is not issued.
   * - 0x0B
     - EvtSaveHeader
     - a save header that does not match the suspended job at restore

The save class is 6 and the restore class 7 in the AXI ID {ctx[2:0], class[2:0]}.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - kill or run clear of the running context at a preemption point
     - the kill or run clear wins, and no save starts
   * - save cut and kill of the context in the same cycle
     - the kill wins, and the job is lost
   * - last save burst issued and kill of the context in the same cycle
     - the kill wins, and the job is lost without being suspended
   * - last save write response and run clear in the same cycle
     - the job is dropped, and the frames are released
   * - PREEMPT written in the cycles before a preemption point
     - the decision may use the old or the new value (section Decision)
   * - configuration write and a preemption of the same context
     - the context is running, so the write is refused with SLVERR
   * - JOBS_SUSPENDED, JOBS_RESUMED or SAVES_CUT increment and COUNTER_CLEAR
     - as for every counter
   * - two contexts' selections
     - one job at a time. A suspended job waits for its turn like a ready ensemble.
