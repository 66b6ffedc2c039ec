# Rotating-mode study subset

import math
import os
import sys
from dataclasses import replace

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))

import perm_model  # noqa: E402
import pxt_model as pm  # noqa: E402
import rot_arith  # noqa: E402
import rotate_study as study  # noqa: E402

MAIN = 48
JUMPS = 8
ABORTS = 8
POOL = 24


def all_plans():
    return study.plans(study.SEED, MAIN, JUMPS, ABORTS)


def test_plans_meet_the_plan():
    plans = all_plans()
    main = [p for p in plans if p.kind == "main"]
    for plan in plans:
        truth = study.make_truth(plan)
        print(f"{plan.kind} {plan.index}: {plan.ions} ions at {plan.spacing:.2f} px, "
              f"{plan.species_count} species, noise {plan.noise:.3f} px, step {plan.step:+.2f} "
              f"rad, ROT_STEP off by {plan.step_error:+.4f} rad")

        # Check the crystal: size, spacing, species and every ion inside the window
        assert study.IONS[0] <= plan.ions <= study.IONS[1]
        assert study.SPACING[0] <= plan.spacing <= study.SPACING[1]
        gaps = np.hypot(*(truth.sites[:, None] - truth.sites[None, :]).transpose(2, 0, 1))
        np.fill_diagonal(gaps, np.inf)
        assert np.allclose(gaps.min(axis=1), plan.spacing)
        assert np.allclose(truth.sites.mean(axis=0), 0.0, atol=1e-9)
        assert set(truth.species[0]) == set(range(plan.species_count))
        assert study.SPECIES[0] <= plan.species_count <= study.SPECIES[1]
        x, y = truth.measured[..., 0], truth.measured[..., 1]
        assert x.min() >= 0 and y.min() >= 0
        assert x.max() < study.WIDTH - 1 and y.max() < study.HEIGHT - 1

        # Check the noise against the drawn level
        assert study.NOISE[0] <= plan.noise <= study.NOISE[1]
        error = (truth.measured - truth.positions).ravel()
        assert abs(error.std() / plan.noise - 1) < 0.1

        # Check the step, the ROT_STEP error and the centre error
        step = study.ABORT_STEP if plan.kind == "abort" else study.STEPS[plan.index % 4]
        assert abs(plan.step) == step
        assert abs(plan.step_error) <= 0.01 * step + 0.002
        register = study.angle_rad(study.register_step(plan))
        assert abs(register - plan.step - plan.step_error) <= math.pi / (1 << 24)
        assert math.hypot(*plan.centre_error) <= study.CENTRE_ERROR
        centre = np.array(study.register_centre(truth, plan)) / 256.0
        assert np.all(np.abs(centre - truth.centre - plan.centre_error) <= 1 / 512)

        # Check the angle: steps, a jitter of 0.005 rad and the jump
        angle = truth.angle.copy()
        if plan.jump_frame is not None:
            assert abs(plan.jump) == study.JUMP
            angle[plan.jump_frame:] -= plan.jump
        jitter = angle - angle[0] - plan.step * np.arange(plan.frames)
        assert abs(np.std(jitter) / study.JITTER - 1) < 0.3
        lab = truth.sites @ np.array([[math.cos(truth.angle[5]), math.sin(truth.angle[5])],
                                      [-math.sin(truth.angle[5]), math.cos(truth.angle[5])]])
        assert np.allclose(truth.positions[5], lab + truth.centre)

        # Check the planted swap: two neighbours of different species, both bright around it
        if plan.swap:
            a, b = truth.swap_pair
            assert plan.kind == "main"
            assert abs(gaps[a, b] - plan.spacing) < 1e-6
            frame = plan.swap_frame
            assert truth.species[frame - 1, a] == truth.species[frame, b] != truth.species[frame, a]
            assert truth.bright[frame - 3:frame + 3, [a, b]].all()
        if not plan.dark:
            assert truth.bright.all() or plan.swap

    # Check the mix: swaps on half the main set at every step, dark ions on a third
    swapped = [p for p in main if p.swap]
    assert len(swapped) == MAIN // 2
    assert {abs(p.step) for p in swapped} == set(study.STEPS)
    assert len([p for p in main if p.dark]) == MAIN // 3
    assert all(study.EVENT_FRAMES[0] <= p.abort_frame <= study.EVENT_FRAMES[1]
               for p in plans if p.kind == "abort")
    print("plans meet the plan (the full run is make rotate-study)")


def test_site_scores_follow_the_reorder_target():
    pools = study.score_pools(study.SEED, POOL)
    assert sorted(pools) == [2, 3, 4]
    assert all(len(pools[n]) == n and len(pools[n][0]) == POOL for n in pools)
    rng = study.random.Random(1)
    for count in (2, 3, 4):
        for species in range(count):
            scores, best, margin = study.site_scores(pools, count, species, rng)
            own = scores[:count]
            runner = max(s for k, s in enumerate(own) if k != best)
            assert own[best] == max(own) and margin == min(own[best] - runner, 0x7FFF)
            assert scores[count:] == (study.reorder_target.SCORE_ABSENT,) * (4 - count)


