# ==============================================================================
# trk_model.py : bit-true tracking loops, from the datapath specification
# ==============================================================================

from dataclasses import dataclass, field

# ==============================================================================
# Constants
# ==============================================================================

ANGLE_TABLE = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
               2608, 1304, 652, 326, 163, 81, 41, 20, 10, 5)

DUMP_STATUS = 0
DUMP_VE_I, DUMP_VE_Q = 1, 2
DUMP_E_I, DUMP_E_Q = 3, 4
DUMP_P_I, DUMP_P_Q = 5, 6
DUMP_L_I, DUMP_L_Q = 7, 8
DUMP_VL_I, DUMP_VL_Q = 9, 10
DUMP_DP_I, DUMP_DP_Q = 11, 12
DUMP_CARRIER = 15
DUMP_CODE = 16
DUMP_WORDS = 17
STATUS_SLEW = 27

MODE_UPDATE, MODE_START, MODE_STOP = 0, 1, 2
RESULT_APPLIED, RESULT_INVALID, RESULT_START_LATE = 0, 1, 2

HALF_CHIP = 128


# ==============================================================================
# Integer helpers
# ==============================================================================

def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def cordic(x0, y0, four_quadrant):
    """Vectoring CORDIC with 36-bit registers: (magnitude, angle in 2^-24 cycle)."""
    if x0 < 0:
        x, y = -x0, -y0
        z = 1 << 23 if four_quadrant else 0
    else:
        x, y, z = x0, y0, 0
    for i, step in enumerate(ANGLE_TABLE):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
        assert -(1 << 35) <= x < (1 << 35) and -(1 << 35) <= y < (1 << 35)
    return x, signed(z, 24)


