"""Species order: acquisition, planted swaps, false swaps and the sequencer's picture"""

import cocotb
import numpy as np

from env.camera import frame_beats
from env.flow import bring_up, drain, finish
from env.regs import REGS
from env.scene import scene, species_psf_word
from env.scoreboard import KIND_ORDER_ACQUIRED, KIND_REORDER, describe_event
from env.sequencer import Sequencer
from env.tb import mode_word, seed_from_env

# One coast limit for every species
EVERY_SPECIES = 0x01010101

ACQUIRE = 0x00030400
REORDER = 0x00020400
KIND_SWAP, KIND_EXCHANGE = 1, 6


def confirmed_species(words, sites):
    """Confirmed species of each entry, None where not confirmed."""
    out = []
    for site in range(sites):
        word = words[5 + 2 * site]
        out.append((word >> 56) & 3 if (word >> 47) & 1 else None)
    return out


def events_of(tb, kind):
    return [event for event in tb.sink.events if event >> 60 == kind]


def order_registers(sites, reorder=REORDER, coast=3, skip=0x01000100):
    return ((REGS.SH_PSF, species_psf_word(sites)), (REGS.ACQUIRE, ACQUIRE), (REGS.REORDER, reorder),
            (REGS.TRACK_COAST, coast * EVERY_SPECIES), (REGS.ASSIGN_SKIP, skip))


async def send_all(tb, images):
    height, width = images[0].shape
    for number, image in enumerate(images):
        tb.camera.send(frame_beats(image))
        tb.log.info("cycle %d: frame %d queued", tb.cycle, number)
        while tb.camera.pending() > 2 * width * height:
            await tb.wait_cycles(256)


async def run_order(dut, seed, images, ion_count, mode=0, reorder=REORDER, coast=3, skip=0x01000100, **options):
    height, width = images[0].shape
    tb, host = await bring_up(dut, seed, width, height, ion_count, mode=mode, species=2, fit_iters=2,
                              extra=order_registers(2, reorder, coast, skip), **options)
    await send_all(tb, images)
    await drain(tb, host)
    for event in tb.sink.events:
        if event >> 60:
            dut._log.info("event %s", describe_event(event))
    return tb, host


def reorder_frames(tb, kind=None):
    found = []
    for event in events_of(tb, KIND_REORDER):
        payload = (event >> 32) & 0xFFFFFF
        found.append((event & 0xFFFFFFFF, payload >> 21 & 7, payload >> 15 & 63, payload >> 9 & 63))
    return [item for item in found if kind is None or item[1] == kind]


