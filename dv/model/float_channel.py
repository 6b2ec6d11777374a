# ==============================================================================
# float_channel.py : floating-point tracking channel and loops
# ==============================================================================

import math
from dataclasses import dataclass, replace

import numpy as np

SCALE = 2.0 ** 32
MASK32 = (1 << 32) - 1
STAGING_WORDS = 40

# Pilot taps in 1/16 chip from the prompt, by dump order, then the data prompt
PILOT_TAPS = ("VE", "E", "P", "L", "VL")

# Fields that an update commit changes
RUNNING_FIELDS = ("pilot_weights", "data_weights", "early", "very_early", "epochs", "ref_data",
                  "aid_scale", "carrier_open", "code_open", "costas", "jump_count", "dll_scale",
                  "pll_scale", "fll_scale", "pll", "fll", "dll")


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def field(word, low, width):
    return (word >> low) & ((1 << width) - 1)


# ------------------------------------------------------------------------------
# Codes
# ------------------------------------------------------------------------------

def gold_chips(stages, length, taps1, taps2, init1, init2):
    """Chip bits of a truncated Gold code. Stage k sits in bit stages - k of a
    register word, as the INIT field lays it out, so stage n is bit 0."""
    def feedback_mask(taps):
        return sum(1 << (stages - k) for k in range(1, stages + 1) if (taps >> (k - 1)) & 1)

    masks = (feedback_mask(taps1), feedback_mask(taps2))
    states = [init1, init2]
    chips = np.zeros(length, dtype=np.uint8)
    for index in range(length):
        chips[index] = (states[0] ^ states[1]) & 1
        for number in range(2):
            bit = bin(states[number] & masks[number]).count("1") & 1
            states[number] = (states[number] >> 1) | (bit << (stages - 1))
    return chips


@dataclass
class Code:
    chips: np.ndarray
    secondary: np.ndarray
    start: int

    @property
    def length(self):
        return len(self.chips)

    def values(self, index):
        """+1 or -1 for chip bits 0 or 1 at absolute chip indices, 0 before the start."""
        length = self.length
        position = np.mod(index, length)
        bits = self.chips[position].astype(np.int64)
        if len(self.secondary):
            period = (self.start + np.floor_divide(index, length)) % len(self.secondary)
            bits = bits ^ self.secondary[period]
        return np.where(index < 0, 0, 1 - 2 * bits)


def code_from_words(code, taps, init, sec, sec_words):
    if field(code, 24, 1):
        raise ValueError("memory codes are outside the floating-point model")
    stages = field(code, 16, 4)
    chips = gold_chips(stages, field(code, 0, 14), field(taps, 0, 14), field(taps, 16, 14),
                       field(init, 0, 14), field(init, 16, 14))
    sec_length = field(sec, 0, 7)
    packed = sum(word << (32 * index) for index, word in enumerate(sec_words))
    secondary = np.array([(packed >> bit) & 1 for bit in range(sec_length)], dtype=np.int64)
    return Code(chips, secondary, field(sec, 8, 7))


# ------------------------------------------------------------------------------
# Staging words
# ------------------------------------------------------------------------------

@dataclass
class Setup:
    pilot: Code
    data: Code
    pilot_weights: tuple
    data_weights: tuple
    early: int
    very_early: int
    epochs: int
    ref_data: bool
    base_rate: int
    aid_scale: int
    init_carrier: int
    init_phase: int
    init_code_frac: int
    start: int
    carrier_open: bool
    code_open: bool
    costas: bool
    jump_count: int
    dll_scale: int
    pll_scale: int
    fll_scale: int
    pll: tuple
    fll: tuple
    dll: tuple

    @property
    def reference(self):
        return self.data if self.ref_data else self.pilot


def weights(word, low):
    return tuple(signed(field(word, low + 4 * index, 4), 4) for index in range(3))


