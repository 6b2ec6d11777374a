# ==============================================================================
# scenario.py : stimulus, command script and expected dumps of a test
# ==============================================================================

import argparse
import heapq
import importlib.util
import sys
from dataclasses import dataclass, replace
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import chan_model as model
from dv.model import giove
from dv.model import lfsr
from dv.model import secded
from dv.model import signal as stimulus

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------

SAMPLE_RATE = 30.69e6
NCO_SCALE = 2.0 ** 32 / SAMPLE_RATE
STATE_SCALE = 2.0 ** 48 / SAMPLE_RATE
CODE_SCALE = 2.0 ** 56 / SAMPLE_RATE

# Command script operations (dv/tb/tb_top.sv reads the same numbers)
OP_WRITE = 0
OP_WRITE_ERROR = 1
OP_READ = 2
OP_READ_ERROR = 3
OP_POLL = 4
OP_READ_AFTER_RESET = 5
OP_READ_UNTIL_RESET = 6
OP_IRQ = 7
OP_WRITE_PARTIAL = 8
OP_WRITE_HELD = 9

# Code SRAM backdoor operations (dv/tb/tb_code_checks.sv reads the same numbers)
BACKDOOR_FLIP = 1
BACKDOOR_PEEK = 2
BACKDOOR_CHECK = 3
BACKDOOR_INJECT = 4
BACKDOOR_INJECT_STOP = 5
BACKDOOR_WATCH = 6
WORD_MASK = (1 << 72) - 1

# Samples before a start in which a memory code may fetch its first words
ARM_WINDOW = 20000

# Strobe script events
STROBE_GAP = 1
STROBE_FAULT = 2
STROBE_SKEW = 3
STROBE_RESET = 4
STROBE_END = 5

ALL_WORDS = (1 << model.DUMP_WORDS) - 1

# Time and measurement registers
EPOCH_LO = model.ADDR_TM + 0x000
EPOCH_HI = model.ADDR_TM + 0x004
EPOCH_PERIOD = model.ADDR_TM + 0x008
EPOCH_CTRL = model.ADDR_TM + 0x00C
EPOCH_SEQ = model.ADDR_TM + 0x010
MEAS_DATA = model.ADDR_TM + 0x020
MEAS_LEVEL = model.ADDR_TM + 0x024
MEAS_DROPS = model.ADDR_TM + 0x028
HEADER_MARK = 0xE5

# Latest sample of a collection, 200 cycles after the epoch sample
COLLECTION_SAMPLES = 67


def band_address(band, offset):
    return model.ADDR_BAND + band * model.BAND_STRIDE + offset


def channel_address(band, channel, offset):
    return band_address(band, model.BAND_CHANNEL + channel * model.CHANNEL_STRIDE + offset)


def code_control(band, offset):
    return model.ADDR_CODE_CTRL + band * model.CODE_CTRL_STRIDE + offset


def code_word_address(band, word, high=False):
    return model.ADDR_CODE_RAM + band * model.CODE_RAM_STRIDE + 8 * word + 4 * int(high)


def doppler_word(hertz):
    return int(round(hertz * NCO_SCALE))


def phase_word(cycles):
    return int(round((cycles % 1.0) * 2 ** 32)) & model.MASK32


# ------------------------------------------------------------------------------
# Loop coefficients
# ------------------------------------------------------------------------------

def pll_coefficients(bandwidth, integration):
    """Third-order PLL, phase error in cycles, states in 2^-16 of an NCO word."""
    omega = bandwidth / 0.7845
    return dict(pll1=int(round(2.4 * omega * STATE_SCALE)),
                pll2=int(round(1.1 * omega ** 2 * integration * STATE_SCALE)),
                pll3=int(round(omega ** 3 * integration ** 2 * STATE_SCALE)))


def dll_coefficients(bandwidth, integration, spacing):
    """Second-order DLL, spacing is early to prompt in chips (BPSK slope)."""
    omega = bandwidth / 0.53
    slope = 1.0 - spacing
    return dict(dll1=int(round(-1.414 * omega * slope * CODE_SCALE)),
                dll2=int(round(-omega ** 2 * integration * slope * CODE_SCALE)))


# ------------------------------------------------------------------------------
# Scenario
# ------------------------------------------------------------------------------

@dataclass
class Segment:
    first: int
    block: model.Block


