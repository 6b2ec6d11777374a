#!/usr/bin/env python3
# ==============================================================================
# gen_trk.py : stimulus and expected results of the loop unit test
# ==============================================================================

import argparse
import math
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import trk_model as model  # noqa: E402
import loop_theory as theory  # noqa: E402

CHANNELS = 12

# Record types of the stimulus file, one record a line, fields in hex
PHASE, DUMP, COMMIT, TORN, RACE, WRITE, STATUS, END, FINISH = range(1, 10)


# ==============================================================================
# Configurations and dumps
# ==============================================================================

def signed_random(rng, low_bits, high_bits):
    value = rng.getrandbits(rng.randint(low_bits, high_bits))
    return -value if rng.random() < 0.5 else value


def random_config(rng, **fixed):
    config = model.LoopConfig(
        carrier_open=int(rng.random() < 0.15),
        code_open=int(rng.random() < 0.15),
        costas=int(rng.random() < 0.3),
        lock_shift=rng.randint(0, 15),
        jump_count=rng.choice([0, 0, 1, 2, 3, 5, 255]),
        pll_scale=rng.choice([0, 0, rng.randint(0, 15)]),
        fll_scale=rng.choice([0, 0, rng.randint(0, 15)]),
        dll_scale=rng.choice([0, 0, rng.randint(0, 15)]),
        pll1=signed_random(rng, 16, 30),
        pll2=signed_random(rng, 12, 28),
        pll3=signed_random(rng, 8, 24),
        fll1=signed_random(rng, 8, 26),
        fll2=signed_random(rng, 4, 22),
        dll1=signed_random(rng, 16, 31),
        dll2=signed_random(rng, 8, 26),
        clock_on=rng.randint(-70000, 70000),
        clock_off=rng.randint(-70000, 70000),
        plock_on=rng.getrandbits(rng.randint(0, 30)),
        plock_off=rng.getrandbits(rng.randint(0, 30)))
    if rng.random() < 0.05:
        for name in ("pll1", "pll2", "pll3", "fll1", "fll2", "dll1", "dll2"):
            setattr(config, name, rng.choice([-(1 << 31), (1 << 31) - 1]))
    for name, value in fixed.items():
        setattr(config, name, value)
    return config


class Band:
    """Dump registers of one band, as the loops read them."""

    def __init__(self):
        self.seq = [0] * CHANNELS

    def dump(self, rng, channel, kind="signal", slew=None, carrier=None, code=None, **shape):
        self.seq[channel] = (self.seq[channel] + 1) & 0xFFFF
        words = [0] * model.DUMP_WORDS
        if slew is None:
            slew = rng.random() < 0.1
        words[0] = (self.seq[channel] | rng.randint(1, 20) << 16 | int(slew) << 27 |
                    rng.getrandbits(1) << 28)
        if kind == "signal":
            taps = signal_taps(rng, **shape)
        else:
            taps = [rng.choice([rng.getrandbits(32), 0x80000000, 0x7FFFFFFF, 0, 0xFFFFFFFF])
                    for _ in range(12)]
        words[1:13] = [value & 0xFFFFFFFF for value in taps]
        words[13] = rng.getrandbits(32)
        words[14] = rng.getrandbits(32)
        words[15] = (carrier if carrier is not None else rng.getrandbits(32)) & 0xFFFFFFFF
        words[16] = (code if code is not None else rng.getrandbits(32)) & 0xFFFFFFFF
        return words


def signal_taps(rng, amplitude=None, angle=None, delay=None, side=None, data_phase=None):
    """Correlator taps of a noisy BPSK or BOC signal: VE, E, P, L, VL and data P."""
    if amplitude is None:
        amplitude = 2 ** rng.uniform(4, 29)
    if angle is None:
        angle = rng.uniform(-math.pi, math.pi)
    if delay is None:
        delay = rng.uniform(-0.4, 0.4)
    if data_phase is None:
        data_phase = angle + rng.choice([0, math.pi])
    offsets = (-0.5, -0.25, 0.0, 0.25, 0.5)
    gains = [max(0.0, 1.0 - abs(offset - delay)) for offset in offsets]
    if side == "early":
        gains[0] += 1.2
    elif side == "late":
        gains[4] += 1.2
    noise = amplitude * rng.uniform(0.0, 0.2)
    taps = []
    for gain, tap_angle in [(gain, angle) for gain in gains] + [(gains[2], data_phase)]:
        taps.append(int(amplitude * gain * math.cos(tap_angle) + rng.gauss(0, noise)))
        taps.append(int(amplitude * gain * math.sin(tap_angle) + rng.gauss(0, noise)))
    return [max(-(1 << 31), min((1 << 31) - 1, value)) for value in taps]


