Firing grants and channel data
==============================

The acquisition path starts at the firing-credit scheduler, which grants firings to the receive board, and at
the RF ingress, which takes the board's channel data and pairs every packet with the grant it belongs to. A
granted firing owns one of three RF slots from its grant until the beamformer has read it, so the channel
data stream never backs up. Each grant, lost or not, becomes exactly one firing token for the delay
generator, and tokens keep the order of the grants.

Compound groups and their order
-------------------------------

A compound group is one firing of a context at each of its angles, granted in angle order 0 to ANGLES - 1.
Groups are granted one after another and never interleave. The scheduler chooses the next group by deficit
round robin over the contexts while the current group is still being granted. That choice is an admission, so
when RUN of a context clears, up to two of its groups are still granted in full: the group being granted and
the group already admitted behind it. No further group of the context is admitted.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - quantity
     - definition
   * - cost of a group
     - COLS x ROWS x ANGLES of the context, in pixel-firings
   * - quantum of a context
     - WEIGHT.ACQ x QUANTUM
   * - eligible context
     - RUN set, DEAD clear, at least one free ring frame, and a nonzero cost, but not in the cycle of the
       run_set pulse, in which the ring count is loaded

A pointer visits the eligible contexts in the order 0, 1, ..., 7, 0. A visited context has its quantum added
to its deficit counter and is admitted as long as its deficit is at least the cost, with the cost subtracted
at every admission. The pointer then moves on and the deficit is kept. The deficit of a context that is not
eligible is held at zero. Over many groups of backlogged contexts, each context therefore receives pixel-firings
in proportion to WEIGHT.ACQ, whatever its grid and angle count. The quantum should be at least the largest
group cost divided by the smallest weight, or a group needs several rounds of visits before its admission.

Admission reserves one frame of the context's ring. The free count of the ring is loaded from RING_FRAMES
when run is set, falls by one at every admission, and rises by the count of every ring release that the
compound accumulator, the DMA engine and the SVD job scheduler report for the context. A context whose ring
has no free frame is not eligible, and the other contexts go on. Run must only be set while the context
holds no ring frame.

Fire port
---------

.. list-table::
   :header-rows: 1
   :widths: 20 12 8 60

   * - signal
     - direction
     - width
     - description
   * - fire_valid
     - out
     - 1
     - a grant is presented
   * - fire_ready
     - in
     - 1
     - the sequencer takes the grant
   * - fire_ctx
     - out
     - 3
     - context of the firing
   * - fire_angle
     - out
     - 4
     - angle of the firing

A grant is presented only while an RF slot credit is free, and the credit is taken when the grant is first
presented. Once asserted, ``fire_valid`` and the grant stay unchanged until ``fire_ready`` is high. At most
three firings own slots at any time. If a context dies while part of an admitted group has not been
presented, the rest of its angles are not granted. The ingress issues empty broken tokens for them, so that
every opened group is also closed.

Channel data stream
-------------------

The AXI4-Stream slave is 512 bits wide. TUSER bits 6:4 carry the context and bits 3:0 the angle. TREADY is
low while the block is in reset and in the first cycle after it, and high at all other times, so the board
is never stalled.

A firing of C channels and S samples is C/16 x S beats, sample-major. Beat b holds channel group
b mod (C/16) of sample b / (C/16), and its 32-bit lane k is channel 16 x group + k, with I in the low 16
bits and Q in the high 16 bits.

A packet starts at the first beat after the previous packet ended, or at a beat whose TUSER differs from the
previous beat's. A packet ends at whichever of these comes first:

* a beat with TLAST set,
* a beat whose TUSER differs from the packet's (this beat starts the next packet),
* a pause in the beats of a packet that holds no grant, as given in the table below.

The expected count of a packet is C/16 x S beats of its TUSER context. The beat that brings a packet to its
count decides it: with TLAST the firing is complete, and without TLAST the packet is overlong and its later
beats are dropped until it ends.