class Scenario:
    """Operations are stamped with the sample count of the current reset segment."""

    def __init__(self, num_bands, samples, slack=400, latch_times=()):
        self.num_bands = num_bands
        self.codes = samples
        self.levels = [(2 * np.asarray(i, dtype=np.int64) + 1,
                        2 * np.asarray(q, dtype=np.int64) + 1) for i, q in samples]
        self.slack = slack
        self.latch_times = latch_times
        self.segments = [Segment(0, self.new_block(0))]
        self.commands = []
        self.strobes = []
        self.dump_lines = []
        self.masks = {}
        self.epochs = []
        self.next_epoch = None
        self.time = 0
        self.backdoor = []

    def new_block(self, first):
        levels = [(i[first:], q[first:]) for i, q in self.levels]
        return model.Block(self.num_bands, levels, self.slack, self.latch_times)

    @property
    def block(self):
        return self.segments[-1].block

    @property
    def segment(self):
        return len(self.segments) - 1

    def channel(self, band, index):
        return self.block.channels[band][index]

    def stamp(self, time):
        if time < self.time:
            raise model.Ambiguous(f"operation at {time} before the last one at {self.time}")
        self.time = time

    def command(self, time, operation, address=0, data=0, mask=model.MASK32):
        self.stamp(time)
        self.commands.append((self.segment, time, operation, address, data & model.MASK32,
                              mask & model.MASK32))

    # APB
    def write(self, time, address, data, expect_ok=None):
        accepted = self.block.write(time, address, data & model.MASK32)
        if expect_ok is not None and expect_ok != accepted:
            raise AssertionError(f"write of {address:#x} at {time}: the model "
                                 f"{'accepts' if accepted else 'refuses'} it")
        self.command(time, OP_WRITE if accepted else OP_WRITE_ERROR, address, data)
        return accepted

    def read(self, time, address, expected=None, mask=None):
        predicted = self.block.read(time, address, strict=expected is None)
        if expected is not None and predicted is not None and mask is not None:
            if (predicted[0] ^ expected) & mask & predicted[1]:
                raise AssertionError(f"read of {address:#x} at {time}: expected {expected:#x}, "
                                     f"the model gives {predicted[0]:#x}")
        if expected is None:
            if predicted is None:
                raise AssertionError(f"no expected value for {address:#x}")
            expected, model_mask = predicted
            mask = model_mask if mask is None else mask & model_mask
        self.command(time, OP_READ, address, expected, model.MASK32 if mask is None else mask)
        return expected

    def read_error(self, time, address):
        self.command(time, OP_READ_ERROR, address, 0, 0)

    def write_partial(self, time, address, data, strobe, expect_ok=None):
        """A write with byte strobes other than 0xF, refused with PSLVERR or taken."""
        accepted = self.block.write(time, address, data & model.MASK32, strobe)
        if expect_ok is not None and expect_ok != accepted:
            raise AssertionError(f"write of {address:#x} at {time} with strobes {strobe:x}: "
                                 f"the model {'accepts' if accepted else 'refuses'} it")
        self.command(time, OP_WRITE_PARTIAL, address, data, strobe | (int(accepted) << 4))
        return accepted

    # Code SRAM
    def wait_code_ready(self, time, band):
        self.poll(time, code_control(band, model.CODE_STATUS), 1, 1)
        self.block.code_ready(time + self.slack)

    def write_code_word(self, time, band, word, data):
        self.write(time, code_word_address(band, word), data & model.MASK32, expect_ok=True)
        self.write(time + 1, code_word_address(band, word, True), data >> 32, expect_ok=True)

    def load_code(self, time, band, base, chips, spacing=4, tail=0):
        """Writes a memory code word by word, one APB write every spacing / 2 samples.
        The bits of the last word past the code hold tail, which no generator reads."""
        words = model.chip_words(chips)
        used = len(chips) - model.CODE_WORD_CHIPS * (len(words) - 1)
        words[-1] |= (tail << used) & ((1 << 64) - 1)
        for index, data in enumerate(words):
            self.write(time, code_word_address(band, base + index), data & model.MASK32,
                       expect_ok=True)
            self.write(time + spacing // 2, code_word_address(band, base + index, True),
                       data >> 32, expect_ok=True)
            time += spacing
        return time

    def read_code_word(self, time, band, word):
        self.read(time, code_word_address(band, word))
        self.read(time + 1, code_word_address(band, word, True))
        return time + 2

    def backdoor_op(self, time, operation, band, word, value=0, mask=0):
        self.backdoor.append((self.segment, time, operation, band, word, value, mask))

    def flip(self, time, band, word, bits):
        """Backdoor XOR of stored bits (check bits are 64 to 71) before sample time."""
        mask = sum(1 << bit for bit in bits)
        self.block.advance_all(max(time, self.block.time))
        self.block.code[band].flip(word, mask)
        self.backdoor_op(time, BACKDOOR_FLIP, band, word, mask, WORD_MASK)

    def peek(self, time, band, word, expected=None):
        """Backdoor compare of the stored 72 bits, by default a clean word of the model's data."""
        if expected is None:
            expected = secded.word(self.block.code[band].delivered(word))
        self.backdoor_op(time, BACKDOOR_PEEK, band, word, expected, WORD_MASK)

    def check_words(self, time, band, first, last):
        """Every word from first to last clean, holding what APB last wrote there."""
        self.backdoor_op(time, BACKDOOR_CHECK, band, first, last, 0)

    def inject(self, time, band, first, last):
        """Keeps one flipped data bit in every word of the range that is found clean."""
        self.backdoor_op(time, BACKDOOR_INJECT, band, first, last)

    def watch(self, time, band, first, last, spacing=0, meet=False, from_write=False):
        """Words first to last, each holding an error, repaired in order and spacing
        cycles apart when it is given. With meet, at least one repair comes later
        than spacing, after a scrub read that waited for a generator. With
        from_write, the scrubber started from word 0 at the last CODE_SCRUB write
        with an interval of spacing, and the first repair is timed from it."""
        flags = (int(meet) << 31) | (int(from_write) << 30)
        self.backdoor_op(time, BACKDOOR_WATCH, band, first, last, spacing | flags)

    def inject_stop(self, time, band):
        self.backdoor_op(time, BACKDOOR_INJECT_STOP, band, 0)

    def poll(self, time, address, expected, mask):
        self.command(time, OP_POLL, address, expected, mask)

    def irq(self, time, level):
        self.command(time, OP_IRQ, 0, level, 1)

    # Channel configuration
    def stage(self, time, band, config):
        for index, word in enumerate(config.words()):
            self.write(time, band_address(band, 4 * index), word, expect_ok=True)
            time += 1
        return time

    def commit(self, time, band, channel, mode, config=None, expect_ok=True):
        if config is not None:
            time = self.stage(time, band, config)
        self.write(time, band_address(band, model.BAND_COMMIT), channel | (mode << 8),
                   expect_ok=expect_ok)
        commit = self.block.commits[-1] if expect_ok else None
        return time + 1, commit

    def wait_commit(self, time, band):
        self.poll(time, band_address(band, model.BAND_COMMIT_STATUS), 0, 1)

    def clear_of_boundary(self, band, index, time, margin=11):
        """True when a write stamped at time completes outside the order-free window."""
        channel = self.channel(band, index)
        channel.advance(time)
        end = channel.next_boundary()
        return end is None or not (end - margin <= time + self.slack and time <= end)

    def next_clear_time(self, band, index, time, margin=11):
        while not self.clear_of_boundary(band, index, time, margin):
            time = self.channel(band, index).next_boundary() + 1
        return time

    # Measurement epochs
    def arm_epoch(self, time, epoch, period=0, count=1):
        """Arms an epoch, or count epochs of a periodic run that stop_epochs ends."""
        if epoch < time + 3 + self.slack + model.EPOCH_MARGIN:
            raise model.Ambiguous(f"epoch {epoch} armed at {time} may be late")
        if count > 1 and period < model.EPOCH_PERIOD_MIN:
            raise AssertionError(f"period {period} for {count} epochs")
        self.write(time, EPOCH_PERIOD, period, expect_ok=True)
        self.write(time + 1, EPOCH_LO, epoch & model.MASK32, expect_ok=True)
        self.write(time + 2, EPOCH_HI, epoch >> 32, expect_ok=True)
        self.write(time + 3, EPOCH_CTRL, 1, expect_ok=True)
        for index in range(count):
            self.add_epoch(epoch + index * period)
        self.next_epoch = epoch + count * period if period else None
        return time + 4

    def stop_epochs(self, time):
        """Stops a periodic run after its counted epochs."""
        if self.next_epoch is not None and time + self.slack >= self.next_epoch:
            raise model.Ambiguous(f"stop at {time} meets the epoch at {self.next_epoch}")
        if self.epochs and time <= self.epochs[-1]:
            raise model.Ambiguous(f"stop at {time} before the epoch at {self.epochs[-1]}")
        self.write(time, EPOCH_CTRL, 2, expect_ok=True)
        self.next_epoch = None
        return time + 1

    def add_epoch(self, epoch):
        """Records an epoch that the block takes, for sequence numbers and MEAS_READY."""
        self.block.add_latch(epoch)
        self.epochs.append(epoch)
        self.block.irq_events.append((epoch + COLLECTION_SAMPLES, model.IRQ_MEAS_READY))
        return len(self.epochs)

    def epoch_words(self, epoch):
        """Expected FIFO words and masks of one epoch."""
        if epoch not in self.epochs:
            raise AssertionError(f"epoch {epoch} was never recorded")
        sequence = (self.epochs.index(epoch) + 1) & 0xFFFF
        self.block.advance_all(max(self.block.time, epoch + 1))
        records = self.block.latch_records(epoch)
        words = [(sequence << 16) | (len(records) << 8) | HEADER_MARK,
                 epoch & model.MASK32, epoch >> 32]
        masks = [model.MASK32] * 3
        for band in range(self.num_bands):
            for channel in self.block.channels[band]:
                record = records[band * model.CHANNELS + channel.index]
                mask = model.MASK32
                # Lock flags are free while an update may still be in flight
                if any(boundary <= epoch <= boundary + model.LOOP_LATENCY + self.slack
                       for boundary in channel.boundaries):
                    mask &= ~0x3
                words.append(record[0] | (sequence << 16))
                masks.append(mask)
                words += record[1:]
                masks += [model.MASK32] * 4
        return words, masks

    def read_epoch(self, time, epoch, level=None):
        """Pops one whole epoch, after checking the FIFO level when level is given."""
        if time < epoch + COLLECTION_SAMPLES:
            raise model.Ambiguous(f"epoch {epoch} read at {time} before its collection ends")
        words, masks = self.epoch_words(epoch)
        if level is not None:
            self.read(time, MEAS_LEVEL, level, 0x3FF)
            time += 1
        for word, mask in zip(words, masks):
            self.read(time, MEAS_DATA, word, mask)
            time += 1
        return time

    def read_until_reset(self, time, address):
        """Reads address again and again until a reset ends one of the reads."""
        self.command(time, OP_READ_UNTIL_RESET, address, 0, 0)

    # Strobes and resets
    def strobe(self, time, kind, value=0):
        """A strobe event on the tick of sample time. Faults and skews set their causes."""
        self.stamp(time)
        self.strobes.append((self.segment, time, kind, value))
        causes = []
        if kind == STROBE_FAULT:
            # A fault strobe is raised on every band, so band 1 is also out of the tick
            causes = [model.IRQ_STROBE_FAULT] + ([model.IRQ_STROBE_SKEW] if self.num_bands > 1
                                                 else [])
        elif kind == STROBE_SKEW and self.num_bands > 1:
            causes = [model.IRQ_STROBE_SKEW]
        self.block.irq_events += [(time, cause) for cause in causes]

    def reset(self, time, cycles=4, first_read=model.ADDR_BAND, expected=0, mask=0,
              held_write=None):
        """Reset before sample time of this segment. A read follows in the first cycle
        out of reset. With held_write, an (address, data) pair, a write set up while
        the block is still in reset and held until it completes takes its place."""
        self.finish_segment(time)
        self.strobe(time, STROBE_RESET, cycles)
        first = self.segments[-1].first + time
        self.segments.append(Segment(first, self.new_block(first)))
        self.epochs = []
        self.next_epoch = None
        self.time = 0
        self.dump_lines.append("R")
        if held_write is None:
            self.command(0, OP_READ_AFTER_RESET, first_read, expected, mask)
            return
        address, data = held_write
        if not self.block.write(0, address, data & model.MASK32):
            raise AssertionError(f"held write of {address:#x}: the model refuses it")
        self.command(0, OP_WRITE_HELD, address, data)

    def mask_dumps(self, band, channel, mask):
        """Words compared in this channel's dumps (bit i is word i)."""
        self.masks[(self.segment, band, channel)] = mask

    # Output
    def finish_segment(self, time):
        for dump in self.block.finish(time):
            mask = self.masks.get((self.segment, dump.band, dump.channel), ALL_WORDS)
            self.dump_lines.append(
                f"{dump.band} {dump.channel} {mask:05x} "
                + " ".join(f"{word:08x}" for word in dump.words))
        self.finished = time

    def expected_dumps(self):
        return [line for line in self.dump_lines if line != "R"]

    def end(self, time):
        self.finish_segment(time)
        self.strobe(time, STROBE_END)

    def write_files(self, folder):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        end = self.segments[-1].first + self.finished
        packed = np.zeros(end, dtype=np.int64)
        for band, (i_codes, q_codes) in enumerate(self.codes):
            packed |= (((np.asarray(i_codes[:end], dtype=np.int64) & 0xF) << 4)
                       | (np.asarray(q_codes[:end], dtype=np.int64) & 0xF)) << (8 * band)
        hex_words = [f"{value:04x}" for value in range(1 << 16)]
        (folder / "stimulus.hex").write_text(
            "\n".join(hex_words[value] for value in packed.tolist()) + "\n")
        (folder / "commands.txt").write_text("".join(
            f"{seg} {time} {op} {address:x} {data:x} {mask:x}\n"
            for seg, time, op, address, data, mask in self.commands) + "-1 0 0 0 0 0\n")
        (folder / "strobes.txt").write_text("".join(
            f"{seg} {time} {kind} {value}\n" for seg, time, kind, value in self.strobes))
        (folder / "dumps.txt").write_text("\n".join(self.dump_lines) + "\nE\n")
        (folder / "backdoor.txt").write_text("".join(
            f"{seg} {time} {op} {band} {word:x} {value:x} {mask:x}\n"
            for seg, time, op, band, word, value, mask in sorted(self.backdoor))
            + "-1 0 0 0 0 0 0\n")