def nearest_truth_species(truth, words, sites):
    """Species of the truth ion nearest to each entry's reported position."""
    out = []
    for site in range(sites):
        word = words[4 + 2 * site]
        x, y = (word & 0x3FFFF) / 256, ((word >> 32) & 0x3FFFF) / 256
        nearest = int(np.argmin(np.hypot(truth.x - x, truth.y - y)))
        out.append(truth.notes["species"][nearest])
    return out


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def swap_in_linear_chain(dut):
    """Ions 1 and 2 trade places, 1.2 px apart half way: one swap declared within three frames"""
    seed = seed_from_env(1301)
    images, truths = scene("swap", seed=seed)
    tb, host = await run_order(dut, seed, images, 5, camera_gap=0.02, result_ready=0.7)
    swaps, transit = truths[-1].notes["swaps"]
    left, first = swaps[0]
    done = first + transit
    reorders = reorder_frames(tb)
    dut._log.info("swap complete in frame %d, reorders %s", done, reorders)
    tb.checker.expect(len(reorders) == 1 and reorders[0][1:3] == (KIND_SWAP, left), tb.cycle,
                      f"reorders {reorders}, expected one swap at site {left}")
    tb.checker.expect(all(done <= frame <= done + 3 for frame, *_ in reorders), tb.cycle,
                      f"reorder frames {[r[0] for r in reorders]}, swap complete in frame {done}")
    last = confirmed_species(host.records[-1][2], 5)
    tb.checker.expect(last == truths[-1].notes["species"], tb.cycle,
                      f"confirmed order {last}, the chain is {truths[-1].notes['species']}")
    count = await tb.read_ok(REGS.CNT_REORDERS)
    tb.checker.expect(count == len(reorders), tb.cycle, f"CNT_REORDERS {count}")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def swap_in_2d_crystal(dut):
    """Two ions of a 2x3 crystal of two species exchange places between frames: one exchange"""
    seed = seed_from_env(1302)
    images, truths = scene("crystal_swap", transit=0, n_frames=9, seed=seed)
    tb, host = await run_order(dut, seed, images, 6, mode=1)
    reorders = reorder_frames(tb)
    swap_frame = truths[-1].notes["swap"][2]
    dut._log.info("exchange in frame %d, reorders %s", swap_frame, reorders)
    tb.checker.expect(len(reorders) == 1 and reorders[0][1] == KIND_EXCHANGE, tb.cycle,
                      f"reorders {reorders}, expected one exchange")
    tb.checker.expect(all(swap_frame <= frame <= swap_frame + 3 for frame, *_ in reorders), tb.cycle,
                      f"reorder frames {[r[0] for r in reorders]}, exchange in frame {swap_frame}")
    _, _, words = host.records[-1]
    last = confirmed_species(words, 6)
    want = nearest_truth_species(truths[-1], words, 6)
    tb.checker.expect(last == want, tb.cycle, f"confirmed species {last}, ions at the tracks {want}")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def dark_ion_beside_lost_ion(dut):
    """Ion 2 coasts while its neighbour 1 is lost, at zero reorder margin: never a swap"""
    seed = seed_from_env(1303)
    images, truths = scene("dark_lost", seed=seed)
    tb, host = await run_order(dut, seed, images, 5, reorder=0x00020000, coast=3)
    lost = [event for event in tb.sink.events if event >> 60 == 3]
    dut._log.info("%d ion-lost events, reorders %s", len(lost), reorder_frames(tb))
    tb.checker.expect(len(lost) >= 1, tb.cycle, "the neighbour was never lost, the scene tests nothing")
    tb.checker.expect(not reorder_frames(tb), tb.cycle, f"reorders {reorder_frames(tb)} in a scene without a swap")
    count = await tb.read_ok(REGS.CNT_REORDERS)
    tb.checker.expect(count == 0, tb.cycle, f"CNT_REORDERS {count}")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def zigzag_transition_close_pair(dut):
    """A chain opens into a zig-zag while two ions close to 0.8 widths: no reorder"""
    seed = seed_from_env(1304)
    images, truths = scene("zigzag", seed=seed)
    tb, host = await run_order(dut, seed, images, 6, reorder=0x00020200, coast=4)
    tb.checker.expect(not reorder_frames(tb), tb.cycle, f"reorders {reorder_frames(tb)} in a scene without a swap")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def swap_followed_by_tracks(dut):
    """A slow swap with skip costs that let the sites follow their ions through the close pass: one swap"""
    seed = seed_from_env(1307)
    images, truths = scene("swap", transit=8, n_frames=18, seed=seed)
    tb, host = await run_order(dut, seed, images, 5, skip=0x04000400)
    swaps, transit = truths[-1].notes["swaps"]
    left, first = swaps[0]
    done = first + transit
    reorders = reorder_frames(tb)
    dut._log.info("swap complete in frame %d, reorders %s", done, reorders)
    tb.checker.expect(len(reorders) == 1 and reorders[0][1:3] == (KIND_SWAP, left), tb.cycle,
                      f"reorders {reorders}, expected one swap at site {left}")
    last = confirmed_species(host.records[-1][2], 5)
    tb.checker.expect(last == truths[-1].notes["species"], tb.cycle,
                      f"confirmed order {last}, the chain is {truths[-1].notes['species']}")
    await finish(tb, host)


