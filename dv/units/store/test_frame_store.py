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
    for frame in frames:
        env.send_frame(frame, gap=0.1)
        queue_reads(env, rng, "det", frame, 60)
        queue_reads(env, rng, "match", frame, 40)
        env.release("det", frame)
        env.release("match", frame)
    for done in range(len(frames)):
        await env.until(lambda: frames[done].free_cycle is not None, 40000, f"frame {done} free")
        await progress(env, frames, f"frame {done} released")
    await env.drain()
    env.check_done()
    reads = sum(r.stats["reads"] for r in env.readers.values())
    empty = sum(r.stats["empty"] for r in env.readers.values())
    assert reads == 1000, f"{reads} reads"
    assert 0 < empty < reads, f"{empty} all-invalid reads of {reads}"
    dut._log.info("random reads done: %s", env.summary())


@cocotb.test()
async def test_collisions(dut):
    """Reads against full-rate writes, and detector against matcher."""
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
    for n in range(400):
        env.read("det", second, n * second.height // 400, rng.randrange(0, 512, 2))
        env.read("match", first, rng.randrange(first.height), rng.randrange(0, 512, 2))
    env.release("det", first)
    env.release("det", second)
    env.release("match", first)
    env.release("match", second)
    await env.until(lambda: second.free_cycle is not None, 20000, "second frame free")
    await progress(env, frames, "second frame released")

    # Both readers on the bank being written, every cycle
    env.readers["match"].issue_prob = 1.0
    for _ in range(300):
        row = rng.randrange(third.height)
        env.read("det", third, row, rng.randrange(-8, 200, 2))
        env.read("match", third, row, rng.randrange(-8, 200, 2))
    env.release("det", third)
    env.release("match", third)
    await env.drain()
    env.check_done()
    det, match = env.readers["det"], env.readers["match"]
    assert det.stats["reads"] == 700 and match.stats["reads"] == 700
    assert match.stats["lost to det"] > 0, "matcher never lost a cycle to the detector"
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
        env.release("det", frame)
        env.release("match", frame)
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
    env.read("det", aborted, 1, 0)
    env.read("det", aborted, 5, 30)
    await env.until(lambda: aborted.abort_cycle is not None, 5000, "abort")
    assert waiting.first_cycle is not None and waiting.accept_cycle is None, "no read waiting"
    await env.until(lambda: waiting.accept_cycle is not None, 3, "the waiting read")
    dut._log.info("abort in cycle %d, waiting matcher read accepted in cycle %d",
                  aborted.abort_cycle, waiting.accept_cycle)
    assert waiting.accept_cycle == aborted.abort_cycle + 1
    assert second.sof_cycle is None or second.sof_cycle > aborted.abort_cycle

    # More reads of the aborted bank, then release it late on the matcher side
    queue_reads(env, rng, "det", aborted, 20)
    queue_reads(env, rng, "match", aborted, 20)
    env.release("det", aborted)
    env.release("match", aborted, after=lambda: second.eof_cycle is not None
                and env.cycle > second.eof_cycle + 200)
    for frame in (second, third):
        queue_reads(env, rng, "det", frame, 50)
        queue_reads(env, rng, "match", frame, 50)
        env.release("det", frame)
        env.release("match", frame)
    await env.drain()
    env.check_done()

    assert aborted.bank == 0 and second.bank == 1 and third.bank == 0
    assert second.sof_cycle == aborted.abort_cycle + 1, "start right after the abort was held"
    assert third.sof_cycle > aborted.free_cycle, "aborted bank reused before both releases"
    assert aborted.released["det"] + 100 < aborted.released["match"]
    aborts = sum(r.stats["aborted"] for r in env.readers.values())
    assert aborts == 42, f"{aborts} aborted responses"
    dut._log.info("abort done: %s", env.summary())


@cocotb.test()
async def test_alternation_and_release(dut):
    """Banks alternate, and a bank is free only after both readers release it."""
    seed = 53
    env = StoreEnv(dut, seed)
    await env.start()
    rng = random.Random(seed)
    frames = make_frames(seed, [(40, 3)] * 8)
    orders = ["det first", "match first", "same cycle", "det first", "match first",
              "same cycle", "det first", "match first"]
    marks = {}

    def later(key, delay):
        def due():
            if key not in marks:
                marks[key] = env.cycle + delay
            return env.cycle >= marks[key]
        return due

    for frame, order in zip(frames, orders):
        env.send_frame(frame)
        queue_reads(env, rng, "det", frame, 8)
        queue_reads(env, rng, "match", frame, 8)
        if order == "det first":
            env.release("det", frame)
            env.release("match", frame, after=later((frame.index, "match"), 150))
        elif order == "match first":
            env.release("det", frame, after=later((frame.index, "det"), 150))
            env.release("match", frame)
        else:
            at = later((frame.index, "both"), 60)
            env.release("det", frame, after=at)
            env.release("match", frame, after=at)
    await env.drain()
    env.check_done()

    for frame, order in zip(frames, orders):
        det, match = frame.released["det"], frame.released["match"]
        dut._log.info("%s: bank %d, start %d, releases det %d match %d (%s)", frame,
                      frame.bank, frame.sof_cycle, det, match, order)
        assert frame.bank == frame.index % 2
        assert frame.free_cycle == max(det, match)
        if order == "det first":
            assert det < match
        elif order == "match first":
            assert match < det
        else:
            assert det == match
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
    env.release("det", after)
    env.release("match", after)
    env.send_frame(last)
    queue_reads(env, random.Random(seed + 2), "det", last, 20)
    env.release("det", last)
    env.release("match", last)
    await env.drain()
    env.check_done()
    assert det.stats["reads"] == 51 and env.readers["match"].stats["reads"] == 32
    assert env.stats["reset cycles"] >= 7
    dut._log.info("reset done: %s", env.summary())
