"""Cycles of pxt_matcher per candidate and per frame."""

import cocotb
import numpy as np

import match_model as mm
from match_env import MatchEnv, MatchFrame
from match_scenes import gaussian_set, spot_codes

ACCEPT_ALL = -32768

# Frame totals may differ by the window load of the first candidate, never by a candidate
FRAME_SLACK = 16


def candidate_cycles(species_count, size):
    return 7 * species_count * max(size, 7)


def steady_intervals(frame):
    """Cycles between the first row beats of consecutive ions, after the first two."""
    return np.diff(frame.ion_cycles)[2:]


def grid_frame(np_rng, count, species_count, size, width=512, height=64, label="",
               where="clean"):
    """A frame of `count` candidates, all accepted, all rows present from the start."""
    if where == "edge":
        # Every window on an edge: top and bottom rows, then the side columns
        places = [(16 * k + 8, 0) for k in range(count // 2)]
        places += [(16 * k + 8, height - 1) for k in range(count - count // 2)]
        places[0], places[-1] = (0, 0), (width - 1, height - 1)
    else:
        places = [(12 + 16 * (k % 31), 12 + 20 * (k // 31)) for k in range(count)]
    spots = [(x, y, 1.5, 4000.0) for x, y in places]
    codes = spot_codes(height, width, spots, np_rng, sky=10,
                       saturate=60.0 if where == "saturated" else None)
    candidates = sorted(((x, y, 900, 160) for x, y in places), key=lambda c: (c[1], c[0]))
    return MatchFrame(codes, candidates, species_count=species_count,
                      tmpl_size=(size,) * 4, tmpl_set=0, threshold=ACCEPT_ALL, label=label)


@cocotb.test()
async def test_candidate_cycles(dut):
    """Cycles per candidate for every species count and template size."""
    env = MatchEnv(dut, 41)
    await env.start()
    env.load_templates(0, gaussian_set((9, 9, 9, 9)))
    await env.run()
    np_rng = np.random.default_rng(41)
    for species_count in (1, 2, 3, 4):
        for size in (5, 7, 9):
            env.send(grid_frame(np_rng, 12, species_count, size,
                                label=f"S={species_count} k={size}"))
    await env.run()
    bad = env.check()
    over = []
    for frame in env.frames:
        species_count = frame.cfg.species()
        size = frame.cfg.size(0)
        expected = candidate_cycles(species_count, size)
        steady = steady_intervals(frame)
        total = frame.eof_cycle - frame.cand_sof_cycle
        bound = len(frame.candidates) * expected + 200
        dut._log.info("S=%d k=%d: %s cycles a candidate (Tc = %d), frame of %d in %d cycles, "
                      "bound %d", species_count, size, sorted(set(steady.tolist())), expected,
                      len(frame.candidates), total, bound)
        if steady.size and steady.max() > expected:
            over.append(f"S={species_count} k={size}: {steady.max()} cycles a candidate, "
                        f"Tc {expected}")
        if total > bound:
            over.append(f"S={species_count} k={size}: frame {total} cycles, bound {bound}")
    assert bad == 0, f"{bad} frames or protocol errors, first: {env.problems[0]}"
    assert not over, "; ".join(over)


@cocotb.test()
async def test_frame_cycles_and_masks(dut):
    """64 candidates at four 9 x 9 templates: clean, edge and saturated windows cost the same."""
    env = MatchEnv(dut, 42)
    await env.start()
    env.load_templates(0, gaussian_set((9, 9, 9, 9)))
    await env.run()
    np_rng = np.random.default_rng(42)
    for where in ("clean", "edge", "saturated"):
        env.send(grid_frame(np_rng, 64, 4, 9, label=where, where=where))
    await env.run()
    bad = env.check()
    totals = {}
    steady = {}
    for frame in env.frames:
        flagged = sum(1 for cand in frame.candidates
                      if mm.flagged(int(frame.codes[cand[1], cand[0]])))
        totals[frame.label] = frame.eof_cycle - frame.cand_sof_cycle
        steady[frame.label] = sorted(set(steady_intervals(frame).tolist()))
        dut._log.info("%s frame: 64 candidates (%d on flagged pixels), %d ions, %d cycles from "
                      "candidate SOF to fit EOF, %.1f a candidate, steady %s", frame.label,
                      flagged, len(frame.ions), totals[frame.label], totals[frame.label] / 64,
                      steady[frame.label])
    bound = 64 * candidate_cycles(4, 9) + 200
    dut._log.info("64-candidate frame: %d cycles (bound %d)", totals["clean"], bound)
    assert bad == 0, f"{bad} frames or protocol errors, first: {env.problems[0]}"
    assert totals["clean"] <= bound, f"clean frame {totals['clean']} cycles, bound {bound}"
    assert steady["edge"] == steady["clean"] and steady["saturated"] == steady["clean"], (
        f"cycles a candidate differ with the mask: {steady}"
    )
    spread = max(totals.values()) - min(totals.values())
    assert spread <= FRAME_SLACK, f"frame cycles differ with the mask by {spread}: {totals}"
