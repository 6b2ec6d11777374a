# ==============================================================================
# bpsk_pull_in.py : 10 Hz DLL pull-in from a quarter chip
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import front_end as fe
from dv.model import noise_scenarios as noisy
from dv.model import observables as obs
from dv.model import scenario as sc
from dv.model import signal as stimulus
from dv.model import time_model

# ------------------------------------------------------------------------------
# Signal
# ------------------------------------------------------------------------------
# One noiseless satellite on band 0: 1,023-chip Gold codes of 10 stages at
# 1.023 Mcps on L1, BPSK, data in phase and pilot in quadrature, through the
# band-0 front end of the observables test (Hann-windowed sinc, 2.5 MHz
# one-sided cutoff, 48 samples, delay 24 samples). Gaussian noise of one level
# rms keeps the quantizer from holding a static phase bias, and leaves the
# pilot near 76 dB-Hz.

FRONT_END = fe.Filter(cutoff=2.5e6, span=48)
BAND = stimulus.BANDS["e1"]
DOPPLER = -27500.0
DOPPLER_RATE = 50.0
AMPLITUDE = 1.2
DITHER = 1.0
SEED = 11

# ------------------------------------------------------------------------------
# Channel
# ------------------------------------------------------------------------------
# E and L at half a chip from the prompt (1-chip E-L spacing), 1 ms
# integration. The replica starts a quarter chip late, with the carrier phase
# and frequency of the signal. The code loop runs at 10 Hz and the carrier
# loop is the pull-in PLL of the observables test.

EARLY = 8
VERY_EARLY = 16
INTEGRATION = 1e-3
DLL_BANDWIDTH = 10.0
PLL_GAIN = 0.2
CODE_ERROR = -0.25
LIMIT = 0.01

# ------------------------------------------------------------------------------
# Time plan
# ------------------------------------------------------------------------------

PERIOD = 30690
EARLIEST = 3000
SETTLED = 300e-3
EPOCH_PERIOD = 10 * PERIOD + 77
EPOCHS = 6
END = EARLIEST + int(SETTLED * sc.SAMPLE_RATE) + (EPOCHS + 2) * EPOCH_PERIOD


def loop_config():
    """The code loop takes the smallest DLL_SCALE that holds its coefficients."""
    slope = noisy.discriminator_slope((1, 0, 0), EARLY)
    dll_scale, code = obs.scaled(obs.dll_design(DLL_BANDWIDTH, INTEGRATION, slope))
    carrier = {name: int(round(value * sc.STATE_SCALE / INTEGRATION)) for name, value in
               (("pll1", PLL_GAIN), ("pll2", 0.5 * PLL_GAIN ** 2), ("pll3", 0.1 * PLL_GAIN ** 3))}
    return model.LoopConfig(
        lock_shift=3, carrier_lock_on=int(0.7 * 65536), carrier_lock_off=int(0.5 * 65536),
        code_lock_on=2000, code_lock_off=1000, dll_scale=dll_scale, **carrier, **code)


def build(num_bands):
    rng = np.random.default_rng(SEED)
    pilot = sc.variant("gps_ca_1", 0x2C5)
    data = sc.variant("gps_ca_1", 0x13B)
    signal = obs.satellite(pilot, data, obs.secondary_bits(25, SEED), obs.secondary_bits(10, 2),
                           BAND["carrier"], BAND["chip_rate"], DOPPLER, DOPPLER_RATE,
                           code_phase=float(rng.uniform(0, 100000)),
                           carrier_phase=float(rng.uniform(0, 1)))
    entry = obs.observed(0, 0, signal, FRONT_END, EARLIEST, pilot, data, loop_config(),
                         EARLY, VERY_EARLY, code_offset=CODE_ERROR)
    count = END + 1000
    values = fe.satellite_samples(signal, FRONT_END, 0, count) * AMPLITUDE
    noise = np.random.default_rng(SEED).standard_normal((2, count)) * DITHER
    samples = [(stimulus.quantize(values.real + noise[0]),
                stimulus.quantize(values.imag + noise[1]))]
    samples += [(samples[0][0] * 0, samples[0][1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    start = entry.config.start
    time, _ = scenario.commit(100, 0, 0, model.START, entry.config)
    scenario.wait_commit(time + 450, 0)
    if time + 500 > start:
        raise AssertionError("the commit overruns the start")

    # Epochs from 300 ms after the start, each read after its collection
    first = start + int(SETTLED * sc.SAMPLE_RATE)
    words = 3 + 5 * model.CHANNELS * num_bands
    time = scenario.arm_epoch(time + 460, first, EPOCH_PERIOD, EPOCHS)
    for index in range(EPOCHS):
        epoch = first + index * EPOCH_PERIOD
        time = scenario.read_epoch(epoch + 150, epoch, level=words)
    scenario.stop_epochs(time + 10)
    scenario.end(END)

    # Pull-in at every boundary and the latched records against the signal
    channel = scenario.channel(0, 0)
    assignment = time_model.Assignment(0, 0, entry.config)
    for dump in channel.dumps[9::25]:
        code, _ = time_model.float_phases(assignment, channel.dumps, dump.time)
        print(f"{(dump.time - start) / sc.SAMPLE_RATE * 1e3:6.1f} ms  code error "
              f"{code - float(entry.code(dump.time)):+.4f} chip")
    worst = 0.0
    for epoch in scenario.epochs:
        record = scenario.block.latch_records(epoch)[0]
        code, _ = obs.latched(record, entry.config.pilot.length)
        worst = max(worst, abs(code - float(entry.code(epoch))))
    print(f"{len(scenario.epochs)} epochs from {SETTLED * 1e3:.0f} ms: worst code error "
          f"{worst:.5f} chip (limit {LIMIT})")
    if worst > LIMIT:
        raise AssertionError(f"code error {worst:.5f} chip from {SETTLED * 1e3:.0f} ms on")
    return scenario
