#!/usr/bin/env python3
# ==============================================================================
# code_cases.py : stimulus and expected outputs of the code unit testbench
# ==============================================================================

import argparse
import random
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT))

from dv.model.lfsr import gold  # noqa: E402

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------

FRACTION = 1 << 32
RATE_MAX = 0xE0000000 - 1
SEC_MAX = 100
START_MARGIN = 16
CODE_WORDS = 4096
WORD_BITS = 64
MEMORY_MAX = 10230

# Sample check modes
NO_CHECK = 0
CHECK_RUN = 1
CHECK_QUIET = 2

# Actions in a sample
NO_ACTION = 0
ARM = 1
START = 2

# Nominal rates for 1.023 and 10.23 Mcps codes, a fast rate near the limit and
# a hold, as a retarding slew gives
RATES = (0x0888_8889, 0x5555_5555, 0xD999_9999, 0)


# ------------------------------------------------------------------------------
# Codes
# ------------------------------------------------------------------------------

class Generator:
    """One generator of an assignment, with its primary period and secondary bits."""

    def __init__(self, rng, stages, length, sec_length):
        self.stages = stages
        self.length = length
        self.taps1 = (1 << (stages - 1)) | rng.getrandbits(stages - 1)
        self.taps2 = (1 << (stages - 1)) | rng.getrandbits(stages - 1)
        self.init1 = rng.getrandbits(stages)
        self.init2 = rng.getrandbits(stages)
        self.sec_length = sec_length
        self.sec_start = rng.randrange(sec_length) if sec_length else rng.randrange(SEC_MAX)
        self.sec_bits = rng.getrandbits(SEC_MAX)
        self.period = gold(self.taps1, self.init1, self.taps2, self.init2, stages, length, length)

    def value(self, absolute):
        """Chip value of absolute chip index a, secondary bit applied."""
        primary = int(self.period[absolute % self.length])
        if self.sec_length == 0:
            return primary
        sec_index = (self.sec_start + absolute // self.length) % self.sec_length
        return primary ^ ((self.sec_bits >> sec_index) & 1)

    def fields(self):
        values = (self.stages, self.length, self.taps1, self.init1, self.taps2, self.init2,
                  self.sec_length, self.sec_start)
        return (" ".join(f"{value:x}" for value in values) + f" {self.sec_bits:025x}"
                + f" {int(self.memory):x} {self.base:x}")

    memory = False
    base = 0


class MemoryGenerator(Generator):
    """A memory code of the image: chip i is bit i mod 64 of word base + i div 64."""

    def __init__(self, rng, image, length, sec_length, base=None):
        words = (length + WORD_BITS - 1) // WORD_BITS
        self.memory = True
        self.base = rng.randrange(CODE_WORDS - words + 1) if base is None else base
        self.length = length
        # Gold fields are not used and may hold anything
        self.stages = rng.randrange(16)
        self.taps1 = rng.getrandbits(14)
        self.taps2 = rng.getrandbits(14)
        self.init1 = rng.getrandbits(14)
        self.init2 = rng.getrandbits(14)
        self.sec_length = sec_length
        self.sec_start = rng.randrange(sec_length) if sec_length else rng.randrange(SEC_MAX)
        self.sec_bits = rng.getrandbits(SEC_MAX)
        self.period = [(image[self.base + i // WORD_BITS] >> (i % WORD_BITS)) & 1
                       for i in range(length)]
        image_used.update(range(self.base, self.base + words))


# Words that some memory code reads, written to the code SRAM by the testbench
image_used = set()


# Stages, primary length and secondary length of each generator shape. Short
# codes give many epochs and secondary wraps within a run.
SHAPES = (
    (10, 7, 5),
    (13, 13, 100),
    (14, 1, 3),
    (11, 30, 0),
    (12, 50, 1),
    (14, 2, 7),
    (10, 1023, 20),
    (13, 4092, 25),
    (14, 5, 100),
)


# Primary and secondary lengths of memory codes: within a word, whole words,
# and one to three chips into a last word
MEMORY_SHAPES = (
    (1, 0),
    (5, 3),
    (63, 0),
    (64, 7),
    (65, 0),
    (129, 2),
    (130, 0),
    (131, 100),
    (200, 0),
    (MEMORY_MAX, 0),
)


def make_generator(rng, image):
    if image is not None and rng.random() < 0.5:
        return MemoryGenerator(rng, image, *rng.choice(MEMORY_SHAPES))
    return Generator(rng, *rng.choice(SHAPES))


def make_assignment(rng, image=None):
    return make_generator(rng, image), make_generator(rng, image)


# ------------------------------------------------------------------------------
# Replica
# ------------------------------------------------------------------------------

# Cases that every run must reach
reached = {"taps before chip 0": 0, "samples after a secondary wrap": 0, "samples of a length-1 code": 0}
memory_reached = {"samples of a memory code": 0, "memory code wraps": 0, "memory word crossings": 0}


def replica(generator, absolute, fraction, offset, weights):
    position = fraction + offset * (1 << 28)
    carry = position // FRACTION
    phase = position % FRACTION
    chip_index = absolute + carry
    if chip_index < 0:
        reached["taps before chip 0"] += 1
        return 0
    chip = generator.value(chip_index)
    boc1 = 1 if phase < (1 << 31) else -1
    boc6 = 1 if (12 * phase // FRACTION) % 2 == 0 else -1
    w0, w1, w6 = weights
    return (1 - 2 * chip) * (w0 + w1 * boc1 + w6 * boc6)


def random_weights(rng):
    return tuple(rng.randint(-8, 7) for _ in range(3))


def random_spacing(rng):
    early = rng.randint(1, 16)
    return early, rng.randint(early, 32)


# ------------------------------------------------------------------------------
# Channel timeline
# ------------------------------------------------------------------------------

class Channel:
    def __init__(self, rng):
        self.rng = rng
        self.idle(0)

    def idle(self, sample):
        self.state = "quiet"
        self.next_arm = sample + self.rng.randint(0, 20)
        self.start_at = None
        self.assignment = None

    def arm(self, sample, assignment):
        self.state = "armed"
        self.assignment = assignment
        self.weights_pilot = random_weights(self.rng)
        self.weights_data = random_weights(self.rng)
        self.spacing = random_spacing(self.rng)
        self.start_at = sample + START_MARGIN + self.rng.choice((0, 0, 1, 7, 14))
        # Some arms are followed by a second one while armed
        self.rearm_at = sample + self.rng.randint(1, 10) if self.rng.random() < 0.3 else None

    def start(self, sample):
        self.state = "run"
        self.absolute = 0
        self.fraction = self.rng.getrandbits(32)
        self.rate = self.rng.choice(RATES)
        self.run_until = sample + self.rng.randint(150, 1200)
        self.previous_absolute = 0


def build(seed, channel_count, sample_count, image=None):
    rng = random.Random(seed)
    assignments = []
    lines = []
    reset_sample = sample_count // 2 + rng.randint(-100, 100)
    channels = [Channel(rng) for _ in range(channel_count)]

    for sample in range(sample_count):
        reset = sample == reset_sample
        if reset:
            for channel in channels:
                channel.idle(sample)

        for number, channel in enumerate(channels):
            action = NO_ACTION
            assignment_id = 0
            advance = rng.getrandbits(1)
            fraction = rng.getrandbits(32)
            weights_pilot = random_weights(rng)
            weights_data = random_weights(rng)
            spacing = (rng.randint(0, 31), rng.randint(0, 63))
            boundary = 0
            mode = NO_CHECK if channel.state == "stopped" else CHECK_QUIET
            expected = [0] * 10

            # Arm, re-arm and start
            if channel.state in ("quiet", "stopped") and sample == channel.next_arm:
                assignments.append(make_assignment(rng, image))
                channel.arm(sample, len(assignments) - 1)
                action, assignment_id = ARM, channel.assignment
                mode = CHECK_QUIET
            elif channel.state == "armed" and sample == channel.rearm_at:
                assignments.append(make_assignment(rng, image))
                channel.assignment = len(assignments) - 1
                channel.start_at = max(channel.start_at, sample + START_MARGIN)
                channel.rearm_at = None
                action, assignment_id = ARM, channel.assignment
            elif channel.state == "armed" and sample == channel.start_at:
                channel.start(sample)
                action = START

            # An armed channel holds the running fields of its commit
            if channel.state == "armed":
                weights_pilot = channel.weights_pilot
                weights_data = channel.weights_data
                spacing = channel.spacing
            elif channel.state == "run" and sample >= channel.run_until:
                # Restart with a new arm, or stop with no signal to the unit
                if rng.random() < 0.5:
                    assignments.append(make_assignment(rng, image))
                    channel.arm(sample, len(assignments) - 1)
                    action, assignment_id = ARM, channel.assignment
                    mode = CHECK_QUIET
                else:
                    channel.state = "stopped"
                    channel.next_arm = sample + rng.randint(5, 40)
                    mode = NO_CHECK

            # Code NCO of a running channel
            if channel.state == "run":
                if action != START:
                    total = channel.fraction + channel.rate
                    channel.fraction = total % FRACTION
                    channel.absolute += total // FRACTION
                    if rng.random() < 0.02:
                        channel.rate = rng.choice(RATES + (rng.randint(0, RATE_MAX),))
                    if rng.random() < 0.02:
                        channel.weights_pilot = random_weights(rng)
                        channel.weights_data = random_weights(rng)
                        channel.spacing = random_spacing(rng)
                        boundary = 1
                pilot, data = assignments[channel.assignment]
                # chip_advance on the start sample must be ignored
                if action == START:
                    advance = rng.getrandbits(1)
                else:
                    advance = channel.absolute - channel.previous_absolute
                channel.previous_absolute = channel.absolute
                fraction = channel.fraction
                weights_pilot = channel.weights_pilot
                weights_data = channel.weights_data
                spacing = channel.spacing
                mode = CHECK_RUN

                early, very_early = spacing
                offsets = (-very_early, -early, 0, early, very_early)
                pilot_chip = channel.absolute % pilot.length
                data_chip = channel.absolute % data.length
                moved = action != START and advance == 1
                for generator in (pilot, data):
                    periods = channel.absolute // generator.length
                    if generator.sec_length and generator.sec_start + periods >= generator.sec_length:
                        reached["samples after a secondary wrap"] += 1
                    if generator.length == 1:
                        reached["samples of a length-1 code"] += 1
                    if generator.memory:
                        memory_reached["samples of a memory code"] += 1
                        if moved and channel.absolute % generator.length == 0:
                            memory_reached["memory code wraps"] += 1
                        elif moved and channel.absolute % generator.length % WORD_BITS == 0:
                            memory_reached["memory word crossings"] += 1
                expected = [pilot_chip, data_chip,
                            int(moved and pilot_chip == 0), int(moved and data_chip == 0)]
                expected += [replica(pilot, channel.absolute, fraction, offset, weights_pilot)
                             for offset in offsets]
                expected.append(replica(data, channel.absolute, fraction, 0, weights_data))

            fields = [sample, int(reset), number, mode, action, assignment_id, advance,
                      fraction, *weights_pilot, *weights_data, *spacing, boundary, *expected]
            lines.append(" ".join(str(value) for value in fields))

    return assignments, lines


# ------------------------------------------------------------------------------
# Memory-code wraps of a whole band
# ------------------------------------------------------------------------------

# Every generator of the band has one length per phase, and all start on one
# sample at 1/3 chip per sample, so all 24 cross words and wrap together. The
# last phase wraps a full-length code with one chip in its last word.
WRAP_PHASES = ((129, 2400), (130, 2400), (131, 2400), (159 * WORD_BITS + 1, 30600))
WRAP_RATE = 0x5555_5555


def build_wrap(seed, channel_count, image):
    rng = random.Random(seed)
    assignments = []
    lines = []
    sample = 0
    for length, duration in WRAP_PHASES:
        arm_sample = sample
        start_sample = arm_sample + START_MARGIN
        start_fraction = rng.getrandbits(32)
        setups = []
        for _ in range(channel_count):
            pilot = MemoryGenerator(rng, image, length, rng.choice((0, 0, 3, 100)))
            data = MemoryGenerator(rng, image, length, rng.choice((0, 0, 5)))
            assignments.append((pilot, data))
            setups.append((len(assignments) - 1, random_weights(rng), random_weights(rng),
                           random_spacing(rng)))
        absolute = 0
        fraction = start_fraction
        previous = 0
        for sample in range(arm_sample, start_sample + duration):
            advance_all = 0
            if sample > start_sample:
                total = fraction + WRAP_RATE
                fraction = total % FRACTION
                absolute += total // FRACTION
                advance_all = absolute - previous
                previous = absolute
            for number, (assignment_id, weights_pilot, weights_data, spacing) in enumerate(setups):
                pilot, data = assignments[assignment_id]
                action = NO_ACTION
                mode = CHECK_QUIET
                expected = [0] * 10
                advance = advance_all
                line_fraction = fraction
                if sample == arm_sample:
                    action = ARM
                elif sample < start_sample:
                    advance = rng.getrandbits(1)
                    line_fraction = rng.getrandbits(32)
                else:
                    mode = CHECK_RUN
                    if sample == start_sample:
                        action = START
                        advance = rng.getrandbits(1)
                    moved = action != START and advance == 1
                    early, very_early = spacing
                    offsets = (-very_early, -early, 0, early, very_early)
                    pilot_chip = absolute % pilot.length
                    data_chip = absolute % data.length
                    if moved and pilot_chip == 0:
                        memory_reached["memory code wraps"] += 1
                    elif moved and pilot_chip % WORD_BITS == 0:
                        memory_reached["memory word crossings"] += 1
                    memory_reached["samples of a memory code"] += 1
                    expected = [pilot_chip, data_chip,
                                int(moved and pilot_chip == 0), int(moved and data_chip == 0)]
                    expected += [replica(pilot, absolute, line_fraction, offset, weights_pilot)
                                 for offset in offsets]
                    expected.append(replica(data, absolute, line_fraction, 0, weights_data))
                fields = [sample, 0, number, mode, action, assignment_id if action == ARM else 0,
                          advance, line_fraction, *weights_pilot, *weights_data, *spacing, 0,
                          *expected]
                lines.append(" ".join(str(value) for value in fields))
        sample += 1
    return assignments, lines, sample


def main(argv=None):
    parser = argparse.ArgumentParser(
        description="Write code_cfg.txt, code_memory.txt and code_samples.txt.")
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--channels", type=int, default=3)
    parser.add_argument("--samples", type=int, default=12000)
    parser.add_argument("--memory", action="store_true", help="mix memory codes into the cases")
    parser.add_argument("--wrap", action="store_true",
                        help="every generator on memory codes of L mod 64 = 1, 2 and 3")
    args = parser.parse_args(argv)

    image = None
    if args.memory or args.wrap:
        image_rng = random.Random(args.seed + 1000)
        image = [image_rng.getrandbits(WORD_BITS) for _ in range(CODE_WORDS)]

    if args.wrap:
        assignments, lines, samples = build_wrap(args.seed, args.channels, image)
        checks = memory_reached
    else:
        assignments, lines = build(args.seed, args.channels, args.samples, image)
        samples = args.samples
        checks = dict(reached, **memory_reached) if image is not None else reached

    folder = Path(args.folder)
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / "code_cfg.txt", "w") as handle:
        handle.write(f"{len(assignments)}\n")
        for pilot, data in assignments:
            handle.write(f"{pilot.fields()} {data.fields()}\n")
    with open(folder / "code_memory.txt", "w") as handle:
        handle.write(f"{len(image_used)}\n")
        for address in sorted(image_used):
            handle.write(f"{address:x} {image[address]:016x}\n")
    with open(folder / "code_samples.txt", "w") as handle:
        handle.write(f"{args.channels} {samples}\n")
        handle.write("\n".join(lines) + "\n")

    for case, count in checks.items():
        print(f"{case}: {count}")
    missing = [case for case, count in checks.items() if count == 0]
    if missing:
        print(f"not reached: {', '.join(missing)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
