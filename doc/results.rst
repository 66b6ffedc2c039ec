Result writer
=============

The result writer copies each frame's record into the host ring over AXI4
writes and sends events on the result stream. The record words come from the
track table by way of the state discriminator, which fills in the state
fields of each entry (see :doc:`state`). The writer has two parts. The record
writer stages the record words in a RAM of two record buffers and writes them
out as bursts, and the event queue merges the events of ingest, the track
table, the permutation search, the state discriminator and the record writer
into one stream. The ring rules, record layout and event layout are given in
:doc:`interface`.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Signal
     - Dir
     - Description
   * - ``state_result_rec_valid``, ``_ready``, ``_rec``
     - in/out
     - Record words, header first, ``last`` on the final word
   * - ``track_result_event_valid``, ``_event``
     - in
     - Rotation, ion-lost or motion event from the track table, at most one
       a cycle, one-cycle valid
   * - ``ingest_result_err_valid``, ``_code``, ``_frame``
     - in
     - Error event from ingest, one-cycle valid
   * - ``perm_result_event_valid``, ``_event``
     - in
     - Order-acquired or reorder event from the permutation search,
       one-cycle valid
   * - ``perm_result_report_valid``, ``_ready``, ``_report``
     - in/out
     - Order-report event, held until taken (see `Order reports`_)
   * - ``state_result_report_valid``, ``_report``
     - in
     - State report series of one frame (``pxt_state_report_t``), one-cycle
       valid (see `State reports`_)
   * - ``result_perm_reorder_merged``
     - out
     - One-cycle pulse in the cycle after a reorder event of the search went
       into a pending register
   * - ``regs_result_ring_base``, ``_slots``, ``_tail``
     - in
     - ``RING_BASE``, ``RING_SLOTS`` and ``RING_TAIL``
   * - ``regs_result_ring_clear``
     - in
     - One-cycle pulse after a ``RING_SLOTS`` write, sets the head to 0
   * - ``result_regs_ring_head``
     - out
     - ``RING_HEAD``
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out/in
     - Write channels: address, length, data, last, response
   * - ``m_axis_res_*``
     - out/in
     - Result stream
   * - ``result_count_*``
     - out
     - One-cycle pulses to the counters: ``record_written``,
       ``record_overflow``, ``write_error``, ``event_dropped``,
       ``state_dropped``

Every output is driven from a flop except ``perm_result_report_ready``.
The unit never stalls the one-cycle event inputs.

Record writes
-------------

The writer accepts one word a cycle into whichever of its two staging buffers
is free, so the next record can arrive while the previous one is written.
``state_result_rec_ready`` is low only while both buffers hold
records that the writer has not finished. A record is delimited by ``last``
and holds at most 198 words (64 ions, with the motion section and the two
rotation words).

The writer handles one record at a time, in frame order. It starts a record
in the cycle after the record's first word is staged, or in the cycle after
the previous record is finished if that is later. At the start it tests the
ring against the values of ``RING_HEAD`` and ``RING_TAIL`` in that cycle. If
``RING_HEAD + 1`` equals ``RING_TAIL`` modulo ``RING_SLOTS`` the ring is full.
The record is then consumed and discarded without any write, and
``result_count_record_overflow`` pulses. Otherwise the record goes to slot
``RING_HEAD`` at ``RING_BASE + 2048 * RING_HEAD``.
A ``RING_TAIL`` write whose access phase is in the cycle of the test reaches
the writer in the next cycle, so the test does not see it (see
:doc:`interface`, Where requests meet).

The record is written as INCR bursts of 64-bit beats. Burst ``k`` covers words
``16k`` to ``16k + 15`` at slot address plus ``128k``, and the last burst is
shorter when the record ends inside it. A 198-word record takes twelve
bursts of 16 beats and one of six. A slot is 2 KiB aligned and a record is
at most 1,584 bytes, so no burst crosses a 4 KiB boundary and the bytes of a
slot past its record are never written. The address of a burst is
issued once all of its words are staged, so the writes of a record overlap its
arrival. The data of a burst is offered once its address is valid, so it can
go before, with or after the address handshake, and never waits for that
handshake. The address of the next burst, and so its data, follows the
handshake of the one before. Any number of bursts of one record may be
outstanding. ``m_axi_bready`` stays high from the cycle given in
:doc:`interface`, Reset.

When the last response of the record has returned, the writer finishes it:

* If every response was OKAY, ``RING_HEAD`` advances by one slot (wrapping at
  ``RING_SLOTS``), ``result_count_record_written`` pulses and a frame-done
  event carries the slot index and the record's frame number.
* If any response was SLVERR or DECERR, the head stays, so the next record
  reuses the slot. ``result_count_write_error`` and
  ``result_count_record_overflow`` pulse and an error event with cause 5
  carries the record's frame number.

The head, the count pulses and the event all appear in the cycle after the
last response. Because the next record starts only after this, a ``RING_TAIL``
write made while a record is being written is used by the next record's
fullness test.

