# ==============================================================================
# acq_handover.py : acquisition job, its truth and the channel that follows
# ==============================================================================

import argparse
import importlib.util
import sys
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import chan_model as model
from dv.model import giove
from dv.model import noise_scenarios as noisy
from dv.model import signal as stimulus

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------

SAMPLE_RATE = stimulus.SAMPLE_RATE
SNAPSHOT_RATE = 4.092e6
CHIP_RATE = 1.023e6
E1_CARRIER = stimulus.E1_CARRIER
MILLISECOND = 30690

ACQ_BASE = 0x02000
JOB_CODE = ACQ_BASE + 0x020
JOB_TAPS = ACQ_BASE + 0x024
JOB_INIT = ACQ_BASE + 0x028
JOB_BASE = ACQ_BASE + 0x02C
JOB_MODE = ACQ_BASE + 0x030
JOB_DOPPLER = ACQ_BASE + 0x034
JOB_STEP = ACQ_BASE + 0x038
JOB_BINS = ACQ_BASE + 0x03C
JOB_HYP = ACQ_BASE + 0x040
JOB_THRESHOLD = ACQ_BASE + 0x044
JOB_TAG = ACQ_BASE + 0x048

MODE_BOC = 1 << 4
MODE_SHIFT_SHIFT = 12

# Staging words the testbench fills from the result
CARRIER = 0x5C
PHASE = 0x60
CODE_FRAC = 0x64
START_LO = 0x68
START_HI = 0x6C
FROM_RESULT = (CARRIER, PHASE, CODE_FRAC, START_LO, START_HI)


def snapshot_word(hertz):
    """Cycles per snapshot sample times 2^32, signed."""
    return int(round(hertz / SNAPSHOT_RATE * 2 ** 32))


# ------------------------------------------------------------------------------
# Case description
# ------------------------------------------------------------------------------

@dataclass
class Case:
    code: str
    boc: bool
    doppler: float
    code_phase: float
    carrier_phase: float
    cn0: float
    seed: int
    bin_step: float
    bins: int
    first_bin_offset: float
    hypotheses: int
    hypothesis_lead: int
    threshold: float
    shift: int
    tag: int
    lock_ms: int
    run_ms: int
    loop: model.LoopConfig
    weights: tuple
    early: int
    very_early: int


def signal_weights(case):
    return (0.0, 1.0, 0.0) if case.boc else (1.0, 0.0, 0.0)


def satellite(case, code):
    component = stimulus.Component(chips=code.chips, amplitude=1.0,
                                   weights=signal_weights(case))
    return stimulus.Satellite(components=[component], carrier=E1_CARRIER,
                              chip_rate=CHIP_RATE, doppler=case.doppler,
                              carrier_phase=case.carrier_phase,
                              code_phase=case.code_phase, cn0=case.cn0)


def prompt_level(case, code, samples_per_integration):
    """Code lock input MAG(P) >> 4 of a prompt on the signal alone.

    The wipe-off table has a radius of 6 and the CORDIC gain is 1.6468.
    """
    amplitude = noisy.NOISE_GAIN * np.sqrt(10 ** (case.cn0 / 10) / SAMPLE_RATE)
    weight = case.weights[1] if case.boc else case.weights[0]
    return samples_per_integration * amplitude * 6 * weight * 1.6468 / 16


# ------------------------------------------------------------------------------
# Files
# ------------------------------------------------------------------------------

def write_files(case, folder, samples):
    folder = Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    code = giove.code(case.code)
    length = code.length
    signal = satellite(case, code)

    # Stimulus
    i_codes, q_codes = noisy.noisy_codes([signal], samples, case.seed)
    stimulus.write_samples(folder / "samples.hex", i_codes, q_codes)

    # Job: bins around the truth, the hypothesis window holding it
    truth_hypothesis = int(round(2 * (float(stimulus.code_chips(signal, 0)) % length)))
    first = (truth_hypothesis - case.hypothesis_lead) % (2 * length)
    doppler = case.doppler - case.first_bin_offset
    job = [
        (JOB_CODE, length | (code.stages << 16)),
        (JOB_TAPS, code.taps1 | (code.taps2 << 16)),
        (JOB_INIT, code.init1 | (code.init2 << 16)),
        (JOB_BASE, 0),
        (JOB_MODE, (MODE_BOC if case.boc else 0) | (case.shift << MODE_SHIFT_SHIFT)),
        (JOB_DOPPLER, snapshot_word(doppler) & model.MASK32),
        (JOB_STEP, snapshot_word(case.bin_step) & model.MASK32),
        (JOB_BINS, case.bins),
        (JOB_HYP, first | (case.hypotheses << 16)),
        (JOB_THRESHOLD, int(round(case.threshold * 256))),
        (JOB_TAG, case.tag),
    ]

    # Channel on the pilot alone, the data generator a copy with zero weights
    generator = model.gold_generator(code)
    integration = length / CHIP_RATE
    period = int(round(integration * SAMPLE_RATE))
    loop = case.loop
    level = prompt_level(case, code, period)
    loop = model.LoopConfig(**{**loop.__dict__,
                               "code_lock_on": int(0.5 * level),
                               "code_lock_off": int(0.3 * level)})
    config = model.ChannelConfig(
        pilot=generator, data=generator, pilot_weights=case.weights, data_weights=(0, 0, 0),
        early=case.early, very_early=case.very_early, epochs=1, ref_data=0,
        base_rate=int(round(CHIP_RATE / SAMPLE_RATE * 2 ** 32)),
        aid_scale=int(round(CHIP_RATE / E1_CARRIER * 2 ** 28)), loop=loop)
    staging = [(4 * index, word) for index, word in enumerate(config.words())
               if 4 * index not in FROM_RESULT]

    lines = [f"job {address:05x} {value & model.MASK32:08x}" for address, value in job]
    lines += [f"stage {offset:03x} {value & model.MASK32:08x}" for offset, value in staging]
    lines += [
        f"code_length {length}",
        f"boc {int(case.boc)}",
        f"tag {case.tag}",
        f"truth_code_phase {float(stimulus.code_chips(signal, 0)) % length:.9f}",
        f"truth_chips_per_sample {float(stimulus.code_chips(signal, 1) - stimulus.code_chips(signal, 0)):.15e}",
        f"truth_doppler {case.doppler:.6f}",
        f"truth_hypothesis {truth_hypothesis}",
        f"lock_samples {case.lock_ms * MILLISECOND}",
        f"run_samples {case.run_ms * MILLISECOND}",
        f"samples {samples}",
    ]
    (folder / "setup.txt").write_text("\n".join(lines) + "\n")
    return truth_hypothesis, first, level


def load_case(path):
    spec = importlib.util.spec_from_file_location("acq_case", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the stimulus and setup of an "
                                     "acquisition and hand-over test.")
    parser.add_argument("case", help="case file under dv/tests/cases")
    parser.add_argument("folder", help="output folder")
    args = parser.parse_args(argv)

    module = load_case(args.case)
    case = module.case()
    truth, first, level = write_files(case, args.folder, module.SAMPLES)
    print(f"{args.case}: truth hypothesis {truth}, window {first} + {case.hypotheses}, "
          f"Doppler {case.doppler} Hz, prompt level {level:.0f}, {module.SAMPLES} samples")
    return 0


if __name__ == "__main__":
    sys.exit(main())
