# ==============================================================================
# acq_sequence.py : back-to-back jobs of every pass and fill kind
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

ALL = am.MASK32
MEMORY_L1B = 100
MEMORY_SHORT = 10


def build(script, options):
    code = giove.code("l1b")
    short = giove.code("gps_ca_1")
    single = giove.code("e5a_len1")
    source = am.satellite(code.chips, 900.0, am.phase_for(2000.3, 900.0), 47.0,
                          symbols=np.array([0, 1, 0, 0], dtype=np.uint8), carrier_phase=0.2)
    trial = am.trial_of([source], 7001, 6.0)
    script.limit(6_000_000)

    capture = am.Job.gold(code, doppler=am.doppler_word(875.0), step=am.doppler_word(125.0),
                          bins=1, first=1900, count=256, tag=0x300)
    script.load(0, trial)
    for offset, value in capture.registers():
        script.write(offset, value)
    script.push()
    script.wait_done(am.job_cycles(capture))
    am.expect_capture(script, "capture", capture, trial, code.chips)
    script.pop()
    snap_i, snap_q = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, capture.shift)

    memory = am.code_words(code.chips, MEMORY_L1B)
    memory = am.code_words(short.chips[:1000], MEMORY_SHORT, memory)
    script.code(0, memory)
    window = dict(doppler=capture.doppler, step=capture.step, reuse=True)

    # Earlier jobs end with a full pass, a partial pass of a few or of many hypotheses
    earlier = [(f"count{count}_bins{bins}", am.Job.gold(code, **window, bins=bins, first=1800,
                                                        count=count))
               for count, bins in ((256, 1), (300, 1), (260, 2), (511, 1), (1, 1))]

    # Later jobs fill one chip, 16 or 64 words, or 1,023 and 4,092 chips
    later = [
        ("gold_length_1", am.Job.gold(single, **window, bins=1, first=0, count=2)),
        ("memory_1000", am.Job(memory=True, length=1000, base=MEMORY_SHORT, **window, bins=1,
                               first=100, count=256)),
        ("memory_l1b", am.Job(memory=True, length=4092, base=MEMORY_L1B, **window, bins=1,
                              first=1900, count=256)),
        ("gold_1023", am.Job.gold(short, **window, bins=1, first=100, count=256)),
        ("gold_4092", am.Job.gold(code, **window, bins=1, first=1950, count=256)),
    ]

    tag = 0x301
    for first_label, first_job in earlier:
        for second_label, second_job in later:
            script.comment(f"{first_label} then {second_label}")
            for label, job in ((first_label, first_job), (second_label, second_job)):
                job.tag = tag
                tag += 1
                chips = am.job_chips(job, memory)
                expected = am.search(job, snap_i, snap_q, chips)
                for offset, value in job.registers():
                    script.write(offset, value)
                script.push()
                script.wait_done(am.job_cycles(job, capture=False) + job.length)
                script.result(f"{first_label}_then_{second_label}:{label}",
                              [(0, am.CAPTURE_OFFSET, expected, ALL, True, None)])
                script.pop()
            script.recover()
