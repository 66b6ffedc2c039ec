"""Scoreboards: host ring, records, events, counters and interrupt"""

import cocotb

from .regs import REGS

HEADER_WORDS = 4
ENTRY_WORDS = 2
MOTION_WORDS = 1
ROTATION_WORDS = 2
MAX_RECORD_WORDS = HEADER_WORDS + (ENTRY_WORDS + MOTION_WORDS) * 64 + ROTATION_WORDS
EVENT_QUEUE_DEPTH = 8
MERGE_SATURATED = 15
KIND_FRAME_DONE, KIND_ORDER_ACQUIRED, KIND_REORDER, KIND_ION_LOST, KIND_ERROR, KIND_ORDER_REPORT = 0, 1, 2, 3, 4, 5
KIND_STATE_REPORT = 6
KIND_MOTION = 7
KIND_ROTATION = 8
ERROR_MISSING_START, ERROR_WRITE = 2, 5
# Reserved bits 63:62 set, so no record word can hold it
POISON_WORD = 0xA5A5_A5A5_A5A5_A5A5
KIND_NAMES = {0: "frame done", 1: "order acquired", 2: "reorder", 3: "ion lost", 4: "error", 5: "order report",
              6: "state report", 7: "motion", 8: "rotation"}


def record_length(word0):
    return HEADER_WORDS + (ENTRY_WORDS + MOTION_WORDS) * ((word0 >> 32) & 0xFF) + ROTATION_WORDS


def motion_index(word0):
    """Index of the first motion word of a record."""
    return HEADER_WORDS + ENTRY_WORDS * ((word0 >> 32) & 0xFF)


def rotation_index(word0):
    """Index of the first rotation word of a record."""
    return motion_index(word0) + MOTION_WORDS * ((word0 >> 32) & 0xFF)


def signed14(value):
    value &= 0x3FFF
    return value - 0x4000 if value & 0x2000 else value


def describe_motion(entry, word):
    return (f"motion {entry}: average {signed14(word) / 512:.4f}, {signed14(word >> 14) / 512:.4f} "
            f"frame {signed14(word >> 28) / 512:.4f}, {signed14(word >> 42) / 512:.4f} "
            f"flags {(word >> 56) & 0x1F:#04x} alarm {(word >> 61) & 1}")


def describe_word(index, word, word0=None):
    """Name the fields of one record word, for failure messages.

    Give word0, the record's header word 0, to name the motion words."""
    if word == POISON_WORD:
        return "never written since the slot was freed"
    if word0 is not None and index >= rotation_index(word0):
        return f"rotation {index - rotation_index(word0)}: {word:#018x}"
    if word0 is not None and index >= motion_index(word0):
        return describe_motion(index - motion_index(word0), word)
    if index == 0:
        return (f"frame {word & 0xFFFFFFFF} ions {(word >> 32) & 0xFF} tracks {(word >> 40) & 0xFF} "
                f"received {(word >> 48) & 0xFF} mode {(word >> 56) & 3}")
    if index == 1:
        return f"status {word & 0xFF:#04x} matched {(word >> 8) & 0xFF} cost {(word >> 16) & 0xFFFFFF}"
    if index < HEADER_WORDS:
        return f"{word:#018x}"
    entry = (index - HEADER_WORDS) // 2
    if (index - HEADER_WORDS) % 2 == 0:
        count = (word >> 18) & 0x3FFF
        count -= (count & 0x2000) << 1
        return (f"entry {entry}: x {(word & 0x3FFFF) / 256:.3f} y {((word >> 32) & 0x3FFFF) / 256:.3f} "
                f"state count {count} flags {(word >> 50) & 0xF:#x}")
    return (f"entry {entry}: score {word & 0xFFFF:#x} margin {(word >> 16) & 0xFFFF:#x} "
            f"track {(word >> 32) & 0x3F} species {(word >> 38) & 3} flags {(word >> 40) & 0xFF:#04x} "
            f"coast {(word >> 48) & 0xFF}")


def describe_event(event):
    kind = event >> 60
    return (f"{KIND_NAMES.get(kind, kind)} merged {(event >> 56) & 0xF} payload {(event >> 32) & 0xFFFFFF:#x} "
            f"frame {event & 0xFFFFFFFF}")


