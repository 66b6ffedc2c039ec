"""State discriminator count limits and long report series"""

import random
from types import SimpleNamespace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

import state_model
from state_model import StateParams
from test_state_unit import (CFG, CTX, STATE_LIVE, Bench, check, free_bank, pack,
                             pack_array, seeded)

CODE_HIGH = 0x7FFE
CODE_LOW = -0x7FFF
COUNT_MAX = (1 << 19) - 1
COUNT_MIN = -(1 << 19)
RECORD_MAX = (1 << 13) - 1


def live_word(params):
    return pack(STATE_LIVE, {
        "enable": params.enable,
        "aperture": pack_array(params.aperture, 4),
        "weight": pack_array(params.weight, 8),
        "rate": pack_array(params.rate, 4),
        "dark": pack_array(params.dark, 20),
        "bright": pack_array(params.bright, 20),
        "band_low": pack_array(params.band_low, 16),
        "band_high": pack_array(params.band_high, 16),
    })


def fill_aperture(image, cx, cy, side, total, rng):
    """Write codes into one aperture that sum to total, none of them a saturation code."""
    half = side // 2
    places = [(cy + dy, cx + dx) for dy in range(-half, half + 1) for dx in range(-half, half + 1)]
    rng.shuffle(places)
    left = total
    for n, (y, x) in enumerate(places):
        share = left if n == len(places) - 1 else left // (len(places) - n)
        code = max(CODE_LOW, min(CODE_HIGH, share))
        image[y][x] = code
        left -= code
    if left:
        raise ValueError(f"{total} does not fit in a {side}x{side} aperture")


def make_site(n, origin, fresh, species, cx, cy, rng, confirmed=0, conf_species=0):
    # Spread the fraction over the whole rounding interval of the centre
    return SimpleNamespace(site=n, origin=origin, fresh=fresh, species=species,
                           confirmed=confirmed, conf_species=conf_species,
                           pred_x=cx * 256 + rng.randrange(-128, 128),
                           pred_y=cy * 256 + rng.randrange(-128, 128), last=0)


