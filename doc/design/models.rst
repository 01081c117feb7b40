Protocol models
===============

Two protocols are model-checked in Murphi with the rumur checker: the descriptor programs with prefetch and
one wake shared by two programs, and the pipeline of slot credits, firing tokens and ring frames with two
contexts, including SVD jobs that are suspended at a sweep boundary and keep their frames. Both models are in ``model/`` and run under ``make model``, which is not part of CI. Each run
explores every reachable state, checks the invariants in every state, and reports a deadlock when no rule is
enabled.

Descriptor programs
-------------------

``model/descriptor.m`` holds two programs (ring and image) of one context. Host memory has three block slots
per program. A ring block has one or two descriptors (Z up to 2), and an image block has one, which keeps the
product of the two programs' states small. Every message is a single read: a block fetch (a burst of Z
descriptors) or a re-read of a branch word, answered with what memory holds at the time of the read. The
engine takes the answer later, and an answer that the engine's state does not expect is an error.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - actor
     - rules
   * - software
     - appends a block (new block first, then the old tail's branch word), writes wake at any later time
       (one write may cover several appends, and sets the flag of both programs), reclaims a completed block
   * - engine, per program
     - prefetches the block named by the current block's branch, consumes buffers in order and writes their
       status, moves to the prefetched block at the end of the current one, and re-reads the branch of its
       last block when its wake flag is set, at any time from the moment that block's last descriptor is
       current, clearing the flag as the read is issued

The checks are:

* no lost append: an engine parked at the end of its program, with no read in flight, its flag clear and no
  wake owed by software, finds no branch in memory after its block;
* no buffer consumed twice, out of order or after a skip: the status count of a block must equal the
  engine's position when a buffer is consumed, and a block is entered with no buffer consumed;
* the prefetched block is the branch target, the engine never reads or consumes a reclaimed block, and only
  expected answers arrive;
* no deadlock.

Idle fields (free slots, the copy of an empty prefetch register, the answer of an idle channel) are
undefined, so they add no states.

The model leaves out the bus (ordering between programs, latency, errors and kills), the window check,
status write-back timing, the Z of the branch word (the engine uses the block's own Z), buffer sizes,
frames and images, and more than one context. An image block has one descriptor.

These points had to be decided for the model. The first two agree with the interface chapter on descriptor
programs, and the third is a rule for software that the driver and the testbench must follow.

* A wake flag is per program. A program clears its flag when it issues the re-read of its last block's
  branch, which it may do as soon as the last descriptor of that block is current, and at the latest when
  it waits at the end. The DMA engine re-reads at the earliest moment, which is one of the orders checked.
  A wake that arrives while the re-read is in flight sets the flag again, so a stale answer is followed by
  another re-read.
* The branch word of the old tail is written after the new block, and wake after the branch word.
* Software keeps a completed block until a buffer of the next block has completed, because the engine may
  still re-read the branch of a completed block that it is parked at.

Credits, tokens and ring frames
-------------------------------

``model/credit.m`` holds two contexts, one with two angles per group and one with one angle, three slot
credits, an issue queue of four records, a token queue of three, one compound output entry, and the SVD
engine with ensemble size N = 2 and hop H = 1. Each unit step is one rule, so the units interleave freely.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - rules
   * - scheduler
     - admits a group of a running context that is not dead when its ring has a free frame and reserves the
       frame, one group at a time; grants the group's firings in angle order, each against a slot credit;
       issues empty records for the remaining angles of a group whose context has died
   * - ingress
     - takes the oldest issue record; a granted firing arrives whole (full token) or is retired (lost, or
       dropped because the context is dead) with its credit returned at once; an empty record passes as an
       empty token; tokens keep grant order and wait for room in the token queue
   * - beamformer and compound
     - take tokens in order; the first angle opens the next buffer and the last closes it; a full token
       returns its credit when it finishes; a group with any empty token is dropped and its ring frame
       returned; a complete group needs room in the output entry
   * - DMA
     - writes a frame into the ring or drops it (ring program ended, or dead context) and returns its frame
   * - SVD
     - starts a job of a running context with at least N written frames held, releases H frames at the
       job's end, abandons the job of a stopped or dead context, and after a run clear, once no frame is
       reserved and no job runs or is suspended, releases every held frame
   * - SVD preemption
     - while another context is selectable, starts the save of the running job; hands the store over and
       suspends the job, which keeps its N frames held; or has the save cut, after which the job goes on;
       answers the save's writes, after which the job is resumable; resumes a resumable job before any new
       job of its context; drops a suspended job of a stopped or dead context once its writes are answered
   * - software and units
     - clear run, kill a running context, clear dead of an inactive context, set run of an inactive context

The checks are:

* slot credits conserved: free credits plus granted records plus full tokens plus a full token in the
  beamformer equal three in every state;
* free plus reserved plus held frames equal the ring size in every state, and the ring is whole when run is
  set again;
* every opened buffer is closed once: a buffer opens only when free, a later token of a group finds its
  buffer open for the same context, and never are both buffers open;
* no token queue overflow;
* a suspended job holds at least N frames of its context's ring, and a save runs only inside a job;
* from every state each context can drain its admitted groups and can get its held frames below N
  (liveness), and no state is a deadlock.

A context is selectable when it runs, is not dead, and has either no suspended job and N held frames, or a
resumable suspended job. A job is preempted only when another context is selectable. The model lets a job be
preempted at any time and any number of times, which covers every sweep count, and lets any save be cut.

.. list-table::
   :header-rows: 1
   :widths: 28 18 54

   * - configuration
     - expected
     - result of ``make model``
   * - R = N + H = 3, stops and kills, preemption
     - no error
     - no error, 3,331,760 states
   * - R = N + H = 3, no stops or kills, preemption
     - no error
     - no error, 93,616 states
   * - R = N + H - 1 = 2, no stops or kills
     - deadlock
     - no error, 11,720 states (expectation not met)
   * - R = N - 1 = 1, no stops or kills, preemption
     - deadlock
     - deadlock found

The second N + H configuration is the one that shows that a suspended job holding its ensemble does not
deadlock the ring. A ring of N + H - 1 = 2 frames with preemption, no stops and no kills also shows no error
(11,914 states), for the same reason as without preemption: the suspended job's N frames are the ones that
its resume needs.

The N + H limit was expected to be the smallest ring free of deadlock, so ``make model`` expects the
N + H - 1 configuration to report one, and that expectation fails. A ring of N + H - 1 frames does not
deadlock in this model, and neither do rings of N frames with other
small N and H (N = 2, H = 2, R = 3; N = 3, H = 1, R = 3). Because a job needs only its own N frames and
releases H of them when it ends, the circular wait appears only when the ring is smaller than N. The
refusal of a run with R < N + H is kept because the requirements ask for it, and because it lets the frames
of the next ensemble be written while the current one is filtered.

The model leaves out the data, pixel counts and cycle timing, the round robin and deficit order (admission
picks any eligible context), packet matching by context and angle (the board serves grants in order), the
firing timeout as a time, the output FIFO depth beyond one entry, the job tag and tile reads, more than one
ready ensemble per context in the SVD queue, and weights. Stops and kills are off in the short-ring
configurations and in the second N + H configuration, because a run clear would always end a stall there and
leave no state without an enabled rule.

Of preemption the model leaves out the decision itself (virtual times, SLACK and the 8-cycle age of its
inputs), the rule that a job whose save was cut is not preempted again, the sweep count, the save image and
the header check at restore, the restore as a phase of its own (a resumed job runs like any other), the
stream hold limit as a time, and the order of a kill or run clear against the save's last burst in the same
cycle. A suspended job of a stopped or dead context is dropped in one step once its writes are answered.

These points had to be decided for the model:

* An empty record for a dead group holds no slot credit, and a retired firing returns its credit when its
  empty token enters the token queue, not before.
* A dropped frame of a dead context returns its ring frame at the DMA, like a frame that finds the ring
  program ended.
* Held frames are released after a run clear only once the context has no reserved frame and no job.

Run times
---------

Both models run in less than five minutes on two threads (``make model``): the descriptor model explores
5,239,756 states in about two minutes, the credit model with preemption 3,331,760 states in 207 to 224 seconds, and
the configurations without stops and kills less than five seconds each.

Variants that must fail
-----------------------

One-line variants were checked to confirm that the properties can fail. They are not part of the models.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - variant
     - reported
   * - one wake flag shared by both programs, cleared by either re-read
     - no lost append violated
   * - a completed block reclaimed without waiting for its successor
     - engine reads a reclaimed block
   * - no empty records for a dead context's remaining angles
     - liveness "admitted groups drain" violated
   * - a dropped broken group does not return its ring frame
     - free plus held is the ring violated
   * - an empty token returns a slot credit in the beamformer as well
     - slot credits conserved violated
   * - a resumable suspended job is selected only when its context also holds a ready ensemble (N more
       frames), with R = N + H and no stops or kills; run by ``make model`` as credit-stuck
     - liveness "ensembles get filtered" violated

Test cases from the models
--------------------------

Each counterexample gives a case that the unit and top-level tests should include.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - source
     - case
   * - shared wake flag
     - the ring program waits at its end while the image program has prefetched a last block whose branch it
       read as the end; software appends a block to each and writes wake once; the ring program re-reads
       first. Both new blocks must be consumed.
   * - wake during a re-read
     - software appends after the engine's re-read of the branch has been answered with the end but before it
       is taken, and writes wake; the engine must re-read again and find the block.
   * - early reclaim
     - software appends while the engine is parked at a completed block and reclaims older blocks only after a
       status of the new block; the engine must continue with no read of a reclaimed block.
   * - dead group
     - a context is killed after the first grant of a three-angle group; the remaining angles arrive as empty
       tokens, the group closes, its ring frame returns, and the other context's frames are unchanged.
   * - broken group
     - one firing of a group is lost; the group's frame is dropped and counted, and after RING_FRAMES more
       groups the context is still admitted.
   * - slot credits
     - after a lost firing and a dead context's dropped firings, the scheduler still grants three firings
       ahead of the ingress.
   * - short ring
     - a run set with RING_FRAMES = N + H - 1 is refused with REFUSE_CAUSE.RING, and one with N + H runs
       through several ensembles.
   * - suspended job
     - with RING_FRAMES = N + H, a job of context 0 is suspended while context 1 has a ready ensemble, and
       context 0 has no ready ensemble of its own while its ring is full; context 0 must be selected again and
       resume the job.