# ------------------------------------------------------------------------------
# Actions in time order
# ------------------------------------------------------------------------------

class Plan:
    """Actions of several channels run in time order. An action returns a later time or None.

    An action that falls behind the last command takes the time of that command.
    """

    def __init__(self, scenario):
        self.scenario = scenario
        self.queue = []
        self.count = 0
        self.now = 0

    def at(self, time, action):
        heapq.heappush(self.queue, (time, self.count, action))
        self.count += 1

    def run(self, until):
        while self.queue and self.queue[0][0] < until:
            time, _, action = heapq.heappop(self.queue)
            self.now = max(time, self.scenario.time)
            later = action(self.now)
            if later is not None:
                self.at(later, action)


def read_if_clear(scenario, time, address):
    """Reads a channel register unless the model finds the read near a boundary."""
    try:
        scenario.read(time, address)
        return True
    except model.Ambiguous:
        return False


def ramp_word(satellite, boundary, length=30690):
    """Carrier word of the mean Doppler over the integration that starts at boundary."""
    cycles = (stimulus.carrier_cycles(satellite, boundary + length)
              - stimulus.carrier_cycles(satellite, boundary))
    return doppler_word(float(cycles) / length * SAMPLE_RATE)


# ------------------------------------------------------------------------------
# Signals
# ------------------------------------------------------------------------------

