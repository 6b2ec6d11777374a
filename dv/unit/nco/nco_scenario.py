#!/usr/bin/env python3
# ==============================================================================
# nco_scenario.py : directed NCO scenarios and their expected values
# ==============================================================================

import argparse
import sys

MASK = (1 << 32) - 1
SLOT_SHIFT = 24
STEP_MAX = 1 << 29

# A word written after sample s is issued in the next tick cycle, so it is at
# least 32 cycles ahead of the tick of sample s + 12 at three cycles a sample.
WRITE_LEAD = 12

# Arm to start, at least 48 cycles
ARM_LEAD = 17

RATE_GPS = 0x0888_8889  # 1/30 chip per sample
RATE_E5 = 0x5555_5555  # 1/3 chip per sample
RATE_HIGH = 0xDFFF_FF00  # just below 7/8 chip per sample


def signed32(value):
    value &= MASK
    return value - (1 << 32) if value & (1 << 31) else value


def aid_term(carrier, scale):
    return (carrier * scale + (1 << 27)) >> 28


def clamp_rate(base, total):
    low = base - (base >> 7)
    high = base + (base >> 7)
    return min(max(total, low), high)


class Channel:
    """Sample-level NCO of one channel, written from the datapath specification."""

    def __init__(self, number):
        self.number = number
        self.cfg = None
        self.live = False
        self.loop_carrier = 0
        self.loop_code = 0
        self.ovr_carrier = 0
        self.ovr_code = 0
        self.slot = None
        self.command = 0
        self.left = 0
        self.theta = 0
        self.cycles = 0
        self.frac = 0
        self.chip = 0
        self.carrier = 0
        self.code = 0
        self.rate = 0
        # (sample, field, value) changes of the pending sources and running fields
        self.changes = []

    def source_at(self, field, sample, default):
        value = default
        for stamp, name, new in self.changes:
            if name == field and stamp <= sample:
                value = new
        return value

    def pending_set(self, boundary):
        """Pending set taken at a boundary: changes up to boundary - WRITE_LEAD."""
        for stamp, _, _ in self.changes:
            if boundary - WRITE_LEAD < stamp < boundary:
                sys.exit(f"channel {self.number}: change at {stamp} too close to boundary {boundary}")
        limit = boundary - WRITE_LEAD
        cfg = self.cfg
        carrier_open = self.source_at("carrier_open", limit, cfg["carrier_open"])
        code_open = self.source_at("code_open", limit, cfg["code_open"])
        scale = self.source_at("scale", limit, cfg["scale"])
        if carrier_open:
            carrier = self.source_at("ovr_carrier", limit, 0)
        else:
            carrier = self.source_at("loop_carrier", limit, 0)
        if code_open:
            code = self.source_at("ovr_code", limit, 0)
        else:
            code = self.source_at("loop_code", limit, 0)
        rate = clamp_rate(cfg["base"], cfg["base"] + code + aid_term(carrier, scale))
        return carrier, code, rate

    def step(self):
        if self.left > 0:
            return min(self.left, STEP_MAX, MASK - self.rate)
        if self.left < 0:
            return -min(-self.left, STEP_MAX, self.rate)
        return 0


