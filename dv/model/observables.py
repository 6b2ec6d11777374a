# ==============================================================================
# observables.py : latched epochs against the floating-point channel model
# ==============================================================================

import argparse
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import chan_model as model
from dv.model import float_channel as floating
from dv.model import front_end as fe
from dv.model import scenario as sc
from dv.model import signal as stimulus

FLOAT_FILE = "epochs_float.txt"
SCALE = 2.0 ** 32
MASK64 = (1 << 64) - 1

# Tolerances of the requirements, in chips and cycles
CODE_TOLERANCE = 1.0 / 1024
CARRIER_TOLERANCE = 1.0 / 256


# ------------------------------------------------------------------------------
# Signals
# ------------------------------------------------------------------------------

def secondary_bits(length, seed):
    return np.random.default_rng(seed).integers(0, 2, length).astype(np.uint8)


def satellite(pilot, data, pilot_secondary, data_secondary, carrier, chip_rate, doppler,
              doppler_rate, code_phase, carrier_phase):
    """Data on the in-phase and pilot on the quadrature carrier, BPSK, one level each."""
    components = [stimulus.Component(chips=data.chips, secondary=data_secondary,
                                      amplitude=1.0 + 0.0j),
                  stimulus.Component(chips=pilot.chips, secondary=pilot_secondary,
                                     amplitude=0.0 + 1.0j)]
    return stimulus.Satellite(components=components, carrier=carrier, chip_rate=chip_rate,
                              doppler=doppler, doppler_rate=doppler_rate,
                              carrier_phase=carrier_phase, code_phase=code_phase)


# ------------------------------------------------------------------------------
# Channels
# ------------------------------------------------------------------------------

@dataclass
class Observed:
    """A channel, the signal it tracks and the origin of its phases in the signal."""
    band: int
    channel: int
    satellite: object
    front_end: fe.Filter
    config: model.ChannelConfig
    code_origin: float
    carrier_origin: float
    pilot: object = None
    data: object = None
    updates: list = field(default_factory=list)

    def code(self, sample):
        """True code phase in chips since the start."""
        return fe.code_truth(self.satellite, self.front_end, sample) - self.code_origin

    def carrier(self, sample):
        """True carrier phase in the cycles of the channel's NCO."""
        return fe.carrier_truth(self.satellite, self.front_end, sample) - self.carrier_origin


def generator(code, bits, periods):
    word = sum(int(bit) << index for index, bit in enumerate(bits))
    return model.gold_generator(code, len(bits), periods % len(bits), word)