def satellite(pilot=None, data=None, band="e5a", doppler=0.0, doppler_rate=0.0,
              code_phase=0.0, carrier_phase=0.0, cn0=45.0, **extra):
    entry = {"band": band, "pilot": pilot, "data": data, "doppler": doppler,
             "doppler_rate": doppler_rate, "code_phase": code_phase,
             "carrier_phase": carrier_phase, "cn0": cn0}
    entry.update(extra)
    return stimulus.satellite_from_dict(entry)


def codes(satellites, count, gain):
    return stimulus.generate(satellites, count, gain=gain, noiseless=True)


def aligned_code_phase(start, chip_rate, length, offset=0.0):
    """Signal code phase at sample 0 so that chip 0 reaches the prompt at start, plus offset."""
    return length - start * chip_rate / SAMPLE_RATE + offset


# ------------------------------------------------------------------------------
# Tracking channels
# ------------------------------------------------------------------------------

@dataclass
class Track:
    """One signal and the channel configuration that tracks it from sample start."""
    satellite: object
    config: model.ChannelConfig


def variant(name, init2):
    """A GIOVE-B code with another register 2 start state, as a further PRN."""
    base = giove.code(name)
    chips = lfsr.gold(base.taps1, base.init1, base.taps2, init2, base.stages, base.length,
                      base.length)
    return giove.Code(name=f"{name}_{init2:x}", taps1=base.taps1, init1=base.init1,
                      taps2=base.taps2, init2=init2, stages=base.stages,
                      length=base.length, chips=chips)