class RingHost:
    """Host software: polls RING_HEAD, copies each published slot, frees it.

    While the host owns a slot (published, tail not yet past it) any write
    into it is an error. Every slot the host gives back is filled with
    POISON_WORD, so a word the block leaves unwritten shows in the next
    record of that slot."""

    def __init__(self, tb, poll_cycles=64, auto_free=True):
        self.tb = tb
        self.poll_cycles = poll_cycles
        self.auto_free = auto_free
        self.records = []
        self.head = 0
        self.tail = 0
        self.generation = 0
        tb.memory.write_guard = self.guard

    def start(self):
        self.head = 0
        self.tail = 0
        self.generation += 1
        for slot in range(self.tb.ring_slots):
            self.poison(slot)
        cocotb.start_soon(self.poll(self.generation))

    def poison(self, slot):
        base = self.tb.ring_base + slot * REGS.RING_SLOT_BYTES
        self.tb.memory.fill(base, MAX_RECORD_WORDS, POISON_WORD)

    def stop(self):
        self.generation += 1

    def after_reset(self):
        """The block cleared RING_HEAD and RING_TAIL."""
        self.head = 0
        self.tail = 0

    def owned(self, slot):
        slots = self.tb.ring_slots
        return (slot - self.tail) % slots < (self.head - self.tail) % slots

    def guard(self, cycle, addr):
        tb = self.tb
        offset = addr - tb.ring_base
        slot = offset // REGS.RING_SLOT_BYTES
        if offset < 0 or slot >= tb.ring_slots:
            tb.checker.error(cycle, f"write at {addr:#x} outside the ring")
        elif self.owned(slot):
            tb.checker.error(cycle, f"write at {addr:#x} into slot {slot}, published and not freed")

    async def poll(self, generation):
        while generation == self.generation:
            await self.collect()
            await self.tb.wait_cycles(self.poll_cycles)

    async def collect(self):
        """Copy every newly published slot; free them if auto_free."""
        tb = self.tb
        head = await tb.read_ok(REGS.RING_HEAD)
        if head is None:
            return
        head &= 0xFFFF
        while self.head != head:
            slot = self.head
            base = tb.ring_base + slot * REGS.RING_SLOT_BYTES
            word0 = tb.memory.read_word(base)
            words = tb.memory.read_words(base, min(record_length(word0), MAX_RECORD_WORDS))
            self.records.append((slot, word0 & 0xFFFFFFFF, words))
            tb.log.info("cycle %d: record in slot %d, %s", tb.cycle, slot, describe_word(0, word0))
            self.head = (self.head + 1) % tb.ring_slots
        if self.auto_free and self.tail != self.head:
            await self.free(self.head)

    async def free(self, tail):
        slots = self.tb.ring_slots
        freeing = [(self.tail + k) % slots for k in range((tail - self.tail) % slots)]
        for slot in freeing:
            self.poison(slot)
        transfer = await self.tb.write(REGS.RING_TAIL, tail, expect_error=False)
        if not transfer.aborted:
            self.tail = tail


def compare_records(tb, seen, expected, label="records"):
    """Word-for-word comparison in order; returns the number compared."""
    check = tb.checker
    check.expect(len(seen) == len(expected), tb.cycle,
                 f"{label}: {len(seen)} published, model has {len(expected)}")
    for number, (got, want) in enumerate(zip(seen, expected)):
        slot, frame, words = got
        want_slot, want_frame, want_words = want
        want_words = list(want_words)
        if slot != want_slot or frame != want_frame:
            check.error(tb.cycle, f"{label} {number}: slot {slot} frame {frame}, model slot {want_slot} frame {want_frame}")
        if len(words) != len(want_words):
            check.error(tb.cycle, f"{label} {number} (frame {frame}): {len(words)} words, model {len(want_words)}")
        head = want_words[0] if want_words else None
        for index, (word, want_word) in enumerate(zip(words, want_words)):
            if word != want_word:
                check.error(tb.cycle, f"{label} {number} (frame {frame}) word {index}: "
                                      f"{describe_word(index, word, head)} | model {describe_word(index, want_word, head)}")
                break
    return min(len(seen), len(expected))