@cocotb.test(timeout_time=120, timeout_unit="ms")
async def swap_through_close_pass(dut):
    """A slower swap whose coasting site stays within one PSF width of its partner: one swap"""
    seed = seed_from_env(1307)
    images, truths = scene("swap", transit=24, n_frames=34, seed=seed)
    tb, host = await run_order(dut, seed, images, 5, coast=6, skip=0x04000400)
    swaps, transit = truths[-1].notes["swaps"]
    left, first = swaps[0]
    reorders = reorder_frames(tb)
    dut._log.info("swap complete in frame %d, reorders %s", first + transit, reorders)
    tb.checker.expect(len(reorders) == 1 and reorders[0][1:3] == (KIND_SWAP, left), tb.cycle,
                      f"reorders {reorders}, expected one swap at site {left}")
    last = confirmed_species(host.records[-1][2], 5)
    tb.checker.expect(last == truths[-1].notes["species"], tb.cycle,
                      f"confirmed order {last}, the chain is {truths[-1].notes['species']}")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def zigzag_followed_by_tracks(dut):
    """A slow zig-zag transition with skip costs that let the sites follow the closing pair: no reorder"""
    seed = seed_from_env(1308)
    images, truths = scene("zigzag", transit=8, n_frames=14, seed=seed)
    tb, host = await run_order(dut, seed, images, 6, reorder=0x00020200, coast=4, skip=0x04000400)
    tb.checker.expect(not reorder_frames(tb), tb.cycle, f"reorders {reorder_frames(tb)} in a scene without a swap")
    await finish(tb, host)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def mode_change_in_flight(dut):
    """MODE linear to 2D committed half way through a frame: tracks and order cleared, order acquired again"""
    seed = seed_from_env(1305)
    species = (0, 1, 0, 1)
    images, _ = scene("species", species=species, n_frames=8, height=32, width=96, seed=seed)
    width, height = 96, 32
    tb, host = await bring_up(dut, seed, width, height, 4, species=2, fit_iters=2,
                              extra=order_registers(2), camera_gap=0.02)
    await send_all(tb, images[:4])
    await drain(tb, host)
    tb.camera.send(frame_beats(images[4]))
    while len(tb.camera.taken) < 4 * width * height + width * height // 2:
        await tb.wait_cycles(1)
    await tb.write(REGS.SH_MODE, mode_word(4, 1, 2, 2), expect_error=False)
    await tb.write(REGS.CTRL, REGS.CTRL_ENABLE | REGS.CTRL_COMMIT, expect_error=False)
    status = await tb.read_ok(REGS.STATUS)
    tb.checker.expect(status & REGS.STATUS_COMMIT_PENDING and status & REGS.STATUS_FRAME_ACTIVE, tb.cycle,
                      f"STATUS {status:#x}: the commit did not wait for the frame in flight")
    await send_all(tb, images[5:])
    await drain(tb, host)
    modes = [(words[0] >> 56) & 3 for _, _, words in host.records]
    cleared = [bool(words[1] & 0x10) for _, _, words in host.records]
    dut._log.info("record modes %s, cleared %s", modes, cleared)
    tb.checker.expect(modes == [0] * 5 + [1] * 3, tb.cycle, f"record modes {modes}")
    tb.checker.expect(cleared[5] and not any(cleared[1:5]), tb.cycle, f"tracks cleared {cleared}")
    acquired = [event & 0xFFFFFFFF for event in events_of(tb, KIND_ORDER_ACQUIRED)]
    tb.checker.expect(any(frame > 5 for frame in acquired), tb.cycle,
                      f"order acquired in frames {acquired}, never after the clear")
    await finish(tb, host)


@cocotb.test(timeout_time=90, timeout_unit="ms")
async def stream_held_across_reorders(dut):
    """Four swaps while the sequencer holds the stream: the order is rebuilt from the events alone.

    With the queue full, one reorder merges into a pending register and the
    two after it wait in the search behind the order-report series it owes."""
    seed = seed_from_env(1306)
    species = (0, 1, 0, 1, 0, 1)
    swaps = [(1, 3), (3, 8), (2, 13), (2, 18)]
    images, truths = scene("swap", species=species, swaps=swaps, transit=2, n_frames=24, seed=seed)
    height, width = images[0].shape
    tb, host = await bring_up(dut, seed, width, height, 6, species=2, fit_iters=2,
                              extra=order_registers(2, coast=4, skip=0x04000400))
    tb.sink.hold()
    await send_all(tb, images)
    await drain(tb, host)
    dut._log.info("cycle %d: all frames done with the stream held, releasing it", tb.cycle)
    tb.sink.release()
    await tb.wait_cycles(400)
    sequencer = Sequencer(species)
    for event in tb.sink.events:
        dut._log.info("event %s", describe_event(event))
        sequencer.take(event)
    problems = sequencer.finish()
    rebuilt = sequencer.species(6)
    tb.sync_model()
    model_order = [c if conf else None for conf, c in tb.model.tracker.search.entries]
    dut._log.info("sequencer order %s, model %s, chain %s", rebuilt, model_order, truths[-1].notes["species"])
    for problem in problems:
        tb.checker.error(tb.cycle, f"sequencer: {problem}")
    tb.checker.expect(rebuilt == model_order, tb.cycle, f"sequencer order {rebuilt}, model {model_order}")
    tb.checker.expect(model_order == truths[-1].notes["species"], tb.cycle,
                      f"model order {model_order}, chain {truths[-1].notes['species']}: the scene is off")
    declared = sum(1 for event in tb.model.events() if event >> 60 == KIND_REORDER)
    tb.checker.expect(declared == len(swaps), tb.cycle,
                      f"the model declares {declared} reorders, the scene plants {len(swaps)}")
    await finish(tb, host, events="held")
