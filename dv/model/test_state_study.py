# State study subset

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))

import state_study as study  # noqa: E402

SEQUENCES = 8


def test_study_subset_float_agreement():
    outcomes = []
    for index in range(SEQUENCES):
        seq, rng = study.draw_sequence(index, study.SEED)
        replay, params = study.simulate(seq, rng, study.DEFAULTS)
        outcomes.append(study.evaluate(replay, replay.history, study.rerun(replay, params, False)))
        print(study.describe(seq))
    totals = study.summarize(outcomes)
    for name, t in totals.items():
        print(f"{name}: {t['errors']} of {t['trials']} misread, true-mean threshold {t['reference_errors']}, "
              f"limit {100 * t['limit']:.3f}% (judged by make state-study on 60 sequences)")
        assert t["trials"] == SEQUENCES * study.IONS * 20
    agree = sum(o.agree for o in outcomes)
    compared = sum(o.compared for o in outcomes)
    print(f"float64 agreement {agree} of {compared}")
    assert compared == SEQUENCES * study.IONS * study.READOUT_FRAMES
    assert agree >= study.AGREEMENT * compared
