# ==============================================================================
# acq_top_quarter.py : quarter cells at window and pass edges
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

ALL = am.MASK32
DOPPLER_HZ = -1625.0
STEP_HZ = 125.0


def capture(script, label, job, trial, chips):
    """Job registers first, so that the push follows the segment start at once."""
    script.job(job)
    script.load(job.band, trial)
    script.push()
    script.wait_done(am.job_cycles(job))
    am.expect_capture(script, label, job, trial, chips)
    script.pop()
    return am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, job.shift)


def reuse(script, label, job, snap, chips):
    own, quarter = am.cell_tables(job, [snap], chips)[0]
    expected = am.peak_search(job, *am.combine_cells(own, quarter))
    script.comment(label)
    script.job(job)
    script.push()
    script.wait_done(am.job_cycles(job, capture=False) + job.length)
    script.result(label, [(job.band, am.CAPTURE_OFFSET, expected, ALL, True, None)])
    script.pop()
    print(f"{label}: first {job.first} count {job.count} hyp {expected.hyp} quarter "
          f"{expected.quarter} bin {expected.bin} main {expected.main} second "
          f"{expected.second} at {expected.second_hyp} detected {int(expected.detected)}")
    return expected, (own, quarter)


def with_last_quarter(job, cells):
    """The wrong rule that gives the last hypothesis its quarter cell."""
    own, quarter = cells
    table = np.maximum(own, quarter) >> am.POWER_SHIFT
    return am.peak_search(job, table, (quarter > own).astype(np.int64))


def edges(script, code, peak, seed, tag):
    """Signal a quarter chip after hypothesis peak, then windows around it."""
    two_length = 2 * code.length
    source = am.satellite(code.chips, DOPPLER_HZ, am.phase_for(peak + 0.5, DOPPLER_HZ), 50.0,
                          symbols=np.array([0, 0, 0, 0], dtype=np.uint8), carrier_phase=0.4)
    trial = am.trial_of([source], seed, 6.0)
    window = dict(doppler=am.doppler_word(DOPPLER_HZ - STEP_HZ), step=am.doppler_word(STEP_HZ),
                  bins=2, threshold=512)
    first = am.Job.gold(code, **window, first=(peak - 100) % two_length, count=256, tag=tag)
    snap = capture(script, f"capture_{peak}", first, trial, code.chips)

    def job(offset, count, **fields):
        return am.Job.gold(code, **{**window, **fields}, reuse=True,
                           first=(peak + offset) % two_length, count=count, tag=tag + count)

    cases = [
        ("last", job(-7, 8), 0),
        ("last_extended", job(-7, 9), 1),
        ("first", job(0, 8), 1),
        ("pass_255", job(-255, 300), 1),
        ("pass_256", job(-256, 300), 1),
        ("pass_end_256", job(-255, 256), 0),
        ("pass_end_257", job(-256, 257), 0),
        ("whole_code_last", job(1, two_length, bins=1, doppler=am.doppler_word(DOPPLER_HZ)),
         0),
    ]
    for name, item, quarter in cases:
        expected, cells = reuse(script, f"{name}_{peak}", item, snap, code.chips)
        # Without its quarter cell the peak can fall on the next hypothesis' own cell
        places = (peak,) if quarter else (peak, (peak + 1) % two_length)
        assert expected.hyp in places and expected.quarter == quarter, name
        if (item.first + item.count - 1) % two_length == peak:
            wrong = with_last_quarter(item, cells)
            assert (wrong.quarter, wrong.main) != (expected.quarter, expected.main), name


def build(script, options):
    code = giove.code("l1b")
    script.limit(6_000_000)
    edges(script, code, 7000, 7101, 0x1000)
    edges(script, code, 2 * code.length - 1, 7102, 0x2000)