def planted_plan(**changes):
    plan = study.Plan(index=0, kind="main", seed=5, ions=7, spacing=7.0, species_count=2,
                      noise=0.05, step=0.5, step_error=0.0, centre_error=(0.0, 0.0), frames=12)
    return replace(plan, **changes)


def planted_logs(plan, truth, theta_error=0.0, float_error=0.0, relabel=None, lost=(),
                 reorders=None, omega_error=0.0):
    """Frame logs of a perfect tracker, with planted faults."""
    logs = []
    idents = list(range(plan.ions))
    for frame in range(plan.frames):
        status = study.ACQUIRED if frame == 0 else study.ACCEPTED
        if frame in lost:
            status = study.REJECTED | study.LOST
        taken = list(idents)
        if relabel is not None and frame >= relabel:
            taken[0], taken[1] = taken[1], taken[0]
        lab = [tuple(truth.positions[frame, site]) for site in idents]
        true = truth.angle[frame] - truth.angle[0]
        theta = rot_arith.wrap24(int(round((true + theta_error) * study.RAD)))
        omega = rot_arith.wrap24(int(round((plan.step + omega_error) * study.RAD)))
        logs.append(study.FrameLog(frame=frame, status=status, theta=theta, omega=omega,
                                   delta=0, residual=0, used=plan.ions, k=1,
                                   reorders=(reorders or {}).get(frame, []), idents=list(idents),
                                   ion_sites=taken, lab=lab,
                                   theta_float=true + float_error if frame else None))
    return logs


def test_measures_on_planted_cases():
    plan = planted_plan()
    truth = study.make_truth(plan)

    # Check a perfect run: every track-frame from frame 3 kept, theta errors as planted
    out = study.judge_sequence(plan, truth, planted_logs(plan, truth, 0.002, 0.001), 3)
    assert out["track_frames"] == out["kept"] == 7 * (plan.frames - 3)
    assert np.allclose(out["theta"], 0.002, atol=1e-6)
    assert np.allclose(out["theta_float"], 0.001)
    assert out["rate"]["ok"] and not out["relabels"] and not out["lost"]

    # Check a relabelling from frame 6: two tracks per frame missed and listed as silent
    out = study.judge_sequence(plan, truth, planted_logs(plan, truth, relabel=6), 3)
    assert out["track_frames"] - out["kept"] == 2 * (plan.frames - 6)
    assert out["relabels"][:2] == [(6, 0, 1, False), (6, 1, 0, False)]

    # Check that a loss within ROT_COAST + 1 frames makes it declared
    out = study.judge_sequence(plan, truth, planted_logs(plan, truth, relabel=6, lost=(9,)), 3)
    assert out["relabels"][0] == (6, 0, 1, True) and out["lost"] == [9]

    # Check a dark track off its site: the nearest site decides
    logs = planted_logs(plan, truth)
    logs[5].ion_sites[2] = None
    logs[6].ion_sites[2] = None
    logs[6].lab[2] = tuple(truth.positions[6, 3] + 0.4)
    out = study.judge_sequence(plan, truth, logs, 3)
    assert out["track_frames"] - out["kept"] == 1 and out["misses"] == [(6, 2, None)]

    # Check the rate rule: 0.1% of the step plus 0.0005 rad
    bound = 0.001 * 0.5 + 0.0005
    assert study.judge_sequence(plan, truth, planted_logs(plan, truth, omega_error=0.98 * bound),
                                3)["rate"]["ok"]
    assert not study.judge_sequence(plan, truth, planted_logs(plan, truth,
                                                              omega_error=-1.02 * bound),
                                    3)["rate"]["ok"]

    # Check a planted swap: declared by the exchange of its pair within three frames only
    plan_swap = planted_plan(swap_frame=6, frames=12)
    truth = study.make_truth(plan_swap)
    a, b = truth.swap_pair
    code = perm_model.code_of(perm_model.KIND_EXCHANGE, min(a, b), max(a, b))
    for frame, declared in ((6, True), (8, True), (9, False)):
        out = study.judge_sequence(plan_swap, truth,
                                   planted_logs(plan_swap, truth, reorders={frame: [code]}), 3)
        assert out["swap_declared"] == declared
    others = [site for site in range(7) if site not in (a, b)]
    other = perm_model.code_of(perm_model.KIND_EXCHANGE, others[0], others[1])
    out = study.judge_sequence(plan_swap, truth,
                               planted_logs(plan_swap, truth, reorders={7: [other]}), 3)
    assert not out["swap_declared"]
    out = study.judge_sequence(plan_swap, truth,
                               planted_logs(plan_swap, truth, reorders={4: [code], 7: [code]}), 3)
    assert not out["swap_declared"]

    # Check the jump verdict: a loss in time, a late loss, and a silent relabelling
    plan_jump = planted_plan(kind="jump", jump_frame=5, jump=0.3, frames=14)
    truth = study.make_truth(plan_jump)
    logs = planted_logs(plan_jump, truth, lost=(8,))
    assert study.judge_sequence(plan_jump, truth, logs, 3)["disturbed_ok"]
    logs = planted_logs(plan_jump, truth, lost=(9,))
    for log in logs[5:9]:
        log.ion_sites = [None] * 7
        log.lab = [tuple(p) for p in truth.positions[4]]
    assert not study.judge_sequence(plan_jump, truth, logs, 3)["disturbed_ok"]
    logs = planted_logs(plan_jump, truth, relabel=5)
    assert not study.judge_sequence(plan_jump, truth, logs, 3)["disturbed_ok"]

    # Check the summary: shares, the float64 ratio and the silent count
    outcomes = [study.judge_sequence(plan, study.make_truth(plan),
                                     planted_logs(plan, study.make_truth(plan), 0.004, 0.002), 3),
                study.judge_sequence(plan, study.make_truth(plan),
                                     planted_logs(plan, study.make_truth(plan), relabel=6), 3)]
    figures, misses, failures = study.summarize(outcomes, 3)
    assert figures["track_frames"] == 2 * 7 * 9 and figures["kept"] == 2 * 7 * 9 - 12
    assert figures["silent"] == 2 * 6
    assert abs(figures["theta_rms"] - math.sqrt(0.004 ** 2 * 11 / 22)) < 1e-6
    assert abs(figures["theta_float_rms"] - math.sqrt(0.002 ** 2 * 11 / 22)) < 1e-9
    assert "no silent relabelling" in failures
    print(f"{len(misses)} planted misses listed")


