# ==============================================================================
# acq_top_constant.py : constant front-end input and the largest powers
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

ALL = am.MASK32
STEP_HZ = 125.0

# Input codes of I and Q, and the SHIFT of the capture
LEVELS = [
    ("zero", 0, 0, 2),
    ("minus_one", -1, -1, 0),
    ("full_positive", 7, 7, 2),
    ("full_negative", -8, -8, 15),
    ("full_mixed", 7, -8, 0),
]

# An all-zero Gold code, both registers starting from zero, so every
# hypothesis sees the same constant replica
FLAT = dict(stages=14, taps1=0x2001, taps2=0x3001, init1=0, init2=0)


def constant_trial(i_code, q_code):
    samples = np.full(am.SEGMENT_LENGTH, i_code, dtype=np.int64)
    return am.Trial(seed=0, i_codes=samples, q_codes=np.full_like(samples, q_code))


def run(script, label, job, snap, chips, capture=None):
    snap_i, snap_q = snap
    expected = am.search(job, snap_i, snap_q, chips)
    script.comment(label)
    if capture is None:
        script.job(job)
        script.push()
        script.wait_done(am.job_cycles(job, capture=False) + job.length)
    else:
        # Job registers first, so that the push follows the segment start at once
        script.job(job)
        script.load(job.band, capture)
        script.push()
        script.wait_done(am.job_cycles(job))
    script.result(label, [(job.band, am.CAPTURE_OFFSET, expected, ALL, True, None)])
    script.pop()
    floor = expected.floor - expected.main
    print(f"{label}: hyp {expected.hyp} bin {expected.bin} main {expected.main} second "
          f"{expected.second} at {expected.second_hyp} floor {floor} detected "
          f"{int(expected.detected)}")
    return expected


def build(script, options):
    code = giove.code("l1b")
    script.limit(12_000_000)
    window = dict(doppler=am.doppler_word(-STEP_HZ), step=am.doppler_word(STEP_HZ), bins=3,
                  first=1000, count=256, threshold=1472)

    for name, i_code, q_code, shift in LEVELS:
        trial = constant_trial(i_code, q_code)
        job = am.Job.gold(code, **window, shift=shift, tag=0x100 + shift)
        snap = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, shift)
        assert (snap[0] == snap[0][0]).all() and (snap[1] == snap[1][0]).all()
        print(f"{name}: snapshot levels {snap[0][0]} {snap[1][0]}")

        # The search codes of the capture, BOC then BPSK. Where every power
        # rounds to a few units the ratio rule can detect a constant input.
        run(script, f"{name}_boc", job, snap, code.chips, capture=trial)
        bpsk = am.Job(**{**job.__dict__, "boc": False, "reuse": True, "tag": 0x110})
        run(script, f"{name}_bpsk", bpsk, snap, code.chips)

        # One and two hypotheses on the constant input
        for count in (1, 2):
            narrow = am.Job(**{**job.__dict__, "reuse": True, "count": count, "bins": 1,
                               "doppler": 0, "threshold": 0, "tag": 0x120 + count})
            run(script, f"{name}_count{count}", narrow, snap, code.chips)

        # Largest power of the snapshot on the flat replica at Doppler 0, at the
        # detection threshold of one and the step above it
        for threshold in (256, 257):
            flat = am.Job(length=1023, **FLAT, boc=False, reuse=True, shift=shift, doppler=0,
                          step=am.doppler_word(STEP_HZ), bins=2, first=2040, count=64,
                          threshold=threshold, tag=0x130 + threshold % 2)
            chips = am.job_chips(flat)
            assert not chips.any()
            expected = run(script, f"{name}_flat_{threshold}", flat, snap, chips)
            assert expected.detected == (threshold == 256 and expected.main > 0), name

    # The largest floor: the flat replica of 16,383 chips over all 32,766
    # hypotheses of a full-scale snapshot
    trial = constant_trial(7, 7)
    job = am.Job(length=16383, **FLAT, boc=False, shift=2, doppler=0, bins=1, first=0,
                 count=2 * 16383, threshold=256, tag=0x140)
    snap = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, 2)
    chips = am.job_chips(job)
    expected = run(script, "largest_floor_256", job, snap, chips, capture=trial)
    assert expected.detected and expected.main >= 1 << 30
    assert expected.floor - expected.main >= 1 << 45
    job = am.Job(**{**job.__dict__, "reuse": True, "threshold": 0xFFFF, "tag": 0x141})
    expected = run(script, "largest_floor_65535", job, snap, chips)
    assert not expected.detected

    # The right side of the compare is then just below 2^62, and cut to 56
    # bits or fewer it would fall below the left side
    right = 0xFFFF * (expected.floor - expected.main)
    assert 1 << 61 < right < 1 << 63
    assert right % (1 << 56) < 256 * (job.count - 1) * expected.main