def code_record(code):
    return giove.code(code) if isinstance(code, str) else code


def random_code(name, length, seed):
    """A code record of random chips, for a memory code. Its Gold fields are unused."""
    chips = np.random.default_rng(seed).integers(0, 2, length).astype(np.uint8)
    base = giove.code("e5aq")
    return giove.Code(name=name, taps1=base.taps1, init1=base.init1, taps2=base.taps2,
                      init2=base.init2, stages=base.stages, length=length, chips=chips)


def from_memory(track, pilot_base, data_base):
    """The track with both codes read from the code SRAM at the given base words."""
    config = track.config
    config = replace(config, pilot=replace(config.pilot, memory=1, base=pilot_base),
                     data=replace(config.data, memory=1, base=data_base))
    return Track(track.satellite, config)


def code_words_needed(length):
    return -(-length // model.CODE_WORD_CHIPS)


def chip_times(channel, chips):
    """Samples at which the prompt of a channel running since its start reaches chips."""
    config = channel.config
    period = config.epochs * config.reference().length
    times = [config.start] + channel.boundaries
    counts = np.arange(len(times)) * period
    chips = np.asarray(chips, dtype=np.float64)
    if chips.size and chips.max() > counts[-1]:
        raise AssertionError(f"chip {chips.max()} lies past the channel's last boundary")
    return np.interp(chips, counts, times)


def fetch_windows(channel, generator, word, until, pad=40):
    """Sample ranges in which a generator fetches word, from its start up to sample until.

    Word B is fetched once after the arm, and word B + 1 after the arm and again
    at every wrap. Word B + j (j from 2 on) is fetched once per code period,
    between the generator entering word B + j - 1 and its need of word B + j.
    The generator runs two chips ahead of the prompt, and pad covers that and
    the wait for the arbiter. The window after the arm ends at the start.
    """
    index = word - generator.base
    if not 0 <= index < code_words_needed(generator.length):
        raise AssertionError(f"word {word} is not a word of its code")
    config = channel.config
    windows = [(config.start - ARM_WINDOW, config.start)] if index < 2 else []
    if index == 0:
        return windows
    chip_samples = 3 if config.base_rate > (1 << 30) else 30
    first = model.CODE_WORD_CHIPS * (index - 1)
    known = len(channel.boundaries) * config.epochs * config.reference().length
    period = 1 if index == 1 else 0
    while True:
        begin = period * generator.length + first
        if begin + model.CODE_WORD_CHIPS > known:
            if channel.boundaries and channel.boundaries[-1] >= until:
                break
            raise AssertionError(f"advance the channel past {until} first")
        times = chip_times(channel, [begin - 2, begin + model.CODE_WORD_CHIPS])
        if times[0] > until:
            break
        windows.append((times[0] - pad - 4 * chip_samples, times[1] + pad))
        period += 1
    return windows


def count_before(windows, time, slack):
    """Windows over before time. Raises when one may still be open while a read runs."""
    count = 0
    for begin, end in windows:
        if end < time:
            count += 1
        elif begin <= time + slack:
            raise model.Ambiguous(f"a fetch window {begin:.0f} to {end:.0f} meets the read "
                                  f"at {time}")
    return count


def quiet_read_time(windows, time, slack):
    """First sample from time on at which a read meets no fetch window."""
    while True:
        try:
            count_before(windows, time, slack)
            return time
        except model.Ambiguous:
            time += 50


def track(pilot, data, start, doppler, band="e5a", epochs=1, code_offset=0.0,
          phase_error=0.0, frequency_error=0.0, carrier_phase=0.0, doppler_rate=0.0,
          pilot_secondary=None, data_secondary=None, sec_start=0, loop=None,
          early=8, very_early=16, weights=(1, 0, 0), pll_bandwidth=10.0,
          dll_bandwidth=0.5):
    """A noiseless GIOVE-B pilot and data pair and a channel started on it."""
    chip_rate = stimulus.BANDS[band]["chip_rate"]
    carrier = stimulus.BANDS[band]["carrier"]
    pilot_code, data_code = code_record(pilot), code_record(data)
    length = pilot_code.length
    seconds = start / SAMPLE_RATE
    excess = doppler * seconds + 0.5 * doppler_rate * seconds * seconds
    secondary_periods = max(len(pilot_secondary or ""), 1)
    code_phase = (length * (sec_start % secondary_periods + secondary_periods)
                  - chip_rate * seconds - chip_rate / carrier * excess + code_offset)
    extra = {}
    if pilot_secondary:
        extra["pilot_secondary"] = pilot_secondary
    if data_secondary:
        extra["data_secondary"] = data_secondary
    signal = satellite(pilot="e5aq", data="e5ai", band=band, doppler=doppler,
                       doppler_rate=doppler_rate, code_phase=code_phase,
                       carrier_phase=carrier_phase, weights=tuple(float(w) for w in weights),
                       **extra)
    signal.components[0].chips = data_code.chips
    signal.components[-1].chips = pilot_code.chips
    pilot_angle = np.angle(signal.components[-1].amplitude) / (2 * np.pi)
    integration = epochs * length / chip_rate
    if loop is None:
        loop = model.LoopConfig(
            lock_shift=3, carrier_lock_on=int(0.7 * 65536), carrier_lock_off=int(0.5 * 65536),
            code_lock_on=20000, code_lock_off=10000,
            **pll_coefficients(pll_bandwidth, integration),
            **dll_coefficients(dll_bandwidth, integration, early / 16))

    def generator(code, bits):
        if not bits:
            return model.gold_generator(code)
        word = sum(int(bit) << index for index, bit in enumerate(bits))
        return model.gold_generator(code, len(bits), sec_start % len(bits), word)
    start_phase = carrier_phase + doppler * seconds + pilot_angle + phase_error
    config = model.ChannelConfig(
        pilot=generator(pilot_code, pilot_secondary),
        data=generator(data_code, data_secondary),
        pilot_weights=tuple(weights), data_weights=tuple(weights),
        early=early, very_early=very_early, epochs=epochs,
        base_rate=int(round(chip_rate / SAMPLE_RATE * 2 ** 32)),
        aid_scale=int(round(chip_rate / carrier * 2 ** 28)),
        init_carrier=doppler_word(doppler + frequency_error),
        init_phase=phase_word(start_phase), start=start, loop=loop)
    return Track(signal, config)


def follow(track, earliest, frequency_error=0.0, phase_error=0.0, **changes):
    """The configuration of track moved to the first code epoch after earliest."""
    signal, config = track.satellite, track.config
    length = config.pilot.length
    chip_rate = signal.chip_rate
    start = earliest
    while True:
        phase = float(stimulus.code_chips(signal, start))
        if phase % length < chip_rate / SAMPLE_RATE:
            break
        start += max(1, int((length - phase % length) * SAMPLE_RATE / chip_rate) - 1)
    periods = int(phase // length)
    fraction = phase % length
    rate = float(stimulus.carrier_cycles(signal, start + 1) - stimulus.carrier_cycles(signal, start))
    pilot_angle = np.angle(signal.components[-1].amplitude) / (2 * np.pi)
    carrier = float(stimulus.carrier_cycles(signal, start))

    def moved(generator):
        if not generator.sec_length:
            return generator
        return replace(generator, sec_start=periods % generator.sec_length)
    return replace(config, pilot=moved(config.pilot), data=moved(config.data), start=start,
                   init_code_frac=int(fraction * 2 ** 32) & model.MASK32,
                   init_carrier=doppler_word(rate * SAMPLE_RATE + frequency_error),
                   init_phase=phase_word(carrier + pilot_angle + phase_error), **changes)


# ------------------------------------------------------------------------------
# Entry point
# ------------------------------------------------------------------------------

def load_case(path):
    spec = importlib.util.spec_from_file_location(Path(path).stem, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the input files of one test.")
    parser.add_argument("case", help="case file under dv/tests/cases")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--bands", type=int, default=1)
    args = parser.parse_args(argv)

    case = load_case(args.case)
    scenario = case.build(args.bands)
    scenario.write_files(args.folder)
    dumps = scenario.expected_dumps()
    print(f"{args.case}: {len(dumps)} dumps, {len(scenario.commands)} commands, "
          f"{scenario.segments[-1].first + scenario.finished} samples")
    return 0


if __name__ == "__main__":
    sys.exit(main())
