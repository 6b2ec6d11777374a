# ==============================================================================
# acq_model.py : bit-true acquisition engine and decimator model
# ==============================================================================

import argparse
import importlib.util
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import lfsr
from dv.model import signal as stimulus

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------

PAIR = 15
SNAPSHOT = 16368
SNAPSHOT_INPUT = SNAPSHOT // 2 * PAIR
SNAPSHOT_RATE = stimulus.SAMPLE_RATE * 2 / PAIR
CORRELATORS = 256
PASS_CYCLES = 16668

# Correlators of the engine under test, which only sets the time budgets. A
# reduced engine sweeps a bin in more passes with the same results.
ENGINE_CORRELATORS = CORRELATORS
CAPTURE_CYCLES = SNAPSHOT_INPUT * 3
POWER_SHIFT = 12
CODE_MIN, CODE_MAX = -8, 7
MAX_GOLD_LENGTH = 16383
MAX_MEMORY_LENGTH = 10230
CODE_WORDS = 4096
MASK32 = (1 << 32) - 1

# Registers, offsets from the acquisition block
ACQ_BASE = 0x02000
ACQ_STATUS = 0x000
ACQ_CMD = 0x004
ACQ_SNAP_T0_LO = 0x008
ACQ_SNAP_T0_HI = 0x00C
ACQ_JOB_CODE = 0x020
ACQ_JOB_TAPS = 0x024
ACQ_JOB_INIT = 0x028
ACQ_JOB_BASE = 0x02C
ACQ_JOB_MODE = 0x030
ACQ_JOB_DOPPLER = 0x034
ACQ_JOB_STEP = 0x038
ACQ_JOB_BINS = 0x03C
ACQ_JOB_HYP = 0x040
ACQ_JOB_THRESHOLD = 0x044
ACQ_JOB_TAG = 0x048
ACQ_RES_STATUS = 0x060
ACQ_RES_MAIN = 0x064
ACQ_RES_SECOND = 0x068
ACQ_RES_HYP = 0x06C
ACQ_RES_SECOND_HYP = 0x070
ACQ_RES_T0_LO = 0x074
ACQ_RES_T0_HI = 0x078

CMD_PUSH = 1
CMD_ABORT = 2
CMD_POP = 4

STATUS_JOBS = 0x7
STATUS_RESULTS = 0x7 << 4
STATUS_BUSY = 1 << 8
STATUS_SNAP_VALID = 1 << 9
STATUS_SNAP_BAND = 1 << 10

RESULT_VALID = 1 << 0
RESULT_DETECTED = 1 << 1
RESULT_ABORTED = 1 << 2
RESULT_BAND = 1 << 3
RESULT_BOC = 1 << 4

# Truth kinds of a result check (dv/unit/acq/tb_acq_unit.sv reads the same numbers)
TRUTH_NONE = 0
TRUTH_SIGNAL = 1
TRUTH_NOISE = 2

# T0 of a check: an offset from the segment start, or one of these
SEEN_T0 = -1
ZERO_T0 = -2

# Carrier table of the channels
TABLE_INDEX = np.arange(64)
COS_TABLE = np.floor(6.0 * np.cos(2.0 * np.pi * (TABLE_INDEX + 0.5) / 64) + 0.5).astype(np.int64)
SIN_TABLE = np.floor(6.0 * np.sin(2.0 * np.pi * (TABLE_INDEX + 0.5) / 64) + 0.5).astype(np.int64)


# ------------------------------------------------------------------------------
# Decimator
# ------------------------------------------------------------------------------