``RING_BASE`` and ``RING_SLOTS`` must not change while a record is in flight.
The register file refuses such writes while ``ENABLE`` is 1, but a record can
still be in flight after you clear ``ENABLE``. Wait until
``STATUS.RING_BUSY`` reads 0 before you reprogram the ring (see
:doc:`interface`, Moving the ring). A ``RING_SLOTS`` write sets the head to
0, and this wins over a record finished in the same cycle.

Events
------

The queue holds eight events and sends them on the result stream, one beat per
event with ``tlast`` set. Events come from five sources:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Source
     - Kinds
     - Raised
   * - Record writer
     - Frame done, error (cause 5)
     - In the cycle in which ``result_count_record_written`` or
       ``result_count_write_error`` pulses
   * - Track table
     - Rotation, ion lost, motion
     - When ``track_result_event_valid`` is high
   * - Ingest
     - Error (causes 0 to 4 and 6)
     - When ``ingest_result_err_valid`` is high
   * - Permutation search
     - Order acquired, reorder
     - When ``perm_result_event_valid`` is high
   * - State discriminator
     - State report series
     - When ``state_result_report_valid`` is high

The queue registers its inputs, so every event is routed in the cycle after
it is raised. Events raised in one cycle are taken in the order of this
table, the record writer first, because its events concern the oldest frame.
An order report taken in a cycle goes behind the events raised before that
cycle and ahead of those raised in it (see :doc:`interface`, Where requests
meet).

Every kind except frame done changes the sequencer's picture of the crystal
and is never lost. There is one pending register for each such kind that
can wait: order acquired, reorder, ion lost, error, motion and rotation.
Order reports and state reports never wait in one (see `Order reports`_ and
`State reports`_). Motion events therefore merge only with motion events,
and a merged motion message carries the track and direction of the latest
alarm change it stands for. A merged rotation message carries the OR of
the locked and lost bits of the events it stands for, with the frame number
of the latest, so a loss followed by a lock shows both bits. The track table raises a frame's rotation
event before the frame's ion-lost and motion events. The
queue counts as full when it holds eight events at the start of the cycle,
and an entry that leaves in a cycle frees its place for the next cycle. Each
event is routed as follows, in order:

1. If no pending register is occupied and the queue has room, the event
   enters the queue.
2. Otherwise a frame-done event is dropped and ``result_count_event_dropped``
   pulses in the next cycle.
3. Otherwise the event goes to the pending register of its kind. An empty
   register takes the event. An occupied one keeps its place in the order,
   takes the payload and frame number of the new event and counts one merge.

While any pending register is occupied, new events never enter the queue
directly, so they cannot overtake the events that are waiting. In every cycle
that starts with room in the queue and a pending register occupied, the
pending register that was filled first enters the queue and is emptied. An
event of the same kind in that cycle fills it again as a new message behind
it.

The merged count of a message that left through a pending register is the
number of events it stands for, saturating at 15, so a single event has a
count of 1 and three events a count of 3. An event that entered the queue
directly has a count of 0. A reorder that the search held and merged itself
arrives with its own count, and a pending register that takes it starts from
that count.

Order reports
-------------

Order-report events are never merged or dropped. The queue takes a report,
by raising ``perm_result_report_ready``, only in a cycle in which it can
write the report straight behind every event raised before it: no pending
register is occupied, no event of the previous cycle goes to a pending
register, and the queue has a free entry after those events. Otherwise the
report waits in the search (see :doc:`permutation`, Order-report series).

State reports
-------------

The state discriminator offers the state report of a frame as a series of one
to seven events in a single cycle (see :doc:`state`, State report). The queue
registers the series like any other input and routes it in the next cycle,
behind every event raised in the same cycle as the series. An order report
taken in the routing cycle goes behind the series.

The series is taken whole or dropped whole. It is taken only when no pending
register is occupied at the start of the routing cycle and all of its events
fit into the queue behind the events routed ahead of it. The queue then holds
them as consecutive entries, event ``r`` carrying payload ``r`` of the series,
kind 6, a merged count of 0 and the frame number of the series. Otherwise no
event of the series enters the queue and ``result_count_state_dropped`` pulses
in the cycle after the routing cycle, which counts ``CNT_STATE_DROPPED``. A
series never enters a pending register and is never held, because the
record of the frame carries the same state bits.

Note that the queue counts its entries as described in `Events`_, so an
entry that leaves in the routing cycle does not make room for the series. A
series of seven events is therefore taken only when the queue holds at most
one event, those raised with the series included.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Outcome
   * - Queue holds ``n`` events, ``m`` events raised with a series of ``b``
       events, no pending register occupied
     - Taken when ``n + m + b <= 8``, behind the ``m`` events
   * - A pending register occupied at the start of the routing cycle
     - Dropped and counted, even with room in the queue
   * - The events raised with the series go to pending registers
     - Dropped and counted, because the queue is full
   * - An order report taken in the cycle in which the series is offered
     - The report goes ahead of the series
   * - An order report taken in the routing cycle
     - The report goes behind the series

Reset
-----

A reset abandons the record being written and any outstanding bursts, empties
both staging buffers and the event queue, including a state report series
not yet routed, and sets the head to 0. A record
word offered in the first cycle after reset is accepted.