class Scenario:
    def __init__(self, channels):
        self.channels = [Channel(number) for number in range(channels)]
        self.commands = {}
        self.lines = []

    def add(self, sample, text):
        self.commands.setdefault(sample, []).append(text)

    # Commands
    def arm(self, sample, number, **cfg):
        self.add(sample, ("arm", number, cfg))

    def start(self, sample, number):
        self.add(sample, ("start", number))

    def boundary(self, sample, number):
        self.add(sample, ("boundary", number))

    def update(self, sample, number, carrier_open, code_open, scale):
        self.add(sample, ("update", number, carrier_open, code_open, scale))

    def ovr_carrier(self, sample, number, value):
        self.add(sample, ("ovr_carrier", number, value))

    def ovr_code(self, sample, number, value):
        self.add(sample, ("ovr_code", number, value))

    def slew(self, sample, number, value):
        self.add(sample, ("slew", number, value))

    def loop(self, sample, number, carrier=None, code=None, slew=None):
        self.add(sample, ("loop", number, carrier, code, slew))

    def expect(self, sample, number):
        self.add(sample, ("expect", number))

    # Reference run
    def run(self, last):
        arm_sample = {}
        for sample in range(last + 1):
            commands = self.commands.get(sample, [])
            kinds = [command[0] for command in commands]
            if sum(kind in ("ovr_carrier", "ovr_code", "slew") for kind in kinds) > 1:
                sys.exit(f"sample {sample}: more than one register write")
            if kinds.count("loop") > 1:
                sys.exit(f"sample {sample}: more than one loop write")

            # Start or advance
            starting = {command[1] for command in commands if command[0] == "start"}
            for channel in self.channels:
                if channel.number in starting:
                    if sample - arm_sample.get(channel.number, -ARM_LEAD) < ARM_LEAD:
                        sys.exit(f"channel {channel.number}: start too soon after arm")
                    self.start_channel(channel, sample)
                elif channel.live:
                    self.advance(channel)

            # Boundaries, which take only a slot filled before this tick
            for command in commands:
                channel = self.channels[command[1]]
                if command[0] == "boundary":
                    channel.carrier, channel.code, channel.rate = channel.pending_set(sample)
                    if channel.left == 0 and channel.slot is not None:
                        channel.left = channel.slot << SLOT_SHIFT
                        channel.slot = None

            # Slot writes of the previous sample are issued in this tick cycle,
            # after a start has cleared the slot
            for command in self.commands.get(sample - 1, []):
                self.slot_write(sample - 1, command)

            # Running updates, arms and writes
            for command in commands:
                channel = self.channels[command[1]]
                kind = command[0]
                if kind == "update":
                    channel.changes += [(sample, "carrier_open", command[2]),
                                        (sample, "code_open", command[3]), (sample, "scale", command[4])]
                elif kind == "arm":
                    channel.cfg = dict(command[2])
                    channel.live = False
                    channel.changes = [change for change in channel.changes
                                       if change[1] not in ("carrier_open", "code_open", "scale")]
                    arm_sample[channel.number] = sample
                elif kind == "ovr_carrier":
                    channel.changes.append((sample, "ovr_carrier", command[2]))
                elif kind == "ovr_code":
                    channel.changes.append((sample, "ovr_code", command[2]))
                elif kind == "loop":
                    if command[2] is not None:
                        channel.changes.append((sample, "loop_carrier", command[2]))
                    if command[3] is not None:
                        channel.changes.append((sample, "loop_code", command[3]))

            # Stimulus and expected values
            for command in commands:
                self.emit(sample, command)

    def slot_write(self, sample, command):
        kind = command[0]
        channel = self.channels[command[1]]
        if kind == "slew":
            if channel.slot is not None:
                sys.exit(f"sample {sample}: software slew into a full slot")
            channel.slot = command[2]
            channel.command = command[2]
        elif kind == "loop" and command[4] is not None and channel.slot is None:
            channel.slot = command[4]
            channel.command = command[4]

    def start_channel(self, channel, sample):
        cfg = channel.cfg
        channel.live = True
        channel.theta = cfg["phase"]
        channel.cycles = 0
        channel.frac = cfg["frac"]
        channel.chip = 0
        channel.carrier = cfg["carrier"]
        channel.code = 0
        channel.rate = clamp_rate(cfg["base"], cfg["base"] + aid_term(cfg["carrier"], cfg["scale"]))
        channel.left = 0
        channel.slot = None
        channel.changes = [change for change in channel.changes
                           if change[1] not in ("loop_carrier", "loop_code")]
        channel.changes += [(sample, "loop_carrier", cfg["carrier"]), (sample, "loop_code", 0)]

    def advance(self, channel):
        step = channel.step()
        total = channel.frac + channel.rate + step
        assert 0 <= channel.rate + step < (1 << 32)
        channel.frac = total & MASK
        channel.chip += total >> 32
        channel.left -= step
        phase = channel.theta + channel.carrier
        channel.theta = phase & MASK
        channel.cycles = signed32(channel.cycles + (phase >> 32))

    def emit(self, sample, command):
        kind = command[0]
        number = command[1]
        channel = self.channels[number]
        if kind == "arm":
            cfg = command[2]
            self.lines.append(f"arm {sample} {number} {cfg['base']} {cfg['scale']} {cfg['carrier']} "
                              f"{cfg['phase']} {cfg['frac']} {cfg['carrier_open']} {cfg['code_open']}")
        elif kind in ("start", "boundary"):
            self.lines.append(f"{kind} {sample} {number}")
        elif kind == "update":
            self.lines.append(f"update {sample} {number} {command[2]} {command[3]} {command[4]}")
        elif kind in ("ovr_carrier", "ovr_code", "slew"):
            self.lines.append(f"{kind} {sample} {number} {command[2] & MASK}")
        elif kind == "loop":
            enables = [int(value is not None) for value in command[2:5]]
            values = [(value or 0) & MASK for value in command[2:5]]
            self.lines.append(f"loop {sample} {number} {' '.join(map(str, enables + values))}")
        elif kind == "expect":
            self.lines.append(
                f"expect {sample} {number} {channel.theta} {channel.cycles & MASK} {channel.frac} "
                f"{channel.chip & MASK} {channel.carrier & MASK} {channel.code & MASK} {channel.rate} "
                f"{int(channel.slot is not None)} {int(channel.left != 0)}")


