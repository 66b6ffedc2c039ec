# Micromotion study subset

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))

import fit_model as fm  # noqa: E402
import motion_study as study  # noqa: E402

FRAMES = 3
SPEC_RULES = [c for c in study.candidates() if c.is_spec]


def test_track_average_warm_up():
    # Check the first estimate: it sets the average exactly under both rules
    for fixed in (False, True):
        assert study.track_averages([(100, -37)], 3, 64, fixed) == [(100, -37, False)]

    # Check the shifts 0, 1, 2, 2, 3, 3, 3, 3 on one estimate of 64 codes and then zeros:
    # M = 8192, 4096, 3072, 2304, 2016, 1764, 1543, 1350 with M >>> 7 reported
    averages = study.track_averages([(64, 0)] + [(0, 0)] * 7, 3, 64)
    assert [x for x, _, _ in averages] == [64, 32, 24, 18, 15, 13, 12, 10]

    # Check that the shift reaches 4 only at count 8: from M = 10804 the ninth
    # estimate moves by floor(-10804 / 16) with k = 4 and by floor(-10804 / 8) with k = 3
    codes = [(512, 0)] + [(0, 0)] * 8
    assert [x for x, _, _ in study.track_averages(codes, 4, 64)] == [
        512, 256, 192, 144, 126, 110, 96, 84, 79]
    assert study.track_averages(codes, 3, 64)[-1][0] == 73

    # Check the rounding toward minus infinity of the step: M = 256, 192, 176, 548, and
    # then 548 + floor(-292 / 8) = 511
    codes = [(2, 0), (1, 0), (1, 0), (13, 0), (2, 0)]
    assert [x for x, _, _ in study.track_averages(codes, 3, 64)] == [2, 1, 1, 4, 3]

    # Check the rounding toward minus infinity of the report: M = -384, then -192 on x
    assert study.track_averages([(-3, 5), (0, 0)], 3, 64) == [(-3, 5, False), (-2, 2, False)]

    # Check k = 0: every estimate replaces the average, and one estimate allows the alarm
    assert study.track_averages([(10, 0), (50, 14), (-20, 0)], 0, 64) == [
        (10, 0, False), (50, 14, True), (-20, 0, False)]


def test_track_alarm_rule():
    # Check a constant estimate: the average holds it, and the alarm waits for 2^k estimates
    for k in (3, 4):
        alarms = study.track_alarm([(40, 30)] * 20, k, 64)
        assert alarms.index(True) == (1 << k) - 1 and all(alarms[(1 << k) - 1:])
        assert not any(study.track_alarm([(30, 30)] * 20, k, 64))

    # Check that skipped estimates keep the count and that the alarm falls below three
    # quarters of L: the x average goes 64, 56, 49, 42 codes over the zero estimates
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


def test_fixed_shift_variant():
    # Check that the rule halves on the second estimate where the old rule moves by 1/8:
    # the rule holds 32 codes from the second estimate on, the old rule reaches 21
    codes = [(0, 0), (64, 0)] + [(32, 0)] * 6
    assert study.track_alarm(codes, 3, 32) == [False] * 7 + [True]
    assert study.track_alarm(codes, 3, 32, fixed_shift=True) == [False] * 8
    assert [x for x, _, _ in study.track_averages(codes, 3, 32, fixed_shift=True)] == [
        0, 8, 11, 13, 15, 17, 19, 21]
