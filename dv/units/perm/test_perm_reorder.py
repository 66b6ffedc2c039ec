"""Reorder detection at 1,000 photons per ion"""

import json
import os
import random
import sys

import cocotb

from perm_bench import PermBench
from perm_brute import EV_REORDER, SWAP, Job, Site, make_code

ROOT = os.environ.get("PXT_ROOT", os.path.abspath(os.path.join(os.path.dirname(__file__), "..",
                                                                "..", "..")))
sys.path.insert(0, os.path.join(ROOT, "dv", "scripts"))
import reorder_target as target  # noqa: E402

SEED = int(os.environ.get("PXT_SEED", "1"))
COUNT = int(os.environ.get("PXT_REORDER_SEQUENCES", "400"))


@cocotb.test()
async def reorder_target(dut):
    """Planted swaps declared within three frames, swap-free sequences quiet"""
    dut._log.info("drawing %d windows per species at %d photons", target.POOL, target.PHOTONS)
    pool = target.score_pool(SEED, target.POOL)
    plan = target.sequences(SEED + 1, COUNT)
    rng = random.Random(SEED + 2)
    bench = PermBench(dut, dut._log, seed=SEED)
    await bench.start()
    number = 0x1000
    result = {"sequences": COUNT, "planted": 0, "clean": 0, "declared": 0, "false": 0,
              "offsets": {}, "misses": [], "settings": target.SETTINGS, "seed": SEED}

    for sequence in plan:
        species = list(sequence["species"])
        swap = sequence["swap"]
        first = number
        swap_frame = None
        outcomes = []
        total = target.ACQUIRE_FRAMES + target.SETTLED_FRAMES + target.WITHIN
        for n in range(total):
            if n == target.ACQUIRE_FRAMES + target.SETTLED_FRAMES:
                swap_frame = number
                if swap is not None:
                    species[swap], species[swap + 1] = species[swap + 1], species[swap]
            beats = []
            for i, s in enumerate(species):
                scores, best, margin = target.beat_fields(pool, s, rng)
                beats.append(Site(site=i, origin=0 if n == 0 else i, fresh=int(n == 0),
                                  present=1, species=best, margin=margin, scores=scores))
            job = Job(frame_num=number, clear=int(n == 0), sites=len(beats), **target.SETTINGS)
            outcomes.append(await bench.frame(job, beats))
            number += 1

        # Judge from the unit's own answers and events
        raised = [e for e in bench.events
                  if e["kind"] == EV_REORDER and first <= e["frame"] < number]
        declared = [(job_number, o) for job_number, o in zip(range(first, number), outcomes)
                    if hasattr(o, "seen") and (o.seen["word2"] >> 56) & 1]
        if swap is None:
            result["clean"] += 1
            if raised or declared:
                result["false"] += 1
                result["misses"].append(
                    f"sequence {sequence['index']}: swap-free, event in frame "
                    f"{[e['frame'] - first for e in raised]} ({species})")
            continue
        result["planted"] += 1
        code = make_code(SWAP, swap)
        good = [f for f, o in declared if swap_frame <= f < swap_frame + target.WITHIN
                and o.seen["word2"] & 0x7FFFFFF == code]
        early = [e for e in raised if e["frame"] < swap_frame]
        if good and not early and any(e["frame"] == good[0] for e in raised):
            result["declared"] += 1
            offset = str(good[0] - swap_frame)
            result["offsets"][offset] = result["offsets"].get(offset, 0) + 1
        else:
            gains = [((o.seen["word2"] >> 32) & 0xFFFFFF, o.seen["word2"] & 0x7FFFFFF)
                     for o in outcomes[-target.WITHIN:] if hasattr(o, "seen")]
            result["misses"].append(
                f"sequence {sequence['index']}: swap at {swap} of {sequence['species']}, "
                f"best (gain, code) in the three frames {gains}, early events {len(early)}")
        if sequence["index"] % 100 == 0:
            dut._log.info("sequence %d of %d: %d of %d declared, %d false events",
                          sequence["index"], COUNT, result["declared"], result["planted"],
                          result["false"])

    await bench.drain(100)
    bench.check_events()
    result["mismatches"] = len(bench.errors)
    rate = result["declared"] / max(result["planted"], 1)
    false_rate = result["false"] / max(result["clean"], 1)
    result["passed"] = rate >= 0.97 and false_rate <= 0.005
    for line in target.summary_lines(result):
        dut._log.info(line)
    path = os.path.join(os.environ.get("PXT_BUILD_DIR", "."), "reorder.json")
    with open(path, "w", encoding="utf-8") as fh:
        json.dump(result, fh, indent=1)
    assert not bench.errors, f"{len(bench.errors)} mismatches, first: {bench.errors[0]}"
    assert result["passed"], "reorder target missed"