def divide(numerator, denominator):
    """DIV(n, d): sign(n) * min(floor(|n| * 2^16 / d), 2^16 - 1), 0 for d = 0."""
    assert denominator >= 0 and abs(numerator) <= denominator
    if denominator == 0:
        return 0
    quotient = min((abs(numerator) << 16) // denominator, (1 << 16) - 1)
    return -quotient if numerator < 0 else quotient


def term(coefficient, error, scale=0):
    """T(C, e) = (C * e) >>> (24 - s), s the scale of the coefficient's loop."""
    return (coefficient * error) >> (24 - scale)


# ==============================================================================
# Channel loops
# ==============================================================================

@dataclass
class LoopConfig:
    carrier_open: int = 0
    code_open: int = 0
    costas: int = 0
    lock_shift: int = 0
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
    clock_on: int = 0
    clock_off: int = 0
    plock_on: int = 0
    plock_off: int = 0

    def loop_word(self):
        return (self.carrier_open | self.code_open << 1 | self.costas << 2 |
                self.lock_shift << 8 | self.dll_scale << 12 | self.jump_count << 16 |
                self.pll_scale << 24 | self.fll_scale << 28)

    def coefficients(self):
        return [self.pll1, self.pll2, self.pll3, self.fll1, self.fll2, self.dll1, self.dll2,
                self.clock_on, self.clock_off, self.plock_on, self.plock_off]


@dataclass
class Write:
    carrier: int = None
    code: int = None
    slew: int = None


@dataclass
class Outcome:
    write: Write = None
    lock_loss: bool = False
    overrun: bool = False
    taken: bool = False


@dataclass
class ChannelLoops:
    config: LoopConfig = field(default_factory=LoopConfig)
    active: bool = False
    cf: int = 0
    cr: int = 0
    df: int = 0
    previous_angle: int = None
    carrier_metric: int = 0
    code_metric: int = 0
    carrier_lock: bool = False
    code_lock: bool = False
    very_early_count: int = 0
    very_late_count: int = 0
    jumps: int = 0
    updates: int = 0
    last_seq: int = None

    def clear(self):
        config = self.config
        self.__init__()
        self.config = config

    # Window words
    def loop_status(self):
        if not self.active:
            return 0
        return self.very_early_count | self.very_late_count << 8 | (self.jumps & 0xFFFF) << 16

    def window(self):
        if not self.active:
            return (0, 0, 0, 0)
        return (self.loop_status(), self.carrier_metric & 0xFFFFFFFF,
                self.code_metric & 0xFFFFFFFF, self.updates & 0xFFFF)

    # Commit, then the update of a dump that came with it
    def serve(self, commit, dump):
        outcome = Outcome()
        if commit is not None:
            mode, result, config, init_carrier = commit
            outcome.taken = True
            if result == RESULT_INVALID:
                pass
            elif mode == MODE_START and result == RESULT_APPLIED:
                self.clear()
                self.config = config
                self.active = True
                self.cf = init_carrier << 16
                outcome.write = Write(carrier=init_carrier, code=0)
                return outcome
            elif mode == MODE_UPDATE:
                self.config = config
            else:
                self.clear()
                self.config = config
                return outcome
        if dump is not None and self.active:
            status = dump[DUMP_STATUS]
            if self.last_seq is not None and self.last_seq == status & 0xFFFF:
                return outcome
            outcome.write, outcome.lock_loss = self.update(dump)
        return outcome

    def update(self, dump):
        config = self.config
        words = [signed(word, 32) for word in dump]
        status = dump[DUMP_STATUS]

        # Magnitudes and the tracked prompt
        magnitude = {}
        for name, index in (("VE", DUMP_VE_I), ("E", DUMP_E_I), ("P", DUMP_P_I),
                            ("L", DUMP_L_I), ("VL", DUMP_VL_I)):
            magnitude[name], _ = cordic(words[index], words[index + 1], True)
        if config.costas:
            prompt_i, prompt_q = words[DUMP_DP_I], words[DUMP_DP_Q]
        else:
            prompt_i, prompt_q = words[DUMP_P_I], words[DUMP_P_Q]
        prompt_magnitude, phase_error = cordic(prompt_i, prompt_q, not config.costas)

        # Discriminators
        if self.previous_angle is None:
            frequency_error = 0
        else:
            frequency_error = signed(phase_error - self.previous_angle,
                                     23 if config.costas else 24)
        code_error = divide(magnitude["E"] - magnitude["L"], magnitude["E"] + magnitude["L"])
        self.previous_angle = phase_error

        # Carrier loop
        write = Write()
        if config.carrier_open:
            self.cf = words[DUMP_CARRIER] << 16
            self.cr = 0
        else:
            pll, fll = config.pll_scale, config.fll_scale
            self.cr = sat(self.cr + term(config.pll3, phase_error, pll) +
                          term(config.fll2, frequency_error, fll), 48)
            self.cf = sat(self.cf + self.cr + term(config.pll2, phase_error, pll) +
                          term(config.fll1, frequency_error, fll), 48)
            write.carrier = sat((self.cf + term(config.pll1, phase_error, pll)) >> 16, 32)

        # Code loop
        if config.code_open:
            self.df = words[DUMP_CODE] << 16
        else:
            dll = config.dll_scale
            self.df = sat(self.df + term(config.dll2, code_error, dll), 48)
            write.code = sat((self.df + term(config.dll1, code_error, dll) + (1 << 15)) >> 16, 32)

        # Lock detectors
        shift = config.lock_shift
        square_i, square_q = prompt_i * prompt_i, prompt_q * prompt_q
        carrier_x = divide(square_i - square_q, square_i + square_q)
        self.carrier_metric += (carrier_x - self.carrier_metric) >> shift
        code_x = prompt_magnitude >> 4
        self.code_metric += (code_x - self.code_metric) >> shift

        lost = False
        clock_on, clock_off = signed(config.clock_on, 32), signed(config.clock_off, 32)
        if self.carrier_lock:
            if self.carrier_metric < clock_off:
                self.carrier_lock, lost = False, True
        elif self.carrier_metric >= clock_on:
            self.carrier_lock = True
        if self.code_lock:
            if self.code_metric < config.plock_off:
                self.code_lock, lost = False, True
        elif self.code_metric >= config.plock_on:
            self.code_lock = True

        # Bump-jump
        if config.jump_count and not (status >> STATUS_SLEW) & 1:
            def step(count, ahead):
                return count + 1 if ahead else max(count - 1, 0)
            self.very_early_count = step(self.very_early_count, magnitude["VE"] > magnitude["P"])
            self.very_late_count = step(self.very_late_count, magnitude["VL"] > magnitude["P"])
            if max(self.very_early_count, self.very_late_count) >= config.jump_count:
                late = self.very_late_count > self.very_early_count
                write.slew = HALF_CHIP if late else -HALF_CHIP
                self.very_early_count = self.very_late_count = 0
                self.jumps += 1

        self.updates += 1
        self.last_seq = status & 0xFFFF
        if write.carrier is None and write.code is None and write.slew is None:
            write = None
        return write, lost
