# ==============================================================================
# front_end.py : band-limited noiseless signals and their delayed truth
# ==============================================================================

from dataclasses import dataclass

import numpy as np

from dv.model import signal as stimulus

SAMPLE_RATE = stimulus.SAMPLE_RATE
CHUNK = 1 << 16


# ------------------------------------------------------------------------------
# Filter
# ------------------------------------------------------------------------------
# The front end is a linear-phase low-pass filter applied to the continuous
# signal before sampling: a Hann-windowed sinc of one-sided cutoff CUTOFF,
# SPAN samples long and symmetric about its centre, with unit gain at DC. Its
# group delay is SPAN / 2 samples at every frequency, so the code and carrier
# of the sampled signal are those of the signal model SPAN / 2 samples earlier.

@dataclass(frozen=True)
class Filter:
    cutoff: float
    span: int
    points: int = 1024

    @property
    def delay(self):
        return self.span / 2.0

    def impulse(self, time):
        """Impulse response at times in samples from the start of the response."""
        offset = np.asarray(time, dtype=np.float64) - self.delay
        band = 2.0 * self.cutoff / SAMPLE_RATE
        window = 0.5 + 0.5 * np.cos(2.0 * np.pi * offset / self.span)
        inside = np.abs(offset) <= self.delay
        return np.where(inside, band * np.sinc(band * offset) * window, 0.0)

    def step_table(self, doppler):
        """Step response of the filter shifted by the Doppler, on a grid of 1/points sample.

        The carrier turns by the Doppler across the response, so each satellite
        sees the response times exp(-j 2 pi doppler u) and its own step response.
        """
        time = np.arange(self.span * self.points + 1) / self.points
        response = self.impulse(time) * np.exp(-2j * np.pi * doppler * time / SAMPLE_RATE)
        gain = self.impulse(time).sum() / self.points
        area = np.concatenate(([0.0], np.cumsum((response[1:] + response[:-1]) / 2.0)))
        return area / self.points / gain


def interpolate(table, points, time):
    """Table value at times in samples, zero before the table and its last value after."""
    position = np.clip(np.asarray(time) * points, 0.0, len(table) - 1.0)
    index = np.minimum(position.astype(np.int64), len(table) - 2)
    weight = position - index
    return table[index] * (1.0 - weight) + table[index + 1] * weight


# ------------------------------------------------------------------------------
# Samples
# ------------------------------------------------------------------------------

def chip_values(satellite, chip):
    """Complex amplitude of every component summed, for absolute chip indices."""
    value = np.zeros(np.shape(chip), dtype=np.complex128)
    for part in satellite.components:
        if tuple(part.weights) != (1.0, 0.0, 0.0):
            raise ValueError("the band-limited model takes BPSK components only")
        length = len(part.chips)
        sign = 1.0 - 2.0 * part.chips[chip % length].astype(np.float64)
        if part.secondary is not None and len(part.secondary):
            bits = part.secondary[(chip // length) % len(part.secondary)]
            sign = sign * (1.0 - 2.0 * bits.astype(np.float64))
        value += part.amplitude * sign
    return value


def satellite_samples(satellite, front_end, first, count):
    """Filtered complex samples of one satellite, amplitude one per component."""
    table = front_end.step_table(satellite.doppler)
    points = front_end.points
    samples = np.empty(count, dtype=np.complex128)
    for offset in range(0, count, CHUNK):
        size = min(CHUNK, count - offset)
        index = np.arange(first + offset, first + offset + size, dtype=np.int64)
        code = stimulus.code_chips(satellite, index)
        doppler = satellite.doppler + satellite.doppler_rate * index / SAMPLE_RATE
        period = SAMPLE_RATE / (satellite.chip_rate * (1.0 + doppler / satellite.carrier))
        whole = np.floor(code).astype(np.int64)
        fraction = code - whole

        # Chips that began within the response and the one before them
        reach = int(np.ceil(front_end.span / np.min(period))) + 1
        block = np.zeros(size, dtype=np.complex128)
        for back in range(reach + 1):
            since = (fraction + back) * period
            shape = (interpolate(table, points, since)
                     - interpolate(table, points, since - period))
            block += chip_values(satellite, whole - back) * shape

        carrier = stimulus.carrier_cycles(satellite, index)
        samples[offset:offset + size] = block * np.exp(2j * np.pi * (carrier - np.floor(carrier)))
    return samples


def codes(satellites, front_end, count, amplitude):
    """4-bit I and Q codes of the sum of the satellites, amplitude in levels."""
    total = np.zeros(count, dtype=np.complex128)
    for satellite in satellites:
        total += satellite_samples(satellite, front_end, 0, count)
    total *= amplitude
    return stimulus.quantize(total.real), stimulus.quantize(total.imag)


# ------------------------------------------------------------------------------
# Truth
# ------------------------------------------------------------------------------

def code_truth(satellite, front_end, sample):
    return stimulus.code_chips(satellite, np.asarray(sample, dtype=np.float64)
                               - front_end.delay)


def carrier_truth(satellite, front_end, sample):
    """Carrier phase of the pilot, the component a channel tracks with a pure PLL."""
    pilot_angle = np.angle(satellite.components[-1].amplitude) / (2.0 * np.pi)
    return stimulus.carrier_cycles(satellite, np.asarray(sample, dtype=np.float64)
                                   - front_end.delay) + pilot_angle
