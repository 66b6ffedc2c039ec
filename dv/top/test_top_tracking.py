"""Dark ions: coasting and lost tracks"""

import cocotb

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import dark_ion_frames
from env.scoreboard import KIND_ION_LOST, describe_event
from env.tb import seed_from_env

# One coast limit for every species
EVERY_SPECIES = 0x01010101

FLAG_PRESENT, FLAG_COASTING = 1, 2


def entry_flags(words, site):
    return (words[5 + 2 * site] >> 40) & 0xFF


async def run_dark(dut, seed, ions, frames, dark_index, dark_frames, coast_limit):
    width, height = 128, 32
    tb, host = await bring_up(dut, seed, width, height, ions, extra=((REGS.TRACK_COAST, coast_limit * EVERY_SPECIES),))
    for image in dark_ion_frames(ions, frames, width, height, seed, dark_index, dark_frames):
        tb.camera.send(frame_beats(image))
    await drain(tb, host)
    tb.sync_model()
    for _, frame, words in tb.model.records():
        flags = [entry_flags(words, site) for site in range(ions)]
        dut._log.info("model frame %d flags %s", frame, " ".join(f"{flag:02x}" for flag in flags))
    for event in tb.model.events():
        dut._log.info("model event %s", describe_event(event))
    return tb, host


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def dark_ion_coasts(dut):
    """Ion 2 of 5 dark for three frames, under the coast limit: it coasts, its neighbours stay"""
    tb, host = await run_dark(dut, seed_from_env(801), 5, 10, 2, (3, 6), coast_limit=3)
    coasting = [frame for _, frame, words in tb.model.records()
                if any(entry_flags(words, site) & FLAG_COASTING for site in range(5))]
    tb.checker.expect(len(coasting) >= 2, tb.cycle, f"model shows coasting in frames {coasting} only")
    lost = [event for event in tb.model.events() if event >> 60 == KIND_ION_LOST]
    tb.checker.expect(not lost, tb.cycle, "the model lost a track in a coast-only scene")
    await finish(tb, host)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def dark_ion_lost(dut):
    """Ion 2 of 5 dark past a coast limit of 2: one ion-lost event, then a new track when it returns"""
    tb, host = await run_dark(dut, seed_from_env(802), 5, 12, 2, (3, 9), coast_limit=2)
    lost = [event for event in tb.model.events() if event >> 60 == KIND_ION_LOST]
    tb.checker.expect(len(lost) == 1, tb.cycle, f"model raised {len(lost)} ion-lost events")
    seen = [event for event in tb.sink.events if event >> 60 == KIND_ION_LOST]
    tb.checker.expect(seen == lost, tb.cycle,
                      f"ion-lost events {[describe_event(e) for e in seen]}, model {[describe_event(e) for e in lost]}")
    count = await tb.read_ok(REGS.CNT_IONS_LOST)
    tb.checker.expect(count == 1, tb.cycle, f"CNT_IONS_LOST {count}")
    await finish(tb, host)