# ==============================================================================
# Phases
# ==============================================================================

class Phase:
    def __init__(self, stall=0, reset_at=0):
        self.stall = stall
        self.reset_at = reset_at
        self.events = []
        self.torn = None
        self.race = None
        self.order = []


class Test:
    def __init__(self, seed, num_bands):
        self.rng = random.Random(seed)
        self.num_bands = num_bands
        self.bands = [Band() for _ in range(num_bands)]
        self.loops = [[model.ChannelLoops() for _ in range(CHANNELS)] for _ in range(num_bands)]
        self.phases = []
        self.records = []

    # Requests of a phase
    def dump(self, phase, offset, band, channel, **options):
        words = self.bands[band].dump(self.rng, channel, **options)
        phase.events.append((offset, DUMP, band, channel, words))
        return words

    def commit(self, phase, offset, band, channel, mode, config, result=model.RESULT_APPLIED,
               init_carrier=None):
        if init_carrier is None:
            init_carrier = signed_random(self.rng, 8, 31)
        phase.events.append((offset, COMMIT, band, channel, (mode, result, config, init_carrier)))

    # Expected results
    def run(self, phase):
        """Serves the requests of a phase in arrival order, channel order on a tie."""
        requests = {}
        overruns = 0
        for offset, kind, band, channel, payload in sorted(phase.events, key=lambda e: e[0]):
            request = requests.setdefault((band, channel), {"first": offset})
            if kind == DUMP:
                if "dump" in request:
                    overruns += 1
                request["dump"] = payload
            else:
                assert "commit" not in request
                request["commit"] = payload
        order = sorted(requests.items(), key=lambda item: (item[1]["first"], item[0]))

        writes = []
        taken = [0, 0]
        lock_loss = [0, 0]
        tail = []
        for (band, channel), request in order:
            loops = self.loops[band][channel]
            dump = request.get("dump")
            if phase.torn and phase.torn[:2] == (band, channel):
                overruns += 1
                outcome = loops.serve(request.get("commit"), None)
                tail.append((band, channel, phase.torn[2]))
            elif phase.race and phase.race[:2] == (band, channel):
                outcome = loops.serve(request.get("commit"), phase.race[2])
                tail.append((band, channel, phase.race[2]))
            else:
                outcome = loops.serve(request.get("commit"), dump)
            self.account(band, channel, outcome, writes, taken, lock_loss)
        for band, channel, dump in tail:
            outcome = self.loops[band][channel].serve(None, dump)
            self.account(band, channel, outcome, writes, taken, lock_loss)
        return writes, taken, lock_loss, overruns

    @staticmethod
    def account(band, channel, outcome, writes, taken, lock_loss):
        if outcome.write is not None:
            writes.append((band, channel, outcome.write))
        taken[band] += int(outcome.taken)
        if outcome.lock_loss:
            lock_loss[band] |= 1 << channel

    def add(self, phase):
        writes, taken, lock_loss, overruns = self.run(phase)
        if phase.reset_at:
            for band in range(self.num_bands):
                for channel in range(CHANNELS):
                    self.loops[band][channel] = model.ChannelLoops()
        self.emit(phase, writes, taken, lock_loss, overruns)

    # Records
    def emit(self, phase, writes, taken, lock_loss, overruns):
        out = self.records
        out.append([PHASE, phase.stall, phase.reset_at, len(self.phases)])
        for offset, kind, band, channel, payload in phase.events:
            if kind == DUMP:
                out.append([DUMP, offset, band, channel] + payload)
            else:
                mode, result, config, init_carrier = payload
                out.append([COMMIT, offset, band, channel, mode, result, init_carrier,
                            config.loop_word()] + config.coefficients())
        for kind, injection in ((TORN, phase.torn), (RACE, phase.race)):
            if injection:
                out.append([kind, injection[0], injection[1]] + injection[2])
        if not phase.reset_at:
            for band, channel, write in writes:
                out.append([WRITE, band, channel,
                            int(write.carrier is not None), write.carrier or 0,
                            int(write.code is not None), write.code or 0,
                            int(write.slew is not None), write.slew or 0])
        for band in range(self.num_bands):
            for channel in range(CHANNELS):
                loops = self.loops[band][channel]
                out.append([STATUS, band, channel, int(loops.active)] + list(loops.window()) +
                           [int(loops.carrier_lock), int(loops.code_lock)])
        out.append([END, overruns, taken[0], taken[1], lock_loss[0], lock_loss[1]])
        self.phases.append(phase)

    def write(self, path):
        with open(path, "w") as handle:
            for record in self.records + [[FINISH]]:
                handle.write(" ".join(f"{value & 0xFFFFFFFF:x}" for value in record) + "\n")