class FrameDriver:
    """Frames, jobs and record words on the unit bench, expected values from the state model."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.bench = Bench(dut, seed)
        self.rng = self.bench.rng
        self.model = state_model.StateDiscriminator()
        self.expected_reports = []
        self.expected_records = []
        self.number = 2000

    async def start(self):
        await self.bench.start()

    async def frame(self, image, params, sites, mode=0, ion_count=64, x0=50, y0=30,
                    aborted=False):
        """Send one frame and then its job, unless it is aborted."""
        bench, rng = self.bench, self.rng
        height, width = len(image), len(image[0])
        num = self.number
        self.number += 1
        index = num % 2
        bank = bench.banks[index]
        await bench.wait(lambda: not bank["busy"], 20000, f"bank {index} free")

        # Take the context and write the rows
        frame = {"num": num, "width": width, "height": height,
                 "image": [[code & 0xFFFF for code in row] for row in image]}
        cfg = pack(CFG, {"mode": mode, "ion_count": ion_count, "win_x0": x0, "win_y0": y0,
                         "win_width": width, "win_height": height})
        ctx = pack(CTX, {"frame_num": num, "bank": index, "cfg": cfg})
        bank.update(busy=1, complete=0, aborted=0, rows=0, frame=frame, released=0)
        bench.take = (ctx, live_word(params))
        abort_row = rng.randrange(height)
        for row in range(height):
            for _ in range(rng.choice([1, 2, 6])):
                await FallingEdge(self.dut.clk)
            if aborted and row == abort_row:
                bank.update(complete=1, aborted=1)
                break
            bank["rows"] = row + 1
        if not aborted:
            bank["complete"] = 1
        cocotb.start_soon(free_bank(bench, bank, num))
        if aborted:
            self.dut._log.info("frame %d aborted at row %d", num, abort_row)
            return None

        # Expect the report and the record fields of the model
        codes = np.array(frame["image"], dtype=np.uint16)
        state = self.model.frame(num, mode, ion_count, width, height, x0, y0, codes, params)
        if state.report is not None:
            self.expected_reports.append((num, len(state.report), state.report))
        for n, site in enumerate(sites):
            site.last = int(n == len(sites) - 1)
        job = SimpleNamespace(frame_num=num, mode=mode, ion_count=ion_count, x0=x0, y0=y0,
                              sites=sites)
        fields = self.model.take_job(job, params, state)

        # Send the job, its sites and the record a little later
        for _ in range(rng.randrange(1, 40)):
            await FallingEdge(self.dut.clk)
        bench.job_queue.append({"frame_num": num, "mode": mode, "ion_count": ion_count,
                                "win_x0": x0, "win_y0": y0, "sites": len(sites), "cleared": 0})
        bench.site_queue.extend(vars(site) for site in sites)
        sent, expect = bench.source.record(num, mode, ion_count, len(sites), 0,
                                           lambda n, data: data | fields[n])
        bench.rec_queue.extend(sent)
        self.expected_records.extend(expect)
        self.dut._log.info("frame %d sent with %d tracks held and a job of %d sites", num,
                           len(state.tracks), len(sites))
        return state

    async def finish(self):
        bench = self.bench
        await bench.wait(lambda: bench.records_ended == bench.source.records and
                         len(bench.reports) == len(self.expected_reports), 50000,
                         "the last record")
        for _ in range(50):
            await FallingEdge(self.dut.clk)
        check(self.dut, bench, self.expected_reports, self.expected_records)


@cocotb.test()
async def test_state_count_limits(dut):
    """Aperture sums at and past the 20-bit and record count limits."""
    driver = FrameDriver(dut, seeded(31))
    rng = driver.rng
    await driver.start()
    width, height = 96, 20
    params = StateParams(enable=0xF, aperture=(9, 9, 9, 9), weight=(0x80, 0x40, 0xC0, 0x10),
                         rate=(1, 2, 0, 4), dark=(0, -2000, 100, 0),
                         bright=(0x640, 3000, 50000, 0x640), band_low=(0x100, 0, 0x40, 0x100),
                         band_high=(0x3E80, 0xFFFF, 0x8000, 0x3E80))

    # Twenty apertures of 9x9 that neither touch nor leave the window
    centres = [(4 + 9 * i, 4 + 9 * j) for j in range(2) for i in range(10)]
    targets = [COUNT_MAX, COUNT_MAX + 1, COUNT_MAX + 2, COUNT_MIN, COUNT_MIN - 1,
               81 * CODE_HIGH, 81 * CODE_LOW, (RECORD_MAX + 1) * 16 - 1,
               (RECORD_MAX + 1) * 16, -(RECORD_MAX + 1) * 16, -(RECORD_MAX + 1) * 16 - 1,
               -(RECORD_MAX + 2) * 16, 0, -1, 15, 16, -16, -17, 1000000, -1000000]

    def image_of(values, saturate=()):
        image = [[rng.randrange(-50, 50) for _ in range(width)] for _ in range(height)]
        for t, ((cx, cy), total) in enumerate(zip(centres, values)):
            fill_aperture(image, cx, cy, 9, total, rng)
            if t in saturate:
                image[cy][cx] = rng.choice([0x7FFF, -0x8000])
        return image

    def sites_of(fresh):
        return [make_site(n, n, fresh, n % 4, cx, cy, rng) for n, (cx, cy) in enumerate(centres)]

    # Frame with no tracks yet, then the limits in both orders
    await driver.frame(image_of([0] * 20), params, sites_of(1))
    seen = {"high": 0, "low": 0, "record_high": 0, "record_low": 0}
    for number in range(6):
        values = list(targets)
        if number % 2:
            values.reverse()
        if number >= 2:
            rng.shuffle(values)
        saturate = set(rng.sample(range(20), 3)) if number >= 4 else set()
        state = await driver.frame(image_of(values, saturate), params, sites_of(0))
        for track in state.tracks:
            seen["high"] += track.count == COUNT_MAX
            seen["low"] += track.count == COUNT_MIN
            seen["record_high"] += track.count >> 4 > RECORD_MAX
            seen["record_low"] += track.count >> 4 < -RECORD_MAX - 1
    await driver.frame(image_of([0] * 20), params, sites_of(0))
    dut._log.info("tracks at the count limits in the model: %s", seen)
    assert min(seen.values()) > 0, seen
    await driver.finish()


@cocotb.test()
async def test_state_long_series(dut):
    """Jobs of 64 down to 59 sites, so that reports of seven and six events leave."""
    driver = FrameDriver(dut, seeded(47))
    rng = driver.rng
    await driver.start()
    width, height = 128, 24
    params = StateParams(enable=0xF, aperture=(1, 3, 5, 3), weight=(0x80,) * 4,
                         rate=(3, 1, 2, 0), dark=(0, 100, -200, 50),
                         bright=(0x640, 800, 1200, 0x300))

    def image():
        return [[rng.randrange(-300, 1500) for _ in range(width)] for _ in range(height)]

    def sites_of(count, previous):
        sites = []
        for n in range(count):
            cx, cy = rng.randrange(2, width - 2), rng.randrange(2, height - 2)
            if previous is None:
                sites.append(make_site(n, 0, 1, rng.randrange(4), cx, cy, rng))
            else:
                old = previous[n]
                sites.append(make_site(n, n, 0, old.species, cx, cy, rng, old.confirmed,
                                       old.conf_species))
        return sites

    # Series lengths follow the held tracks of the job before each frame
    sites = sites_of(64, None)
    await driver.frame(image(), params, sites)
    lengths = []
    for count in (61, 60, 64, 59, 64):
        sites = sites_of(count, sites if count <= len(sites) else None)
        state = await driver.frame(image(), params, sites)
        lengths.append(len(state.report))

    # Partly enabled, so that some tracks read no pixel
    params.enable = 0x5
    state = await driver.frame(image(), params, sites_of(64, sites))
    lengths.append(len(state.report))
    dut._log.info("report lengths in the model: %s", lengths)
    assert lengths.count(7) >= 3 and 6 in lengths, lengths
    await driver.finish()