def decode(words):
    """A channel configuration from its staging register words, offsets 0x00 to 0x9C."""
    if len(words) != STAGING_WORDS:
        raise ValueError(f"{len(words)} staging words, expected {STAGING_WORDS}")
    w = [word & MASK32 for word in words]
    loop = w[0x70 // 4]
    return Setup(
        pilot=code_from_words(w[0], w[1], w[2], w[4], w[5:9]),
        data=code_from_words(w[9], w[10], w[11], w[13], w[14:18]),
        pilot_weights=weights(w[0x48 // 4], 0), data_weights=weights(w[0x48 // 4], 16),
        early=field(w[0x4C // 4], 0, 5), very_early=field(w[0x4C // 4], 8, 6),
        epochs=field(w[0x50 // 4], 0, 5), ref_data=bool(field(w[0x50 // 4], 8, 1)),
        base_rate=w[0x54 // 4], aid_scale=signed(w[0x58 // 4], 24),
        init_carrier=signed(w[0x5C // 4], 32), init_phase=w[0x60 // 4],
        init_code_frac=w[0x64 // 4], start=w[0x68 // 4] | (w[0x6C // 4] << 32),
        carrier_open=bool(field(loop, 0, 1)), code_open=bool(field(loop, 1, 1)),
        costas=bool(field(loop, 2, 1)), jump_count=field(loop, 16, 8),
        dll_scale=field(loop, 12, 4), pll_scale=field(loop, 24, 4), fll_scale=field(loop, 28, 4),
        pll=tuple(signed(w[index], 32) for index in (0x74 // 4, 0x78 // 4, 0x7C // 4)),
        fll=tuple(signed(w[index], 32) for index in (0x80 // 4, 0x84 // 4)),
        dll=tuple(signed(w[index], 32) for index in (0x88 // 4, 0x8C // 4)))


# ------------------------------------------------------------------------------
# Channel
# ------------------------------------------------------------------------------
# Phases are kept in chips and cycles since the start sample. The loop states
# keep the register units of the datapath (2^-16 of an NCO word, errors in
# 2^-24 cycle and 2^-16), so the programmed coefficients apply unchanged, but
# nothing is rounded, truncated or saturated.

def band_samples(in_phase, quadrature):
    """Complex samples of a band, shared by its channels."""
    return np.asarray(in_phase, dtype=np.float64) + 1j * np.asarray(quadrature, dtype=np.float64)


@dataclass
class Integration:
    first: int
    boundary: int
    code: float
    carrier: float
    rate: float
    frequency: float


class FloatChannel:

    def __init__(self, setup, samples):
        self.check(setup)
        self.setup = setup
        self.updates = []
        self.samples = samples
        low = setup.base_rate - (setup.base_rate >> 7)
        high = setup.base_rate + (setup.base_rate >> 7)
        self.rate_limits = (low / SCALE, high / SCALE)

        # Start sample
        self.integrations = []
        self.code = setup.init_code_frac / SCALE
        self.carrier = setup.init_phase / SCALE
        self.time = setup.start
        self.frequency = setup.init_carrier / SCALE
        self.rate = self.code_rate(setup.init_carrier, 0.0)
        self.pending_carrier = float(setup.init_carrier)
        self.pending_code = 0.0
        self.carrier_state = setup.init_carrier * 2.0 ** 16
        self.carrier_rate_state = 0.0
        self.code_state = 0.0
        self.previous_angle = None
        self.epochs_done = 0
        self.dumps = []

    @staticmethod
    def check(setup):
        if setup.jump_count:
            raise ValueError("bump-jump slews are outside the floating-point model")
        if setup.carrier_open or setup.code_open:
            raise ValueError("open loops are outside the floating-point model")
        if setup.epochs == 0:
            raise ValueError("K of zero")

    def update_at(self, after, setup):
        """An update commit, applied at the first boundary after the given sample."""
        self.check(setup)
        self.updates.append((after, setup))
        self.updates.sort(key=lambda entry: entry[0])

    def code_rate(self, carrier_word, code_word):
        aid = carrier_word * self.setup.aid_scale / 2.0 ** 28
        rate = (self.setup.base_rate + code_word + aid) / SCALE
        return min(max(rate, self.rate_limits[0]), self.rate_limits[1])

    # Correlation
    def replica(self, code, weights, position):
        index = np.floor(position)
        fraction = position - index
        w0, w1, w6 = weights
        value = np.full(position.shape, float(w0))
        if w1:
            value += w1 * np.where(fraction < 0.5, 1.0, -1.0)
        if w6:
            value += w6 * np.where(np.floor(12.0 * fraction) % 2 == 0, 1.0, -1.0)
        return (code.values(index.astype(np.int64)) * value).astype(np.float64)

    def integrate(self, first, boundary):
        setup = self.setup
        steps = np.arange(boundary - first, dtype=np.float64)
        carrier = (self.carrier - math.floor(self.carrier)) + self.frequency * steps
        wiped = self.samples[first:boundary] * np.exp(-2j * np.pi * carrier)

        # Sums rather than dot products, which a threaded BLAS makes slow on a busy machine
        def correlate(replica):
            return complex(np.sum(wiped * replica))

        prompt = self.code + self.rate * steps
        offsets = (-setup.very_early, -setup.early, 0, setup.early, setup.very_early)
        taps = {name: correlate(self.replica(setup.pilot, setup.pilot_weights,
                                             prompt + offset / 16.0))
                for name, offset in zip(PILOT_TAPS, offsets)}
        taps["DP"] = correlate(self.replica(setup.data, setup.data_weights, prompt))
        return taps

    # Loops
    def update(self, taps):
        setup = self.setup
        prompt = taps["DP"] if setup.costas else taps["P"]
        if setup.costas:
            angle = math.atan(prompt.imag / prompt.real) if prompt.real else \
                math.copysign(math.pi / 2, prompt.imag)
            half_range = 0.25
        else:
            angle = math.atan2(prompt.imag, prompt.real)
            half_range = 0.5
        phase = angle / (2 * math.pi)
        if self.previous_angle is None:
            frequency = 0.0
        else:
            frequency = (phase - self.previous_angle + half_range) % (2 * half_range) - half_range
        self.previous_angle = phase
        early, late = abs(taps["E"]), abs(taps["L"])
        code = (early - late) / (early + late) if early + late else 0.0

        # Discriminators in register units
        phase *= 2.0 ** 24
        frequency *= 2.0 ** 24
        code *= 2.0 ** 16

        def term(coefficient, error, scale):
            return coefficient * error / 2.0 ** (24 - scale)

        pll1, pll2, pll3 = setup.pll
        fll1, fll2 = setup.fll
        self.carrier_rate_state += term(pll3, phase, setup.pll_scale) + \
            term(fll2, frequency, setup.fll_scale)
        self.carrier_state += self.carrier_rate_state + term(pll2, phase, setup.pll_scale) + \
            term(fll1, frequency, setup.fll_scale)
        self.pending_carrier = (self.carrier_state + term(pll1, phase, setup.pll_scale)) / 2.0 ** 16

        dll1, dll2 = setup.dll
        self.code_state += term(dll2, code, setup.dll_scale)
        self.pending_code = (self.code_state + term(dll1, code, setup.dll_scale)) / 2.0 ** 16

    # Integrations
    def step(self):
        """Runs one integration from the current boundary to the next and its loop update."""
        setup = self.setup
        length = setup.reference.length
        self.epochs_done += setup.epochs
        target = self.epochs_done * length
        first = self.time
        boundary = first + max(1, math.ceil((target - self.code) / self.rate))
        if boundary > len(self.samples):
            raise ValueError(f"integration from {first} runs past the samples")
        taps = self.integrate(first, boundary)
        self.integrations.append(Integration(first, boundary, self.code, self.carrier,
                                             self.rate, self.frequency))
        self.dumps.append((boundary, taps))

        # Phases at the boundary, then the pending set becomes active
        count = boundary - first
        self.code += self.rate * count
        self.carrier += self.frequency * count
        self.time = boundary
        self.frequency = self.pending_carrier / SCALE
        self.rate = self.code_rate(self.pending_carrier, self.pending_code)

        # An update commit reaches the loop update of its own boundary
        if self.updates and self.updates[0][0] < boundary:
            _, staged = self.updates.pop(0)
            self.setup = replace(setup, **{name: getattr(staged, name) for name in RUNNING_FIELDS})
        self.update(taps)

    def run(self, end):
        while self.time <= end:
            self.step()

    def phases(self, sample):
        """Code phase in chips and carrier phase in cycles since the start, at a sample."""
        if sample < self.setup.start:
            raise ValueError(f"sample {sample} before the start {self.setup.start}")
        self.run(sample)
        for entry in reversed(self.integrations):
            if entry.first <= sample:
                steps = sample - entry.first
                return entry.code + entry.rate * steps, entry.carrier + entry.frequency * steps
        raise AssertionError("no integration holds the sample")
