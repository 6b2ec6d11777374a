# ==============================================================================
# observables_study.py : sources of observable error in the bit-true model
# ==============================================================================

import argparse
import sys
from dataclasses import replace
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import chan_model as model
from dv.model import front_end as fe
from dv.model import noise_scenarios as noisy
from dv.model import observables as obs
from dv.model import scenario as sc
from dv.model import time_model

# ------------------------------------------------------------------------------
# Carrier wipe-off variants
# ------------------------------------------------------------------------------
# The design wipes the carrier off with the 1,024-entry table of amplitude 384.
# The variants below keep the bit-true channel and loops and change only the
# wipe-off: "exact_table" holds exact cosines and sines at the bin centres,
# "ideal" turns each sample by the NCO phase itself. Both scale the samples by
# SAMPLE_SCALE and the table by TABLE_SCALE, which the loops do not see.

DESIGN_INTEGRATE = model.integrate
DESIGN_COS, DESIGN_SIN = model.COS.copy(), model.SIN.copy()
SAMPLE_SCALE = 16
TABLE_SCALE = 1024
CENTRES = 2.0 * np.pi * (np.arange(model.CARRIER_BINS) + 0.5) / model.CARRIER_BINS


def set_wipe_off(kind):
    if kind == "design":
        model.COS, model.SIN = DESIGN_COS, DESIGN_SIN
        model.integrate = DESIGN_INTEGRATE
        return
    model.COS = np.round(TABLE_SCALE * np.cos(CENTRES)).astype(np.int64)
    model.SIN = np.round(TABLE_SCALE * np.sin(CENTRES)).astype(np.int64)
    model.integrate = ideal_integrate if kind == "ideal" else scaled_integrate


def scaled_integrate(config, nco, begin, samples_i, samples_q, latch_times=()):
    return shifted_integrate(config, nco, begin, samples_i, samples_q, latch_times, False)


def ideal_integrate(config, nco, begin, samples_i, samples_q, latch_times=()):
    return shifted_integrate(config, nco, begin, samples_i, samples_q, latch_times, True)


def shifted_integrate(config, nco, begin, samples_i, samples_q, latch_times, turn):
    """The model's integration on a copy of the samples from begin, scaled and,
    with turn, rotated by the NCO phase within its table bin."""
    count = min(len(samples_i) - begin,
                int(1.2 * config.reference().length * config.epochs * model.WORD
                    / max(nco.rate, 1)) + 64)
    values = (samples_i[begin:begin + count].astype(np.float64)
              + 1j * samples_q[begin:begin + count].astype(np.float64)) * SAMPLE_SCALE
    if turn:
        phase = (nco.phase + nco.carrier * np.arange(count, dtype=np.int64)) & model.MASK32
        residual = phase / 2.0 ** 32 * 2.0 * np.pi - CENTRES[phase >> model.CARRIER_SHIFT]
        values = values * np.exp(-1j * residual)
    part_i = np.round(values.real).astype(np.int64)
    part_q = np.round(values.imag).astype(np.int64)
    result = DESIGN_INTEGRATE(config, nco, 0, part_i, part_q,
                              [time - begin for time in latch_times])
    if result is None:
        return None
    return replace(result, begin=begin, end=result.end + begin,
                   latches={time + begin: value for time, value in result.latches.items()})


# ------------------------------------------------------------------------------
# One channel
# ------------------------------------------------------------------------------

CASE = sc.load_case(str(ROOT / "dv" / "tests" / "cases" / "observables_signal.py"))


def wide_code_coefficients(bandwidth, early):
    """A DLL of any bandwidth in the covered range, with its DLL_SCALE."""
    slope = noisy.discriminator_slope((1, 0, 0), early)
    scale, values = obs.scaled(obs.dll_design(bandwidth, CASE.INTEGRATION, slope))
    return dict(dll_scale=scale, **values)


# A single satellite gets Gaussian noise of DITHER levels rms on I and Q, so
# that the quantizer holds no static phase bias. The studies track with a PLL
# narrower than the test's (gain 0.08 per update, poles within 0.972, about
# 40 Hz), so that its jitter stays below the effects measured.
DITHER = 1.0
STUDY_GAIN = 0.08


