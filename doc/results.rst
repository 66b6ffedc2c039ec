Result writer
=============

The result writer copies each frame's record from the track table into the
host ring over AXI4 writes and sends events on the result stream. The ring
rules, record layout and event layout are given in :doc:`interface`.

Record writes
-------------

A record arrives as a stream of 64-bit words, header first. When the first
header word arrives the writer tests the ring against the current
``RING_TAIL``. If the ring is full, the words of the record are consumed and
discarded, ``CNT_RECORD_OVERFLOW`` rises and ``IRQ_STATUS.OVERFLOW`` is set.
Otherwise the record is written to slot ``RING_HEAD`` at address
``RING_BASE + 2048 * RING_HEAD`` as INCR bursts of at most 16 beats, each
starting on a 128-byte boundary. A slot is 2 KiB aligned and a record is at
most 1,056 bytes, so no burst crosses a 4 KiB boundary. Write data may follow
its address by any number of cycles and is never issued ahead of it.

When every response of the record has returned, the writer publishes it: if
all were OKAY, ``RING_HEAD`` advances (wrapping at ``RING_SLOTS``),
``CNT_RECORDS`` rises, ``IRQ_STATUS.FRAME_DONE`` is set and a frame-done event
with the slot index is queued. If any was not OKAY, the head stays,
``CNT_WRITE_ERRORS`` and ``CNT_RECORD_OVERFLOW`` rise, ``WRITE_ERROR`` and
``OVERFLOW`` are set in ``IRQ_STATUS`` and an error event with cause 5 is
queued. The writer handles one record at a time, so records are published in
frame order.

Events
------

Events come from ingest (errors), the track table (ion lost, and later order
acquired and reorder) and the writer itself (frame done, write errors). The
queue holds eight events. A state-changing event that finds the queue full
merges into the pending register of its kind, and the pending registers enter
the queue, oldest first, ahead of any newer event as soon as there is room. A
frame-done event is dropped and counted when the queue is full or a pending
register is occupied. ``m_axis_res_tlast`` is 1 on every beat.