# ==============================================================================
# Scenarios
# ==============================================================================

def start_all(test, configs):
    """Two starts a phase, one on each band."""
    for channel in range(CHANNELS):
        phase = Phase()
        for band in range(test.num_bands):
            test.commit(phase, band, band, channel, model.MODE_START, configs[band][channel])
        test.add(phase)


def random_updates(test, count, update_commits=True):
    rng = test.rng
    for _ in range(count):
        phase = Phase(stall=rng.choice([0, 0, 0, 30]))
        slots = [(band, channel) for band in range(test.num_bands) for channel in range(CHANNELS)
                 if test.loops[band][channel].active]
        chosen = rng.sample(slots, rng.randint(1, len(slots)))
        committed = set()
        for band, channel in chosen:
            offset = rng.choice([0, 0, rng.randint(0, 60)])
            kind = "signal" if rng.random() < 0.85 else "random"
            test.dump(phase, offset, band, channel, kind=kind)
            if update_commits and band not in committed and rng.random() < 0.15:
                committed.add(band)
                test.commit(phase, offset, band, channel, model.MODE_UPDATE, random_config(rng))
        test.add(phase)


def together(test, *parts):
    """Parts share a phase on two bands. One band takes a commit at a time,
    so there each part gets its own phase."""
    if test.num_bands > 1:
        phase = Phase()
        for part in parts:
            part(phase)
        test.add(phase)
    else:
        for part in parts:
            phase = Phase()
            part(phase)
            test.add(phase)


