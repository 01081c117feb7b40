RF ingress and store
====================

ysr_rf_ingress checks every packet of the channel data stream against the outstanding grants, writes the
beats of a matched packet into its RF slot, and turns every issue record into one firing token. ysr_rf_store
holds the three slots. The stream is never stalled, so the ingress is a fixed two-stage pipeline from the
port to the store's write port. The behaviour seen at the ports is given in the interface chapter on firing
grants and channel data.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 10 62

   * - port
     - dir
     - description
   * - acq_cfg, dead, fire_timeout
     - in
     - per-context CHANNELS and SAMPLES, dead bits, FIRE_TIMEOUT (24 bits)
   * - s_axis_tdata, tuser, tlast, tvalid, tready
     - in, out
     - channel data stream
   * - issue_valid, issue_ready, issue
     - in, out, in
     - issue records from the scheduler; issue_ready high means at least four free token entries
   * - wr_valid, wr_slot, wr_group, wr_sample, wr_data
     - out
     - store write port, one beat per cycle
   * - token_valid, token_ready, token
     - out, in, out
     - firing tokens (token_t) to the delay generator
   * - slot_release
     - out
     - one bit per slot, credits of retired grants, to the scheduler
   * - discard_count, lost_count
     - out
     - per context, 2-bit increments for PACKETS_DISCARDED and FIRINGS_LOST
   * - busy
     - out
     - per context, registered, an issue record in the cycle before, a grant outstanding or a token queued

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - stage
     - work
   * - input
     - the beat, TUSER and TLAST are registered; TREADY is a flop set one cycle after reset
   * - match
     - a first beat is compared with the three table entries at once; the beat's index, channel group,
       sample and end are computed; grants are retired; the write is registered
   * - write
     - the registered write reaches the store and is in the arrays at the end of the cycle

The beat position is kept as a group counter and a sample counter that step together, so no divide is
needed. The expected beat count of each context, (CHANNELS >> 4) x SAMPLES, is a registered product
refreshed every cycle. A context whose CHANNELS or SAMPLES lies outside the build, or is not a multiple of
16 channels, matches no grant for writing, which keeps every store address in range.

Grant table
-----------

The table has one entry per slot, so an issue record goes into the entry of its own slot. An entry is free,
waiting or active (its packet is in progress), and it holds the context, the angle, the index of its token
entry and a 24-bit timer. Age is kept as a 3 x 3 matrix of older-than bits, written when an entry is filled.
The oldest matching entry is the one that no other matching entry is older than, and the entries retired
with it are the waiting entries of the same context that are older than it. At most one entry is active.

A waiting entry's timer counts from zero in the cycle after its issue record and retires the entry when it
reaches FIRE_TIMEOUT. An entry is not matched in the cycle in which it is retired. The open packet has an
idle counter that restarts at every beat. When it reaches FIRE_TIMEOUT, a packet with a grant loses it and
stays open without one, even if a beat arrives in that cycle, and that beat is dropped. If no beat arrives,
the counter restarts at 1, because that cycle is already the first idle cycle of the tail. A packet without a
grant ends when its counter reaches FIRE_TIMEOUT, and a beat in that cycle starts the next packet. The late
tail of a stalled packet is therefore dropped for one more timeout, and the context's busy bit clears as soon
as its grant is retired. Both compares are greater-or-equal, so a lower FIRE_TIMEOUT written while a grant
waits retires it in the next cycle instead of after the 24-bit timer wraps.