def test_identities_follow_the_job():
    # Check that fresh sites take the unmatched ions in sorted order
    sites = [pm.StateSite(site=s, origin=o or 0, fresh=o is None, species=0, confirmed=False,
                          conf_species=0, pred_x=0, pred_y=0) for s, o in
             enumerate([1, None, 0, None])]
    job = pm.StateJob(frame_num=1, mode=2, ion_count=4, x0=0, y0=0, cleared=False, sites=sites)
    idents, taken = study.follow_identities([10, 11], job, [2, None], [20, 21, 22, 23],
                                            study.ACCEPTED)
    assert idents == [11, 20, 10, 21] and taken == [None, 20, 22, 21]

    # Check that a rejected frame gives no track an ion
    idents, taken = study.follow_identities([10, 11], job, [2, None], [20, 21, 22, 23],
                                            study.REJECTED)
    assert taken == [None, 20, None, 21]


def test_short_sequences_end_to_end():
    pools = study.score_pools(study.SEED, POOL)
    cases = [
        planted_plan(index=2, ions=9, step=0.5, step_error=0.004, swap_frame=12, frames=20,
                     species_count=3, centre_error=(0.3, -0.2)),
        planted_plan(index=3, ions=12, step=2.0, step_error=-0.02, frames=20,
                     dark=[(4, 5, 12)], species_count=2),
        planted_plan(index=4, kind="jump", ions=8, step=0.05, jump_frame=10, jump=0.3,
                     frames=20),
        planted_plan(index=5, kind="abort", ions=10, step=2.0, abort_frame=9, frames=20),
    ]
    for plan in cases:
        out = study.run_sequence(plan, pools)
        print(f"{plan.kind} {plan.index}: {plan.ions} ions, step {plan.step} rad: identity "
              f"{out['kept']} of {out['track_frames']}, lost {out['lost']}, reorders "
              f"{out['reorders']}, theta RMS {1e3 * study.rms(out['theta']):.3f} mrad "
              f"(float64 {1e3 * study.rms(out['theta_float']):.3f}), jump or abort "
              f"{out['disturbed_ok']} (judged by make rotate-study on 1,400 sequences)")
        assert out["acquired"][0] == 0
        assert len(out["theta"]) == len(out["theta_float"]) > 0
        gap = np.array(out["theta"]) - np.array(out["theta_float"])
        assert np.abs(gap).max() < 1e-4
        assert len(out["theta_free"]) > 0
        checks = out["checks"]
        assert checks["angle_within"] == checks["angle_frames"] >= len(out["theta"])
        assert max(checks["prediction_worst_px"], checks["ion_worst_px"]) <= 1 / 256
        if plan.kind == "main":
            assert not out["lost"] and out["kept"] == out["track_frames"] > 0
            assert bool(out["swap_declared"]) == plan.swap and not out["relabels"]
        else:
            assert out["disturbed_ok"]
