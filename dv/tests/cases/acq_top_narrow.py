# ==============================================================================
# acq_top_narrow.py : narrow and widest windows, threshold extremes
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

ALL = am.MASK32
DOPPLER_HZ = 875.0
STEP_HZ = 125.0
PEAK = 5001


def build(script, options):
    code = giove.code("l1b")
    short = giove.code("gps_ca_1")
    longest = giove.code("e5a_len16383")
    two_length = 2 * code.length
    script.limit(6_000_000)

    source = am.satellite(code.chips, DOPPLER_HZ, am.phase_for(PEAK + 0.1, DOPPLER_HZ), 47.0,
                          symbols=np.array([1, 0, 0, 1], dtype=np.uint8), carrier_phase=0.9)
    trial = am.trial_of([source], 7401, 6.0)
    window = dict(doppler=am.doppler_word(DOPPLER_HZ - STEP_HZ), step=am.doppler_word(STEP_HZ),
                  bins=3, threshold=512)
    capture = am.Job.gold(code, **window, first=PEAK - 128, count=256, tag=0x400)
    script.job(capture)
    script.load(0, trial)
    script.push()
    script.wait_done(am.job_cycles(capture))
    held = am.expect_capture(script, "capture", capture, trial, code.chips)
    script.pop()
    snap = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, capture.shift)
    assert held.hyp == PEAK and held.bin == 1

    jobs = []

    def add(label, source_code, **fields):
        values = {**window, "reuse": True, "tag": 0x401 + len(jobs)}
        values.update(fields)
        job = am.Job.gold(source_code, **values)
        assert job.valid(1), label
        jobs.append((label, job, am.search(job, *snap, source_code.chips)))

    # One hypothesis: no floor, detected whenever its power is not zero
    add("one_on_peak_largest_threshold", code, first=PEAK, count=1, threshold=0xFFFF)
    add("one_off_peak_zero_threshold", code, first=PEAK + 2000, count=1, bins=1, threshold=0)
    add("one_at_last_hypothesis", code, first=two_length - 1, count=1)

    # Two hypotheses: never a second peak, the floor is the other one
    add("two_on_peak", code, first=PEAK, count=2, threshold=0xFFFF)
    add("two_before_peak", code, first=PEAK - 1, count=2, threshold=256)
    add("two_across_the_wrap", code, first=two_length - 1, count=2, threshold=0)
    add("two_zero_threshold", code, first=PEAK + 3000, count=2, bins=1, threshold=0)

    # Three and four hypotheses, where the second peak first appears
    add("three", code, first=PEAK - 1, count=3)
    add("four", code, first=PEAK - 2, count=4)

    # The widest window of a code, from its last hypothesis round to it
    add("widest_1023", short, first=2 * short.length - 1, count=2 * short.length, bins=1,
        threshold=0xFFFF)
    add("widest_1023_zero_threshold", short, first=0, count=2 * short.length, bins=1,
        threshold=0)

    for label, job, expected in jobs:
        script.comment(label)
        script.job(job)
        script.push()
        script.wait_done(am.job_cycles(job, capture=False) + job.length)
        script.result(label, [(0, am.CAPTURE_OFFSET, expected, ALL, True, None)])
        script.pop()
        print(f"{label}: hyp {expected.hyp} quarter {expected.quarter} bin {expected.bin} main "
              f"{expected.main} second {expected.second} at {expected.second_hyp} floor "
              f"{expected.floor - expected.main} detected {int(expected.detected)}")

    checks = {label: expected for label, _, expected in jobs}
    assert checks["one_on_peak_largest_threshold"].detected
    assert checks["one_on_peak_largest_threshold"].quarter == 0
    assert checks["one_off_peak_zero_threshold"].detected
    for label in ("two_on_peak", "two_before_peak", "two_across_the_wrap", "three"):
        assert checks[label].second == 0 and checks[label].second_hyp == 0, label
    assert checks["two_zero_threshold"].detected
    assert checks["widest_1023_zero_threshold"].detected
    assert not checks["widest_1023"].detected

    # Refused windows leave the queue untouched
    script.comment("refused windows")
    refused = [
        am.Job.gold(code, **window, reuse=True, first=0, count=two_length + 1),
        am.Job.gold(code, **window, reuse=True, first=two_length, count=1),
        am.Job.gold(longest, **window, reuse=True, first=0, count=0x7FFF),
        am.Job.gold(longest, **window, reuse=True, first=0x7FFF, count=1),
        am.Job.gold(code, **{**window, "bins": 0}, reuse=True, first=0, count=1),
    ]
    for job in refused:
        assert not job.valid(1)
        script.job(job)
        script.push(error=True)
        script.read(am.ACQ_STATUS, am.STATUS_SNAP_VALID)
    widest = am.Job.gold(longest, **window, reuse=True, first=2 * longest.length - 1,
                         count=2 * longest.length)
    assert widest.valid(1)
    script.job(widest)
    script.push()
    script.read(am.ACQ_STATUS, am.STATUS_SNAP_VALID | am.STATUS_BUSY)
    script.abort()
    script.wait_done(200)
    script.result("widest_16383_aborted", [(0, am.ZERO_T0, am.aborted(widest), ALL, True, None)])
    script.pop()
    script.read(am.ACQ_STATUS, am.STATUS_SNAP_VALID)
