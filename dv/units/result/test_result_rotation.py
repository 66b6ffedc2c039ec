"""pxt_result: rotation events in the queue and 198-word records with the rotation words."""

import cocotb

from result_bench import (EV_ERROR, EV_FRAME_DONE, EV_ION_LOST, EV_MOTION, EV_ROTATION, QUEUE_DEPTH, ResultBench,
                          bursts_of, make_record, record_words)
from test_result_same_cycle import SourcesBench, kinds_of

EV_ORDER_ACQUIRED = 1
EV_REORDER = 2
ERR_LONG_LINE = 1
LOCKED = 1 << 0
LOST = 1 << 1
RISE = 1 << 6
MAX_IONS = 64


def rotation_payload(rng):
    """Locked, lost or neither, as the track table raises them."""
    return rng.choice((LOCKED, LOST, LOCKED, LOST, 0))


@cocotb.test()
async def test_rotation_held_stream(dut):
    """Rotation events beside ion-lost, motion and error events while the stream is held:
    rotation merged into its own pending register, none lost, its count saturating."""
    bench = ResultBench(dut, 95)
    bench.slots = 32
    bench.host_follow = True
    await bench.start()
    frame = 2000

    async def raise_events(hold, cycles, p_rotation, p_lost, p_motion, p_error, p_record):
        nonlocal frame
        sources = ((p_rotation, EV_ROTATION, rotation_payload),
                   (p_lost, EV_ION_LOST, lambda rng: rng.randrange(MAX_IONS)),
                   (p_motion, EV_MOTION, lambda rng: rng.randrange(MAX_IONS) | RISE))
        frame = await bench.raise_events(frame, hold, cycles, sources, p_error, p_record, (1, 7, 64))

    dut._log.info("stream held, rotation events only")
    await raise_events(True, 60, 0.5, 0.0, 0.0, 0.0, 0.0)
    dut._log.info("stream held, every kind")
    await raise_events(True, 400, 0.2, 0.1, 0.1, 0.05, 0.01)
    dut._log.info("stream slow")
    bench.p_res = 0.25
    await raise_events(False, 800, 0.15, 0.05, 0.05, 0.05, 0.01)
    bench.p_res = 1.0
    await raise_events(False, 200, 0.1, 0.05, 0.05, 0.0, 0.0)
    await bench.run_until_idle(60000)

    bench.check_held_stream((EV_ROTATION, EV_ION_LOST, EV_MOTION, EV_ERROR), EV_ROTATION, "rotation")