def directed(test):
    rng = test.rng
    other = test.num_bands - 1
    start = model.MODE_START
    update = model.MODE_UPDATE

    # Overrun with a commit queued: channel 0 holds the loops at the dump
    # port while channel 5 gets a second dump and its commit.
    phase = Phase(stall=40)
    test.dump(phase, 0, 0, 0)
    test.dump(phase, 2, 0, 5)
    test.dump(phase, 6, 0, 5)
    test.commit(phase, 6, 0, 5, update, random_config(rng, code_open=0))
    test.dump(phase, 7, other, 6)
    test.add(phase)

    # Torn read: the last arrival is replaced while it is read
    phase = Phase()
    for channel in range(4):
        test.dump(phase, 0, other, channel)
    test.dump(phase, 3, other, 9)
    phase.torn = (other, 9, test.bands[other].dump(rng, 9))
    test.add(phase)

    # A dump that arrives between the pop and the first status read
    phase = Phase()
    test.dump(phase, 0, 0, 3)
    test.dump(phase, 0, 0, 4)
    phase.race = (0, 3, test.bands[0].dump(rng, 3))
    test.add(phase)

    # Costas, open loops and closing them again
    costas = random_config(rng, costas=1, carrier_open=1, code_open=1)
    pilot = random_config(rng, costas=0, carrier_open=1, code_open=0)
    together(test, lambda phase: test.commit(phase, 0, 0, 6, start, costas),
             lambda phase: test.commit(phase, 0, other, 7, start, pilot))
    for _ in range(3):
        phase = Phase()
        test.dump(phase, 0, 0, 6)
        test.dump(phase, 0, other, 7)
        test.add(phase)
    costas = random_config(rng, costas=1, carrier_open=0, code_open=0)
    pilot = random_config(rng, costas=0, carrier_open=0, code_open=0)
    together(test,
             lambda phase: (test.dump(phase, 0, 0, 6),
                            test.commit(phase, 0, 0, 6, update, costas)),
             lambda phase: (test.dump(phase, 0, other, 7),
                            test.commit(phase, 0, other, 7, update, pilot)))
    for _ in range(3):
        phase = Phase()
        test.dump(phase, 0, 0, 6)
        test.dump(phase, 0, other, 7)
        test.add(phase)

    # Bump-jump towards each side, and a slew in progress that holds it
    for band, channel, side in ((0, 8, "early"), (other, 9, "late")):
        phase = Phase()
        test.commit(phase, 0, band, channel, start, random_config(rng, jump_count=3))
        test.add(phase)
        for number in range(8):
            phase = Phase()
            test.dump(phase, 0, band, channel, slew=(number == 4), side=side, delay=0.0)
            test.add(phase)

    # Locks set by a strong prompt, then lost
    locking = [random_config(rng, costas=costas, lock_shift=1, clock_on=40000, clock_off=20000,
                             plock_on=1 << 20, plock_off=1 << 16) for costas in (0, 1)]
    together(test, lambda phase: test.commit(phase, 0, 0, 10, start, locking[0]),
             lambda phase: test.commit(phase, 0, other, 11, start, locking[1]))
    for amplitude, angle in [(2 ** 28, 0.0)] * 4 + [(2 ** 10, math.pi / 4)] * 4:
        phase = Phase()
        for band, channel in ((0, 10), (other, 11)):
            test.dump(phase, 0, band, channel, amplitude=amplitude, angle=angle,
                      data_phase=angle)
        test.add(phase)

    # Saturation of the carrier state and word
    limit = (1 << 31) - 1
    config = random_config(rng, carrier_open=0, pll1=limit, pll2=limit, pll3=limit,
                           fll1=limit, fll2=limit)
    together(test,
             lambda phase: test.commit(phase, 0, 0, 1, start, config, init_carrier=limit),
             lambda phase: test.commit(phase, 0, other, 2, start, config,
                                       init_carrier=-(1 << 31)))
    for _ in range(3):
        phase = Phase()
        test.dump(phase, 0, 0, 1, angle=0.4)
        test.dump(phase, 0, other, 2, angle=-0.4)
        test.add(phase)

    # Restart with the last dump, stop with the last dump, late start,
    # invalid result and an update commit to an idle channel
    together(test,
             lambda phase: (test.dump(phase, 0, 0, 4),
                            test.commit(phase, 0, 0, 4, start, random_config(rng))),
             lambda phase: (test.dump(phase, 0, other, 5),
                            test.commit(phase, 0, other, 5, model.MODE_STOP,
                                        random_config(rng))))
    together(test,
             lambda phase: test.commit(phase, 0, 0, 3, start, random_config(rng),
                                       result=model.RESULT_START_LATE),
             lambda phase: (test.dump(phase, 0, other, 0),
                            test.commit(phase, 0, other, 0, update, random_config(rng),
                                        result=model.RESULT_INVALID)))
    phase = Phase()
    test.commit(phase, 0, other, 5, update, random_config(rng))
    test.add(phase)
    phase = Phase()
    test.commit(phase, 0, other, 5, start, random_config(rng))
    test.add(phase)


# Corners of the loop bandwidths, integrations and early-minus-late slopes
# that the loop scales cover: PLL 2 and 40 Hz, FLL 1 and 20 Hz, DLL 0.05 and
# 10 Hz, 1 and 20 ms, slopes from 0.25 to 200 per chip. The widest code loop
# meets the flattest slope and the narrowest the steepest, and the slopes of
# real tap pairs (BPSK, BOC(1,1), BOC(6,1) and MBOC) fill the other channels.
CORNER_SLOPES = {
    "flattest": -0.25,
    "steepest": -200.0,
    "bpsk": theory.early_late_slope("bpsk", 1),
    "boc11": theory.early_late_slope("boc11", 4),
    "boc61": theory.early_late_slope("boc61", 1),
    "mboc": theory.early_late_slope((0, 6, -2), 3),
}