# ==============================================================================
# Scenarios
# ==============================================================================

def config(base, scale, carrier, phase=0, frac=0, carrier_open=0, code_open=0):
    return dict(base=base, scale=scale, carrier=carrier, phase=phase, frac=frac,
                carrier_open=carrier_open, code_open=code_open)


def zero_crossing(scenario, number, first):
    """Carrier override stepped through zero Doppler, both ways."""
    period = 40
    scenario.arm(first, number, **config(RATE_GPS, 174_000, -3, phase=1, frac=0x8000_0000, carrier_open=1))
    start = first + ARM_LEAD + 3
    scenario.start(start, number)
    for offset in (0, 1, 2):
        scenario.expect(start + offset, number)
    words = [5, 0, -45_000_000, 90_000_000, -2, 2, -90_000_000, 70_000_000]
    for index, word in enumerate(words):
        boundary = start + period * (index + 1)
        scenario.ovr_carrier(boundary - period + 2, number, word)
        scenario.boundary(boundary, number)
        for offset in (0, 1, period // 2):
            scenario.expect(boundary + offset, number)
    return start + period * (len(words) + 1)


def pending_and_aiding(scenario, number, first):
    """Loop and override writes, aiding recomputed by either writer."""
    period = 30
    scenario.arm(first, number, **config(RATE_E5, -1_500_000, -20_000_000, phase=123, frac=0xFFFF_FFF0))
    start = first + ARM_LEAD
    scenario.start(start, number)
    boundaries = [start + period * index for index in range(1, 9)]

    # Loop carrier and code words
    scenario.loop(start + 2, number, carrier=31_000_000, code=-4_000)
    scenario.boundary(boundaries[0], number)
    scenario.loop(boundaries[0] + 1, number, carrier=-7_000_000)
    scenario.boundary(boundaries[1], number)

    # Override written while the loop is closed, then the loop opened
    scenario.ovr_carrier(boundaries[1] + 1, number, 55_000_000)
    scenario.boundary(boundaries[2], number)
    scenario.update(boundaries[2], number, 1, 0, -1_500_000)
    scenario.boundary(boundaries[3], number)

    # New override word and a new aiding scale
    scenario.ovr_carrier(boundaries[3] + 1, number, -123_456_789)
    scenario.boundary(boundaries[4], number)
    scenario.update(boundaries[4], number, 1, 0, 8_388_607)
    scenario.boundary(boundaries[5], number)

    # Loop closed again, and a write too late for the next boundary
    scenario.update(boundaries[5], number, 0, 0, -8_388_608)
    scenario.boundary(boundaries[6], number)
    scenario.loop(boundaries[6], number, carrier=2_000_000_000, code=7)
    scenario.boundary(boundaries[7], number)

    for boundary in boundaries:
        scenario.expect(boundary, number)
        scenario.expect(boundary + 1, number)
    return boundaries[-1] + period


def rate_clamp(scenario, number, first):
    """Code overrides that would stop the code or run it far too fast."""
    period = 25
    scenario.arm(first, number, **config(RATE_GPS, 8_000_000, 2_000_000_000, code_open=1))
    start = first + ARM_LEAD
    scenario.start(start, number)
    scenario.expect(start, number)
    words = [-RATE_GPS, 0x7FFF_FFFF, 0, -0x8000_0000, 1_000_000]
    for index, word in enumerate(words):
        boundary = start + period * (index + 1)
        scenario.ovr_code(boundary - period + 1, number, word)
        scenario.boundary(boundary, number)
        scenario.expect(boundary, number)
        # Without aiding the zero word is not clamped
        if index == 1:
            scenario.update(boundary, number, 0, 1, 0)
    return start + period * (len(words) + 1)


def slew_sequence(scenario, number, first, base, scale, commands, period, boundaries):
    """One-shot slews with a second command held until the first is done."""
    scenario.arm(first, number, **config(base, scale, 1_000_000, frac=0x4000_0000))
    start = first + ARM_LEAD
    scenario.start(start, number)
    for sample, kind, value in commands:
        if kind == "slew":
            scenario.slew(start + sample, number, value)
        else:
            scenario.loop(start + sample, number, slew=value)
    for index in range(1, boundaries + 1):
        boundary = start + period * index
        scenario.boundary(boundary, number)
        scenario.expect(boundary, number)
        scenario.expect(boundary + period // 2, number)
    return start + period * (boundaries + 1)


def restart(scenario, number, first):
    """A start clears the remainder and the slot of the previous run."""
    period = 20
    scenario.arm(first, number, **config(RATE_GPS, 0, 5_000_000))
    start = first + ARM_LEAD
    scenario.start(start, number)
    scenario.slew(start + 1, number, -3000)
    scenario.boundary(start + period, number)
    scenario.slew(start + period + 1, number, 500)
    scenario.expect(start + period + 5, number)
    rearm = start + period + 6
    scenario.arm(rearm, number, **config(RATE_E5, 100_000, -5_000_000, phase=0x8000_0000, frac=0xFFFF_FFFF))
    second = rearm + ARM_LEAD
    scenario.start(second, number)
    for offset in (0, 1, 2, 3):
        scenario.expect(second + offset, number)
    return second + period


def build():
    scenario = Scenario(12)
    ends = [
        zero_crossing(scenario, 0, 0),
        pending_and_aiding(scenario, 1, 1),
        rate_clamp(scenario, 2, 2),
        # Advance and retard at 1/30 chip per sample. The retard holds the
        # code, and the loop command finds the slot full.
        slew_sequence(scenario, 3, 3, RATE_GPS, 0,
                      [(1, "slew", 1000), (70, "slew", -700), (75, "loop", 64)], 60, 10),
        # Advance limited by the rate at the top of the clamp
        slew_sequence(scenario, 4, 4, RATE_HIGH, 8_000_000,
                      [(1, "loop", 2047), (2, "loop", -5), (60, "slew", -2048)], 50, 8),
        # Largest commands of either sign at 1/3 chip per sample
        slew_sequence(scenario, 5, 5, RATE_E5, 0,
                      [(1, "slew", -(1 << 23)), (3, "loop", 128), (4001, "slew", (1 << 23) - 1)], 4000, 6),
        restart(scenario, 6, 6),
    ]
    last = max(ends)
    scenario.run(last)
    scenario.lines.append(f"end {last}")
    return scenario.lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    lines = build()
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