def observed(band, channel, signal, front_end, earliest, pilot, data, loop, early,
             very_early, code_offset=0.0, phase_error=0.0, frequency_error=0.0):
    """A channel started at the first sample from earliest at which the replica,
    code_offset chips from the delayed pilot code, lies in chip 0."""
    length = pilot.length
    per_sample = signal.chip_rate / sc.SAMPLE_RATE
    start = earliest
    while True:
        phase = float(fe.code_truth(signal, front_end, start)) + code_offset
        fraction = phase % length
        if fraction < per_sample:
            break
        start += max(1, int((length - fraction) / per_sample) - 1)
    periods = int(phase // length)
    carrier = float(fe.carrier_truth(signal, front_end, start))
    rate = float(fe.carrier_truth(signal, front_end, start + 1)) - carrier
    config = model.ChannelConfig(
        pilot=generator(pilot, signal.components[-1].secondary, periods),
        data=generator(data, signal.components[0].secondary, periods),
        pilot_weights=(1, 0, 0), data_weights=(1, 0, 0),
        early=early, very_early=very_early, epochs=1,
        base_rate=int(round(per_sample * SCALE)),
        aid_scale=int(round(signal.chip_rate / signal.carrier * 2 ** 28)),
        init_carrier=sc.doppler_word(rate * sc.SAMPLE_RATE + frequency_error),
        init_phase=sc.phase_word(carrier + phase_error),
        init_code_frac=int(fraction * SCALE) & model.MASK32,
        start=start, loop=loop)
    return Observed(band, channel, signal, front_end, config,
                    code_origin=float(periods * length),
                    carrier_origin=float(np.floor(carrier + phase_error)), pilot=pilot,
                    data=data)


# ------------------------------------------------------------------------------
# Loop coefficients
# ------------------------------------------------------------------------------
# A loop is designed as coefficients C0 for a scale of 0 and programmed as
# round(C0 / 2^s) with the smallest scale s that keeps every coefficient of
# the loop within 32 bits.

def scaled(designed):
    """Scale and coefficients of one loop from its coefficients C0."""
    for scale in range(16):
        values = {name: int(round(value / 2 ** scale)) for name, value in designed.items()}
        if all(-(1 << 31) <= value < (1 << 31) for value in values.values()):
            return scale, values
    raise ValueError(f"no scale holds {designed}")


def dll_design(bandwidth, integration, slope):
    """Second-order DLL, slope G per chip of the normalized early-minus-late output."""
    omega = bandwidth / 0.53
    unit = 2.0 ** 56 / sc.SAMPLE_RATE / slope
    return dict(dll1=1.414 * omega * unit, dll2=omega * omega * integration * unit)


# ------------------------------------------------------------------------------
# Errors of the latched records
# ------------------------------------------------------------------------------

def latched(record, length):
    """Code phase in chips since the start and carrier phase in cycles of R1 to R4."""
    _, word1, fraction, cycles, phase = record
    code = (word1 >> 16) * length + (word1 & 0x3FFF) + fraction / SCALE
    return code, model.signed32(cycles) + phase / SCALE


def float_channels(scenario, plan):
    """The floating-point model of every observed channel, on its band's samples,
    configured from the staging words of its start and its updates."""
    channels = {}
    samples = {}
    for entry in plan:
        setup = floating.decode(entry.config.words())
        for code, signal_code in ((setup.pilot, entry.pilot), (setup.data, entry.data)):
            if signal_code is not None and not np.array_equal(code.chips, signal_code.chips):
                raise AssertionError(f"band {entry.band} channel {entry.channel}: staged code "
                                     f"differs from the signal's")
        if entry.band not in samples:
            samples[entry.band] = floating.band_samples(*scenario.levels[entry.band])
        channel = floating.FloatChannel(setup, samples[entry.band])
        for after, config in entry.updates:
            channel.update_at(after, floating.decode(config.words()))
        channels[entry.band, entry.channel] = channel
    return channels


def epoch_lines(scenario, plan, segment=0):
    """Float-file lines of the floating-point model, and per channel the errors of
    the bit-true latches against it and of both against the signal truth."""
    lines = []
    errors = {}
    block = scenario.block
    channels = float_channels(scenario, plan)
    for number, epoch in enumerate(scenario.epochs, 1):
        records = block.latch_records(epoch)
        for entry in plan:
            channel = channels[entry.band, entry.channel]
            if epoch < channel.setup.start:
                continue
            length = channel.setup.reference.length
            code, carrier = channel.phases(epoch)
            lines.append(f"{segment} {number} {entry.band} {entry.channel} {length} "
                         f"{int(round(code * SCALE)) & MASK64:016x} "
                         f"{int(round(carrier * SCALE)) & MASK64:016x}")
            record = records[entry.band * model.CHANNELS + entry.channel]
            if (record[0] >> 4) & 0x3 != model.RUN:
                raise AssertionError(f"epoch {number}: band {entry.band} channel "
                                     f"{entry.channel} not in RUN")
            latched_code, latched_carrier = latched(record, length)
            true_code = float(entry.code(epoch))
            true_carrier = float(entry.carrier(epoch))
            errors.setdefault((entry.band, entry.channel), []).append(
                (epoch, latched_code - code, latched_carrier - carrier, code - true_code,
                 carrier - true_carrier, latched_code - true_code,
                 latched_carrier - true_carrier))
    return lines, errors


def report(plan, errors):
    """Worst errors per channel: the bit-true latches, which the testbench
    compares word for word with the design's, against the floating-point model,
    and both against the signal truth."""
    failing = 0
    print("Bit-true latches against the floating-point model (the test), and the "
          "floating-point model and the bit-true latches against the signal truth")
    print("band chan  Doppler Hz  rate Hz/s  records | model code  model carrier | "
          "float-truth code  carrier | latch-truth code  carrier")
    worst = np.zeros(6)
    for entry in plan:
        rows = np.array([row[1:] for row in errors.get((entry.band, entry.channel), [])])
        if not len(rows):
            continue
        peaks = np.max(np.abs(rows), axis=0)
        worst = np.maximum(worst, peaks)
        first = errors[entry.band, entry.channel][0][0]
        doppler = entry.satellite.doppler + entry.satellite.doppler_rate * first / sc.SAMPLE_RATE
        flag = ""
        if peaks[0] > CODE_TOLERANCE or peaks[1] > CARRIER_TOLERANCE:
            flag = "  over the limit"
            failing += 1
        print(f"{entry.band:4d} {entry.channel:4d} {doppler:11.1f} "
              f"{entry.satellite.doppler_rate:10.1f} {len(rows):8d} | {peaks[0]:10.6f} "
              f"{peaks[1]:14.6f} | {peaks[2]:16.6f} {peaks[3]:8.6f} | {peaks[4]:16.6f} "
              f"{peaks[5]:8.6f}{flag}")
    print(f"worst                                    | {worst[0]:10.6f} {worst[1]:14.6f} | "
          f"{worst[2]:16.6f} {worst[3]:8.6f} | {worst[4]:16.6f} {worst[5]:8.6f}")
    print(f"limits {CODE_TOLERANCE:.6f} chip and {CARRIER_TOLERANCE:.6f} cycle against the "
          f"floating-point model, {failing} channels over them")
    return failing


# ------------------------------------------------------------------------------
# Entry point
# ------------------------------------------------------------------------------

def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Write the input files of an observables test and the float model's phases.")
    parser.add_argument("case", help="case file under dv/tests/cases")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--bands", type=int, default=1)
    args = parser.parse_args(argv)

    case = sc.load_case(args.case)
    scenario = case.build(args.bands)
    scenario.write_files(args.folder)
    lines, errors = epoch_lines(scenario, scenario.observed)
    if not lines:
        raise AssertionError("no running channel at any epoch")
    (Path(args.folder) / FLOAT_FILE).write_text("\n".join(lines) + "\n")
    report(scenario.observed, errors)
    print(f"{args.case}: {len(scenario.expected_dumps())} dumps, {len(scenario.commands)} "
          f"commands, {scenario.segments[-1].first + scenario.finished} samples")
    return 0


if __name__ == "__main__":
    sys.exit(main())
