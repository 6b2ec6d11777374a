# ==============================================================================
# chan_model.py : bit-true model of the channels, loops and registers
# ==============================================================================

from dataclasses import dataclass, field, replace

import numpy as np

from dv.model import secded

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------

CHANNELS = 12
WORD = 1 << 32
MASK32 = WORD - 1

IDLE, ARMED, RUN = 0, 1, 2
UPDATE, START, STOP = 0, 1, 2
APPLIED, INVALID, START_LATE, NOT_READY = 0, 1, 2, 3

START_MARGIN = 16
EPOCH_MARGIN = 128
EPOCH_PERIOD_MIN = 128
INTEG_MIN = 30658
INTEG_MAX = 613832
RATE_LIMIT = 0xE0000000
ACC_LIMIT = (1 << 37) - 1
DUMP_SHIFT = 6

# Loop results are in the pending set within one service round of every
# channel (24 updates of at most 1,000 cycles), a third of that in samples.
LOOP_LATENCY = 8000

# Dump words
DUMP_WORDS = 17
DUMP_NAMES = ("DUMP_STATUS", "VE_I", "VE_Q", "E_I", "E_Q", "P_I", "P_Q",
              "L_I", "L_Q", "VL_I", "VL_Q", "DP_I", "DP_Q", "DUMP_T_LO",
              "DUMP_T_HI", "DUMP_CARRIER", "DUMP_CODE")

# Interrupt causes
IRQ_DUMP_READY = 0
IRQ_LOCK_LOSS = 1
IRQ_COMMIT_DONE = 2
IRQ_COMMIT_ERR = 3
IRQ_START_LATE = 4
IRQ_LOOP_OVERRUN = 5
IRQ_STROBE_FAULT = 6
IRQ_STROBE_SKEW = 7
IRQ_EPOCH_LATE = 8
IRQ_MEAS_READY = 9
IRQ_MEAS_OVERFLOW = 10

# Causes that the model predicts (the summaries follow the loops and the reads)
IRQ_MODELED = 0x7FC

# Address map
ADDR_TM = 0x01000
ADDR_BAND = 0x10000
BAND_STRIDE = 0x4000
BAND_COMMIT = 0x100
BAND_COMMIT_STATUS = 0x104
BAND_CHANNEL = 0x800
BAND_DUMP = 0x1000
CHANNEL_STRIDE = 0x40
DUMP_STRIDE = 0x80

# Code SRAM
ADDR_CODE_CTRL = 0x04000
CODE_CTRL_STRIDE = 0x100
ADDR_CODE_RAM = 0x40000
CODE_RAM_STRIDE = 0x8000
CODE_STATUS = 0x00
CODE_SCRUB = 0x04
CODE_SCRUB_ADDR = 0x08
CODE_ECC_SINGLE = 0x0C
CODE_ECC_SINGLE_ADDR = 0x10
CODE_ECC_DOUBLE = 0x14
CODE_ECC_DOUBLE_ADDR = 0x18
CODE_UNDERRUN = 0x1C
CODE_CLEAR = 0x20
CODE_WORDS = 4096
CODE_WORD_CHIPS = 64
CODE_MEMORY_MAX = 10230
IRQ_ECC_SINGLE = 18
IRQ_ECC_DOUBLE = 19
IRQ_CODE_UNDERRUN = 20

# READY rises in cycle r + 4,097, where r is the first edge with rst_n high
# again. The first tick after reset is sampled at edge r + 2 to r + 4, so
# READY comes 4,093 to 4,095 cycles after it.
CLEAR_SAMPLES = 1366
CLEAR_MARGIN = 4

# ------------------------------------------------------------------------------
# Fixed tables
# ------------------------------------------------------------------------------

CARRIER_BINS = 1024
CARRIER_AMPLITUDE = 384
CARRIER_SHIFT = 32 - 10
COS = np.array([int(np.floor(CARRIER_AMPLITUDE * np.cos(2 * np.pi * (k + 0.5) / CARRIER_BINS)
                             + 0.5)) for k in range(CARRIER_BINS)], dtype=np.int64)
SIN = np.array([int(np.floor(CARRIER_AMPLITUDE * np.sin(2 * np.pi * (k + 0.5) / CARRIER_BINS)
                             + 0.5)) for k in range(CARRIER_BINS)], dtype=np.int64)

ANGLES = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430,
          5215, 2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5)


# ------------------------------------------------------------------------------
# Integer helpers
# ------------------------------------------------------------------------------

