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


def reference_sums(job, chips, snap_i, snap_q, bin_index, hyp):
    """Partial sums I1, Q1, I2, Q2 of each replica phase, sample by sample."""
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
    return list(sums.values())


def reference_cell(sums):
    plus = minus = 0
    for number, s in enumerate(sums):
        weight = 2 if number == 0 else 1
        plus += weight * ((s[0] + s[2]) ** 2 + (s[1] + s[3]) ** 2)
        minus += weight * ((s[0] - s[2]) ** 2 + (s[1] - s[3]) ** 2)
    return max(plus, minus)


def reference_power(job, chips, snap_i, snap_q, bin_index, index):
    """R and U of hypothesis h(index), with the quarter cell formed from h(index + 1)."""
    hyps = am.hypotheses(job)
    own_sums = reference_sums(job, chips, snap_i, snap_q, bin_index, int(hyps[index]))
    own = reference_cell(own_sums)
    quarter = 0
    if job.boc and index < job.count - 1:
        next_sums = reference_sums(job, chips, snap_i, snap_q, bin_index, int(hyps[index + 1]))
        (sine, cosine), (sine_next, cosine_next) = own_sums, next_sums
        shifted_sine = [(a + b + c - d) // 2
                        for a, b, c, d in zip(sine, sine_next, cosine, cosine_next)]
        shifted_cosine = [(b - a - c - d) // 2
                          for a, b, c, d in zip(sine, sine_next, cosine, cosine_next)]
        if hyps[index + 1] == 0:
            for shifted in (shifted_sine, shifted_cosine):
                shifted[0], shifted[2] = shifted[0] + shifted[2], 0
                shifted[1], shifted[3] = shifted[1] + shifted[3], 0
        quarter = reference_cell([shifted_sine, shifted_cosine])
    return max(own, quarter) >> 12, int(quarter > own)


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
        table, flags = am.powers(job, snap_i, snap_q, code.chips)
        for bin_index in range(job.bins):
            for index in range(job.count):
                expected = reference_power(job, code.chips, snap_i, snap_q, bin_index, index)
                assert (table[bin_index, index], flags[bin_index, index]) == expected, \
                    (name, bin_index, index)


def test_peak_search():
    job = am.Job(length=10, first=15, count=8, bins=2, threshold=512)
    hyps = list(am.hypotheses(job))
    assert hyps == [15, 16, 17, 18, 19, 0, 1, 2]
    table = np.array([[5, 9, 1, 1, 1, 1, 4, 3],
                      [9, 2, 2, 8, 3, 3, 7, 7]])
    flags = np.zeros_like(table)
    flags[0, 1] = 1
    result = am.peak_search(job, table, flags)

    # First of equal values in processing order, second three or more away
    assert (result.main, result.hyp, result.bin, result.quarter) == (9, 16, 0, 1)
    assert (result.second, result.second_hyp, result.floor) == (4, 1, 25)
    assert result.hyp_word == 16 | 1 << 15

    # Detection on the rest of the bin: 256 * 7 * 9 against 512 times the rest
    assert result.detected
    table[0] = [5, 9, 1, 1, 1, 8, 8, 7]
    result = am.peak_search(job, table)
    assert (result.main, result.floor - result.main, result.detected) == (9, 31, True)
    table[0, 4] = 2
    result = am.peak_search(job, table)
    assert (result.main, result.floor - result.main, result.detected) == (9, 32, False)

    # Nothing but zeros, and a single hypothesis
    job = am.Job(length=10, first=0, count=3, bins=1, threshold=0)
    assert not am.peak_search(job, np.zeros((1, 3), dtype=np.int64)).detected
    job = am.Job(length=10, first=0, count=1, bins=1, threshold=0xFFFF)
    assert am.peak_search(job, np.array([[1]])).detected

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
