"""pxt_result: records of 64 ions with their motion section, and motion events."""

import cocotb

from result_bench import (EV_ERROR, EV_FRAME_DONE, EV_ION_LOST, EV_MOTION, QUEUE_DEPTH, RESP_SLVERR, SLOT_BYTES,
                          ResultBench, bursts_of, make_record, record_words)
from test_result_same_cycle import SourcesBench, kinds_of

EV_ORDER_ACQUIRED = 1
EV_REORDER = 2
ERR_LONG_LINE = 1
RISE = 1 << 6
MAX_IONS = 64


def motion_payload(rng):
    """Track index and the direction of its alarm change."""
    return rng.randrange(MAX_IONS) | (RISE if rng.random() < 0.5 else 0)


def check_slot_span(bench):
    """No beat lands past the end of the record written into its slot."""
    lengths = {}
    for rec in bench.in_flight_log:
        lengths[rec["slot"]] = max(lengths.get(rec["slot"], 0), len(rec["words"]))
    for addr in bench.axi.mem:
        slot, offset = divmod(addr - bench.base, SLOT_BYTES)
        assert offset < 8 * lengths.get(slot, 0), f"beat at slot {slot} offset {offset:#x}"


class LongBench(ResultBench):
    """ResultBench that also keeps every record it planned."""

    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.in_flight_log = []

    def plan_record(self, rec):
        super().plan_record(rec)
        if "slot" in rec:
            self.in_flight_log.append(rec)


@cocotb.test()
async def test_longest_records(dut):
    """Records of 64 ions (198 words, 13 bursts) back to back under slow address, data
    and responses, wrapping a ring of five slots, with a write error on a last burst."""
    bench = LongBench(dut, 91)
    bench.slots = 5
    bench.host_follow = True
    bench.axi.p_aw, bench.axi.p_w, bench.axi.b_latency = 0.4, 0.5, (0, 30)
    bench.p_rec = 0.9
    await bench.start()
    words = record_words(MAX_IONS)
    bursts = bursts_of(words)
    dut._log.info("a record of %d ions is %d words (%d bytes) in %d bursts, the last of %d beats",
                  MAX_IONS, words, 8 * words, len(bursts), bursts[-1][1])
    assert words == 198 and 8 * words <= SLOT_BYTES

    # The third record fails on its last burst and the slot is reused
    bench.axi.fail[3 * len(bursts) - 1] = RESP_SLVERR
    recs = [make_record(bench.rng, 500 + k, n) for k, n in enumerate([64, 64, 64, 64, 1, 64, 63])]
    for rec in recs:
        bench.send(rec)
    await bench.run_until_idle(60000)
    outcomes = [rec["outcome"] for rec in recs]
    dut._log.info("outcomes %s, %d stall cycles in %d", outcomes, bench.rec_stalls, bench.cycle_no)
    assert outcomes == ["written", "written", "error", "written", "written", "written", "written"]
    assert [f for f, _ in bench.published] == [500, 501, 503, 504, 505, 506]
    assert bench.totals["write_error"] == 1 and bench.totals["overflow"] == 1
    check_slot_span(bench)

    # A long record behind a short one that waits for a full ring
    dut._log.info("ring full under a 198-word record")
    bench.host_follow = False
    bench.axi.p_aw, bench.axi.p_w = 1.0, 1.0
    free = (bench.tail - bench.head - 1) % bench.slots
    more = [make_record(bench.rng, 600 + k, 64) for k in range(free + 2)]
    for rec in more:
        bench.send(rec)
    await bench.run_until_idle(60000)
    outcomes = [rec["outcome"] for rec in more]
    dut._log.info("outcomes %s with the tail held at %d", outcomes, bench.tail)
    assert outcomes == ["written"] * free + ["full"] * 2, f"{outcomes}"
    for rec in more[:free]:
        bench.check_slot(rec)
    check_slot_span(bench)