@cocotb.test()
async def test_rotation_order(dut):
    """Same-cycle order with rotation in the track table's place, a frame's rotation event
    ahead of its ion-lost and motion events, and every pending register occupied at once
    with the rotation parked first."""
    bench = SourcesBench(dut, 96)
    bench.axi.b_latency = (6, 6)
    await bench.start()
    bench.send(make_record(bench.rng, 80, 3))
    await bench.until_written()

    cyc = bench.cycle_no + 1
    dut._log.info("cycle %d: frame done, rotation, error and order acquired together", cyc)
    bench.track_events.append((cyc, EV_ROTATION, LOCKED, 81))
    bench.err_events.append((cyc, ERR_LONG_LINE, 82))
    bench.perm_events.append((cyc, EV_ORDER_ACQUIRED, 0, 0x010203, 83))
    await bench.run_until_idle()
    got = kinds_of(bench)
    want = [(EV_FRAME_DONE, 0, 0, 80), (EV_ROTATION, 0, LOCKED, 81),
            (EV_ERROR, 0, ERR_LONG_LINE, 82), (EV_ORDER_ACQUIRED, 0, 0x010203, 83)]
    dut._log.info("events %s", got)
    assert got == want, f"events {got}, expected {want}"

    dut._log.info("one frame's rotation, ion-lost and motion events on consecutive cycles")
    bench.got_events.clear()
    cyc = bench.cycle_no + 1
    bench.track_events.append((cyc, EV_ROTATION, LOST, 84))
    bench.track_events.append((cyc + 1, EV_ION_LOST, 4, 84))
    bench.track_events.append((cyc + 2, EV_MOTION, 9 | RISE, 84))
    await bench.run_until_idle()
    got = kinds_of(bench)
    want = [(EV_ROTATION, 0, LOST, 84), (EV_ION_LOST, 0, 4, 84), (EV_MOTION, 0, 9 | RISE, 84)]
    assert got == want, f"events {got}, expected {want}"

    # Fill the queue, then park rotation first and every other pending kind behind it
    dut._log.info("queue full: rotation parked first, then the five other pending kinds")
    await bench.fill_queue(ERR_LONG_LINE, 90)
    cyc = bench.cycle_no + 1
    bench.track_events.append((cyc, EV_ROTATION, LOST, 100))
    bench.track_events.append((cyc + 1, EV_ION_LOST, 33, 101))
    bench.perm_events.append((cyc + 1, EV_REORDER, 0, 0x000555, 101))
    bench.track_events.append((cyc + 2, EV_MOTION, 12 | RISE, 102))
    bench.err_events.append((cyc + 2, ERR_LONG_LINE, 102))
    bench.perm_events.append((cyc + 3, EV_ORDER_ACQUIRED, 0, 0x000101, 103))
    bench.track_events.append((cyc + 4, EV_ROTATION, LOCKED, 104))
    bench.track_events.append((cyc + 5, EV_ROTATION, 0, 105))
    await bench.cycles(10)
    order = [EV_ROTATION, EV_ION_LOST, EV_REORDER, EV_MOTION, EV_ERROR, EV_ORDER_ACQUIRED]
    assert bench.events.order == order, f"pending order {bench.events.order}"
    busy = int(dut.u_result.u_events.pend_busy_q.value)
    dut._log.info("pending registers busy %#x", busy)
    assert busy == 0x3F, f"pending registers busy {busy:#x}, expected all six"
    bench.res_hold = False
    await bench.run_until_idle()
    got = kinds_of(bench)
    want = [(EV_ERROR, 0, ERR_LONG_LINE, 90 + n) for n in range(QUEUE_DEPTH)]
    # The rotation register keeps the OR of the payloads it collected
    want += [(EV_ROTATION, 3, LOST | LOCKED, 105), (EV_ION_LOST, 1, 33, 101), (EV_REORDER, 1, 0x000555, 101),
             (EV_MOTION, 1, 12 | RISE, 102), (EV_ERROR, 1, ERR_LONG_LINE, 102),
             (EV_ORDER_ACQUIRED, 1, 0x000101, 103)]
    dut._log.info("events %s", got[QUEUE_DEPTH:])
    assert got == want, f"events {got}, expected {want}"


@cocotb.test()
async def test_rotation_words_written(dut):
    """Records of 1, 5 and 64 ions end with their two rotation words, written at words
    4 + 3N and 5 + 3N of the slot, and a 64-ion record is 198 words in 13 bursts."""
    bench = ResultBench(dut, 97)
    bench.slots = 8
    bench.host_follow = True
    await bench.start()
    words = record_words(MAX_IONS)
    bursts = bursts_of(words)
    dut._log.info("64 ions: %d words (%d bytes), %d bursts, the last of %d beats", words,
                  8 * words, len(bursts), bursts[-1][1])
    assert words == 198 and len(bursts) == 13 and bursts[-1][1] == 6
    recs = []
    for k, ions in enumerate((1, 5, 64, 64, 2)):
        rec = make_record(bench.rng, 700 + k, ions)
        rec["words"][4 + 3 * ions] = 0x00AB_CDEF_0000_0000 | (k << 56) | ions
        rec["words"][5 + 3 * ions] = 0x003F_FFFF_FF80_0001
        recs.append(rec)
        bench.send(rec)
    await bench.run_until_idle(40000)
    assert [rec["outcome"] for rec in recs] == ["written"] * len(recs)
    for rec in recs:
        ions = (rec["words"][0] >> 32) & 0xFF
        base = bench.base + rec["slot"] * 2048
        rot0 = bench.axi.mem.get(base + 8 * (4 + 3 * ions))
        rot1 = bench.axi.mem.get(base + 8 * (5 + 3 * ions))
        dut._log.info("frame %d, %d ions: rotation words %#018x %#018x", rec["frame"], ions, rot0,
                      rot1)
        assert rot0 == rec["words"][4 + 3 * ions] and rot1 == rec["words"][5 + 3 * ions]
        # Every record has a slot of its own here, so nothing lies past its end
        assert bench.axi.mem.get(base + 8 * (6 + 3 * ions)) is None, \
            f"frame {rec['frame']}: a word past the record"
