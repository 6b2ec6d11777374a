# ==============================================================================
# acq_limits.py : field limits of acquisition jobs on one held snapshot
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

ALL = am.MASK32


def build(script, options):
    code = giove.code("l1b")
    source = am.satellite(code.chips, -1625.0, am.phase_for(7000.6, -1625.0), 48.0,
                          symbols=np.array([1, 1, 0, 0], dtype=np.uint8), carrier_phase=0.7)
    trial = am.trial_of([source], 6001, 6.0)
    script.limit(12_000_000)

    capture = am.Job.gold(code, doppler=am.doppler_word(-1750.0), step=am.doppler_word(125.0),
                          bins=3, first=6900, count=256, tag=0x200)
    script.load(0, trial)
    for offset, value in capture.registers():
        script.write(offset, value)
    script.push()
    script.wait_done(am.job_cycles(capture))
    held = am.expect_capture(script, "capture", capture, trial, code.chips)
    script.pop()
    snap_i, snap_q = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, capture.shift)

    memory = am.code_words(code.chips, 4096 - 64)
    memory = am.code_words(giove.code("e5ai").chips, 3000, memory)
    memory = am.code_words(giove.code("gps_ca_1").chips[:1000], 7, memory)
    script.code(0, memory)

    # Detection exactly at the threshold and one step above it, on a window of noise
    reuse = {**capture.__dict__, "reuse": True}
    noise_window = am.Job(**{**reuse, "first": 6000})
    probe = am.search(noise_window, snap_i, snap_q, code.chips)
    edge = 256 * (noise_window.count - 1) * probe.main // (probe.floor - probe.main)
    assert 0 < edge < 0xFFFF
    results = []

    def add(label, job, chips):
        job.doppler &= ALL
        job.tag = 0x201 + len(results)
        results.append((label, job, am.search(job, snap_i, snap_q, chips)))

    for label, fields in (("threshold_edge", dict(first=6000, threshold=edge)),
                          ("threshold_above", dict(first=6000, threshold=edge + 1)),
                          ("threshold_zero", dict(threshold=0)),
                          ("threshold_largest", dict(threshold=0xFFFF))):
        add(label, am.Job(**{**reuse, **fields}), code.chips)

    # Memory codes of full and partial words, then the shortest and longest Gold codes
    for label, length, base, first in (("memory_l1b_last_words", 4092, 4096 - 64, 6950),
                                       ("memory_10230", 10230, 3000, 20000),
                                       ("memory_1000", 1000, 7, 1990)):
        job = am.Job(memory=True, length=length, base=base, doppler=capture.doppler,
                     step=capture.step, bins=2, first=first, count=256, reuse=True)
        add(label, job, am.job_chips(job, memory))
    for label, name, fields in (("gold_length_1", "e5a_len1", dict(first=1, count=2)),
                                ("gold_16383", "e5a_len16383", dict(first=30000, count=300))):
        other = giove.code(name)
        window = {key: reuse[key] for key in ("doppler", "step", "bins", "reuse")}
        add(label, am.Job.gold(other, **window, **fields), other.chips)

    # Windows, Doppler words and replicas
    for label, fields in (("narrow_window", dict(first=6996, count=8, threshold=640)),
                          ("no_second_peak", dict(first=6999, count=4)),
                          ("one_hypothesis", dict(first=7001, count=1, bins=2)),
                          ("doppler_wrap", dict(doppler=0x7FFF0000, step=0x00020000, bins=3)),
                          ("bins_200", dict(doppler=(held.bin - 199) * capture.step
                                            + capture.doppler, bins=200, first=6990,
                                            count=20)),
                          ("bpsk_on_boc", dict(boc=False))):
        add(label, am.Job(**{**reuse, **fields}), code.chips)

    for label, job, expected in results:
        assert job.valid(script.num_bands), label
        for offset, value in job.registers():
            script.write(offset, value)
        script.push()
        script.wait_done(am.job_cycles(job, capture=False) + job.length)
        script.result(label, [(0, am.CAPTURE_OFFSET, expected, ALL, True, None)])
        script.pop()
        print(f"{label}: hyp {expected.hyp} bin {expected.bin} main {expected.main} "
              f"second {expected.second} at {expected.second_hyp} "
              f"detected {int(expected.detected)}")

    checks = dict((label, expected) for label, _, expected in results)
    assert checks["threshold_edge"].detected and not checks["threshold_above"].detected
    assert checks["narrow_window"].detected
    assert checks["no_second_peak"].second == 0 and checks["no_second_peak"].second_hyp == 0
    assert checks["bins_200"].bin == 199 and checks["bins_200"].detected
    assert checks["memory_l1b_last_words"].hyp == held.hyp