def run(band=0, channel=7, doppler=None, rate=None, code_doppler=None, wipe="design",
        alone=True, pll_gain=None, dll_bandwidth=None, duration=0.1, settle=0.04,
        code_error=0.0, phase_error=0.0, frequency_error=0.0):
    """Errors against the signal model at every boundary after settle seconds.

    code_doppler, when given, replaces the code Doppler of the carrier by this
    many chips per second and turns carrier aiding off.
    """
    plan = CASE.band_plan(band)
    entry = plan[channel]
    signal = replace(entry.satellite,
                     doppler=entry.satellite.doppler if doppler is None else doppler,
                     doppler_rate=entry.satellite.doppler_rate if rate is None else rate)
    if code_doppler is not None:
        signal = replace(signal, carrier=1e30,
                         chip_rate=CASE.BANDS[band]["chip_rate"] + code_doppler)
    loop = CASE.loop_config(band)
    if pll_gain is not None:
        loop = replace(loop, **CASE.carrier_coefficients(pll_gain))
    if dll_bandwidth is not None:
        loop = replace(loop, **wide_code_coefficients(dll_bandwidth, CASE.EARLY[band]))
    sign = 1.0 if channel % 2 == 0 else -1.0
    observed = obs.observed(
        band, channel, signal, CASE.FRONT_ENDS[band], 2000, entry.pilot, entry.data, loop,
        CASE.EARLY[band], CASE.VERY_EARLY[band],
        code_offset=sign * code_error, phase_error=sign * phase_error,
        frequency_error=sign * frequency_error)

    count = observed.config.start + int(duration * sc.SAMPLE_RATE) + 40000
    if alone:
        values = fe.satellite_samples(signal, CASE.FRONT_ENDS[band], 0, count) * CASE.AMPLITUDE
        noise = np.random.default_rng(channel).standard_normal((2, count)) * DITHER
        samples = [(fe.stimulus.quantize(values.real + noise[0]),
                    fe.stimulus.quantize(values.imag + noise[1]))]
    else:
        satellites = [signal] + [other.satellite for other in plan if other.channel != channel]
        samples = [fe.codes(satellites, CASE.FRONT_ENDS[band], count, CASE.AMPLITUDE)]
    samples = [(samples[0][0] * 0, samples[0][1] * 0)] * band + samples
    set_wipe_off(wipe)
    block = model.Block(band + 1, [(2 * i.astype(np.int64) + 1, 2 * q.astype(np.int64) + 1)
                                   for i, q in samples])
    target = block.channels[band][channel]
    target.config = observed.config
    target.loop_config = observed.config.loop
    target.state = model.ARMED
    target.loop = model.LoopState(cf=observed.config.init_carrier << 16)
    target.loop_carrier = observed.config.init_carrier
    target.advance(count - 35000)
    set_wipe_off("design")

    assignment = time_model.Assignment(band, channel, observed.config)
    first = observed.config.start + settle * sc.SAMPLE_RATE
    rows = []
    for dump in target.dumps:
        if dump.time < first:
            continue
        code, carrier = time_model.float_phases(assignment, target.dumps, dump.time)
        rows.append((code - float(observed.code(dump.time)),
                     carrier - float(observed.carrier(dump.time))))
    return np.array(rows)


def summary(rows):
    code, carrier = rows[:, 0], rows[:, 1]
    return (f"code mean {code.mean():+.5f} max {np.abs(code).max():.5f} chip, "
            f"carrier mean {carrier.mean():+.5f} max {np.abs(carrier).max():.5f} cycle")


# ------------------------------------------------------------------------------
# Studies
# ------------------------------------------------------------------------------

def study_wipe_off(band):
    print(f"band {band}: carrier wipe-off, one satellite with dither, no initial error, "
          f"PLL gain {STUDY_GAIN}, boundaries from 40 to 100 ms")
    for doppler in (0.0, 0.3, 2.0, 20.0, 150.0, 7302.0):
        for wipe in ("design", "exact_table", "ideal"):
            rows = run(band=band, doppler=doppler, rate=0.0, wipe=wipe,
                       pll_gain=STUDY_GAIN)
            print(f"  Doppler {doppler:8.1f} Hz  {wipe:8s} {summary(rows)}")