def check_record_order(tb, records, accepted, overflows):
    """Frame numbers rise, and every accepted frame gave a record or an overflow."""
    frames = [frame for _, frame, _ in records]
    for earlier, later in zip(frames, frames[1:]):
        tb.checker.expect(later > earlier, tb.cycle, f"record frame {later} after frame {earlier}")
    tb.checker.expect(len(records) + overflows == accepted, tb.cycle,
                      f"{len(records)} records + {overflows} overflows for {accepted} accepted frames")


def compare_events_exact(tb, seen, expected):
    check = tb.checker
    check.expect(len(seen) == len(expected), tb.cycle, f"{len(seen)} events, model has {len(expected)}")
    for number, (got, want) in enumerate(zip(seen, expected)):
        if got != want:
            check.error(tb.cycle, f"event {number}: {describe_event(got)} | model {describe_event(want)}")
            break


def event_source(event):
    """Unit that raises an event: ingest (framing errors), writer or track table."""
    kind = event >> 60
    cause = (event >> 32) & 0xF
    if kind == KIND_ERROR:
        return "writer" if cause == ERROR_WRITE else "ingest"
    if kind == KIND_FRAME_DONE:
        return "writer"
    if kind == KIND_STATE_REPORT:
        return "state"
    return "track"


def compare_events_sourced(tb, seen, expected):
    """Events of a pipelined run, where units raise events in their own time.

    The model raises a frame's events before it takes the next pixel, while
    the block may report a framing error of a later frame before an earlier
    frame's record is published. So each unit's events must match the model
    in order, the events as a whole must match once each, and an event of a
    frame can never come before a framing error of an earlier frame."""
    check = tb.checker
    for source in ("ingest", "track", "writer", "state"):
        mine = [event for event in seen if event_source(event) == source]
        model = [event for event in expected if event_source(event) == source]
        check.expect(len(mine) == len(model), tb.cycle, f"{len(mine)} {source} events, model has {len(model)}")
        for number, (got, want) in enumerate(zip(mine, model)):
            if got != want:
                check.error(tb.cycle, f"{source} event {number}: {describe_event(got)} | model {describe_event(want)}")
                break
    for position, event in enumerate(seen):
        if event_source(event) != "ingest":
            continue
        frame = event & 0xFFFFFFFF
        missing_start = (event >> 32) & 0xF == ERROR_MISSING_START
        for earlier in seen[:position]:
            if event_source(earlier) == "ingest":
                continue
            other = earlier & 0xFFFFFFFF
            if other > frame or (missing_start and other == frame):
                check.error(tb.cycle, f"{describe_event(earlier)} came before {describe_event(event)}")
                return


def report_series(events):
    """Order-report series as (frame, [payloads]) in arrival order, with any error found."""
    series = []
    errors = []
    current = None
    for event in events:
        if event >> 60 != KIND_ORDER_REPORT:
            if current is not None:
                errors.append(f"order-report series of frame {current[0]} broken by {describe_event(event)}")
                current = None
            continue
        frame = event & 0xFFFFFFFF
        payload = (event >> 32) & 0xFFFFFF
        number = (payload >> 18) & 0xF
        if (event >> 56) & 0xF:
            errors.append(f"merged order report {describe_event(event)}")
        if current is None:
            current = (frame, [])
        if number != len(current[1]) or frame != current[0]:
            errors.append(f"order report {number} of frame {frame} after {len(current[1])} of frame {current[0]}")
        current[1].append(payload)
        if (payload >> 22) & 1:
            series.append(current)
            current = None
    if current is not None:
        errors.append(f"order-report series of frame {current[0]} never ended")
    return series, errors


def check_report_series(tb, seen, history):
    """Every order-report series describes the confirmed order at the end of its frame.

    history maps a frame number to the model's confirmed order [(conf, species), ...]."""
    import perm_model

    series, errors = report_series(seen)
    for message in errors:
        tb.checker.error(tb.cycle, message)
    for frame, payloads in series:
        if frame not in history:
            tb.checker.error(tb.cycle, f"order reports of frame {frame}, which the model never processed")
            continue
        want = perm_model.report_payloads(history[frame])
        tb.checker.expect(payloads == want, tb.cycle,
                          f"order reports of frame {frame}: {[hex(p) for p in payloads]}, model {[hex(p) for p in want]}")
    return series