def sat(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def signed32(value):
    return wrap(value, 32)


def clamp_rate(base, code_word, aiding):
    low = base - (base >> 7)
    high = base + (base >> 7)
    return max(low, min(high, base + code_word + aiding))


def aiding(carrier_word, scale):
    return (carrier_word * scale + (1 << 27)) >> 28


# ------------------------------------------------------------------------------
# Generators
# ------------------------------------------------------------------------------

def register_bits(taps, init, stages, length):
    """Stage k sits at bit stages-k, so stage n is bit 0 and is the output."""
    mask = 0
    for k in range(1, stages + 1):
        if (taps >> (k - 1)) & 1:
            mask |= 1 << (stages - k)
    state = init
    output = np.empty(length, dtype=np.uint8)
    for index in range(length):
        output[index] = state & 1
        feedback = bin(state & mask).count("1") & 1
        state = (state >> 1) | (feedback << (stages - 1))
    return output


_CHIP_CACHE = {}


@dataclass(frozen=True)
class Generator:
    stages: int = 10
    length: int = 1023
    taps1: int = 0x204
    taps2: int = 0x3A6
    init1: int = 0x3FF
    init2: int = 0x3FF
    memory: int = 0
    base: int = 0
    sec_length: int = 0
    sec_start: int = 0
    sec_bits: int = 0

    # Chips of a memory code as the generator reads them from the code SRAM
    image: object = field(default=None, compare=False, repr=False)

    def chips(self):
        if self.memory:
            if self.image is None:
                raise AssertionError("memory code without a code SRAM image")
            return self.image
        key = (self.stages, self.length, self.taps1, self.taps2, self.init1, self.init2)
        if key not in _CHIP_CACHE:
            _CHIP_CACHE[key] = (register_bits(self.taps1, self.init1, self.stages, self.length)
                                ^ register_bits(self.taps2, self.init2, self.stages, self.length))
        return _CHIP_CACHE[key]

    def secondary(self):
        return np.array([(self.sec_bits >> i) & 1 for i in range(max(self.sec_length, 1))],
                        dtype=np.uint8)

    def words(self):
        bits = self.sec_bits
        return [self.length | (self.stages << 16) | (self.memory << 24),
                self.taps1 | (self.taps2 << 16),
                self.init1 | (self.init2 << 16),
                self.base,
                self.sec_length | (self.sec_start << 8),
                bits & MASK32, (bits >> 32) & MASK32, (bits >> 64) & MASK32,
                (bits >> 96) & 0xF]

    @classmethod
    def from_words(cls, words):
        bits = words[5] | (words[6] << 32) | (words[7] << 64) | ((words[8] & 0xF) << 96)
        return cls(stages=(words[0] >> 16) & 0xF, length=words[0] & 0x3FFF,
                   memory=(words[0] >> 24) & 1,
                   taps1=words[1] & 0x3FFF, taps2=(words[1] >> 16) & 0x3FFF,
                   init1=words[2] & 0x3FFF, init2=(words[2] >> 16) & 0x3FFF,
                   base=words[3] & 0xFFF, sec_length=words[4] & 0x7F,
                   sec_start=(words[4] >> 8) & 0x7F, sec_bits=bits)

    def valid(self):
        n = self.stages
        if self.memory:
            words = -(-self.length // CODE_WORD_CHIPS)
            ok = 1 <= self.length <= CODE_MEMORY_MAX and self.base + words <= CODE_WORDS
        else:
            ok = 10 <= n <= 14 and 1 <= self.length <= 16383
            for taps in (self.taps1, self.taps2):
                ok = ok and (taps >> (n - 1)) == 1
            for init in (self.init1, self.init2):
                ok = ok and (init >> n) == 0
        ok = ok and self.sec_length <= 100
        if self.sec_length:
            ok = ok and self.sec_start < self.sec_length
        return ok


def gold_generator(code, sec_length=0, sec_start=0, sec_bits=0):
    """Generator fields of a code record of dv.model.giove."""
    return Generator(stages=code.stages, length=code.length, taps1=code.taps1,
                     taps2=code.taps2, init1=code.init1, init2=code.init2,
                     sec_length=sec_length, sec_start=sec_start, sec_bits=sec_bits)


def image_chips(words, base, length):
    """Chips 0 to length-1 of a memory code held in a list of 64-bit words."""
    count = -(-length // CODE_WORD_CHIPS)
    packed = np.array(words[base:base + count], dtype=np.uint64)
    bits = (packed[:, None] >> np.arange(CODE_WORD_CHIPS, dtype=np.uint64)) & np.uint64(1)
    return bits.astype(np.uint8).reshape(-1)[:length]


def chip_words(chips):
    """64-bit words that hold chips from bit 0 of the first word, the last word zero-filled."""
    chips = np.asarray(chips, dtype=np.uint8)
    words = []
    for first in range(0, len(chips), CODE_WORD_CHIPS):
        word = 0
        for bit, chip in enumerate(chips[first:first + CODE_WORD_CHIPS].tolist()):
            word |= int(chip) << bit
        words.append(word)
    return words


# ------------------------------------------------------------------------------
# Code SRAM
# ------------------------------------------------------------------------------

class CodeMemory:
    """Stored data and check bits of one band, and the held low half of a word write."""

    def __init__(self):
        self.data = [0] * CODE_WORDS
        self.check = [secded.encode(0)] * CODE_WORDS
        self.low = 0
        self.scrub = 0

    def write(self, word, data):
        self.data[word] = data
        self.check[word] = secded.encode(data)

    def flip(self, word, mask):
        """XOR of the stored 72 bits: data in bits 63:0, check bits in 71:64."""
        self.data[word] ^= mask & ((1 << 64) - 1)
        self.check[word] ^= mask >> 64

    def delivered(self, word):
        """Data as a read delivers it: corrected for a single error, as read for a double."""
        return secded.decode(self.data[word], self.check[word])[0]

    def image(self):
        return [self.delivered(word) for word in range(CODE_WORDS)]


# ------------------------------------------------------------------------------
# Channel configuration
# ------------------------------------------------------------------------------

@dataclass(frozen=True)
class LoopConfig:
    carrier_open: int = 0
    code_open: int = 0
    costas: int = 0
    lock_shift: int = 3
    jump_count: int = 0
    pll_scale: int = 0
    fll_scale: int = 0
    dll_scale: int = 0
    pll1: int = 0
    pll2: int = 0
    pll3: int = 0
    fll1: int = 0
    fll2: int = 0
    dll1: int = 0
    dll2: int = 0
    carrier_lock_on: int = 0
    carrier_lock_off: int = 0
    code_lock_on: int = 0
    code_lock_off: int = 0


@dataclass(frozen=True)
class ChannelConfig:
    pilot: Generator = field(default_factory=Generator)
    data: Generator = field(default_factory=Generator)
    pilot_weights: tuple = (1, 0, 0)
    data_weights: tuple = (1, 0, 0)
    early: int = 8
    very_early: int = 16
    epochs: int = 1
    ref_data: int = 0
    base_rate: int = 0x08888889
    aid_scale: int = 0
    init_carrier: int = 0
    init_phase: int = 0
    init_code_frac: int = 0
    start: int = 0
    loop: LoopConfig = field(default_factory=LoopConfig)

    def reference(self):
        return self.data if self.ref_data else self.pilot

    def words(self):
        """The 40 staging words, offsets 0x00 to 0x9C."""
        def nibbles(weights):
            return sum((w & 0xF) << (4 * i) for i, w in enumerate(weights))
        loop = self.loop
        words = self.pilot.words() + self.data.words()
        words += [nibbles(self.pilot_weights) | (nibbles(self.data_weights) << 16),
                  self.early | (self.very_early << 8),
                  self.epochs | (self.ref_data << 8),
                  self.base_rate,
                  self.aid_scale & 0xFFFFFF,
                  self.init_carrier & MASK32,
                  self.init_phase,
                  self.init_code_frac,
                  self.start & MASK32,
                  self.start >> 32,
                  loop.carrier_open | (loop.code_open << 1) | (loop.costas << 2)
                  | (loop.lock_shift << 8) | (loop.dll_scale << 12) | (loop.jump_count << 16)
                  | (loop.pll_scale << 24) | (loop.fll_scale << 28)]
        words += [value & MASK32 for value in (
            loop.pll1, loop.pll2, loop.pll3, loop.fll1, loop.fll2, loop.dll1, loop.dll2,
            loop.carrier_lock_on, loop.carrier_lock_off, loop.code_lock_on,
            loop.code_lock_off)]
        assert len(words) == 40
        return words

    @classmethod
    def from_words(cls, words):
        def weights(value):
            return tuple(wrap((value >> (4 * i)) & 0xF, 4) for i in range(3))
        loop_word = words[28]
        loop = LoopConfig(
            carrier_open=loop_word & 1, code_open=(loop_word >> 1) & 1,
            costas=(loop_word >> 2) & 1, lock_shift=(loop_word >> 8) & 0xF,
            dll_scale=(loop_word >> 12) & 0xF, jump_count=(loop_word >> 16) & 0xFF,
            pll_scale=(loop_word >> 24) & 0xF, fll_scale=(loop_word >> 28) & 0xF,
            pll1=signed32(words[29]), pll2=signed32(words[30]), pll3=signed32(words[31]),
            fll1=signed32(words[32]), fll2=signed32(words[33]),
            dll1=signed32(words[34]), dll2=signed32(words[35]),
            carrier_lock_on=signed32(words[36]), carrier_lock_off=signed32(words[37]),
            code_lock_on=words[38], code_lock_off=words[39])
        return cls(pilot=Generator.from_words(words[0:9]),
                   data=Generator.from_words(words[9:18]),
                   pilot_weights=weights(words[18]),
                   data_weights=weights(words[18] >> 16),
                   early=words[19] & 0x1F, very_early=(words[19] >> 8) & 0x3F,
                   epochs=words[20] & 0x1F, ref_data=(words[20] >> 8) & 1,
                   base_rate=words[21], aid_scale=wrap(words[22], 24),
                   init_carrier=signed32(words[23]), init_phase=words[24],
                   init_code_frac=words[25], start=words[26] | (words[27] << 32),
                   loop=loop)

    def running_fields(self, other):
        """This configuration with the running fields of other."""
        return replace(self, pilot_weights=other.pilot_weights,
                       data_weights=other.data_weights, early=other.early,
                       very_early=other.very_early, epochs=other.epochs,
                       ref_data=other.ref_data, aid_scale=other.aid_scale,
                       loop=other.loop)

    def failed_checks(self, channel, mode):
        checks = 0
        if not self.pilot.valid():
            checks |= 1 << 0
        if not self.data.valid():
            checks |= 1 << 1
        if not (1 <= self.early <= 16 and self.early <= self.very_early <= 32):
            checks |= 1 << 2
        if not 1 <= self.epochs <= 20:
            checks |= 1 << 3
        if not 0 < self.base_rate < RATE_LIMIT:
            checks |= 1 << 4
        chips = self.epochs * self.reference().length * WORD
        if not INTEG_MIN * self.base_rate <= chips <= INTEG_MAX * self.base_rate:
            checks |= 1 << 5
        if not (channel < CHANNELS and mode != 3):
            checks |= 1 << 6
        return checks


# ------------------------------------------------------------------------------
# Loop arithmetic
# ------------------------------------------------------------------------------

def cordic(x0, y0, four_quadrant=True):
    """Angle in 2^-24 cycle (signed 24-bit) and magnitude with the CORDIC gain."""
    if x0 < 0:
        x, y = -x0, -y0
        z = (1 << 23) if four_quadrant else 0
    else:
        x, y, z = x0, y0, 0
    for i in range(20):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ANGLES[i]
    return wrap(z, 24), x


def divide(numerator, denominator):
    if denominator == 0:
        return 0
    quotient = min((abs(numerator) << 16) // denominator, (1 << 16) - 1)
    return -quotient if numerator < 0 else quotient


def term(coefficient, error, scale=0):
    """T(C, e) = (C * e) >>> (24 - s), s the scale of the coefficient's loop."""
    return (coefficient * error) >> (24 - scale)


@dataclass
class LoopState:
    cf: int = 0
    cr: int = 0
    df: int = 0
    previous: int = None
    carrier_metric: int = 0
    code_metric: int = 0
    carrier_lock: int = 0
    code_lock: int = 0
    ve_count: int = 0
    vl_count: int = 0
    jumps: int = 0
    updates: int = 0


def loop_update(state, loop, dump):
    """One update. Returns (carrier word or None, code word or None, slew or None, loss)."""
    values = [signed32(word) for word in dump]
    if loop.costas:
        prompt_i, prompt_q = values[11], values[12]
    else:
        prompt_i, prompt_q = values[5], values[6]
    four = not loop.costas

    # Discriminators
    phase, prompt_mag = cordic(prompt_i, prompt_q, four)
    if state.previous is None:
        frequency = 0
    else:
        frequency = wrap(phase - state.previous, 24 if four else 23)
    state.previous = phase
    early_mag = cordic(values[3], values[4])[1]
    late_mag = cordic(values[7], values[8])[1]
    code_error = divide(early_mag - late_mag, early_mag + late_mag)

    # Carrier filter
    carrier_word = None
    if loop.carrier_open:
        state.cf = values[15] << 16
        state.cr = 0
    else:
        pll, fll = loop.pll_scale, loop.fll_scale
        state.cr = sat(state.cr + term(loop.pll3, phase, pll) + term(loop.fll2, frequency, fll),
                       48)
        state.cf = sat(state.cf + state.cr + term(loop.pll2, phase, pll)
                       + term(loop.fll1, frequency, fll), 48)
        carrier_word = sat((state.cf + term(loop.pll1, phase, pll)) >> 16, 32)

    # Code filter
    code_word = None
    if loop.code_open:
        state.df = values[16] << 16
    else:
        state.df = sat(state.df + term(loop.dll2, code_error, loop.dll_scale), 48)
        code_word = sat((state.df + term(loop.dll1, code_error, loop.dll_scale) + (1 << 15)) >> 16, 32)

    # Lock detectors
    power_i, power_q = prompt_i * prompt_i, prompt_q * prompt_q
    carrier_x = divide(power_i - power_q, power_i + power_q)
    state.carrier_metric += (carrier_x - state.carrier_metric) >> loop.lock_shift
    code_x = prompt_mag >> 4
    state.code_metric += (code_x - state.code_metric) >> loop.lock_shift
    loss = False
    if state.carrier_lock:
        if state.carrier_metric < loop.carrier_lock_off:
            state.carrier_lock, loss = 0, True
    elif state.carrier_metric >= loop.carrier_lock_on:
        state.carrier_lock = 1
    if state.code_lock:
        if state.code_metric < loop.code_lock_off:
            state.code_lock, loss = 0, True
    elif state.code_metric >= loop.code_lock_on:
        state.code_lock = 1

    # Bump-jump
    slew = None
    slewing = (dump[0] >> 27) & 1
    if loop.jump_count and not slewing:
        pilot_mag = cordic(values[5], values[6])[1]
        very_early_mag = cordic(values[1], values[2])[1]
        very_late_mag = cordic(values[9], values[10])[1]

        def count(counter, magnitude):
            if magnitude > pilot_mag:
                return counter + 1
            return max(counter - 1, 0)
        state.ve_count = count(state.ve_count, very_early_mag)
        state.vl_count = count(state.vl_count, very_late_mag)
        if loop.jump_count in (state.ve_count, state.vl_count):
            slew = -128 if state.ve_count >= state.vl_count else 128
            state.ve_count = state.vl_count = 0
            state.jumps += 1

    state.updates += 1
    return carrier_word, code_word, slew, loss


# ------------------------------------------------------------------------------
# One integration
# ------------------------------------------------------------------------------

def slew_steps(remainder, rate, count):
    """Slew step of each of the next count samples and the remainder left."""
    steps = np.zeros(count, dtype=np.int64)
    if remainder > 0:
        size = min(1 << 29, WORD - 1 - rate)
    elif remainder < 0:
        size = min(1 << 29, rate)
    else:
        return steps, 0
    magnitude = abs(remainder)
    if size == 0:
        return steps, remainder
    full = min(magnitude // size, count)
    steps[:full] = size
    left = magnitude - full * size
    if full < count and left:
        steps[full] = left
        left = 0
    sign = 1 if remainder > 0 else -1
    return sign * steps, sign * left


def replica(generator, weights, chip_index, fraction):
    """Tap replica for chip indices and fractions of a tap (zero before chip 0)."""
    length = generator.length
    valid = chip_index >= 0
    index = np.where(valid, chip_index, 0)
    chips = generator.chips()[index % length]
    if generator.sec_length:
        bits = generator.secondary()
        chips = chips ^ bits[(generator.sec_start + index // length) % generator.sec_length]
    boc11 = np.where(fraction < (1 << 31), 1, -1)
    boc61 = np.where(((12 * fraction) >> 32) & 1, -1, 1)
    w0, w1, w6 = weights
    shape = w0 + w1 * boc11 + w6 * boc61
    return np.where(valid, (1 - 2 * chips.astype(np.int64)) * shape, 0)


def accumulate(products):
    """sat_38 accumulation of one tap, and whether it saturated."""
    total = np.cumsum(products)
    if total.size == 0:
        return 0, False
    if -ACC_LIMIT - 1 <= total.min() and total.max() <= ACC_LIMIT:
        return int(total[-1]), False
    value, saturated = 0, False
    for product in products.tolist():
        value += product
        if value > ACC_LIMIT or value < -ACC_LIMIT - 1:
            value = max(-ACC_LIMIT - 1, min(ACC_LIMIT, value))
            saturated = True
    return value, saturated


@dataclass
class Nco:
    chip: int = 0
    fraction: int = 0
    phase: int = 0
    cycles: int = 0
    carrier: int = 0
    rate: int = 0
    slew: int = 0


@dataclass
class Integration:
    begin: int
    end: int
    nco_end: Nco
    accumulators: list
    saturated: bool
    latches: dict


def integrate(config, nco, begin, samples_i, samples_q, latch_times=()):
    """Accumulate from sample begin to the K-th reference epoch. None past the stimulus."""
    reference = config.reference()
    length = reference.length
    target = (nco.chip // length + config.epochs) * length
    need = (target - nco.chip) * WORD - nco.fraction

    # Code NCO increments
    count = int(-(-(need + abs(nco.slew)) // nco.rate)) + 2
    steps, _ = slew_steps(nco.slew, nco.rate, count)
    increments = nco.rate + steps
    reached = np.cumsum(increments)
    samples = int(np.searchsorted(reached, need)) + 1
    if begin + samples > len(samples_i):
        return None

    offsets = np.concatenate(([0], reached[:samples - 1]))
    code = nco.fraction + offsets
    chip = nco.chip + (code >> 32)
    fraction = code & MASK32
    steps_used = steps[:samples]
    carrier = nco.phase + nco.carrier * np.arange(samples, dtype=np.int64)
    phase = carrier & MASK32
    cycles = nco.cycles + (carrier >> 32)

    # Carrier wipe-off
    table = phase >> CARRIER_SHIFT
    sample_i = samples_i[begin:begin + samples].astype(np.int64)
    sample_q = samples_q[begin:begin + samples].astype(np.int64)
    wiped_i = sample_i * COS[table] + sample_q * SIN[table]
    wiped_q = sample_q * COS[table] - sample_i * SIN[table]

    # Taps
    taps = []
    for offset in (-config.very_early, -config.early, 0, config.early, config.very_early):
        shifted = fraction + offset * (1 << 28)
        taps.append(replica(config.pilot, config.pilot_weights,
                            chip + (shifted >> 32), shifted & MASK32))
    taps.append(replica(config.data, config.data_weights, chip, fraction))
    accumulators, saturated = [], False
    for tap in taps:
        for wiped in (wiped_i, wiped_q):
            value, flag = accumulate(wiped * tap)
            accumulators.append(value)
            saturated |= flag

    # End state and latches
    end_code = nco.fraction + int(reached[samples - 1])
    end_carrier = nco.phase + nco.carrier * samples
    nco_end = replace(nco, chip=nco.chip + (end_code >> 32), fraction=end_code & MASK32,
                      phase=end_carrier & MASK32,
                      cycles=wrap(nco.cycles + (end_carrier >> 32), 32),
                      slew=nco.slew - int(steps_used.sum()))
    assert nco_end.chip == target
    latches = {}
    for time in latch_times:
        if begin <= time < begin + samples:
            n = time - begin
            latches[time] = (int(chip[n]), int(fraction[n]), int(phase[n]),
                             wrap(int(cycles[n]), 32))
    return Integration(begin, begin + samples, nco_end, accumulators, saturated, latches)


# ------------------------------------------------------------------------------
# Channel
# ------------------------------------------------------------------------------

@dataclass
class Dump:
    band: int
    channel: int
    words: list

    @property
    def sequence(self):
        return self.words[0] & 0xFFFF

    @property
    def time(self):
        return self.words[13] | (self.words[14] << 32)


class Ambiguous(Exception):
    """An operation falls where the specification leaves the outcome free."""


class Channel:
    def __init__(self, block, band, index):
        self.block = block
        self.band = band
        self.index = index
        self.state = IDLE
        self.config = ChannelConfig()
        self.loop_config = LoopConfig()
        self.loop = LoopState()
        self.nco = Nco()
        self.sequence = 0
        self.first = False
        self.override_carrier = 0
        self.override_code = 0
        self.loop_carrier = 0
        self.loop_code = 0
        self.slew_slot = None
        self.waiting = []
        self.pending_commit = None
        self.boundary = None
        self.cached = None
        self.dumps = []
        self.boundaries = []
        self.history = []
        self.time = 0
        self.latches = {}
        self.lock_loss_times = []

    # Pending set
    def pending(self):
        config = self.config
        carrier = self.override_carrier if config.loop.carrier_open else self.loop_carrier
        code = self.override_code if config.loop.code_open else self.loop_code
        rate = clamp_rate(config.base_rate, code, aiding(carrier, config.aid_scale))
        return carrier, code, rate

    def record(self, time):
        """Register view from time on."""
        slewing = self.slew_slot is not None or self.nco.slew != 0
        status = (self.state | (self.loop.carrier_lock << 4) | (self.loop.code_lock << 5)
                  | (int(slewing) << 8) | ((self.sequence & 0xFFFF) << 16))
        slew_read = 0
        if self.slew_slot is not None:
            slew_read = (self.slew_slot & 0xFFFFFF) | (1 << 24)
        if self.nco.slew != 0:
            slew_read |= 1 << 25
        view = {0x00: status, 0x04: self.override_carrier & MASK32,
                0x08: self.override_code & MASK32, 0x0C: slew_read,
                0x10: self.nco.carrier & MASK32, 0x14: self.nco.rate & MASK32,
                0x20: (self.loop.ve_count | (self.loop.vl_count << 8)
                       | ((self.loop.jumps & 0xFFFF) << 16)),
                0x24: self.loop.carrier_metric & MASK32,
                0x28: self.loop.code_metric & MASK32}

        # A slew loaded at the last boundary runs out a few samples later
        if self.state == RUN and self.nco.slew != 0 and self.boundary is not None:
            step = WORD - 1 - self.nco.rate if self.nco.slew > 0 else self.nco.rate
            step = min(1 << 29, step)
            if step:
                view["slew_end"] = self.boundary - (-abs(self.nco.slew) // step)
        self.history.append((time, view))

    def view(self, time):
        current = None
        for when, view in self.history:
            if when <= time:
                current = view
        end = None if current is None else current.get("slew_end")
        if end is not None and time >= end:
            current = dict(current)
            current[0x0C] &= ~(1 << 25)
            if current[0x0C] >> 24 == 0:
                current[0x00] &= ~(1 << 8)
        return current

    # Events
    def guard(self, time, margin, what):
        """Refuses a write whose completion window meets the tick of a boundary."""
        if time < self.time:
            raise Ambiguous(f"band {self.band} channel {self.index}: {what} at {time} "
                            f"behind the model at {self.time}")
        if self.state == RUN:
            end = self.next_boundary()
            if end is not None and end - margin <= time + self.block.slack and time <= end:
                raise Ambiguous(f"band {self.band} channel {self.index}: {what} at {time} "
                                f"meets the boundary at {end}")
        if self.state == ARMED:
            start = self.config.start
            if start - margin <= time + self.block.slack and time <= start:
                raise Ambiguous(f"band {self.band} channel {self.index}: {what} at {time} "
                                f"meets the start at {start}")

    def add_commit(self, time, commit):
        self.guard(time, 3, "commit")
        if self.state != RUN:
            self.cached = None
        self.waiting.append((time, "commit", commit))

    # Time
    def advance(self, time):
        """Process every boundary and start at or before time."""
        while True:
            if self.state == RUN:
                integration = self.next_integration()
                if integration is None or integration.end > time:
                    break
                self.boundary_step(integration)
                continue
            event = self.waiting[0] if self.waiting else None
            start = self.config.start if self.state == ARMED else None
            if event is not None and event[0] <= time and (start is None or event[0] < start):
                self.waiting.pop(0)
                self.idle_event(*event)
                continue
            if start is not None and start <= time:
                self.start_step()
                continue
            break
        self.time = max(self.time, time)

    def next_integration(self):
        if self.cached is None:
            samples_i, samples_q = self.block.samples[self.band]
            self.cached = integrate(self.config, self.nco, self.boundary, samples_i,
                                    samples_q, self.block.latch_times)
        return self.cached

    def next_boundary(self):
        integration = self.next_integration() if self.state == RUN else None
        return None if integration is None else integration.end

    # Commits and writes while not running
    def idle_event(self, time, kind, value):
        self.apply_commit(time, value, boundary=False)
        self.record(time)

    def apply_commit(self, time, commit, boundary):
        mode, config = commit.mode, commit.config
        if mode == UPDATE:
            self.config = self.config.running_fields(config)
            self.loop_config = config.loop
        elif mode == STOP:
            self.state = IDLE
            self.loop = LoopState()
        elif mode == START:
            if config.start < time + START_MARGIN:
                commit.result = START_LATE
                self.state = IDLE
                self.loop = LoopState()
            else:
                self.config = config
                self.loop_config = config.loop
                self.state = ARMED
                self.loop = LoopState(cf=config.init_carrier << 16)
                self.loop_carrier = config.init_carrier
                self.loop_code = 0
            slack = self.block.slack
            if not boundary and time + START_MARGIN <= config.start < time + START_MARGIN + slack:
                raise Ambiguous(f"start {config.start} within the late margin of {time}")
        commit.applied = time

    def start_step(self):
        config = self.config
        start = config.start
        self.state = RUN
        self.nco = Nco(chip=0, fraction=config.init_code_frac, phase=config.init_phase,
                       cycles=0, carrier=config.init_carrier,
                       rate=clamp_rate(config.base_rate, 0,
                                       aiding(config.init_carrier, config.aid_scale)))
        self.slew_slot = None
        self.first = True
        self.boundary = start
        self.cached = None
        self.time = max(self.time, start)
        self.record(start)

    # Integration boundary
    def boundary_step(self, integration):
        config = self.config
        time = integration.end
        self.latches.update({key: (RUN,) + value for key, value in integration.latches.items()})
        for latch in self.block.latch_times:
            if integration.begin <= latch < time:
                self.block.latch_state[(self.band, self.index, latch)] = RUN

        # Commit taken at this boundary
        taken = [event for event in self.waiting if event[0] < time]
        self.waiting = [event for event in self.waiting if event[0] >= time]
        commit = taken[-1][2] if taken else None

        # The set taken here is the one that stood before the commit
        carrier, code, rate = self.pending()

        # Commit
        last = commit is not None and commit.mode in (START, STOP)
        restart = None
        if commit is not None:
            if commit.mode == UPDATE:
                self.config = config.running_fields(commit.config)
                self.loop_config = commit.config.loop
                commit.applied = time
            else:
                restart = commit

        # Pending set becomes active
        self.nco = integration.nco_end
        self.nco.carrier = carrier
        self.nco.rate = rate
        if self.nco.slew == 0 and self.slew_slot is not None:
            self.nco.slew = self.slew_slot << 24
            self.slew_slot = None
        slewing = self.slew_slot is not None or self.nco.slew != 0

        # Dump
        self.sequence += 1
        status = ((self.sequence & 0xFFFF) | (config.epochs << 16) | (int(self.first) << 24)
                  | (int(last) << 25) | (int(integration.saturated) << 26)
                  | (int(slewing) << 27) | (config.ref_data << 28))
        words = [status] + [(value >> DUMP_SHIFT) & MASK32 for value in integration.accumulators]
        words += [time & MASK32, time >> 32, carrier & MASK32, code & MASK32]
        dump = Dump(self.band, self.index, words)
        self.dumps.append(dump)
        self.boundaries.append(time)
        self.first = False
        self.boundary = time
        self.cached = None
        self.time = max(self.time, time)

        # Restart or stop
        if restart is not None:
            self.state = IDLE
            self.apply_commit(time, restart, boundary=True)
            if restart.mode == START and restart.result == START_LATE:
                self.state = IDLE
            self.record(time)
            return

        # Loop update on this dump
        carrier_word, code_word, slew, loss = loop_update(self.loop, self.loop_config, words)
        if carrier_word is not None:
            self.loop_carrier = carrier_word
        if code_word is not None:
            self.loop_code = code_word
        if slew is not None and self.slew_slot is None:
            self.slew_slot = slew
        if loss:
            self.lock_loss_times.append(time)
        self.record(time)


# ------------------------------------------------------------------------------
# Commit record
# ------------------------------------------------------------------------------

@dataclass
class Commit:
    band: int
    channel: int
    mode: int
    config: ChannelConfig
    issued: int
    checks: int = 0
    result: int = APPLIED
    applied: int = None


# ------------------------------------------------------------------------------
# Block
# ------------------------------------------------------------------------------

class Block:
    """Register-level view of the bands. Times are sample counts of one reset segment."""

    def __init__(self, num_bands, samples, slack=400, latch_times=()):
        self.num_bands = num_bands
        self.samples = samples
        self.slack = slack
        self.latch_times = sorted(latch_times)
        self.latch_state = {}
        self.channels = [[Channel(self, band, index) for index in range(CHANNELS)]
                         for band in range(num_bands)]
        self.staging = [[0] * 40 for _ in range(num_bands)]
        self.commit_pending = [None] * num_bands
        self.commit_status = [0] * num_bands
        self.commits = []
        self.irq_events = []
        self.irq_clears = []
        self.lock_loss_clears = [[] for _ in range(num_bands)]
        self.time = 0
        self.code = [CodeMemory() for _ in range(num_bands)]

    def add_latch(self, time):
        """A further epoch sample. Integrations not yet finished are taken again."""
        if time in self.latch_times:
            return
        for band in range(self.num_bands):
            for channel in self.channels[band]:
                if channel.state == RUN and channel.boundary > time:
                    raise Ambiguous(f"latch at {time} behind band {band} channel "
                                    f"{channel.index} at {channel.boundary}")
        self.latch_times = sorted(self.latch_times + [time])
        for band in range(self.num_bands):
            for channel in self.channels[band]:
                channel.cached = None

    # Commits
    def write_commit(self, time, band, value):
        if self.commit_pending[band] is not None:
            return False
        channel, mode = value & 0xF, (value >> 8) & 0x3
        config = self.with_images(band, ChannelConfig.from_words(self.staging[band]))
        commit = Commit(band, channel, mode, config, time)
        commit.checks = config.failed_checks(channel, mode)
        self.commits.append(commit)
        if commit.checks:
            commit.result = INVALID
        elif mode == START and (config.pilot.memory or config.data.memory) \
                and not self.code_ready(time):
            commit.result = NOT_READY
        if commit.result != APPLIED:
            commit.applied = time
            self.irq_events += [(time, IRQ_COMMIT_DONE), (time, IRQ_COMMIT_ERR)]
            self.commit_status[band] = ((commit.result << 4) | (channel << 8)
                                        | (commit.checks << 16))
            return True
        self.commit_pending[band] = commit
        self.channels[band][channel].add_commit(time, commit)
        return True

    def settle_commit(self, band, time):
        """Ends the pending commit of the band when its channel has applied it."""
        commit = self.commit_pending[band]
        if commit is None:
            return
        channel = self.channels[band][commit.channel]
        channel.advance(time)
        if commit.applied is None:
            return
        if time < commit.applied + self.slack:
            raise Ambiguous(f"band {band}: commit applied at {commit.applied} may still "
                            f"be pending at {time}")
        self.commit_pending[band] = None
        self.commit_status[band] = ((commit.result << 4) | (commit.channel << 8)
                                    | (commit.checks << 16))
        self.irq_events.append((commit.applied, IRQ_COMMIT_DONE))
        if commit.result == START_LATE:
            self.irq_events.append((commit.applied, IRQ_START_LATE))

    # Memory codes take the code SRAM as it stands when the commit is written
    def with_images(self, band, config):
        def attach(generator):
            if not generator.memory or not generator.valid():
                return generator
            chips = image_chips(self.code[band].image(), generator.base, generator.length)
            return replace(generator, image=chips)
        return replace(config, pilot=attach(config.pilot), data=attach(config.data))

    def code_ready(self, time):
        """Whether the clear after reset has ended at time. Raises near its end."""
        if CLEAR_SAMPLES - CLEAR_MARGIN <= time + self.slack and time <= CLEAR_SAMPLES + CLEAR_MARGIN:
            raise Ambiguous(f"code SRAM access at {time} meets the end of the clear")
        return time > CLEAR_SAMPLES

    # Decoding
    def decode(self, address):
        if address >= ADDR_BAND and address < ADDR_BAND + self.num_bands * BAND_STRIDE:
            band = (address - ADDR_BAND) // BAND_STRIDE
            return "band", band, (address - ADDR_BAND) % BAND_STRIDE
        if ADDR_CODE_RAM <= address < ADDR_CODE_RAM + self.num_bands * CODE_RAM_STRIDE:
            band = (address - ADDR_CODE_RAM) // CODE_RAM_STRIDE
            return "code_ram", band, (address - ADDR_CODE_RAM) % CODE_RAM_STRIDE
        if ADDR_CODE_CTRL <= address < ADDR_CODE_CTRL + self.num_bands * CODE_CTRL_STRIDE:
            band = (address - ADDR_CODE_CTRL) // CODE_CTRL_STRIDE
            return "code_ctrl", band, (address - ADDR_CODE_CTRL) % CODE_CTRL_STRIDE
        return "other", None, address

    def code_write(self, time, kind, band, offset, value, strobe):
        memory = self.code[band]
        if kind == "code_ctrl":
            if offset == CODE_SCRUB:
                bytes_taken = sum(0xFF << (8 * index) for index in range(4)
                                  if (strobe >> index) & 1)
                memory.scrub = ((memory.scrub & ~bytes_taken)
                                | (value & bytes_taken)) & 0xFFFFFF
            return offset in (CODE_SCRUB, CODE_CLEAR)
        if strobe != 0xF or not self.code_ready(time):
            return False
        if offset % 8 == 0:
            memory.low = value
        else:
            memory.write(offset // 8, (value << 32) | memory.low)
        return True

    def code_read(self, time, kind, band, offset):
        memory = self.code[band]
        if kind == "code_ctrl":
            if offset == CODE_STATUS:
                return int(self.code_ready(time)), 1
            if offset == CODE_SCRUB:
                return memory.scrub, MASK32
            return None
        if not self.code_ready(time):
            return None
        data = memory.delivered(offset // 8)
        return (data >> (32 * ((offset >> 2) & 1))) & MASK32, MASK32

    def write(self, time, address, value, strobe=0xF):
        """True when the write is accepted. Byte strobes are modeled on the code SRAM only."""
        self.advance_all(time)
        kind, band, offset = self.decode(address)
        if kind in ("code_ram", "code_ctrl"):
            return self.code_write(time, kind, band, offset, value, strobe)
        if strobe != 0xF:
            raise AssertionError(f"strobes {strobe:x} to {address:#x} are not modeled")
        if kind != "band":
            if address == 0x020:
                self.irq_write(time, value)
            if address in (0x040, 0x044) and (address - 0x040) // 4 < self.num_bands:
                self.lock_loss_clears[(address - 0x040) // 4].append((time, value))
            return True
        self.settle_commit(band, time)
        if offset < 0xA0:
            if self.commit_pending[band] is not None:
                return False
            self.staging[band][offset // 4] = value
            return True
        if offset == BAND_COMMIT:
            return self.write_commit(time, band, value)
        if BAND_CHANNEL <= offset < BAND_CHANNEL + CHANNELS * CHANNEL_STRIDE:
            index, register = divmod(offset - BAND_CHANNEL, CHANNEL_STRIDE)
            channel = self.channels[band][index]
            if register == 0x04:
                channel.guard(time, 11, "carrier override")
                channel.override_carrier = signed32(value)
                if channel.config.loop.carrier_open:
                    channel.loop_carrier = channel.override_carrier
            elif register == 0x08:
                channel.guard(time, 11, "code override")
                channel.override_code = signed32(value)
                if channel.config.loop.code_open:
                    channel.loop_code = channel.override_code
            elif register == 0x0C:
                channel.guard(time, 11, "slew")
                for boundary in channel.boundaries[-1:]:
                    if time <= boundary + LOOP_LATENCY and channel.config.loop.jump_count:
                        raise Ambiguous(f"slew at {time} meets the loops after {boundary}")
                slew = wrap(value, 24)
                limit = channel.config.reference().length * 256
                if channel.slew_slot is not None or 2 * abs(slew) > limit:
                    return False
                channel.slew_slot = slew
            else:
                return True
            channel.record(time)
            return True
        return True

    def irq_write(self, time, value):
        self.irq_clears.append((time, value))

    def lock_loss(self, time, band):
        bits = 0
        for channel in self.channels[band]:
            cleared = max([when for when, mask in self.lock_loss_clears[band]
                           if (mask >> channel.index) & 1], default=-1)
            for when in channel.lock_loss_times:
                if when <= time < when + LOOP_LATENCY + self.slack:
                    raise Ambiguous(f"lock loss read at {time} near the update at {when}")
                if cleared < when <= time:
                    bits |= 1 << channel.index
        return bits

    def irq_status(self, time):
        status = 0
        for bit in range(32):
            cleared = max([when for when, mask in self.irq_clears if (mask >> bit) & 1],
                          default=-1)
            if any(cleared < when <= time for when, cause in self.irq_events if cause == bit):
                status |= 1 << bit
        return status

    def read(self, time, address, strict=True):
        """Expected value and mask, or None for a register this model does not cover.

        strict=False skips the checks for loop results that may still be in flight.
        """
        self.advance_all(time)
        kind, band, offset = self.decode(address)
        if kind in ("code_ram", "code_ctrl"):
            return self.code_read(time, kind, band, offset)
        if kind != "band":
            if address == 0x020:
                for band in range(self.num_bands):
                    self.settle_commit(band, time)
                return self.irq_status(time), IRQ_MODELED
            if address in (0x040, 0x044) and (address - 0x040) // 4 < self.num_bands:
                return self.lock_loss(time, (address - 0x040) // 4), 0xFFF
            return None
        self.settle_commit(band, time)
        if offset == BAND_COMMIT_STATUS:
            pending = int(self.commit_pending[band] is not None)
            return self.commit_status[band] | pending, 0x00FF0F31
        if BAND_CHANNEL <= offset < BAND_CHANNEL + CHANNELS * CHANNEL_STRIDE:
            index, register = divmod(offset - BAND_CHANNEL, CHANNEL_STRIDE)
            channel = self.channels[band][index]
            for boundary in channel.boundaries if strict else ():
                if boundary - 11 <= time <= boundary + LOOP_LATENCY + self.slack:
                    raise Ambiguous(f"read of band {band} channel {index} at {time} "
                                    f"near the boundary at {boundary}")
            boundary = channel.next_boundary()
            if boundary is not None and time <= boundary <= time + self.slack + 11:
                raise Ambiguous(f"read of band {band} channel {index} at {time} "
                                f"near the boundary at {boundary}")
            view = channel.view(time)
            if view is None or register not in view:
                return None
            end = channel.view(time + self.slack).get("slew_end")
            if end is not None and time <= end <= time + self.slack:
                raise Ambiguous(f"read of band {band} channel {index} at {time} "
                                f"meets the end of a slew at {end}")
            return view[register], MASK32
        return None

    def advance_all(self, time):
        if time < self.time:
            raise Ambiguous(f"operation at {time} behind the model at {self.time}")
        self.time = time
        for band in range(self.num_bands):
            for channel in self.channels[band]:
                channel.advance(time)

    def finish(self, time):
        self.advance_all(time)
        for band in range(self.num_bands):
            self.settle_commit(band, time + self.slack)
        dumps = []
        for band in range(self.num_bands):
            for channel in self.channels[band]:
                dumps += channel.dumps
        return sorted(dumps, key=lambda dump: (dump.time, dump.band, dump.channel))

    def latch_records(self, epoch):
        """Words R0 to R4 of every channel for the epoch sample (without R0's sequence)."""
        records = []
        for band in range(self.num_bands):
            for channel in self.channels[band]:
                state = channel_state_at(channel, epoch)
                word0 = (band << 12) | (channel.index << 8) | (state << 4)
                values = channel.latches.get(epoch)
                if values is None and state == RUN and channel.state == RUN:
                    integration = channel.next_integration()
                    if integration is not None and epoch in integration.latches:
                        values = (RUN,) + integration.latches[epoch]
                if state == RUN and values is not None:
                    _, chip, fraction, phase, cycles = values
                    view = channel.view(epoch)
                    word0 |= ((view[0] >> 5) & 1) << 1 | ((view[0] >> 4) & 1)
                    reference = channel.config.reference().length
                    word1 = (((chip // reference) & 0xFFFF) << 16) | (chip % reference)
                    records.append([word0, word1, fraction, cycles & MASK32, phase])
                else:
                    records.append([word0, 0, 0, 0, 0])
        return records


def channel_state_at(channel, time):
    view = channel.view(time)
    return 0 if view is None else view[0] & 0x3
