# ==============================================================================
# acq_directed.py : directed acquisition jobs against the bit-true model
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

STEP_HZ = 125.0


def run(script, label, job, trial, chips):
    """Loads the segment, runs the job on it and checks every result field."""
    script.comment(label)
    script.load(job.band, trial)
    script.job(job)
    script.push()
    script.wait_done(am.job_cycles(job))
    expected = am.expect_capture(script, label, job, trial, chips)
    script.pop()
    print(f"{label}: hyp {expected.hyp} bin {expected.bin} main {expected.main} "
          f"second {expected.second} at {expected.second_hyp} "
          f"detected {int(expected.detected)}")
    return expected


def model_of(job, trial, chips, split=True):
    snap_i, snap_q = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, job.shift)
    return am.powers(job, snap_i, snap_q, chips, split=split)


def sign_change(script, code, quarter):
    """Code wrap and a symbol change at a quarter of the snapshot, where the sum loses."""
    hyp = 2 * code.length - quarter * code.length // 2
    wrap = am.SNAPSHOT * quarter // 4
    symbols = np.array([0, 0, 1, 1] if quarter != 3 else [1, 1, 0, 0], dtype=np.uint8)
    source = am.satellite(code.chips, 0.0, am.phase_for(hyp, 0.0) + code.length, 50.0,
                          symbols=symbols, carrier_phase=0.3 * quarter)
    trial = am.trial_of([source], 4000 + quarter, 6.0)
    job = am.Job.gold(code, doppler=am.doppler_word(2 * STEP_HZ),
                      step=am.doppler_word(-STEP_HZ), bins=5, first=hyp - 100, count=256,
                      tag=0x100 + quarter)
    expected = run(script, f"sign_change_{quarter}", job, trial, code.chips)
    assert am.wrap_samples(job, np.array([hyp]))[0] == wrap
    assert expected.hyp == hyp and expected.bin == 2 and expected.detected
    summed, _ = model_of(job, trial, code.chips, split=False)
    share = (1 - 2 * quarter / 4) ** 2
    assert summed[2, 100] < (share + 0.05) * expected.main, "the sum alone finds the peak"


def wrap_halfway(script, code, boc):
    """Signal halfway between hypotheses 2L - 1 and 0, on band 1."""
    two_length = 2 * code.length
    weights = (0.0, 1.0, 0.0) if boc else (1.0, 0.0, 0.0)
    source = am.satellite(code.chips, -700.0, am.phase_for(two_length - 0.5, -700.0), 50.0,
                          weights=weights, carrier_phase=0.8)
    trial = am.trial_of([source], 4010 + int(boc), 6.0)
    job = am.Job.gold(code, band=1, boc=boc, doppler=am.doppler_word(-950.0),
                      step=am.doppler_word(STEP_HZ), bins=3, first=two_length - 128, count=256,
                      tag=0x110 + int(boc))
    expected = run(script, f"wrap_halfway_{'boc' if boc else 'bpsk'}", job, trial, code.chips)
    assert expected.hyp in (two_length - 1, 0) and expected.detected
    table, flags = model_of(job, trial, code.chips)
    linear = am.peak_search(job, table, flags, circular=False)
    assert linear.second_hyp != expected.second_hyp, "linear distance gives the same peak"


def bpsk_short(script):
    """BPSK on a 1,023-chip 10-stage Gold code: four wraps, only the first splits."""
    code = giove.code("gps_ca_1")
    hyp = 1.3
    doppler = 2030.0
    phase = am.phase_for(hyp, doppler)
    symbols = np.ones(8, dtype=np.uint8)
    symbols[:int(hyp / 2) // code.length + 1] = 0
    source = am.satellite(code.chips, doppler, phase, 45.0, symbols=symbols,
                          weights=(1.0, 0.0, 0.0), carrier_phase=0.55)
    trial = am.trial_of([source], 4003, 12.0)
    job = am.Job.gold(code, boc=False, shift=3, doppler=am.doppler_word(1875.0),
                      step=am.doppler_word(STEP_HZ), bins=3, first=1000,
                      count=2 * code.length, threshold=600, tag=0x103)
    expected = run(script, "bpsk_short", job, trial, code.chips)
    assert expected.hyp in (1, 2) and expected.bin == 1 and expected.detected
    summed, _ = model_of(job, trial, code.chips, split=False)
    assert summed.max() * 2 < expected.main, "the sum alone finds the signal"


def second_in_main_bin(script, code):
    """A second satellite four bins away holds the largest power outside the main bin."""
    strong = am.satellite(code.chips, 1500.0, am.phase_for(5200.2, 1500.0), 50.0,
                          carrier_phase=0.1)
    weak = am.satellite(code.chips, 1000.0, am.phase_for(5050.0, 1000.0), 47.0,
                        carrier_phase=0.6)
    trial = am.trial_of([strong, weak], 4004, 6.0)
    job = am.Job.gold(code, doppler=am.doppler_word(1000.0), step=am.doppler_word(STEP_HZ),
                      bins=5, first=5000, count=300, threshold=900, tag=0x104)
    expected = run(script, "second_in_main_bin", job, trial, code.chips)
    assert expected.bin == 4 and expected.hyp == 5200 and expected.detected
    table, flags = model_of(job, trial, code.chips)
    anywhere = am.peak_search(job, table, flags, any_bin=True)
    assert anywhere.second > 2 * expected.second, "any bin gives the same second peak"


def memory_code(script, code):
    """L1-B from the code SRAM of band 1, with other chips in band 0's at the same words."""
    rng = np.random.default_rng(4005)
    base = 1000
    script.code(0, [int(word) for word in rng.integers(0, 1 << 63, am.CODE_WORDS)])
    memory = am.code_words(code.chips, base)
    script.code(1, memory)
    source = am.satellite(code.chips, 3100.0, am.phase_for(6000.7, 3100.0) + code.length,
                          48.0, symbols=np.array([1, 0, 1, 1], dtype=np.uint8),
                          carrier_phase=0.35)
    trial = am.trial_of([source], 4005, 6.0)
    job = am.Job(band=1, memory=True, length=code.length, base=base,
                 doppler=am.doppler_word(2950.0), step=am.doppler_word(STEP_HZ), bins=3,
                 first=5900, count=300, threshold=700, tag=0x105)
    chips = am.job_chips(job, memory)
    assert (chips == code.chips).all()
    expected = run(script, "memory_code", job, trial, chips)
    assert expected.hyp in (6000, 6001) and expected.bin == 1 and expected.detected


def build(script, options):
    code = giove.code("l1b")
    script.limit(8_000_000)
    if "gaps" in options:
        every, cycles = options["gaps"].split(":")
        script.gaps(int(every), int(cycles))
    for quarter in (1, 2, 3):
        sign_change(script, code, quarter)
    wrap_halfway(script, code, boc=True)
    wrap_halfway(script, giove.code("gps_ca_1"), boc=False)
    bpsk_short(script)
    second_in_main_bin(script, code)
    memory_code(script, code)
