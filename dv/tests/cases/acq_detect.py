# ==============================================================================
# acq_detect.py : detection and noise-only trials of the acquisition engine
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

# ------------------------------------------------------------------------------
# Trial settings
# ------------------------------------------------------------------------------

CN0 = 40.0
GAIN = 6.0
SHIFT = 2
HYPOTHESES = 256
BINS = 5
STEP_HZ = 125.0
CENTRE_HZ = 5000.0
SIGNAL_SEED = 1000
NOISE_SEED = 2000
TRIALS = 40

# Threshold
# The main peak is compared with the mean power of the rest of its bin. On
# 1,000 model noise-only trials of this window, drawn from seeds apart from the
# ones below (make acq-study-final), the 99th percentile of that ratio is 5.64,
# and 5.75 detects 10 of them.
THRESHOLD = 1472


def trial_job(rng, code):
    first = int(rng.integers(0, 2 * code.length))
    centre = rng.uniform(-CENTRE_HZ, CENTRE_HZ)
    doppler = am.doppler_word(centre - (BINS - 1) / 2 * STEP_HZ)
    return am.Job.gold(code, boc=True, shift=SHIFT, doppler=doppler,
                       step=am.doppler_word(STEP_HZ), bins=BINS, first=first,
                       count=HYPOTHESES, threshold=THRESHOLD)


def bin_hertz(job, index):
    return am.signed32(job.bin_word(index)) / 2 ** 32 * am.SNAPSHOT_RATE


def signal_trial(seed, code):
    """Code phase and Doppler uniform over the job's window, one random symbol per period."""
    rng = np.random.default_rng([seed, 1])
    job = trial_job(rng, code)
    true_hyp = job.first + rng.uniform(0.0, job.count - 1)
    doppler = rng.uniform(bin_hertz(job, 0) - STEP_HZ / 2,
                          bin_hertz(job, job.bins - 1) + STEP_HZ / 2)
    code_phase = am.phase_for(true_hyp, doppler) + code.length
    symbols = rng.integers(0, 2, 4).astype(np.uint8)
    trial = am.signal_trial(seed, code.chips, 0, am.SEGMENT_LENGTH, doppler,
                            rng.uniform(0.0, 1.0), CN0, GAIN, symbols=symbols,
                            code_phase=code_phase)
    return job, trial


def noise_trial(seed, code):
    rng = np.random.default_rng([seed, 1])
    job = trial_job(rng, code)
    return job, am.noise_trial(seed, am.SEGMENT_LENGTH, GAIN)


def build(script, options):
    first = int(options.get("first", 0))
    count = int(options.get("count", 10))
    noise = options.get("kind", "signal") == "noise"
    allowed = int(options.get("allowed", 0))
    code = giove.code("l1b")
    chips = code.chips

    script.limit(count * 500_000 + 10_000)
    for index in range(first, first + count):
        if noise:
            job, trial = noise_trial(NOISE_SEED + index, code)
            kind = am.TRUTH_NOISE
        else:
            job, trial = signal_trial(SIGNAL_SEED + index, code)
            kind = am.TRUTH_SIGNAL
        job.tag = index
        script.comment(f"trial {index}, seed {trial.seed}")
        script.load(0, trial)
        script.job(job)
        script.push()
        script.wait_done(am.job_cycles(job))
        expected = am.expect_capture(script, f"trial{index}", job, trial, chips, kind)
        script.pop()
        true_hyp = trial.true_hypothesis(am.CAPTURE_OFFSET, code.length)
        true_bin = (trial.true_word() - am.signed32(job.doppler)) / am.signed32(job.step)
        print(f"trial {index} seed {trial.seed}: true hyp {true_hyp:.3f} bin {true_bin:.3f}, "
              f"model hyp {expected.hyp} bin {expected.bin} "
              f"quarter {expected.quarter} detected {int(expected.detected)} floor ratio "
              f"{(job.count - 1) * expected.main / max(expected.floor - expected.main, 1):.3f} "
              f"peak ratio "
              f"{expected.main / max(expected.second, 1):.3f}")
    script.summary(am.TRUTH_NOISE if noise else am.TRUTH_SIGNAL, allowed)