def check_events_held(tb, seen, raised, dropped_counter, history=None):
    """Merge and drop rules for a result stream that was held.

    raised is the model's event list for a stream never held. The first
    eight raised events always fit the queue. A merged message stands for
    the next 'merged' events of its kind (15 or more when the count is
    saturated), leaves at the place of the first of them and carries the
    last one's frame and payload, or for rotation events the OR of their
    payloads. Frame-done events
    may be missing, and the missing ones are what CNT_EVENTS_DROPPED counts.
    Nothing else may be lost.

    Order reports are checked apart, against the confirmed order of their
    frame in history, because a merged reorder owes a series that the model
    of a stream never held does not raise. Reorder events may leave later
    than their place, because the search holds one back while a series is
    owed. State report series are left out here and checked by
    check_state_series."""
    check = tb.checker
    if history is not None:
        check_report_series(tb, seen, history)
        seen = [event for event in seen if event >> 60 != KIND_ORDER_REPORT]
        raised = [event for event in raised if event >> 60 != KIND_ORDER_REPORT]
    seen = [event for event in seen if event >> 60 != KIND_STATE_REPORT]
    raised = [event for event in raised if event >> 60 != KIND_STATE_REPORT]
    for number, (got, want) in enumerate(zip(seen[:EVENT_QUEUE_DEPTH], raised[:EVENT_QUEUE_DEPTH])):
        check.expect(got == want, tb.cycle,
                     f"queued event {number}: {describe_event(got)} | raised {describe_event(want)}")
    used = [False] * len(raised)
    by_kind = {}
    for index, event in enumerate(raised):
        by_kind.setdefault(event >> 60, []).append(index)
    cursor = {kind: 0 for kind in by_kind}
    last_position = -1
    for number, event in enumerate(seen):
        kind = event >> 60
        merged = (event >> 56) & 0xF
        indices = by_kind.get(kind, [])
        if kind == KIND_FRAME_DONE:
            while cursor[kind] < len(indices) and raised[indices[cursor[kind]]] != event:
                cursor[kind] += 1
            if cursor.get(kind, 0) >= len(indices):
                check.error(tb.cycle, f"event {number}: {describe_event(event)} never raised or out of order")
                return
            position = indices[cursor[kind]]
            used[position] = True
            cursor[kind] += 1
        else:
            count = max(merged, 1)
            start = cursor.get(kind, 0)

            # A count of 15 is saturated: the message stands for every event up to its own
            # (a rotation message by its frame alone, since its payload is an OR)
            matched_bits = 0xFFFFFFFF if kind == KIND_ROTATION else ~(0xF << 56)
            if merged == MERGE_SATURATED:
                while (start + count - 1 < len(indices)
                       and raised[indices[start + count - 1]] & matched_bits != event & matched_bits):
                    count += 1
            group = indices[start : start + count]
            if len(group) < count:
                check.error(tb.cycle, f"event {number}: {describe_event(event)} stands for more events than were raised")
                return
            last = raised[group[-1]]
            if merged and kind == KIND_ROTATION:
                for index in group:
                    last |= raised[index] & (0xFFFFFF << 32)
            if merged:
                check.expect(event & ~(0xF << 56) == last & ~(0xF << 56), tb.cycle,
                             f"merged event {number}: {describe_event(event)}, latest raised {describe_event(last)}")
            else:
                check.expect(event == last, tb.cycle, f"event {number}: {describe_event(event)} | raised {describe_event(last)}")
            for index in group:
                used[index] = True
            cursor[kind] = start + count
            position = group[0]
        if kind == KIND_REORDER and history is not None:
            continue
        check.expect(position > last_position, tb.cycle, f"event {number}: {describe_event(event)} out of order")
        last_position = position
    lost = [raised[index] for index, flag in enumerate(used) if not flag]
    state_lost = [event for event in lost if event >> 60 != KIND_FRAME_DONE]
    for event in state_lost[:5]:
        check.error(tb.cycle, f"state-changing event lost: {describe_event(event)}")
    frame_done_lost = len(lost) - len(state_lost)
    check.expect(frame_done_lost == dropped_counter, tb.cycle,
                 f"{frame_done_lost} frame-done events missing, CNT_EVENTS_DROPPED {dropped_counter}")
    return frame_done_lost