def corner_config(rng, pll, fll, dll, integration, slope, **fixed):
    coefficients = {**theory.carrier_coefficients(pll, fll, integration),
                    **theory.code_coefficients(dll, integration, slope)}
    return random_config(rng, carrier_open=0, code_open=0, **coefficients, **fixed)


def corner_configs(test):
    rng = test.rng
    corners = []
    for index in range(16):
        pll = (2.0, 40.0)[index & 1]
        fll = (1.0, 20.0)[(index >> 1) & 1]
        dll = (0.05, 10.0)[(index >> 2) & 1]
        integration = (0.001, 0.02)[(index >> 3) & 1]
        slope = CORNER_SLOPES["flattest" if dll > 1 else "steepest"]
        corners.append((pll, fll, dll, integration, slope))
    for name in ("bpsk", "boc11", "boc61", "mboc"):
        for dll, integration in ((10.0, 0.001), (0.05, 0.02)):
            corners.append((40.0, 20.0, dll, integration, CORNER_SLOPES[name]))
    rng.shuffle(corners)
    slots = test.num_bands * CHANNELS
    configs = [[corner_config(rng, *corners[(band * CHANNELS + channel) % len(corners)])
                for channel in range(CHANNELS)] for band in range(test.num_bands)]
    return configs, corners[slots:] or rng.sample(corners, 4)


