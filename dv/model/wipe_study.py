# ==============================================================================
# wipe_study.py : carrier wipe-off phase error at zero Doppler
# ==============================================================================

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import chan_model as model
from dv.model import giove

LIMIT = 1.0 / 1024
SAMPLES = 30690
AMPLITUDE = 6.0


def wrapped(cycles):
    return (cycles + 0.5) % 1.0 - 0.5


# ------------------------------------------------------------------------------
# Table bound
# ------------------------------------------------------------------------------

def table_bound():
    """Largest angle between a table entry and a phase of its bin, in cycles."""
    bins = model.CARRIER_BINS
    entry = np.arctan2(model.SIN, model.COS) / (2.0 * np.pi)
    low = np.arange(bins) / bins
    high = (np.arange(bins) + 1) / bins
    return float(np.maximum(np.abs(wrapped(entry - low)), np.abs(wrapped(entry - high))).max())


# ------------------------------------------------------------------------------
# Bit-true channel against exact wipe-off
# ------------------------------------------------------------------------------

def prompt_error(phase, signal_phase):
    """Prompt angle of the bit-true channel less that of an exact wipe-off, in
    cycles, for a noiseless BPSK signal at a constant carrier phase."""
    pilot = model.gold_generator(giove.code("gps_ca_1"))
    config = model.ChannelConfig(pilot=pilot, data=pilot, pilot_weights=(1, 0, 0),
                                 data_weights=(1, 0, 0), early=8, very_early=16, epochs=1)
    rate = int(round(1.023e6 / 30.69e6 * model.WORD))
    nco = model.Nco(chip=0, fraction=0, phase=phase, carrier=0, rate=rate)

    count = SAMPLES + 64
    code = rate * np.arange(count, dtype=np.int64)
    chips = pilot.chips()[(code >> 32) % pilot.length].astype(np.int64)
    turn = np.exp(2j * np.pi * signal_phase)
    values = AMPLITUDE * (1 - 2 * chips) * turn
    samples_i = 2 * np.clip(np.floor(values.real / 2.0), -8, 7).astype(np.int64) + 1
    samples_q = 2 * np.clip(np.floor(values.imag / 2.0), -8, 7).astype(np.int64) + 1

    result = model.integrate(config, nco, 0, samples_i, samples_q)
    prompt = complex(result.accumulators[4] >> model.DUMP_SHIFT,
                     result.accumulators[5] >> model.DUMP_SHIFT)

    used = result.end - result.begin
    wiped = (samples_i[:used] + 1j * samples_q[:used]) * np.exp(-2j * np.pi * phase / model.WORD)
    exact = np.sum(wiped * (1 - 2 * chips[:used]))
    return float(wrapped((np.angle(prompt) - np.angle(exact)) / (2.0 * np.pi)))


def main():
    bound = table_bound()
    print(f"table: {model.CARRIER_BINS} phases, amplitude {model.CARRIER_AMPLITUDE}")
    print(f"table bound        {bound:.6f} cycle ({bound * 1024:.3f}/1024)")

    # Both ends of every bin, and a signal phase per bin
    generator = np.random.default_rng(5)
    shift = model.CARRIER_SHIFT
    worst = 0.0
    runs = 0
    for index in range(0, model.CARRIER_BINS, 8):
        for phase in ((index << shift), ((index + 1) << shift) - 1):
            error = prompt_error(phase, generator.random())
            worst = max(worst, abs(error))
            runs += 1
    print(f"bit-true channel   {worst:.6f} cycle ({worst * 1024:.3f}/1024) "
          f"over {runs} runs of 1 ms at zero Doppler")
    print(f"limit              {LIMIT:.6f} cycle")

    if bound >= LIMIT or worst >= LIMIT:
        print("FAIL  wipe-off share at or above 1/1024 cycle")
        return 1
    print("PASS  wipe-off share below 1/1024 cycle")
    return 0


if __name__ == "__main__":
    sys.exit(main())
