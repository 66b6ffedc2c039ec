# Micromotion study subset

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))

import fit_model as fm  # noqa: E402
import motion_study as study  # noqa: E402

FRAMES = 3
SPEC_RULES = [c for c in study.candidates() if c.is_spec]


def test_track_alarm_rule():
    # Check a constant estimate: the average holds it, and the alarm waits for 2^k estimates
    for k in (3, 4):
        alarms = study.track_alarm([(40, 30)] * 20, k, 64)
        assert alarms.index(True) == (1 << k) - 1 and all(alarms[(1 << k) - 1:])
        assert not any(study.track_alarm([(30, 30)] * 20, k, 64))

    # Skipped estimates keep the count, and the alarm falls below three quarters of L:
    # the x average goes 64, 56, 49, 42 codes over the zero estimates
    alarms = study.track_alarm([(64, 0)] * 8 + [None] * 3 + [(0, 0)] * 6, 3, 64)
    assert alarms == [False] * 7 + [True] * 6 + [False] * 4


def test_study_subset_accuracy():
    groups = [study.accuracy_group(("isolated", 1.6, FRAMES, study.SEED + 2), SPEC_RULES),
              study.accuracy_group(("chain 4 w", 1.6, FRAMES, study.SEED + 22), SPEC_RULES)]
    table = study.judge_accuracy(groups, [c.name for c in SPEC_RULES])
    for row in table:
        for c in SPEC_RULES:
            figure = row["candidates"][c.name]
            print(f"{row['kind']}, width {row['sigma']}, {row['ions']} ions, {c.name}: RMS vx "
                  f"{figure['rms'][0]:.4f} vy {figure['rms'][1]:.4f}, reference {row['reference'][0]:.4f} "
                  f"{row['reference'][1]:.4f}, ratio {max(figure['ratio']):.3f} "
                  "(judged by make motion-study on 15 groups)")
        assert row["ions"] == FRAMES * study.IONS
        two = next(c for c in SPEC_RULES if c.rounds == 2)
        assert max(row["candidates"][two.name]["ratio"]) <= study.RMS_LIMIT


def test_study_subset_detection():
    sigma = 1.2
    rules = {2: fm.SPEC_WIDTH_SCHEME}
    bases = study.detection_baseline((sigma, "isolated", rules, study.SEED + 500, 2))
    print(f"MOTION_BASE 0x{bases[2]:04x} at width {sigma}")
    assert abs(bases[2] / 4096 - (1.1875 ** 2 + 1 / 12)) < 0.05
    seq = study.detection_sequence((sigma, rules, {2: {"isolated": bases[2]}}, 0,
                                    study.SEED + 1000))[2]
    rows, misses = study.judge_detection([seq])
    row = rows[(sigma, "isolated")]
    print(f"moving {row['moving_up']} of {row['moving']} up, still {row['still_up']} of "
          f"{row['still']} up (judged by make motion-study)")
    for miss in misses:
        print(f"miss: {miss}")
    assert row["moving"] == 3 * (study.DETECT_FRAMES - study.DETECT_FROM)
    assert row["moving_up"] == row["moving"] and row["still_up"] == 0


def test_warm_up_variant():
    # Check that the variant halves on the second estimate where the rule moves by 1/8
    assert study.track_alarm([(0, 0), (64, 0)], 3, 32) == [False, False]
    codes = [(0, 0), (64, 0)] + [(32, 0)] * 6
    assert study.track_alarm(codes, 3, 32) == [False] * 8
    assert study.track_alarm(codes, 3, 32, warm_up=True) == [False] * 7 + [True]