def corner_phases(test, count, spare):
    """Updates at the corners, then update commits that move channels to the
    corners left over, and more updates."""
    rng = test.rng
    other = test.num_bands - 1
    random_updates(test, count // 2, update_commits=False)

    # A second dump while channel 0 holds the dump port, and a torn read
    phase = Phase(stall=40)
    test.dump(phase, 0, 0, 0)
    test.dump(phase, 2, 0, 5)
    test.dump(phase, 6, 0, 5)
    test.add(phase)
    phase = Phase()
    for channel in range(4):
        test.dump(phase, 0, other, channel)
    test.dump(phase, 3, other, 9)
    phase.torn = (other, 9, test.bands[other].dump(rng, 9))
    test.add(phase)

    for band in range(test.num_bands):
        for corner in spare:
            phase = Phase()
            channel = rng.randrange(CHANNELS)
            test.dump(phase, 0, band, channel)
            test.commit(phase, 0, band, channel, model.MODE_UPDATE, corner_config(rng, *corner))
            test.add(phase)
    random_updates(test, count - count // 2, update_commits=False)


def reset_in_traffic(test):
    rng = test.rng
    phase = Phase(reset_at=rng.randint(40, 400))
    for band in range(test.num_bands):
        for channel in range(CHANNELS):
            if test.loops[band][channel].active:
                test.dump(phase, rng.randint(0, 20), band, channel)
    test.add(phase)


# Carrier loop held open on a 100 Hz/s ramp and then closed. Software writes
# the mean Doppler of each integration as the carrier word, and the dumps carry
# the prompt of that word's phase error at 55 dB-Hz. After the close each
# written word is in use one integration later, as in the channel. The loop
# meets the rate unannounced and rings at its natural frequency (about 3 Hz),
# so the last words are reported but not bounded.
RAMP_SAMPLES = 30690
RAMP_RATE = 30.69e6
RAMP_DOPPLER = 8000.0
RAMP_HZ_PER_S = 100.0
RAMP_PHASE = 0.02
RAMP_CN0 = 10 ** 5.5
RAMP_AMPLITUDE = 2 ** 24
RAMP_CLOSED = 500
RAMP_STEP_HZ = 2.0
RAMP_SLIP = 0.25


def ramp(test, seconds):
    rng = test.rng
    band, channel = test.num_bands - 1, 7
    period = RAMP_SAMPLES / RAMP_RATE
    hertz = RAMP_RATE / 2 ** 32
    coefficients = theory.carrier_coefficients(15.0, 0.0, period)
    config = random_config(rng, carrier_open=1, code_open=1, costas=0, jump_count=0,
                           **coefficients)
    closed = model.LoopConfig(**{**config.__dict__, "carrier_open": 0})
    noise = RAMP_AMPLITUDE / math.sqrt(2.0 * RAMP_CN0 * period)

    def mean_doppler(k):
        return RAMP_DOPPLER + RAMP_HZ_PER_S * (k + 0.5) * period

    def word(k):
        return round(mean_doppler(k) / hertz)

    open_count = round(seconds / period)
    in_use = {k: word(k) for k in range(open_count + 2)}
    nco_phase = 0.0
    errors = []
    written = []

    phase = Phase()
    test.commit(phase, 0, band, channel, model.MODE_START, config, init_carrier=in_use[0])
    test.add(phase)
    for k in range(open_count + RAMP_CLOSED):
        start = k * period
        true_mean = (RAMP_PHASE + RAMP_DOPPLER * (start + period / 2)
                     + RAMP_HZ_PER_S * (start * start + start * period + period * period / 3) / 2)
        error = true_mean - (nco_phase + in_use[k] * hertz * period / 2)
        nco_phase += in_use[k] * hertz * period
        errors.append(error)
        angle = 2 * math.pi * error
        taps = []
        for _ in range(6):
            taps.append(int(RAMP_AMPLITUDE * math.cos(angle) + rng.gauss(0, noise)))
            taps.append(int(RAMP_AMPLITUDE * math.sin(angle) + rng.gauss(0, noise)))
        phase = Phase()
        if k == open_count:
            test.commit(phase, 0, band, channel, model.MODE_UPDATE, closed)
        words = test.bands[band].dump(rng, channel, slew=False)
        words[1:13] = [value & 0xFFFFFFFF for value in taps]
        words[15] = in_use[k] & 0xFFFFFFFF
        phase.events.append((0, DUMP, band, channel, words))
        before = len(test.records)
        test.add(phase)
        carrier = [record[4] for record in test.records[before:]
                   if record[0] == WRITE and record[3]]
        if k < open_count and carrier:
            raise AssertionError(f"integration {k}: a carrier word written while open")
        if k >= open_count:
            if len(carrier) != 1:
                raise AssertionError(f"integration {k}: {len(carrier)} carrier words")
            value = carrier[0] - (1 << 32) if carrier[0] >> 31 else carrier[0]
            written.append(value)
            in_use[k + 2] = value

    # Close without a step, then no slip over the closed integrations
    words = [in_use[open_count - 1], in_use[open_count]] + written[:4]
    steps = [abs(after - before) * hertz for before, after in zip(words, words[1:])]
    worst = max(abs(error - RAMP_PHASE) for error in errors[open_count:])
    last = range(len(written) - 100, len(written))
    follow = abs(sum(written[i] * hertz - mean_doppler(open_count + i + 2) for i in last) / 100)
    print(f"ramp closed after {open_count} integrations: steps {max(steps):.3f} Hz, "
          f"worst phase error {worst:.4f} cycle, last words {follow:.3f} Hz off the ramp")
    if max(steps) > RAMP_STEP_HZ:
        raise AssertionError(f"carrier word steps at the close: {steps}")
    if worst >= RAMP_SLIP:
        raise AssertionError(f"phase error reaches {worst:.3f} cycle after the close")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--phases", type=int, default=40)
    parser.add_argument("--bands", type=int, choices=(1, 2), default=2)
    parser.add_argument("--corners", action="store_true",
                        help="loops designed at the corners of the covered range")
    parser.add_argument("--ramp", type=float, default=0.0,
                        help="seconds of an open carrier ramp before the loop is closed")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    test = Test(args.seed, args.bands)
    rng = test.rng
    if args.ramp:
        configs = [[random_config(rng) for _ in range(CHANNELS)] for _ in range(args.bands)]
        start_all(test, configs)
        random_updates(test, 4)
        directed(test)
        ramp(test, args.ramp)
    elif args.corners:
        configs, spare = corner_configs(test)
        start_all(test, configs)
        corner_phases(test, args.phases, spare)
    else:
        configs = [[random_config(rng) for _ in range(CHANNELS)] for _ in range(args.bands)]
        start_all(test, configs)
        random_updates(test, args.phases // 2)
        directed(test)
        random_updates(test, args.phases - args.phases // 2)
        reset_in_traffic(test)
        start_all(test, configs)
        random_updates(test, 4)

    os.makedirs(args.out, exist_ok=True)
    test.write(os.path.join(args.out, "trk_stimulus.txt"))
    print(f"{len(test.phases)} phases written to {args.out}")


if __name__ == "__main__":
    main()
