Firing-credit scheduler
=======================

ysr_fire_sched admits compound groups by deficit round robin, grants their firings against three RF slot
credits, and keeps each context's ring frame count. The choice of a group is made by ysr_fire_drr, one
context visit at a time, and it runs while the current group is being granted, so no admission decision sits
between two groups. The behaviour seen at the ports is given in the interface chapter on firing grants and
channel data.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - job
   * - ysr_fire_sched
     - per-context cost and quantum, ring accounting, current and next group, offer register, slot credits,
       issue records, counters, busy
   * - ysr_fire_drr
     - round robin pointer, per-context deficit, visit state, admission

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - port
     - dir
     - description
   * - run, dead, run_set
     - in
     - per context; run_set is the one-cycle pulse of an accepted run set
   * - acq_cfg, weight, ring_frames
     - in
     - per context, packed arrays indexed by context; COLS, ROWS and ANGLES are used
   * - quantum
     - in
     - QUANTUM register, 24 bits
   * - counter_clear
     - in
     - clears wait_max
   * - fire_valid, fire_ready, fire
     - out, in, out
     - grant port (fire_grant_t)
   * - issue_valid, issue_ready, issue
     - out, in, out
     - issue records to the ingress (issue_t); issue_ready is the ingress's room for tokens
   * - ingress_slot_release
     - in
     - one bit per slot, credits of grants retired by the ingress
   * - bf_slot_release_valid, bf_slot_release_slot
     - in
     - credit of a full token after its last read, from the delay generator
   * - ring_release_valid, ring_release
     - in
     - three ports (compound, DMA, SVD scheduler) of ring_release_t
   * - served_valid, served_ctx, served_pixels
     - out
     - one pulse per grant taken, with COLS x ROWS of its context, for PIXEL_FIRINGS
   * - wait_max
     - out
     - per context, 32 bits, for GROUP_WAIT_MAX
   * - busy
     - out
     - per context, an admitted group is not fully granted, or a grant or issue record is presented

Group choice
------------

The cost (COLS x ROWS x ANGLES, 21 bits) and the quantum (WEIGHT.ACQ x QUANTUM, 32 bits) of every context
are recomputed each cycle in two registered stages from the static configuration. The quantum multiply is
split into two 8 x 12 products that are added in the second stage. ysr_fire_drr copies the visited
context's deficit, cost and quantum into work registers, so the add, the compare and the subtract each see
registered operands and no 8-to-1 multiplexer sits in front of a 34-bit adder.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - state
     - action
   * - DrrLoad
     - the first eligible context at or after the pointer is found by a rotating priority encoder, the
       pointer moves to it and its deficit, cost and quantum are copied into the work registers
   * - DrrCredit
     - the quantum is added to the work deficit
   * - DrrServe
     - while the next-group register is full the state waits; a deficit at least the cost admits the
       context and subtracts the cost; a smaller deficit is written back and the pointer moves on

The deficit of every context that is not eligible is cleared in every cycle, which is the round robin's
reset of an idle context without a visit. A switch to another context therefore takes four cycles (leave,
load, credit, admit) however many contexts lie between them, and an admission of the context being served
takes one cycle once the next-group register is free. Eligibility is evaluated combinationally from
registered state, so a context that dies or runs out of ring frames while it is visited leaves at once.

Granting
--------

An admitted group waits in the next-group register (context, last angle, pixel count) and moves to the
current-group register in the cycle in which the current group presents its last angle, or at once if no
group is current. A grant is loaded into the offer register when a slot credit is free, issue_ready is high
and the offer register is empty or being taken. The lowest free slot is taken at that moment. The offer
register drives the fire port, so ``fire_valid`` and the grant are registered and stay stable until taken.
The issue record and the served pulse are registered in the cycle after the handshake.

When the current context is dead, one empty issue record per remaining angle is pushed instead, one per
cycle, and only while no grant is presented, so that the issue records stay in angle order.

busy covers a context while its group is next or current, while its grant or issue record is presented, and
in the cycle after the context was eligible. The ingress shows an issue record in its own busy from the edge
after the record, and a group admitted in the cycle that clears RUN is in the next-group register only from
the next edge, so the OR of the two units' busy never drops while a context's work passes between them.

Credits
-------

Slot credits are a three-bit free mask. A credit returned in cycle t is free in cycle t + 1 and can be in a
grant presented in cycle t + 2. The ingress returns several credits in one cycle as a mask, the delay
generator one at a time. Ring releases are registered on entry, and the free and held counts of a context
change by the sum of its releases and its admission two cycles after the release. The held count exists only
for the assertion that free plus held equals the size loaded at run set.

The ingress raises issue_ready only with at least four free token entries. At most three issue records can
be in flight when it falls (one in the issue register, one from a handshake in that cycle, and one from a
grant presented in that cycle), so the token queue never overflows.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - property
   * - slot_taken_when_free
     - a slot credit is taken only while free
   * - slot_returned_when_held, bf_slot_returned_when_held, slot_returned_once
     - a credit is returned only while taken, and by one port
   * - offer_owns_its_slot
     - a presented grant holds its credit
   * - fire_held_until_taken
     - the grant is stable while not taken
   * - ring_conserved
     - free plus held equals the ring size of each context
   * - release_within_held, run_set_with_ring_home
     - no context returns more frames than it holds, and run is set only with no frame held
   * - admit_with_free_frame, admit_only_eligible, admit_not_held
     - admission needs a free frame, an eligible context and an empty next-group register
   * - deficit_below_cost, credit_no_overflow
     - a stored deficit stays below the cost, and the work deficit does not overflow
   * - ineligible_without_deficit
     - when no context is eligible, every deficit is zero
   * - admit_while_busy, issue_while_busy
     - busy is set for the context of every admission and every issue record