def decimate(codes, first, shift, count=SNAPSHOT):
    """Requantized codes of count outputs from input sample first (a pair boundary)."""
    if first % PAIR:
        raise ValueError(f"first sample {first} is not a pair boundary")
    pairs = -(-count // 2)
    levels = 2 * np.asarray(codes[first:first + pairs * PAIR], dtype=np.int64) + 1
    if len(levels) != pairs * PAIR:
        raise ValueError(f"{pairs * PAIR} input samples needed from {first}, "
                         f"{len(levels)} given")
    block = levels.reshape(pairs, PAIR)
    output_a = 2 * block[:, 0:7].sum(axis=1) + block[:, 7]
    output_b = block[:, 7] + 2 * block[:, 8:15].sum(axis=1)
    values = np.stack([output_a, output_b], axis=1).reshape(-1)[:count]
    return np.clip(values >> (shift + 1), CODE_MIN, CODE_MAX)


def snapshot(i_codes, q_codes, first, shift):
    """Snapshot levels sI and sQ of a capture starting at input sample first."""
    return (2 * decimate(i_codes, first, shift) + 1,
            2 * decimate(q_codes, first, shift) + 1)


# ------------------------------------------------------------------------------
# Jobs
# ------------------------------------------------------------------------------

@dataclass
class Job:
    band: int = 0
    memory: bool = False
    length: int = 4092
    stages: int = 13
    taps1: int = 0
    taps2: int = 0
    init1: int = 0
    init2: int = 0
    base: int = 0
    boc: bool = True
    reuse: bool = False
    shift: int = 2
    doppler: int = 0
    step: int = 0
    bins: int = 1
    first: int = 0
    count: int = 256
    threshold: int = 512
    tag: int = 0

    @classmethod
    def gold(cls, code, **fields):
        """A Gold job of the code's registers, with its length unless fields give one."""
        values = dict(length=code.length, stages=code.stages, taps1=code.taps1,
                      taps2=code.taps2, init1=code.init1, init2=code.init2)
        values.update(fields)
        return cls(**values)

    def registers(self):
        """Job register offsets and values, in writing order."""
        return [
            (ACQ_JOB_CODE, (self.length & 0x3FFF) | ((self.stages & 0xF) << 16)
             | (int(self.memory) << 24)),
            (ACQ_JOB_TAPS, (self.taps1 & 0x3FFF) | ((self.taps2 & 0x3FFF) << 16)),
            (ACQ_JOB_INIT, (self.init1 & 0x3FFF) | ((self.init2 & 0x3FFF) << 16)),
            (ACQ_JOB_BASE, self.base & 0xFFF),
            (ACQ_JOB_MODE, (self.band & 1) | (int(self.boc) << 4) | (int(self.reuse) << 8)
             | ((self.shift & 0xF) << 12)),
            (ACQ_JOB_DOPPLER, self.doppler & MASK32),
            (ACQ_JOB_STEP, self.step & MASK32),
            (ACQ_JOB_BINS, self.bins & 0xFF),
            (ACQ_JOB_HYP, (self.first & 0x7FFF) | ((self.count & 0x7FFF) << 16)),
            (ACQ_JOB_THRESHOLD, self.threshold & 0xFFFF),
            (ACQ_JOB_TAG, self.tag & 0xFFFF),
        ]

    def valid(self, num_bands):
        if self.band >= num_bands:
            return False
        two_length = 2 * self.length
        if self.memory:
            if not 1 <= self.length <= MAX_MEMORY_LENGTH:
                return False
            if self.base + -(-self.length // 64) > CODE_WORDS:
                return False
        else:
            if not lfsr.MIN_STAGES <= self.stages <= lfsr.MAX_STAGES:
                return False
            if not 1 <= self.length <= MAX_GOLD_LENGTH:
                return False
            top = 1 << (self.stages - 1)
            for taps in (self.taps1, self.taps2):
                if not taps & top or taps >> self.stages:
                    return False
            for init in (self.init1, self.init2):
                if init >> self.stages:
                    return False
        return self.bins >= 1 and 1 <= self.count <= two_length and self.first < two_length

    def bin_word(self, index):
        return (self.doppler + index * self.step) & MASK32

    def status(self, detected=False, aborted=False):
        return (RESULT_VALID | (RESULT_DETECTED if detected else 0)
                | (RESULT_ABORTED if aborted else 0) | (self.band << 3)
                | (int(self.boc) << 4) | ((self.tag & 0xFFFF) << 16))


def signed32(word):
    word &= MASK32
    return word - (1 << 32) if word >> 31 else word


def doppler_word(hertz):
    """Carrier frequency in cycles per snapshot sample times 2^32, as a register word."""
    return int(round(hertz / SNAPSHOT_RATE * 2 ** 32)) & MASK32


def code_words(chips, base, words=None):
    """Code SRAM words holding the chips from word base on, chip i at bit i mod 64."""
    words = [0] * CODE_WORDS if words is None else list(words)
    for index, chip in enumerate(np.asarray(chips, dtype=np.int64)):
        if chip:
            words[base + index // 64] |= 1 << (index % 64)
    return words


def job_cycles(job, capture=True):
    """Cycles from the push to the result within the budgets of the specification."""
    passes = job.bins * -(-job.count // ENGINE_CORRELATORS)
    fill = 0 if capture else job.length
    return (CAPTURE_CYCLES + PAIR * 3 if capture else 0) + fill + passes * PASS_CYCLES + 1000


def job_chips(job, code_memory=None):
    """Replica chip bits c(i), i = 0 .. L - 1."""
    if job.memory:
        return np.array([(int(code_memory[job.base + index // 64]) >> (index % 64)) & 1
                         for index in range(job.length)], dtype=np.uint8)
    return lfsr.gold(job.taps1, job.init1, job.taps2, job.init2, job.stages, job.length,
                     job.length)


# ------------------------------------------------------------------------------
# Search
# ------------------------------------------------------------------------------

@dataclass
class Result:
    status: int
    main: int = 0
    second: int = 0
    hyp: int = 0
    bin: int = 0
    second_hyp: int = 0
    quarter: int = 0
    floor: int = 0
    t0: int = 0
    powers: np.ndarray = field(default=None, repr=False)

    @property
    def detected(self):
        return bool(self.status & RESULT_DETECTED)

    @property
    def hyp_word(self):
        return (self.hyp & 0x7FFF) | ((self.quarter & 1) << 15) | ((self.bin & 0xFF) << 16)


def replica_quarters(chips, boc):
    """Replica values per quarter chip q = 2j + u, for the sine (and cosine) phase."""
    value = 1 - 2 * np.asarray(chips, dtype=np.int64)
    per_quarter = np.repeat(value, 4)
    quarter = np.tile(np.arange(4), len(value))
    if not boc:
        return [per_quarter]
    half = quarter >> 1
    sine = per_quarter * (1 - 2 * half)
    cosine = sine * (1 - 2 * (quarter & 1))
    return [sine, cosine]


def hypotheses(job):
    return (job.first + np.arange(job.count, dtype=np.int64)) % (2 * job.length)


def wrap_samples(job, hyps):
    """First sample of the second partial sum for each hypothesis."""
    return np.where(hyps > 0, 2 * (2 * job.length - hyps), 4 * job.length)


def wipe_off(snap_i, snap_q, word):
    n = np.arange(SNAPSHOT, dtype=np.int64)
    index = ((n * word) & MASK32) >> 26
    cosine = COS_TABLE[index]
    sine = SIN_TABLE[index]
    return snap_i * cosine + snap_q * sine, snap_q * cosine - snap_i * sine


def powers(job, snap_i, snap_q, chips, split=True, quarters=True):
    """R(b, h) and U(b, h) for every bin and hypothesis of the job, in processing order.

    With split False the difference of the partial sums is left out, and with
    quarters False the quarter cells, as checks that a case depends on them.
    """
    return power_tables(job, [(snap_i, snap_q)], chips, split, quarters=quarters)[0]


def combine_cells(own, quarter):
    """R and U from the powers of the own and quarter cells of a window.

    The last hypothesis of a window has no quarter cell.
    """
    quarter = np.array(quarter, copy=True)
    quarter[..., -1] = 0
    return np.maximum(own, quarter) >> POWER_SHIFT, (quarter > own).astype(np.int64)


def cell_power(sums, split):
    """max(P+, P-) of a cell from its sums [replica][I1, I2, Q1, Q2]."""
    plus = 0
    minus = 0
    for number, (i_one, i_two, q_one, q_two) in enumerate(sums):
        weight = 2 if number == 0 else 1
        plus = plus + weight * ((i_one + i_two) ** 2 + (q_one + q_two) ** 2)
        minus = minus + weight * ((i_one - i_two) ** 2 + (q_one - q_two) ** 2)
    return np.maximum(plus, minus) if split else plus


def power_tables(job, snapshots, chips, split=True, chunk=512, quarters=True):
    """R(b, h) and U(b, h) of one job on each of several snapshots, sharing the replicas."""
    tables = []
    for own, quarter in cell_tables(job, snapshots, chips, split, chunk, quarters):
        tables.append(combine_cells(own, quarter))
    return tables


def cell_tables(job, snapshots, chips, split=True, chunk=512, quarters=True):
    """Powers of the own and quarter cells of every bin and hypothesis, on each snapshot.

    The quarter cell of the last hypothesis pairs it with the hypothesis after
    the window, so a narrower window can be cut from these tables.
    """
    replica_tables = replica_quarters(chips, job.boc)
    period = 4 * job.length
    n = np.arange(SNAPSHOT, dtype=np.int64)

    # Wiped-off samples of every snapshot and bin as columns, I then Q
    columns = []
    for snap_i, snap_q in snapshots:
        for index in range(job.bins):
            x_i, x_q = wipe_off(np.asarray(snap_i, dtype=np.int64),
                                np.asarray(snap_q, dtype=np.int64), job.bin_word(index))
            columns += [x_i, x_q]
    wiped = np.stack(columns, axis=1).astype(np.float64)
    cells = len(snapshots) * job.bins

    own_table = np.zeros((cells, job.count), dtype=np.int64)
    quarter_table = np.zeros((cells, job.count), dtype=np.int64)
    beyond = (job.first + np.arange(job.count + 1, dtype=np.int64)) % (2 * job.length)
    for start in range(0, job.count, chunk):
        # One hypothesis past the chunk, the neighbour of its last
        stop = min(start + chunk, job.count) + 1
        part = beyond[start:stop]
        quarter = (2 * part[:, None] + n[None, :]) % period
        first = n[None, :] < wrap_samples(job, part)[:, None]
        sums = []
        for table in replica_tables:
            replica = table[quarter].astype(np.float64)
            # Sums are integers below 2^22, exact in double precision
            total = np.rint(replica @ wiped).astype(np.int64)
            sum1 = np.rint((replica * first) @ wiped).astype(np.int64)
            sum2 = total - sum1
            sums.append([sum1[:, 0::2], sum2[:, 0::2], sum1[:, 1::2], sum2[:, 1::2]])

        size = len(part) - 1
        own = cell_power([[value[:size] for value in replica] for replica in sums], split)
        quarter_power = np.zeros_like(own)
        if job.boc and quarters:
            pairs = size
            sine, cosine = sums
            sine_next = [(value[:pairs] + value[1:pairs + 1] + other[:pairs]
                          - other[1:pairs + 1]) // 2 for value, other in zip(sine, cosine)]
            cosine_next = [(value[1:pairs + 1] - value[:pairs] - other[:pairs]
                            - other[1:pairs + 1]) // 2 for value, other in zip(sine, cosine)]

            # Before hypothesis 0 the whole sums, the second ones zero
            whole = (part[1:pairs + 1] == 0)[:, None]
            for shifted in (sine_next, cosine_next):
                for one, two in ((0, 1), (2, 3)):
                    shifted[one] = np.where(whole, shifted[one] + shifted[two], shifted[one])
                    shifted[two] = np.where(whole, 0, shifted[two])
            quarter_power[:pairs] = cell_power([sine_next, cosine_next], split)
        own_table[:, start:start + size] = own.T
        quarter_table[:, start:start + size] = quarter_power.T
    return [(own_table[index * job.bins:(index + 1) * job.bins],
             quarter_table[index * job.bins:(index + 1) * job.bins])
            for index in range(len(snapshots))]


def circular_distance(first, second, two_length):
    difference = np.abs(np.asarray(first, dtype=np.int64) - second) % two_length
    return np.minimum(difference, two_length - difference)


def detection(job, main, floor):
    """Main peak against the rest of its bin, floor being the sum of the whole bin."""
    rest = int(floor) - int(main)
    return int(main) > 0 and 256 * (job.count - 1) * int(main) >= job.threshold * rest


def peak_search(job, table, flags=None, circular=True, any_bin=False):
    """Main and second peak of R(b, h) laid out as [bin, i], and the detection.

    circular False and any_bin True give wrong variants of the rules, as
    checks that a case tells them apart.
    """
    hyps = hypotheses(job)
    flat = int(np.argmax(table))
    best_bin, best_index = divmod(flat, job.count)
    main = int(table[best_bin, best_index])
    main_hyp = int(hyps[best_index])
    quarter = 0 if flags is None else int(flags[best_bin, best_index])
    floor = int(table[best_bin].sum())
    detected = detection(job, main, floor)

    if circular:
        far = circular_distance(hyps, main_hyp, 2 * job.length) > 2
    else:
        far = np.abs(hyps - main_hyp) > 2
    if any_bin:
        others = np.where(far[None, :], table, -1)
        others[best_bin, best_index] = -1
        flat = int(np.argmax(others))
        other_bin, index = divmod(flat, job.count)
        second = int(others[other_bin, index])
        return Result(status=job.status(detected=detected), main=main, second=second,
                      hyp=main_hyp, bin=best_bin, second_hyp=int(hyps[index]),
                      quarter=quarter, floor=floor)
    second = second_hyp = 0
    if far.any():
        row = np.where(far, table[best_bin], -1)
        index = int(np.argmax(row))
        second = int(row[index])
        second_hyp = int(hyps[index])

    return Result(status=job.status(detected=detected), main=main, second=second,
                  hyp=main_hyp, bin=best_bin, second_hyp=second_hyp, quarter=quarter,
                  floor=floor)


def search(job, snap_i, snap_q, chips, t0=0):
    return search_many(job, [(snap_i, snap_q)], chips, [t0])[0]


def search_many(job, snapshots, chips, starts):
    """Results of one job on each snapshot, the snapshot of start count starts[k] at k."""
    results = []
    for (table, flags), t0 in zip(power_tables(job, snapshots, chips), starts):
        result = peak_search(job, table, flags)
        result.t0 = t0
        result.powers = table
        results.append(result)
    return results


def aborted(job):
    return Result(status=job.status(aborted=True))


# ------------------------------------------------------------------------------
# Floating-point truth of a trial
# ------------------------------------------------------------------------------

@dataclass
class Trial:
    """One signal or noise-only input segment and the truth of its capture."""
    seed: int
    i_codes: np.ndarray
    q_codes: np.ndarray
    satellite: stimulus.Satellite = None

    def true_hypothesis(self, first, length):
        """Half chips at input sample first, where snapshot sample 0 begins."""
        if self.satellite is None:
            return 0.0
        phase = float(stimulus.code_chips(self.satellite, np.array([float(first)]))[0])
        return (2.0 * phase) % (2 * length)

    def true_word(self):
        if self.satellite is None:
            return 0.0
        return self.satellite.doppler / SNAPSHOT_RATE * 2 ** 32


def satellite(chips, doppler, code_phase, cn0, symbols=None, weights=(0.0, 1.0, 0.0),
              carrier_phase=0.0):
    """One E1 code, with one symbol (0 or 1) per code period when symbols are given."""
    part = stimulus.Component(chips=np.asarray(chips, dtype=np.uint8), secondary=symbols,
                              weights=weights)
    return stimulus.Satellite(components=[part], carrier=stimulus.E1_CARRIER,
                              chip_rate=1.023e6, doppler=doppler, carrier_phase=carrier_phase,
                              code_phase=code_phase, cn0=cn0)


def phase_for(hypothesis, doppler, first=None):
    """Code phase at input sample 0 that puts the half chip hypothesis at input sample first."""
    first = CAPTURE_OFFSET if first is None else first
    chip_rate = 1.023e6 * (1.0 + doppler / stimulus.E1_CARRIER)
    return hypothesis / 2 - first * chip_rate / stimulus.SAMPLE_RATE


def trial_of(satellites, seed, gain, count=None):
    """Quantized samples of the satellites with noise. The first one is the truth."""
    count = SEGMENT_LENGTH if count is None else count
    i_codes, q_codes = stimulus.generate(satellites, count, gain=gain, seed=seed)
    return Trial(seed=seed, i_codes=i_codes, q_codes=q_codes,
                 satellite=satellites[0] if satellites else None)


def signal_trial(seed, chips, start, count, doppler, carrier_phase, cn0, gain,
                 symbols=None, weights=(0.0, 1.0, 0.0), code_phase=0.0):
    """Samples of one satellite with noise, sample 0 at input sample start."""
    source = satellite(chips, doppler, code_phase, cn0, symbols, weights, carrier_phase)
    i_codes, q_codes = stimulus.generate([source], count, start=start, gain=gain, seed=seed)
    return Trial(seed=seed, i_codes=i_codes, q_codes=q_codes, satellite=source)


def noise_trial(seed, count, gain):
    i_codes, q_codes = stimulus.generate([], count, gain=gain, seed=seed)
    return Trial(seed=seed, i_codes=i_codes, q_codes=q_codes)


# ------------------------------------------------------------------------------
# Command script of tb_acq_unit
# ------------------------------------------------------------------------------

# The testbench starts a loaded segment on a pair boundary, and a job pushed
# at once starts before the next one, so its capture begins one pair later.
CAPTURE_OFFSET = PAIR
SEGMENT_SLACK = 3 * PAIR
SEGMENT_LENGTH = CAPTURE_OFFSET + SNAPSHOT_INPUT + SEGMENT_SLACK


class Script:
    def __init__(self, folder, num_bands=2):
        self.folder = Path(folder)
        self.folder.mkdir(parents=True, exist_ok=True)
        self.num_bands = num_bands
        self.lines = []
        self.segments = 0
        self.stretch = 1.0

    def line(self, text):
        self.lines.append(text)

    def comment(self, text):
        self.line(f"# {text}")

    def limit(self, cycles):
        self.line(f"limit {cycles * -(-CORRELATORS // ENGINE_CORRELATORS)}")

    def reset(self, cycles=4):
        self.line(f"reset {cycles}")

    def idle(self, cycles):
        self.line(f"idle {cycles}")

    def load(self, band, trial):
        """Plays the trial's samples from the next pair boundary on."""
        name = f"segment{self.segments}.hex"
        self.segments += 1
        stimulus.write_samples(self.folder / name, trial.i_codes, trial.q_codes)
        self.line(f"load {band} {len(trial.i_codes)} {name}")

    def code(self, band, words):
        """Contents of the band's code SRAM, 4,096 words of 64 chips."""
        name = f"code{band}_{self.segments}.hex"
        self.segments += 1
        text = "\n".join(f"{int(word) & ((1 << 64) - 1):016x}" for word in words)
        (self.folder / name).write_text(text + "\n")
        self.line(f"code {band} {name}")

    def fill_hold(self, band, hold):
        self.line(f"fill_hold {band} {int(hold)}")

    def write(self, offset, value, error=False, strobes=0xF):
        self.line(f"write {offset:03x} {value & MASK32:08x} {strobes:x} {int(error)}")

    def read(self, offset, value=0, mask=MASK32, error=False):
        self.line(f"read {offset:03x} {value & MASK32:08x} {mask & MASK32:08x} {int(error)}")

    def poll(self, offset, value, mask, cycles):
        self.line(f"poll {offset:03x} {value:08x} {mask:08x} {cycles}")

    def job(self, job, previous=None):
        for offset, value in job.registers():
            if previous is None or dict(previous.registers())[offset] != value:
                self.write(offset, value)

    def push(self, error=False):
        self.write(ACQ_CMD, CMD_PUSH, error)

    def abort(self):
        self.write(ACQ_CMD, CMD_ABORT)

    def pop(self, error=False):
        self.write(ACQ_CMD, CMD_POP, error)

    def recover(self):
        self.line("recover")

    def wait_done(self, cycles):
        self.line(f"wait_done {int(cycles * self.stretch)}")

    def gaps(self, every, cycles):
        """Strobe gaps of cycles more cycles after every every-th strobe."""
        self.stretch = 1.0 + cycles / (3.0 * every) + 0.02
        self.line(f"gaps {every} {cycles}")

    def events(self, done, full):
        self.line(f"events {done} {full}")

    def snap_t0(self, band, offset):
        self.line(f"snap_t0 {band} {offset}")

    def race(self, name, first, last, candidates):
        """ABORT from first to last cycles after the end measured as lap name."""
        self.candidates(candidates)
        self.line(f"race {name} {first} {last} {len(candidates)}")

    def start_t0(self, event):
        """The last result's T0 follows the start after ACQ_DONE event number event."""
        self.line(f"start_t0 {event}")

    def tag_result(self, tag, expected):
        """The own result of the job with this tag, for random traffic."""
        self.line(f"tag_result {tag} {expected.status & MASK32:08x} {expected.main} "
                  f"{expected.second} {expected.hyp_word:08x} {expected.second_hyp:08x}")

    def push_any(self):
        self.line("push_any")

    def pop_any(self):
        self.line("pop_any")

    def drain(self, cycles):
        self.line(f"drain {cycles}")

    def tally_start(self):
        self.line("tally_start")

    def tally(self):
        self.line("tally")

    def mark(self, name):
        self.line(f"mark {name}")

    def lap(self, name):
        self.line(f"lap {name}")

    def per_bin(self, one_bin, two_bins, limit):
        self.line(f"per_bin {one_bin} {two_bins} {limit}")

    def result(self, label, candidates):
        """candidates: (band, t0 offset or -1, expected Result, status mask, exact, truth)."""
        self.candidates(candidates)
        self.line(f"result {label} {len(candidates)}")

    def candidates(self, candidates):
        for number, entry in enumerate(candidates):
            band, offset, expected, mask, exact, truth = entry
            kind, seed, two_length, hyp_milli, bin_milli = truth or (TRUTH_NONE, 0, 1, 0, 0)
            self.line(f"cand {number} {band} {offset} {expected.status & MASK32:08x} "
                      f"{mask & MASK32:08x} {expected.main} {expected.second} "
                      f"{expected.hyp_word:08x} {expected.second_hyp:08x} {int(exact)} "
                      f"{kind} {seed} {two_length} {hyp_milli} {bin_milli}")

    def summary(self, kind, allowed):
        self.line(f"summary {kind} {allowed}")

    def save(self):
        (self.folder / "commands.txt").write_text("\n".join(self.lines) + "\n")


def expect_capture(script, label, job, trial, chips, truth_kind=TRUTH_NONE, exact=True):
    """Result check of a job that captures the trial's segment right after its load."""
    first = CAPTURE_OFFSET
    snap_i, snap_q = snapshot(trial.i_codes, trial.q_codes, first, job.shift)
    expected = search(job, snap_i, snap_q, chips)
    truth = None
    if truth_kind != TRUTH_NONE:
        true_hyp = trial.true_hypothesis(first, job.length)
        true_bin = (trial.true_word() - signed32(job.doppler)) / signed32(job.step)
        truth = (truth_kind, trial.seed, 2 * job.length, int(round(1000 * true_hyp)),
                 int(round(1000 * true_bin)))
    script.result(label, [(job.band, first, expected, MASK32, exact, truth)])
    return expected


# ------------------------------------------------------------------------------
# Case files
# ------------------------------------------------------------------------------

def load_case(path):
    spec = importlib.util.spec_from_file_location(Path(path).stem, path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the command script of a tb_acq_unit test.")
    parser.add_argument("case", help="case file under dv/tests/cases")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--bands", type=int, default=2)
    parser.add_argument("--correlators", type=int, default=CORRELATORS,
                        help="correlators of the engine, for the time budgets only")
    parser.add_argument("options", nargs="*", help="name=value options of the case")
    args = parser.parse_intermixed_args(argv)

    # The cases import this file as a package module, which is another copy
    # when it runs as a script
    for module in (sys.modules[__name__], importlib.import_module("dv.model.acq_model")):
        module.ENGINE_CORRELATORS = args.correlators

    options = {}
    for option in args.options:
        name, _, value = option.partition("=")
        options[name] = value
    case = load_case(args.case)
    script = Script(args.folder, args.bands)
    case.build(script, options)
    script.save()
    print(f"{args.case}: {len(script.lines)} commands, {script.segments} segments")
    return 0


if __name__ == "__main__":
    sys.exit(main())