Packets are paired with grants by TUSER, never by arrival order. A grant is outstanding from the cycle after
its fire handshake, and a packet whose first beat is transferred in that cycle or later can take it. A grant
stays outstanding until a packet takes it or it is retired.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - case
     - outcome
   * - first beat matches an outstanding grant of its context and angle
     - the packet takes the oldest such grant, and every outstanding grant of the same context that was
       granted before it is retired as lost. Grants of other contexts are untouched.
   * - no outstanding grant matches
     - the packet is discarded and counted against its TUSER context; no grant is consumed or retired
   * - the count is reached on a beat with TLAST
     - the firing is complete and its token is full
   * - TLAST or a TUSER change before the count
     - short packet, discarded; its grant is retired
   * - the count is reached on a beat without TLAST
     - overlong packet, discarded; its grant is retired. The beats that follow belong to the same packet
       until it ends, and they are dropped, take no grant and are not counted again.
   * - no first beat within FIRE_TIMEOUT cycles of the grant
     - the grant is retired as lost; ``slot_release`` is asserted FIRE_TIMEOUT + 2 cycles after the cycle
       of its issue record
   * - a packet that holds a grant receives no beat for FIRE_TIMEOUT cycles
     - the grant is retired as lost, with ``slot_release`` FIRE_TIMEOUT + 3 cycles after the last beat.
       The packet stays open without a grant, and its late beats are dropped until it ends.
   * - a packet that holds no grant receives no beat for FIRE_TIMEOUT cycles
     - the packet ends. With m the later of its last beat and the cycle in which its grant was retired, a
       beat in cycle m + FIRE_TIMEOUT still belongs to the packet, and the first beat after that cycle
       starts a new one. This holds for an unmatched packet, the tail of an overlong or stalled packet, and
       a packet of a dead context or of a shape that is not valid. The new packet is counted again in
       PACKETS_DISCARDED if it matches no grant, and it can take an outstanding grant of its context and
       angle.
   * - the context is dead
     - its grants stay outstanding; a packet that matches one is dropped and the grant is retired, or the
       grant times out

A grant is retired in the cycle of the event that decides it, as given below, and its slot credit is
returned to the scheduler from that cycle on, never before it (the timeout rows above give the cycle of
``slot_release`` for those cases). The cycle of the fire handshake is h and the cycle of a packet's last beat
is l.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - reason
     - cycle of the retire
   * - a newer grant of the same context is taken
     - the first beat of the packet that takes it
   * - short packet ended by TLAST
     - the beat with TLAST
   * - short packet ended by a TUSER change
     - the first beat with the new TUSER
   * - overlong packet
     - the beat that reaches the count
   * - no packet has taken the grant
     - h + FIRE_TIMEOUT, so a first beat in cycle h + FIRE_TIMEOUT can still take it
   * - the started packet stalls
     - l + FIRE_TIMEOUT
   * - a packet of a dead context, or of a context whose shape is not valid, takes the grant
     - the first beat of that packet

A retire never waits for a later beat, so a firing that is retired early frees its slot while its packet is
still arriving. No beat past a packet's count is written. A retired grant yields an empty token with the
broken flag set.

A context's shape is valid when CHANNELS is a nonzero multiple of 16 no larger than the build and SAMPLES is
nonzero and no larger than the build. No packet of a context whose shape is not valid is written: a packet
that matches one of its outstanding grants retires that grant, which counts in FIRINGS_LOST unless the
context is dead, is not counted in PACKETS_DISCARDED, and has its beats dropped until it ends by the rules
above.

Firing tokens
-------------

The ingress sends one token per issue record, in issue order, on a valid/ready port. A token is full when
its firing's packet was complete, and its slot then holds the firing's data. It is empty with the broken
flag set when the firing was lost, discarded, dropped for a dead context, or skipped by the scheduler after
a kill. The flags first and last mark the group's angles 0 and ANGLES - 1. A full token is presented no
earlier than three cycles after its last beat, when every beat of the firing is in the store. The slot of a
full token is returned by the delay generator after its last read, and the slot of an empty token was
already returned by the ingress.

A group closes, and counts in GROUPS_DONE, when the token of its last angle has passed the delay generator,
the beamformer and the compound accumulator. When the last firing of a group is lost, no earlier token waits
in the ingress or the delay generator and the frame stream is not held, the group is counted within 50 cycles
of the retire, or within 150 cycles when that firing also starts the group, because its empty token then waits
for the delay generator's parameter load.

Counters
--------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - register
     - counts
   * - PIXEL_FIRINGS
     - COLS x ROWS for every grant taken by the board
   * - GROUP_WAIT_MAX
     - the longest run of cycles that the context was eligible without an admission, ended by an admission;
       the count restarts whenever the context stops being eligible, and saturates at 2^32 - 1
   * - PACKETS_DISCARDED
     - packets with no matching grant, short packets, overlong packets and packets ended by a TUSER
       change, of a context that is not dead (a packet with no matching grant is counted even then)
   * - FIRINGS_LOST
     - grants retired without a full token, of a context that is not dead

A short or overlong packet counts once in each of PACKETS_DISCARDED and FIRINGS_LOST.
