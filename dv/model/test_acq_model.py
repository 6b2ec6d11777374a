# ==============================================================================
# test_acq_model.py : acquisition model against sample-by-sample formulas
# ==============================================================================

import math
import sys
from pathlib import Path

# Keep signal.py in this folder from hiding the standard signal module
ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

# ------------------------------------------------------------------------------
# Reference formulas, one sample at a time
# ------------------------------------------------------------------------------


def reference_output(levels, pair, half, shift):
    first = 15 * pair
    if half == 0:
        value = 2 * sum(levels[first:first + 7]) + levels[first + 7]
    else:
        value = levels[first + 7] + 2 * sum(levels[first + 8:first + 15])
    return min(max(math.floor(value / 2 ** (shift + 1)), -8), 7)


def reference_cos(index):
    return math.floor(6 * math.cos(2 * math.pi * (index + 0.5) / 64) + 0.5)


def reference_sin(index):
    return math.floor(6 * math.sin(2 * math.pi * (index + 0.5) / 64) + 0.5)


def reference_power(job, chips, snap_i, snap_q, bin_index, hyp):
    two_length = 2 * job.length
    word = (job.doppler + bin_index * job.step) % 2 ** 32
    wrap = 2 * (two_length - hyp) if hyp > 0 else 4 * job.length
    phases = ("sine", "cosine") if job.boc else ("bpsk",)
    sums = {phase: [0, 0, 0, 0] for phase in phases}
    for n in range(am.SNAPSHOT):
        index = ((n * word) % 2 ** 32) // 2 ** 26
        x_i = snap_i[n] * reference_cos(index) + snap_q[n] * reference_sin(index)
        x_q = snap_q[n] * reference_cos(index) - snap_i[n] * reference_sin(index)
        half_chip = (hyp + n // 2) % two_length
        chip, half, quarter = half_chip // 2, half_chip % 2, n % 2
        value = 1 - 2 * int(chips[chip])
        second = 2 if n >= wrap else 0
        for phase in phases:
            replica = value
            if phase != "bpsk":
                replica *= 1 - 2 * half
            if phase == "cosine":
                replica *= 1 - 2 * quarter
            sums[phase][second] += x_i * replica
            sums[phase][second + 1] += x_q * replica
    plus = sum((s[0] + s[2]) ** 2 + (s[1] + s[3]) ** 2 for s in sums.values())
    minus = sum((s[0] - s[2]) ** 2 + (s[1] - s[3]) ** 2 for s in sums.values())
    return max(plus, minus) >> 11


# ------------------------------------------------------------------------------
# Checks
# ------------------------------------------------------------------------------


def test_tables():
    for index in range(64):
        assert am.COS_TABLE[index] == reference_cos(index)
        assert am.SIN_TABLE[index] == reference_sin(index)
    assert list(am.COS_TABLE[:16]) == [6, 6, 6, 6, 5, 5, 5, 4, 4, 4, 3, 3, 2, 1, 1, 0]
    assert list(am.SIN_TABLE[:16]) == [0, 1, 1, 2, 3, 3, 4, 4, 4, 5, 5, 5, 6, 6, 6, 6]


def test_decimator():
    rng = np.random.default_rng(1)
    codes = rng.integers(-8, 8, 15 * 40).astype(np.int8)
    codes[15 * 30:15 * 31] = 7
    codes[15 * 31:15 * 32] = -8
    levels = [2 * int(code) + 1 for code in codes]
    for shift in range(5):
        outputs = am.decimate(codes, 30, shift, count=60)
        for pair in range(30):
            for half in range(2):
                expected = reference_output(levels, 2 + pair, half, shift)
                assert outputs[2 * pair + half] == expected, (shift, pair, half)


def test_gold_chips():
    code = giove.code("l1b")
    assert (am.job_chips(am.Job.gold(code)) == code.chips).all()
    short = giove.code("gps_ca_1")
    assert (am.job_chips(am.Job.gold(short, boc=False)) == short.chips).all()
    memory = am.code_words(code.chips, 4096 - 64)
    job = am.Job(memory=True, length=code.length, base=4096 - 64)
    assert (am.job_chips(job, memory) == code.chips).all()


def test_powers():
    rng = np.random.default_rng(2)
    snap_i = 2 * rng.integers(-8, 8, am.SNAPSHOT) + 1
    snap_q = 2 * rng.integers(-8, 8, am.SNAPSHOT) + 1
    for name, boc in (("l1b", True), ("gps_ca_1", False)):
        code = giove.code(name)
        two_length = 2 * code.length
        job = am.Job.gold(code, boc=boc, doppler=am.doppler_word(-1234.0),
                          step=am.doppler_word(333.0), bins=2, first=two_length - 3, count=7)
        table = am.powers(job, snap_i, snap_q, code.chips)
        for bin_index in range(job.bins):
            for index, hyp in enumerate(am.hypotheses(job)):
                expected = reference_power(job, code.chips, snap_i, snap_q, bin_index, int(hyp))
                assert table[bin_index, index] == expected, (name, bin_index, hyp)


def test_peak_search():
    job = am.Job(length=10, first=15, count=8, bins=2, threshold=512)
    hyps = list(am.hypotheses(job))
    assert hyps == [15, 16, 17, 18, 19, 0, 1, 2]
    table = np.array([[5, 9, 1, 1, 1, 1, 4, 3],
                      [9, 2, 2, 8, 3, 3, 7, 7]])
    result = am.peak_search(job, table)

    # First of equal values in processing order, second three or more away
    assert (result.main, result.hyp, result.bin) == (9, 16, 0)
    assert (result.second, result.second_hyp) == (4, 1)
    assert result.detected
    table[0, 6] = 5
    result = am.peak_search(job, table)
    assert (result.second, result.second_hyp, result.detected) == (5, 1, False)

    # Nothing far enough
    job = am.Job(length=10, first=4, count=5, bins=1, threshold=256)
    result = am.peak_search(job, np.array([[1, 2, 6, 2, 1]]))
    assert (result.main, result.hyp, result.second, result.second_hyp) == (6, 6, 0, 0)
    assert result.detected


def test_job_checks():
    code = giove.code("l1b")
    job = am.Job.gold(code)
    assert job.valid(1)
    assert not am.Job(**{**job.__dict__, "band": 1}).valid(1)
    assert am.Job(**{**job.__dict__, "band": 1}).valid(2)
    assert not am.Job(**{**job.__dict__, "count": 2 * code.length + 1, "first": 0}).valid(2)
    assert am.Job(**{**job.__dict__, "count": 2 * code.length}).valid(2)


def main():
    tests = [value for name, value in sorted(globals().items()) if name.startswith("test_")]
    for test in tests:
        test()
        print(f"PASS  {test.__name__}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
