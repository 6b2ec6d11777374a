# ==============================================================================
# hist_model.py : front-end magnitude histograms and their test scripts
# ==============================================================================

import argparse
import importlib.util
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

# ------------------------------------------------------------------------------
# Register map
# ------------------------------------------------------------------------------

FE_BASE = 0x03000
HIST_CTRL = FE_BASE + 0x000
HIST_WINDOW = FE_BASE + 0x004
HIST_STATUS = FE_BASE + 0x008
IRQ_STATUS = 0x00020
IRQ_ENABLE = 0x00024

ENABLE = 0x1
LENGTH_MASK = 0xFFFFFF
COUNT_MASK = 0x1FFFFFF
RUNNING = 0x1
WINDOWS_SHIFT = 8
IRQ_HIST_READY = 1 << 15
LEVELS = 8
MASK32 = 0xFFFFFFFF


def hist_count(band, level):
    return FE_BASE + 0x040 + 0x20 * band + 4 * level


def byte_lanes(strobes):
    return sum(0xFF << (8 * lane) for lane in range(4) if strobes >> lane & 1)


def magnitude_level(codes):
    """Level k of the codes c, whose magnitude |2c + 1| is 2k + 1."""
    codes = np.asarray(codes, dtype=np.int64)
    return np.where(codes >= 0, codes, -codes - 1)


# ------------------------------------------------------------------------------
# Model
# ------------------------------------------------------------------------------

class Histograms:
    """Histogram state between ticks, as software sees it once a tick has settled.

    RUNNING is left open between a window's start or end and the next tick,
    where the specification does not fix it.
    """

    def __init__(self, num_bands):
        self.num_bands = num_bands
        self.reset()

    def reset(self):
        self.ctrl = 0
        self.length = 0
        self.counting = False
        self.position = 0
        self.counts = np.zeros((self.num_bands, LEVELS), dtype=np.int64)
        self.copies = np.zeros((self.num_bands, LEVELS), dtype=np.int64)
        self.windows = 0
        self.ready = False

    def enabled(self):
        return bool(self.ctrl & ENABLE) and self.length != 0

    def write(self, address, data, strobes=0xF):
        lanes = byte_lanes(strobes)
        if address == HIST_CTRL:
            self.ctrl = ((self.ctrl & ~lanes) | (data & lanes)) & ENABLE
        elif address == HIST_WINDOW:
            self.length = ((self.length & ~lanes) | (data & lanes)) & LENGTH_MASK
        elif address == IRQ_STATUS:
            if data & lanes & IRQ_HIST_READY:
                self.ready = False
            return
        else:
            return

        # The window in progress is dropped and a new one starts at the next tick
        self.counts[:] = 0
        self.position = 0
        self.counting = self.enabled()

    def tick(self, i_codes, q_codes):
        if not self.counting:
            return
        for band in range(self.num_bands):
            self.counts[band, magnitude_level(i_codes[band])] += 1
            self.counts[band, magnitude_level(q_codes[band])] += 1
        self.position += 1
        if self.position == self.length:
            self.copies = self.counts.copy()
            self.counts[:] = 0
            self.position = 0
            self.windows = (self.windows + 1) % 256
            self.ready = True

    def read(self, address):
        """Expected value and compared bits of a register."""
        if address == HIST_CTRL:
            return self.ctrl, MASK32
        if address == HIST_WINDOW:
            return self.length, MASK32
        if address == HIST_STATUS:
            value = self.windows << WINDOWS_SHIFT
            if not self.counting:
                return value, MASK32
            if self.position:
                return value | RUNNING, MASK32
            return value, MASK32 & ~RUNNING
        for band in range(self.num_bands):
            for level in range(LEVELS):
                if address == hist_count(band, level):
                    return int(self.copies[band, level]), MASK32
        raise ValueError(f"no histogram register at {address:#x}")


# ------------------------------------------------------------------------------
# Script
# ------------------------------------------------------------------------------
# The testbench replays one operation a line, with the strobes stopped between
# operations, so every write lies between two known ticks:
#   S n                    drive the next n samples, one tick every three cycles
#   W addr data strb err   APB write, err is the expected PSLVERR
#   R addr value mask err  APB read
#   X n                    n idle cycles
#   Z n addr value         reset for n cycles, then a read in the first cycle after it
#   Q level                irq output
#   T n offset addr data   drive n samples and complete a write offset cycles
#                          after the edge of the last tick

