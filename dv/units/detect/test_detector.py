"""Detector unit tests: candidate lists against the reference model."""

import cocotb
import numpy as np

from det_env import CTX_W, DetEnv, Frame
from det_model import random_spots, spot_frame


async def run_frames(dut, seed, frames, ready_prob=1.0, max_cycles=200000, latency=2):
    env = DetEnv(dut, seed, ready_prob, latency)
    await env.start()
    for frame in frames:
        env.send(frame)
        dut._log.info("queued frame %s: %dx%d, box %d, %d expected candidates%s", frame.label,
                      frame.width, frame.height, frame.box_width, len(frame.expected),
                      ", overflow" if frame.overflow else "")
    await env.run(max_cycles)
    bad = env.check()
    dut._log.info("%s; %d responses in flight at most", env.summary(), env.max_in_flight)
    assert bad == 0, f"{bad} mismatches"
    return env


@cocotb.test()
async def test_spots(dut):
    """Gaussian spots on a Poisson sky, back to back in alternating banks, with backpressure."""
    rng = np.random.default_rng(101)
    frames = []
    for n, (width, height, count) in enumerate([(64, 16, 4), (128, 24, 8), (96, 20, 6),
                                                (200, 12, 5)]):
        pix = spot_frame(rng, width, height, random_spots(rng, width, height, count))
        noise = int.from_bytes(rng.bytes((CTX_W + 7) // 8), "little")
        frames.append(Frame(pix, box_width=7, label=f"spots{n}", ctx_noise=noise))
    await run_frames(dut, 1, frames, ready_prob=0.7)


@cocotb.test()
async def test_edges_and_pairs(dut):
    """Ions on the window edges and corners, and two ions within one PSF width."""
    rng = np.random.default_rng(202)
    width, height = 80, 20
    edge = [(0, 7, 1.5, 12000), (79, 12, 1.4, 12000), (30, 0, 1.8, 9000), (50, 19, 1.3, 15000),
            (0, 0, 1.6, 10000), (79, 19, 1.2, 10000)]
    pair = [(20.0, 10.0, 1.6, 12000), (22.0, 10.5, 1.6, 11000), (60.0, 8.0, 2.0, 9000),
            (61.5, 9.5, 2.0, 9000)]
    frames = [
        Frame(spot_frame(rng, width, height, edge), box_width=5, label="edges"),
        Frame(spot_frame(rng, width, height, pair), box_width=9, label="pairs",
              taps=(80, 60, 30, 10)),
    ]
    await run_frames(dut, 2, frames, ready_prob=0.5)


@cocotb.test()
async def test_saturated(dut):
    """Saturated ions (0x7FFF pixels) and a negative-saturated patch are still handled exactly."""
    rng = np.random.default_rng(303)
    width, height = 64, 16
    pix = spot_frame(rng, width, height, [(15, 8, 1.5, 60000), (40, 5, 1.8, 90000)])
    pix[12:14, 50:53] = -32768
    frames = [Frame(pix, box_width=7, label="saturated", threshold=2000)]
    assert int((pix == 32767).sum()) > 4
    await run_frames(dut, 3, frames)


@cocotb.test()
async def test_box_widths(dut):
    """Box widths 3 and 15, and register values outside the odd set."""
    rng = np.random.default_rng(404)
    frames = []
    for n, box in enumerate([3, 15, 0, 4, 14, 1]):
        width, height = 48 + 16 * n, 12 + n
        pix = spot_frame(rng, width, height, random_spots(rng, width, height, 4))
        taps = tuple(int(t) for t in rng.integers(0, 256, size=4))
        frames.append(Frame(pix, box_width=box, taps=taps, threshold=int(rng.integers(200, 3000)),
                            label=f"box{box}"))
    await run_frames(dut, 4, frames, ready_prob=0.8)


@cocotb.test()
async def test_overflow(dut):
    """A frame with more than 128 candidates, then a normal one."""
    rng = np.random.default_rng(505)
    noisy = rng.integers(-3000, 3000, size=(24, 96))
    frames = [Frame(noisy, box_width=3, taps=(255, 0, 0, 0), threshold=-100000, label="overflow"),
              Frame(spot_frame(rng, 64, 12, random_spots(rng, 64, 12, 3)), label="after")]
    assert frames[0].overflow
    await run_frames(dut, 5, frames, ready_prob=0.6)


@cocotb.test()
async def test_abort(dut):
    """An abort in mid-frame, followed by normal frames, and an abort after the first row."""
    rng = np.random.default_rng(606)
    frames = []
    for n, abort_row in enumerate([9, None, 0, None]):
        width, height = 64, 20
        pix = spot_frame(rng, width, height, random_spots(rng, width, height, 6))
        frames.append(Frame(pix, abort_row=abort_row, label=f"abort{n}", cal_error=(n == 3)))
    await run_frames(dut, 6, frames, ready_prob=0.7, latency=4)


@cocotb.test()
async def test_small_windows(dut):
    """Small and odd windows."""
    rng = np.random.default_rng(707)
    frames = []
    for n, (width, height) in enumerate([(16, 8), (64, 16), (1, 1), (3, 2), (33, 5), (2, 7),
                                         (5, 1), (31, 3), (65, 4)]):
        count = max(1, width * height // 100)
        pix = spot_frame(rng, width, height, random_spots(rng, width, height, count))
        frames.append(Frame(pix, box_width=int(rng.choice([3, 5, 15])), threshold=300,
                            label=f"small{n}", row_cycles=int(rng.integers(0, 2 * width + 1))))
    await run_frames(dut, 7, frames, ready_prob=0.6)


TAIL_CONSTANT = 64


@cocotb.test()
async def test_cycle_count(dut):
    """Frame cost with the rows present, then the EOF delay after the last pixel of frames
    written at one pixel a clock, at widths 64 to 512 and box widths 3 and 15, and with a
    crowded last row. The frame store's latency is 4."""
    rng = np.random.default_rng(808)
    width, height = 512, 64
    pix = spot_frame(rng, width, height, random_spots(rng, width, height, 20, margin=3))
    frames = [Frame(pix, box_width=15, threshold=800, label="present", row_cycles=0)]
    for width, height, box, crowded in [(64, 16, 3, False), (64, 16, 15, False),
                                        (128, 16, 3, False), (128, 16, 15, False),
                                        (512, 16, 3, False), (512, 16, 15, False),
                                        (128, 16, 15, True)]:
        spots = random_spots(rng, width, height, 4, margin=3)
        spots.append((rng.uniform(3, width - 4), height - 1, 1.5, 9000))
        pix = spot_frame(rng, width, height, spots)
        if crowded:
            pix[height - 1, ::4] += 20000
        label = f"w{width}b{box}" + ("crowded" if crowded else "")
        frames.append(Frame(pix, box_width=box, threshold=800, label=label, row_cycles=width,
                            after_idle=True))
    env = await run_frames(dut, 8, frames, max_cycles=400000, latency=4)

    present = frames[0]
    pairs = present.width // 2
    cycles = present.eof_cycle - present.start_cycle
    radius = 7
    budget = (present.height + radius + 3) * pairs + TAIL_CONSTANT
    dut._log.info("512x64, B=15, rows present: %d cycles from start to EOF, (H + 10) rows = %d",
                  cycles, (present.height + 10) * pairs)
    assert cycles <= budget, f"{cycles} cycles from start to EOF, budget {budget}"

    for frame in frames[1:]:
        pairs = (frame.width + 1) // 2
        radius = (frame.box_width - 1) // 2
        last_row = sum(1 for cand in frame.expected if cand[1] == frame.height - 1)
        tail = frame.eof_cycle - frame.written_cycle
        bound = (radius + 4) * pairs + TAIL_CONSTANT + last_row
        dut._log.info("%dx%d, B=%d: EOF %d cycles after the last pixel, %d rows + %d "
                      "(11 rows = %d, candidates on the last row: %d)", frame.width,
                      frame.height, frame.box_width, tail, radius + 4,
                      tail - (radius + 4) * pairs, 11 * pairs, last_row)
        assert tail <= bound, f"{frame.label}: {tail} cycles after the last pixel, bound {bound}"
    assert env.max_in_flight <= 6


def stripes(rng, width, height, band, last=0):
    """Bright even columns, a brighter band of the last rows and a step on the last row."""
    pix = np.zeros((height, width), dtype=np.int64)
    pix[:, ::2] = 2000
    pix[height - band:, :] += 600
    pix[height - 1, :] += last
    return pix + rng.integers(0, 50, size=(1, width))


@cocotb.test()
async def test_last_row(dut):
    """Candidates on the last row, which is decided in the same pass as the row above it:
    exact vertical ties between the two rows, both rows crowded, and last rows with more
    than 128 candidates."""
    rng = np.random.default_rng(1010)
    taps = (255, 0, 0, 0)
    tie = stripes(rng, 48, 4, band=3)
    above = stripes(rng, 48, 4, band=2, last=500)
    single = stripes(rng, 300, 1, band=1)
    spill = stripes(rng, 300, 3, band=2, last=500)
    spill[0, 100:120:2] += 3000
    crowded = rng.integers(-3000, 3000, size=(6, 80))
    frames = [Frame(pix, box_width=3, taps=taps, threshold=-100000, label=label)
              for pix, label in [(tie, "tie"), (above, "above"), (single, "single"),
                                 (spill, "spill"), (crowded, "crowded")]]
    rows = [[sum(1 for cand in f.expected if cand[1] == y) for y in range(f.height)]
            for f in frames]
    dut._log.info("candidates a row in the model: %s", rows)
    assert rows[0] == [0, 24, 0, 0] and rows[1][-1] > 0
    assert frames[2].overflow and frames[3].overflow and 0 < rows[3][0] < 128
    assert rows[4][-1] > 0 and rows[4][-2] > 0
    await run_frames(dut, 10, frames, ready_prob=0.8)


@cocotb.test()
async def test_ties(dut):
    """Noise-free spots centred between pixels, so that adjacent maxima are equal."""
    rng = np.random.default_rng(909)
    width, height = 64, 16
    spots = [(10.5, 5.0, 1.5, 9000), (30.0, 8.5, 1.3, 9000), (50.5, 11.5, 1.8, 9000)]
    pix = spot_frame(rng, width, height, spots, sky=0.0)
    frame = Frame(pix, box_width=5, threshold=500, label="ties")
    ties = sum(1 for x, y, _, _ in frame.expected if x in (10, 30, 50))
    assert ties == 3, f"{frame.expected}"
    await run_frames(dut, 9, [frame], ready_prob=0.9)
