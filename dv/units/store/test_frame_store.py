"""Frame store unit tests."""

import random

import cocotb
import numpy as np

from store_env import Request, StoreEnv, random_reads
from store_model import random_frame


def make_frames(seed, sizes, first=0):
    rng = np.random.default_rng(seed)
    return [random_frame(rng, first + n, width, height) for n, (width, height) in enumerate(sizes)]


def queue_reads(env, rng, name, frame, count, inside=0.8):
    for row, x in random_reads(rng, frame, count, inside):
        env.read(name, frame, row, x)


async def progress(env, frames, what):
    env.dut._log.info("%s: cycle %d, %d frames started, %s", what, env.cycle,
                      sum(f.sof_cycle is not None for f in frames), env.summary())


@cocotb.test()
async def test_random_reads(dut):
    """Random aligned and unaligned reads, inside and outside the window."""
    seed = 11
    env = StoreEnv(dut, seed)
    await env.start()
    rng = random.Random(seed)
    sizes = [(100, 6), (512, 3), (37, 9), (1, 5), (64, 4), (33, 7), (250, 5), (2, 1), (511, 2),
             (96, 10)]
    frames = make_frames(seed, sizes)
    env.readers["det"].issue_prob = 0.9
    env.readers["match"].issue_prob = 0.6
    env.readers["state"].issue_prob = 0.5
    for frame in frames:
        env.send_frame(frame, gap=0.1)
        queue_reads(env, rng, "det", frame, 60)
        queue_reads(env, rng, "match", frame, 40)
        queue_reads(env, rng, "state", frame, 30)
        env.release("det", frame)
        env.release("match", frame)
        env.release("state", frame)
    for done in range(len(frames)):
        await env.until(lambda: frames[done].free_cycle is not None, 40000, f"frame {done} free")
        await progress(env, frames, f"frame {done} released")
    await env.drain()
    env.check_done()
    reads = sum(r.stats["reads"] for r in env.readers.values())
    empty = sum(r.stats["empty"] for r in env.readers.values())
    assert reads == 1300, f"{reads} reads"
    assert 0 < empty < reads, f"{empty} all-invalid reads of {reads}"
    dut._log.info("random reads done: %s", env.summary())