# Cycles from the last tick before a read, enough for a copy to land
SETTLE = 8


class Script:
    def __init__(self, num_bands, samples):
        self.num_bands = num_bands
        self.i_codes = np.asarray(samples[0], dtype=np.int64)
        self.q_codes = np.asarray(samples[1], dtype=np.int64)
        self.model = Histograms(num_bands)
        self.lines = []
        self.next = 0

    def samples(self, count):
        for index in range(self.next, self.next + count):
            self.model.tick(self.i_codes[:, index], self.q_codes[:, index])
        self.next += count
        self.lines.append(f"S {count}")

    def write(self, address, data, strobes=0xF, error=0):
        if not error:
            self.model.write(address, data, strobes)
        self.lines.append(f"W {address:05x} {data & MASK32:08x} {strobes:x} {error}")

    def timed_write(self, count, offset, address, data):
        """A write completing offset cycles from the tick of the count-th sample.

        PREADY is high in the cycle before the completing edge. A tick in that
        cycle still belongs to the window before the write, and a tick at the
        completing edge itself comes after the write.
        """
        before = count if offset >= 1 else count - 1
        for index in range(self.next, self.next + before):
            self.model.tick(self.i_codes[:, index], self.q_codes[:, index])
        self.model.write(address, data)
        for index in range(self.next + before, self.next + count):
            self.model.tick(self.i_codes[:, index], self.q_codes[:, index])
        self.next += count
        self.lines.append(f"T {count} {offset} {address:05x} {data & MASK32:08x}")

    def read(self, address, value=None, mask=MASK32, error=0):
        if value is None:
            value, mask = self.model.read(address)
        self.lines.append(f"R {address:05x} {value & MASK32:08x} {mask & MASK32:08x} {error}")

    def idle(self, cycles=SETTLE):
        self.lines.append(f"X {cycles}")

    def irq_status(self):
        self.read(IRQ_STATUS, IRQ_HIST_READY if self.model.ready else 0, IRQ_HIST_READY)

    def irq(self, level):
        self.lines.append(f"Q {level}")

    def check_all(self):
        """Every histogram register and HIST_READY, after the last tick has settled."""
        self.idle()
        for address in (HIST_CTRL, HIST_WINDOW, HIST_STATUS):
            self.read(address)
        for band in range(self.num_bands):
            for level in range(LEVELS):
                self.read(hist_count(band, level))
        self.irq_status()

    def clear_ready(self):
        self.write(IRQ_STATUS, IRQ_HIST_READY)
        self.irq_status()

    def reset(self, cycles, address):
        """Reset, then a read of address in the first cycle after it."""
        self.model.reset()
        value, _ = self.model.read(address)
        self.lines.append(f"Z {cycles} {address:05x} {value:08x}")

    def save(self, folder):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        packed = np.zeros(self.i_codes.shape[1], dtype=np.int64)
        for band in range(self.num_bands):
            packed |= ((self.i_codes[band] & 0xF) << (8 * band + 4)) \
                | ((self.q_codes[band] & 0xF) << (8 * band))
        (folder / "samples.hex").write_text("\n".join(f"{value:04x}" for value in packed) + "\n")
        (folder / "script.txt").write_text("\n".join(self.lines) + "\n")
        return self.next


# ------------------------------------------------------------------------------
# Samples
# ------------------------------------------------------------------------------

def draw_codes(generator, weights, count):
    """Codes -8 to 7 drawn with weights indexed by code + 8."""
    weights = np.asarray(weights, dtype=np.float64)
    return generator.choice(np.arange(-8, 8), size=count, p=weights / weights.sum())


def load_case(path):
    spec = importlib.util.spec_from_file_location("hist_case", path)
    case = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(case)
    return case


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the samples and script of a histogram test.")
    parser.add_argument("case", help="case file under dv/tests/cases")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--bands", type=int, default=1)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    case = load_case(args.case)
    script = case.build(args.bands, np.random.default_rng(args.seed))
    samples = script.save(args.folder)
    print(f"{args.case}: {len(script.lines)} operations, {samples} samples")
    return 0


if __name__ == "__main__":
    sys.exit(main())