def study_dead_zone(band):
    """Code Doppler from zero up to and around the rate at which one integration
    sweeps the replica across one sample of the grid."""
    step = CASE.BANDS[band]["chip_rate"] / sc.SAMPLE_RATE / CASE.INTEGRATION
    print(f"band {band}: code Doppler, one satellite with dither, carrier 7.3 kHz unaided, "
          f"ideal wipe-off, PLL gain {STUDY_GAIN}, no initial error, boundaries from "
          f"0.1 to 0.4 s; one grid sample per integration at {step:.2f} chip/s")
    for code_doppler in (0.0, 0.01, 0.1, 1.0, 3.0, 10.0, 0.45 * step, 0.9 * step, step,
                         1.1 * step, 2.5 * step):
        rows = run(band=band, doppler=7302.0, rate=0.0, code_doppler=code_doppler,
                   wipe="ideal", duration=0.4, settle=0.1, pll_gain=STUDY_GAIN)
        print(f"  code Doppler {code_doppler:7.2f} chip/s  {summary(rows)}")


def study_loops(band):
    print(f"band {band}: loops, one satellite with dither, ideal wipe-off, channel 7 signal, "
          f"the test's initial errors, boundaries from 40 to 100 ms")
    errors = dict(code_error=CASE.CODE_ERROR, phase_error=CASE.PHASE_ERROR,
                  frequency_error=CASE.FREQUENCY_ERROR)
    for gain in (0.05, 0.08, 0.2):
        for rate in (0.0, 100.0):
            rows = run(band=band, wipe="ideal", pll_gain=gain, rate=rate, **errors)
            print(f"  PLL gain {gain:4.2f} rate {rate:5.1f} Hz/s  {summary(rows)}")
    for bandwidth in (0.1, CASE.DLL_BANDWIDTHS[band], 2.0, 5.0, 10.0):
        rows = run(band=band, wipe="ideal", dll_bandwidth=bandwidth, pll_gain=0.2, **errors)
        print(f"  DLL {bandwidth:4.1f} Hz   {summary(rows)}")


def study_interference(band):
    print(f"band {band}: the other eleven satellites of the band against dither alone, "
          f"design wipe-off, PLL gain {STUDY_GAIN}, no Doppler rate on the channel, "
          f"no initial error")
    for channel in (0, 3, 7, 11):
        for alone in (True, False):
            rows = run(band=band, channel=channel, alone=alone, rate=0.0,
                       pll_gain=STUDY_GAIN)
            print(f"  channel {channel:2d} {'alone' if alone else 'all  '}  {summary(rows)}")


def study_scenario(band):
    """Every channel of the test with its own Doppler, rate and initial errors."""
    print(f"band {band}: the test's channels and loops, boundaries from 40 to 60 ms, worst "
          f"code (chip) and carrier (cycle) error with the other satellites or dither alone, "
          f"design or ideal wipe-off")
    print("  chan  all design        all ideal         alone design      alone ideal")
    errors = dict(code_error=CASE.CODE_ERROR, phase_error=CASE.PHASE_ERROR,
                  frequency_error=CASE.FREQUENCY_ERROR)
    for channel in range(model.CHANNELS):
        cells = []
        for alone in (False, True):
            for wipe in ("design", "ideal"):
                rows = run(band=band, channel=channel, alone=alone, wipe=wipe, duration=0.06,
                           pll_gain=CASE.PLL_GAIN, **errors)
                cells.append(f"{np.abs(rows[:, 0]).max():.5f} {np.abs(rows[:, 1]).max():.5f}")
        print(f"  {channel:4d}  " + "   ".join(cells))


STUDIES = {"wipe": study_wipe_off, "dead": study_dead_zone, "loops": study_loops,
           "interference": study_interference, "scenario": study_scenario}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run the error studies of the observables.")
    parser.add_argument("studies", nargs="*", default=sorted(STUDIES))
    parser.add_argument("--band", type=int, default=0)
    args = parser.parse_args(argv)
    for name in args.studies:
        STUDIES[name](args.band)
    return 0


if __name__ == "__main__":
    sys.exit(main())