A retirement in one cycle can hit up to three entries (a TUSER change that ends a short packet, older
entries of the next packet's context, and a timer), so slot credits leave as a mask and the counters as
2-bit increments per context.

Event counts
------------

A packet counts once in discard_count, however long it is. A beat that brings a packet with a grant to its
count without TLAST retires the grant, and the packet stays open without it. The tail is therefore dropped
and is not counted again. Every packet without a grant (unmatched, an overlong or stalled tail, or a packet of
a dead context or of a shape that is not valid) ends at TLAST, at a change of TUSER, or after FIRE_TIMEOUT
cycles without a beat. A beat after that starts a new packet, which counts again if it matches no grant and
can take a grant of its context and angle.

The top level feeds the increments to counter inputs that take one event a cycle, through a 3-bit backlog
per context and counter that drains by one every cycle. The backlogs stay within the bounds below, which the
assertions discard_backlog_bound and lost_backlog_bound of ysr_top check.

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - backlog
     - bound
     - reason
   * - PACKETS_DISCARDED
     - 2
     - At most one beat arrives per cycle, and a beat counts one discard at most, except a beat whose TUSER
       change ends a packet that holds a grant, which counts two. That packet started on a beat that counted
       nothing, later than the last beat that counted two. Any n consecutive cycles therefore bring at most
       n + 1 discards, while the backlog drains n - 1 of them.
   * - FIRINGS_LOST
     - 3
     - Every lost firing retires a grant. At most three grants are outstanding, at most one is issued per
       cycle, and a grant is retired one cycle after its issue at the earliest, so n consecutive cycles
       retire at most n + 2 grants.

Token queue
-----------

Tokens wait in an eight-entry queue of flops in issue order. An empty issue record enters resolved. A
retired grant resolves its entry as broken in the next cycle. A complete firing resolves its entry as full
one cycle later still, so that the last beat's write is in the arrays before the delay generator can see
the token. The head is presented when it is resolved. issue_ready is registered from the next count and
leaves room for the three records that can be in flight from the scheduler.

busy is registered, so it includes an issue record from the edge after the record is presented, in the
cycle before the record's token entry and grant table entry are seen. The scheduler covers the record's own
cycle.

RF store
--------

Each slot holds 128 channel banks, and each bank is two ysr_ram_sp arrays of 192 x 32 bits for even and odd
samples, 768 arrays in all. A write of sample n and channel group g writes the sixteen banks of that group,
in the array of n's parity, at address n >> 1. A read addresses every bank of one slot with its own even
and odd address.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - cycle
     - read pipeline
   * - t
     - rd_valid, rd_slot and the 2 x 128 addresses are presented
   * - t + 1
     - the registered request drives the arrays of the slot
   * - t + 2
     - rd_even and rd_odd come from the arrays of the registered slot through a three-way multiplexer

The read reaches the arrays one cycle after it is presented, so it collides with a write presented in that
later cycle. The ingress writes only slots whose grant is outstanding, and the delay generator reads only
slots of popped full tokens, so a slot is never read and written at once. The assertions
no_array_read_and_write (per slot, at the arrays) and no_slot_read_and_write check it.

Assertions
----------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - assertion
     - property
   * - issue_into_free_entry
     - an issue record never lands on an outstanding grant
   * - issue_then_busy
     - busy is set for the context of an issue record from the next edge
   * - token_queue_no_overflow, token_held_until_taken
     - the queue has room for every issue record, and a presented token is stable
   * - one_outcome_per_grant, retire_only_outstanding, resolve_pending_token
     - every grant is retired once, and every token entry is resolved once
   * - write_within_count
     - no beat past the firing's count is written
   * - waiting_within_timeout, taken_before_timeout
     - a grant waits at most FIRE_TIMEOUT cycles, and a first beat takes it only while it has waited fewer
       cycles than that
   * - stalled_packet_times_out, stalled_packet_released, late_beat_dropped
     - a packet keeps its grant for at most FIRE_TIMEOUT cycles without a beat, then releases the slot, and
       none of its later beats is written
   * - one_active_packet, active_entry_is_open_packet
     - the table and the packet state agree
   * - no_array_read_and_write, no_slot_read_and_write
     - the store never reads and writes one slot in a cycle
   * - write_sample_in_range, write_slot_in_range, read_slot_in_range
     - store addresses stay inside the arrays
