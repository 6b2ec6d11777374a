# ==============================================================================
# acq_throughput.py : cycles per Doppler bin over a whole 4,092-chip code
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

BIN_LIMIT = 540_000
SEED = 3000


def build(script, options):
    code = giove.code("l1b")
    chips = code.chips
    trial = am.signal_trial(SEED, chips, 0, am.SEGMENT_LENGTH, 1800.0, 0.2, 45.0, 6.0,
                            symbols=np.array([0, 1], dtype=np.uint8),
                            code_phase=1234.6)
    snap_i, snap_q = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, 2)
    script.limit(4_000_000)

    # Capture with a short search
    capture = am.Job.gold(code, doppler=am.doppler_word(1750.0), step=am.doppler_word(125.0),
                          bins=1, first=2400, count=256, tag=1)
    script.load(0, trial)
    script.job(capture)
    script.push()
    script.wait_done(am.job_cycles(capture))
    am.expect_capture(script, "capture", capture, trial, chips)
    script.pop()

    # Every hypothesis of the code in one bin, then in two, on the held snapshot
    # The one-bin job's powers are bin 0 of the two-bin job's
    t0 = am.CAPTURE_OFFSET
    two_bins = am.Job.gold(code, reuse=True, doppler=capture.doppler, step=capture.step,
                           bins=2, first=0, count=2 * code.length, tag=3)
    table, flags = am.powers(two_bins, snap_i, snap_q, chips)
    one_bin = am.Job(**{**two_bins.__dict__, "bins": 1, "tag": 2})
    previous = capture
    for job, name, powers, quarters in ((one_bin, "one_bin", table[:1], flags[:1]),
                                        (two_bins, "two_bins", table, flags)):
        script.job(job, previous)
        script.push()
        script.mark(name)
        script.wait_done(am.job_cycles(job, capture=False))
        script.lap(name)
        expected = am.peak_search(job, powers, quarters)
        script.result(name, [(0, t0, expected, am.MASK32, True, None)])
        script.pop()
        previous = job
    script.per_bin("one_bin", "two_bins", BIN_LIMIT)