@cocotb.test()
async def test_collisions(dut):
    """Reads against full-rate writes, and the readers against each other."""
    seed = 23
    env = StoreEnv(dut, seed)
    await env.start()
    rng = random.Random(seed)
    frames = make_frames(seed, [(512, 4), (512, 6), (200, 8)])
    first, second, third = frames

    # Count write cycles that hold back a detector read, as coverage only
    held_by_write = []

    def watch(cycle, sample):
        request = env.readers["det"].current
        if (request is not None and not sample["det_ready"]
                and int(dut.write_next_valid.value) and int(dut.frame_bank.value) == request.bank
                and request.frame.row_sent_before(request.row, cycle - 4)):
            held_by_write.append(cycle)

    env.on_cycle.append(watch)

    # Fill one bank, then read it with the matcher while the detector follows the writes
    env.send_frame(first)
    await env.until(lambda: first.eof_cycle is not None, 5000, "first frame")
    env.send_frame(second)
    env.send_frame(third)
    env.readers["match"].issue_prob = 0.2
    env.readers["state"].issue_prob = 0.5
    for n in range(400):
        env.read("det", second, n * second.height // 400, rng.randrange(0, 512, 2))
        env.read("match", first, rng.randrange(first.height), rng.randrange(0, 512, 2))
        if n % 2:
            env.read("state", first, rng.randrange(first.height), rng.randrange(0, 512, 2))
    for name in ("det", "match", "state"):
        env.release(name, first)
        env.release(name, second)
    await env.until(lambda: second.free_cycle is not None, 20000, "second frame free")
    await progress(env, frames, "second frame released")

    # All readers on the bank being written, every cycle
    env.readers["match"].issue_prob = 1.0
    env.readers["state"].issue_prob = 1.0
    for n in range(300):
        row = rng.randrange(third.height)
        env.read("det", third, row, rng.randrange(-8, 200, 2))
        env.read("match", third, row, rng.randrange(-8, 200, 2))
        env.read("state", third, row, rng.randrange(-8, 200, 2))
        # Let the matcher run dry now and then, so that the state port meets the detector alone
        if n % 50 == 49:
            env.read("det", third, row, 0)
            env.read("state", third, row, 2)
    for name in ("det", "match", "state"):
        env.release(name, third)
    await env.drain()
    env.check_done()
    det, match, state = env.readers["det"], env.readers["match"], env.readers["state"]
    assert det.stats["reads"] == 706 and match.stats["reads"] == 700
    assert state.stats["reads"] == 506
    assert match.stats["lost to det"] > 0, "matcher never lost a cycle to the detector"
    assert state.stats["lost to det"] > 0, "state port never lost a cycle to the detector"
    assert state.stats["lost to match"] > 0, "state port never lost a cycle to the matcher"
    assert env.stats["parallel reads"] > 0, "no cycle with reads of both banks"
    assert held_by_write, "no detector read held back by a write"
    dut._log.info("%d detector cycles lost to writes", len(held_by_write))
    dut._log.info("collisions done: %s", env.summary())


@cocotb.test()
async def test_watermark_wait(dut):
    """A read of a row not yet written completes only after that row is written."""
    seed = 37
    env = StoreEnv(dut, seed)
    await env.start()
    frames = make_frames(seed, [(70, 8), (300, 5)])
    requests = []
    for frame in frames:
        env.send_frame(frame, gap=0.5)
        # Ask for each row well before it arrives, last row first on the matcher
        for row in range(frame.height):
            requests.append(("det", env.read("det", frame, row, (row * 18) % frame.width & ~1)))
        for row in reversed(range(frame.height)):
            requests.append(("match", env.read("match", frame, row, -6 + 2 * row)))
        for row in range(frame.height):
            requests.append(("state", env.read("state", frame, row, 4 * row - 12)))
        env.release("det", frame)
        env.release("match", frame)
        env.release("state", frame)
    await env.drain()
    env.check_done()

    waits = []
    for name, request in requests:
        sent = request.frame.eol_cycles[request.row]
        assert request.accept_cycle > sent, f"{name} {request} accepted before its row"
        waits.append(request.accept_cycle - request.first_cycle)
    held = sum(r.stats["watermark cycles"] for r in env.readers.values())
    assert held > 1000, f"only {held} cycles held on the watermark"
    dut._log.info("watermark done: longest wait %d cycles, %s", max(waits), env.summary())


@cocotb.test()
async def test_abort_with_waiting_matcher(dut):
    """Abort while a matcher read waits on the watermark, then two full frames."""
    seed = 41
    env = StoreEnv(dut, seed)
    await env.start()
    rng = random.Random(seed)
    aborted, second, third = make_frames(seed, [(64, 8), (90, 6), (130, 7)])

    env.send_frame(aborted, gap=0.2, abort_at=(4, 32))
    env.send_frame(second, gap=0.1)
    env.send_frame(third, gap=0.1)

    # Reads that wait for rows the aborted frame never gets
    waiting = env.read("match", aborted, 6, 8)
    state_waiting = env.read("state", aborted, 7, -4)
    env.read("det", aborted, 1, 0)
    env.read("det", aborted, 5, 30)
    await env.until(lambda: aborted.abort_cycle is not None, 5000, "abort")
    assert waiting.first_cycle is not None and waiting.accept_cycle is None, "no read waiting"
    await env.until(lambda: waiting.accept_cycle is not None, 3, "the waiting read")
    dut._log.info("abort in cycle %d, waiting matcher read accepted in cycle %d",
                  aborted.abort_cycle, waiting.accept_cycle)
    assert waiting.accept_cycle == aborted.abort_cycle + 1
    assert state_waiting.accept_cycle == aborted.abort_cycle + 1
    assert second.sof_cycle is None or second.sof_cycle > aborted.abort_cycle

    # More reads of the aborted bank, then release it late on the matcher side
    queue_reads(env, rng, "det", aborted, 20)
    queue_reads(env, rng, "match", aborted, 20)
    env.release("det", aborted)
    env.release("state", aborted)
    env.release("match", aborted, after=lambda: second.eof_cycle is not None
                and env.cycle > second.eof_cycle + 200)
    for frame in (second, third):
        queue_reads(env, rng, "det", frame, 50)
        queue_reads(env, rng, "match", frame, 50)
        queue_reads(env, rng, "state", frame, 20)
        env.release("det", frame)
        env.release("match", frame)
        env.release("state", frame)
    await env.drain()
    env.check_done()

    assert aborted.bank == 0 and second.bank == 1 and third.bank == 0
    assert second.sof_cycle == aborted.abort_cycle + 1, "start right after the abort was held"
    assert third.sof_cycle > aborted.free_cycle, "aborted bank reused before all releases"
    assert aborted.released["det"] + 100 < aborted.released["match"]
    assert aborted.released["state"] + 100 < aborted.released["match"]
    aborts = sum(r.stats["aborted"] for r in env.readers.values())
    assert aborts == 43, f"{aborts} aborted responses"
    dut._log.info("abort done: %s", env.summary())


@cocotb.test()
async def test_alternation_and_release(dut):
    """Banks alternate, and a bank is free only after all three readers release it."""
    seed = 53
    env = StoreEnv(dut, seed)
    await env.start()
    rng = random.Random(seed)
    frames = make_frames(seed, [(40, 3)] * 10)
    # Cycles each reader waits before its release, in reader order det, match, state
    orders = {
        "det first": (0, 150, 100),
        "match first": (150, 0, 100),
        "state first": (150, 100, 0),
        "state last": (0, 60, 200),
        "same cycle": (60, 60, 60),
    }
    names = ["det first", "match first", "same cycle", "state first", "state last",
             "same cycle", "det first", "state last", "match first", "state first"]
    marks = {}

    def later(key, delay):
        def due():
            if key not in marks:
                marks[key] = env.cycle + delay
            return env.cycle >= marks[key]
        return due

    for frame, name in zip(frames, names):
        env.send_frame(frame)
        queue_reads(env, rng, "det", frame, 8)
        queue_reads(env, rng, "match", frame, 8)
        queue_reads(env, rng, "state", frame, 4)
        # A same-cycle release shares one mark, so all three go out together
        for reader, delay in zip(("det", "match", "state"), orders[name]):
            key = (frame.index, "all" if name == "same cycle" else reader)
            env.release(reader, frame, after=later(key, delay) if delay else None)
    await env.drain()
    env.check_done()

    for frame, name in zip(frames, names):
        det, match, state = (frame.released[r] for r in ("det", "match", "state"))
        dut._log.info("%s: bank %d, start %d, releases det %d match %d state %d (%s)", frame,
                      frame.bank, frame.sof_cycle, det, match, state, name)
        assert frame.bank == frame.index % 2
        assert frame.free_cycle == max(det, match, state)
        if name == "same cycle":
            assert det == match == state
        else:
            cycles = {"det": det, "match": match, "state": state}
            delays = dict(zip(("det", "match", "state"), orders[name]))
            first = min(delays, key=delays.get)
            last = max(delays, key=delays.get)
            assert all(cycles[first] < cycles[r] for r in cycles if r != first), name
            assert all(cycles[last] > cycles[r] for r in cycles if r != last), name
        if frame.index >= 2:
            assert frames[frame.index - 2].free_cycle < frame.sof_cycle
    dut._log.info("alternation done: %s", env.summary())


@cocotb.test()
async def test_reset_mid_frame(dut):
    """Reset in the middle of a frame, then a request in the first cycle after it."""
    seed = 67
    env = StoreEnv(dut, seed)
    await env.start()
    before, after, last = make_frames(seed, [(64, 10), (64, 10), (48, 4)])

    env.send_frame(before, gap=0.1)
    env.read("det", before, 8, 0)
    env.read("match", before, 2, 6)
    await env.until(lambda: len(before.eol_cycles) >= 4, 5000, "four rows")
    det = env.readers["det"]
    assert det.current is not None and det.current.row == 8, "detector read not waiting"

    # Hold the reads through the reset
    env.reset(4)
    await env.until(lambda: env.driven["reset"], 3, "reset")
    env.readers["det"].queue.append(Request(after, 0, 0, bank=0))
    env.readers["match"].queue.append(Request(after, 200, 4, bank=0))
    env.send_frame(after)
    await env.until(lambda: not env.driven["reset"], 10, "reset release")
    first = env.cycle
    dut._log.info("reset released, cycle %d is the first after it", first)
    await env.until(lambda: after.sof_cycle is not None, 3, "start of frame")
    assert after.sof_cycle == first and after.bank == 0
    assert det.current is not None and det.current.first_cycle == first

    queue_reads(env, random.Random(seed), "det", after, 30)
    queue_reads(env, random.Random(seed + 1), "match", after, 30)
    queue_reads(env, random.Random(seed + 3), "state", after, 10)
    env.release("det", after)
    env.release("match", after)
    env.release("state", after)
    env.send_frame(last)
    queue_reads(env, random.Random(seed + 2), "det", last, 20)
    env.release("det", last)
    env.release("match", last)
    env.release("state", last)
    await env.drain()
    env.check_done()
    assert det.stats["reads"] == 51 and env.readers["match"].stats["reads"] == 32
    assert env.readers["state"].stats["reads"] == 10
    assert env.stats["reset cycles"] >= 7
    dut._log.info("reset done: %s", env.summary())