@cocotb.test()
async def test_motion_held_stream(dut):
    """Motion events beside ion-lost and error events while the stream is held: each
    kind merged into its own pending register, none lost, merge counts saturating."""
    bench = ResultBench(dut, 92)
    bench.slots = 32
    bench.host_follow = True
    await bench.start()
    frame = 1000

    async def raise_events(hold, cycles, p_motion, p_lost, p_error, p_record):
        nonlocal frame
        sources = ((p_motion, EV_MOTION, motion_payload),
                   (p_lost, EV_ION_LOST, lambda rng: rng.randrange(MAX_IONS)))
        frame = await bench.raise_events(frame, hold, cycles, sources, p_error, p_record, (1, 8, 64))

    dut._log.info("stream held, motion events only")
    await raise_events(True, 60, 0.5, 0.0, 0.0, 0.0)
    dut._log.info("stream held, every kind")
    await raise_events(True, 400, 0.2, 0.1, 0.05, 0.01)
    dut._log.info("stream slow")
    bench.p_res = 0.25
    await raise_events(False, 800, 0.15, 0.05, 0.05, 0.01)
    bench.p_res = 1.0
    await raise_events(False, 200, 0.1, 0.05, 0.0, 0.0)
    await bench.run_until_idle(60000)

    bench.check_held_stream((EV_MOTION, EV_ION_LOST, EV_ERROR), EV_MOTION, "motion")


@cocotb.test()
async def test_motion_order(dut):
    """Same-cycle order with motion in the track table's place, and a motion event
    parked in its pending register that leaves at the place of its first event."""
    bench = SourcesBench(dut, 93)
    bench.axi.b_latency = (6, 6)
    await bench.start()
    bench.send(make_record(bench.rng, 80, 3))
    await bench.until_written()

    cyc = bench.cycle_no + 1
    dut._log.info("cycle %d: frame done, motion, error and order acquired together", cyc)
    bench.track_events.append((cyc, EV_MOTION, 5 | RISE, 81))
    bench.err_events.append((cyc, ERR_LONG_LINE, 82))
    bench.perm_events.append((cyc, EV_ORDER_ACQUIRED, 0, 0x010203, 83))
    await bench.run_until_idle()
    got = kinds_of(bench)
    want = [(EV_FRAME_DONE, 0, 0, 80), (EV_MOTION, 0, 5 | RISE, 81),
            (EV_ERROR, 0, ERR_LONG_LINE, 82), (EV_ORDER_ACQUIRED, 0, 0x010203, 83)]
    dut._log.info("events %s", got)
    assert got == want, f"events {got}, expected {want}"

    # Fill the queue, then park motion, reorder and ion lost in that order
    dut._log.info("queue full: motion parked first, then a reorder and an ion lost")
    await bench.fill_queue(ERR_LONG_LINE, 90)
    cyc = bench.cycle_no + 1
    bench.track_events.append((cyc, EV_MOTION, 12 | RISE, 100))
    bench.perm_events.append((cyc + 1, EV_REORDER, 0, 0x000555, 101))
    bench.track_events.append((cyc + 2, EV_ION_LOST, 33, 102))
    bench.track_events.append((cyc + 3, EV_MOTION, 12, 103))
    bench.track_events.append((cyc + 4, EV_MOTION, 40 | RISE, 104))
    await bench.cycles(10)
    assert bench.events.order == [EV_MOTION, EV_REORDER, EV_ION_LOST], \
        f"pending order {bench.events.order}"
    bench.res_hold = False
    await bench.run_until_idle()
    got = kinds_of(bench)
    want = [(EV_ERROR, 0, ERR_LONG_LINE, 90 + n) for n in range(QUEUE_DEPTH)]
    want += [(EV_MOTION, 3, 40 | RISE, 104), (EV_REORDER, 1, 0x000555, 101), (EV_ION_LOST, 1, 33, 102)]
    dut._log.info("events %s", got[QUEUE_DEPTH:])
    assert got == want, f"events {got}, expected {want}"