def state_series(events):
    """State report series as {frame: (events, position)} in arrival order, with any error found.

    A series is numbered from 0, never merged, and ends on the event with
    the last bit. Nothing else may come between its events, because the
    queue takes a series in one cycle."""
    series = {}
    errors = []
    current = None
    for position, event in enumerate(events):
        if event >> 60 != KIND_STATE_REPORT:
            if current is not None:
                errors.append(f"state series of frame {current[0]} broken by {describe_event(event)}")
                current = None
            continue
        frame = event & 0xFFFFFFFF
        payload = (event >> 32) & 0xFFFFFF
        number = (payload >> 20) & 0x7
        if (event >> 56) & 0xF:
            errors.append(f"merged state report {describe_event(event)}")
        if current is None:
            current = (frame, [], position)
        if number != len(current[1]) or frame != current[0]:
            errors.append(f"state report {number} of frame {frame} after {len(current[1])} of frame {current[0]}")
        current[1].append(event)
        if (payload >> 23) & 1:
            if current[0] in series:
                errors.append(f"second state series of frame {current[0]}")
            series[current[0]] = (current[1], current[2])
            current = None
    if current is not None:
        errors.append(f"state series of frame {current[0]} never ended")
    return series, errors


def check_state_series(tb, seen, raised, dropped_counter=None):
    """Every state series seen is whole, equals the model's and leaves ahead of its frame-done event.

    With dropped_counter, series may be missing, and the missing ones are
    what CNT_STATE_DROPPED counts. Returns the number missing."""
    check = tb.checker
    series, errors = state_series(seen)
    for message in errors:
        check.error(tb.cycle, message)
    expected, model_errors = state_series(raised)
    for message in model_errors:
        check.error(tb.cycle, f"model: {message}")
    for frame, (events, position) in series.items():
        want = expected.get(frame, ([], 0))[0]
        check.expect(events == want, tb.cycle, f"state series of frame {frame}: "
                     f"{[describe_event(e) for e in events]} | model {[describe_event(e) for e in want]}")
        done = [k for k, event in enumerate(seen) if event >> 60 == KIND_FRAME_DONE and event & 0xFFFFFFFF == frame]
        check.expect(not done or done[0] > position, tb.cycle,
                     f"frame-done event of frame {frame} left ahead of its state series")
    missing = [frame for frame in expected if frame not in series]
    if dropped_counter is None:
        check.expect(not missing, tb.cycle, f"state series of frames {missing} never left")
    else:
        check.expect(len(missing) == dropped_counter, tb.cycle,
                     f"{len(missing)} state series missing (frames {missing[:10]}), CNT_STATE_DROPPED {dropped_counter}")
    return len(missing)


async def read_counters(tb):
    values = {}
    for name, addr in REGS.counters():
        values[name] = await tb.read_ok(addr)
    return values


async def compare_registers(tb, names=None, masks=None):
    """Read counters, IRQ_STATUS, ring pointers and STATUS from the block and the model.

    masks limits the comparison of a register to some of its bits."""
    masks = masks or {}
    tb.require_model()
    tb.sync_model()
    if names is None:
        names = [name for name, _ in REGS.counters()] + ["IRQ_STATUS", "RING_HEAD", "RING_TAIL", "STATUS"]
    seen = {}
    for name in names:
        addr = getattr(REGS, name)
        value = await tb.read_ok(addr)
        want, error = tb.model.read(addr)
        seen[name] = value
        tb.checker.expect(not error, tb.cycle, f"model refuses a read of {name}")
        mask = masks.get(name, 0xFFFFFFFF)
        tb.checker.expect(value is not None and value & mask == want & mask, tb.cycle,
                          f"{name} = {value}, model {want} (bits {mask:#x})")
    tb.log.info("registers: %s", ", ".join(f"{name}={value}" for name, value in seen.items()))
    return seen


async def check_irq_pin(tb):
    """irq equals IRQ_STATUS & IRQ_ENABLE being non-zero."""
    status = await tb.read_ok(REGS.IRQ_STATUS)
    enable = await tb.read_ok(REGS.IRQ_ENABLE)
    await tb.wait_cycles(2)
    pin = tb.irq.get()
    tb.checker.expect(pin == int(bool(status & enable)), tb.cycle,
                      f"irq {pin} with IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x}")
    return status
