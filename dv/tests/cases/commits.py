# ==============================================================================
# commits.py : commit checks, limits, late starts, stops and a retask
# ==============================================================================

from dataclasses import replace

from dv.model import chan_model as model
from dv.model import scenario as sc

PERIOD = 30690
LENGTH = 10230
FAR = 1 << 40
STATUS_MASK = 0x00FF0F31


class Steps:
    """Commits on band 0 one after the other, each checked in COMMIT_STATUS."""

    def __init__(self, scenario, time):
        self.scenario = scenario
        self.time = time

    def commit(self, channel, mode, config, settle=450):
        scenario = self.scenario
        time, commit = scenario.commit(self.time, 0, channel, mode, config)
        scenario.wait_commit(time + settle, 0)
        scenario.read(time + settle + 1, sc.band_address(0, model.BAND_COMMIT_STATUS))
        scenario.read(time + settle + 2, 0x020)
        scenario.write(time + settle + 3, 0x020, 0x1C)
        self.time = time + settle + 10
        return commit

    def expect(self, commit, result, checks=None):
        if commit.result != result or (checks is not None and commit.checks != checks):
            raise AssertionError(f"commit to channel {commit.channel}: result {commit.result}, "
                                 f"checks {commit.checks:#x}")

    def raw_commit(self, value, checks, config):
        scenario = self.scenario
        self.time = scenario.stage(self.time, 0, config)
        scenario.write(self.time, sc.band_address(0, model.BAND_COMMIT), value)
        self.expect(scenario.block.commits[-1], model.INVALID, checks)
        scenario.wait_commit(self.time + 30, 0)
        scenario.read(self.time + 31, sc.band_address(0, model.BAND_COMMIT_STATUS))
        scenario.read(self.time + 32, 0x020)
        scenario.write(self.time + 33, 0x020, 0x1C)
        self.time += 40


def rate_limits(epochs, length):
    chips = epochs * length << 32
    low = chips // model.INTEG_MIN
    high = -(-chips // model.INTEG_MAX)
    return low, high


def build(num_bands):
    signal_a = sc.track("e5aq", "e5ai", 20000, -30000.0, code_offset=0.05,
                        frequency_error=1.5, carrier_phase=0.3)
    signal_b = sc.track(sc.variant("e5aq", 0x2A5A), sc.variant("e5ai", 0x15A5), 21000, 40000.0,
                        code_offset=-0.1, frequency_error=-2.0, carrier_phase=0.7)
    end = 20000 + 9 * PERIOD
    samples = [sc.codes([signal_a.satellite, signal_b.satellite], end + 1000, gain=120.0)]
    samples += [(samples[0][0] * 0, samples[0][1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)
    steps = Steps(scenario, 100)
    good = replace(signal_a.config, start=FAR)

    # One failed check at a time
    short_pilot = replace(good.pilot, length=1023)
    l1b = model.gold_generator(sc.code_record("l1b"))
    invalid = [
        (replace(good, pilot=replace(good.pilot, stages=9)), 1 << 0),
        (replace(good, pilot=replace(good.pilot, taps1=good.pilot.taps1 & 0x1FFF)), 1 << 0),
        (replace(good, pilot=replace(l1b, init2=l1b.init2 | 0x2000), ref_data=1), 1 << 0),
        (replace(good, pilot=replace(good.pilot, sec_length=101, sec_start=3)), 1 << 0),
        (replace(good, pilot=replace(good.pilot, sec_length=20, sec_start=20)), 1 << 0),
        (replace(good, pilot=replace(good.pilot, memory=1, base=4000)), 1 << 0),
        (replace(good, data=replace(good.data, stages=15)), 1 << 1),
        (replace(good, data=replace(good.data, taps2=0x1000)), 1 << 1),
        (replace(good, early=0), 1 << 2),
        (replace(good, early=9, very_early=8), 1 << 2),
        (replace(good, very_early=33), 1 << 2),
        (replace(good, pilot=short_pilot, epochs=21), 1 << 3),
        (replace(good, pilot=replace(good.pilot, length=16383), epochs=2,
                 base_rate=model.RATE_LIMIT), 1 << 4),
        (replace(good, epochs=0), (1 << 3) | (1 << 5)),
    ]
    for config, checks in invalid:
        steps.expect(steps.commit(0, model.START, config, settle=30), model.INVALID, checks)
    steps.raw_commit(12 | (model.START << 8), 1 << 6, good)
    steps.raw_commit(0 | (3 << 8), 1 << 6, good)

    # Nominal integration at the limits and just outside
    for epochs, length in ((1, LENGTH), (20, 1023), (3, 4092)):
        pilot = replace(good.pilot, length=length)
        low, high = rate_limits(epochs, length)
        for rate, result in ((low, model.APPLIED), (low + 1, model.INVALID),
                             (high, model.APPLIED), (high - 1, model.INVALID)):
            config = replace(good, pilot=pilot, epochs=epochs, base_rate=rate)
            commit = steps.commit(0, model.START, config)
            steps.expect(commit, result, 0 if result == model.APPLIED else 1 << 5)
            if result == model.APPLIED:
                scenario.read(steps.time, sc.channel_address(0, 0, 0x00), model.ARMED, 0x3)
                steps.expect(steps.commit(0, model.STOP, config), model.APPLIED)
                scenario.read(steps.time, sc.channel_address(0, 0, 0x00), model.IDLE, 0x3)
    rate_ok = replace(good, pilot=replace(good.pilot, length=16383), epochs=2,
                      base_rate=model.RATE_LIMIT - 1)
    steps.expect(steps.commit(0, model.START, rate_ok), model.APPLIED)
    steps.expect(steps.commit(0, model.STOP, rate_ok), model.APPLIED)

    # Late start, then a good one
    late = replace(signal_a.config, start=steps.time - 50)
    steps.expect(steps.commit(1, model.START, late), model.START_LATE)
    scenario.read(steps.time, sc.channel_address(0, 1, 0x00), model.IDLE, 0x3)
    steps.expect(steps.commit(1, model.START, signal_a.config), model.APPLIED)

    # A start that replaces an armed one
    first = sc.follow(signal_a, 60000)
    second = sc.follow(signal_b, 23000, frequency_error=1.0)
    steps.expect(steps.commit(3, model.START, first), model.APPLIED)
    steps.expect(steps.commit(3, model.START, second), model.APPLIED)
    steps.expect(steps.commit(2, model.START, signal_b.config), model.APPLIED)
    if steps.time + 500 > 20000:
        raise AssertionError(f"commits end at {steps.time}, after the first start")

    # Update of a running channel, with the staging locked until its boundary
    update_time = 21000 + PERIOD + PERIOD // 3
    scenario.read(update_time - 10, sc.channel_address(0, 2, 0x00), model.RUN, 0x3)
    updated = replace(signal_b.config, epochs=2, pilot_weights=(2, 0, 0),
                      data_weights=(-1, 0, 0), early=6, very_early=12)
    time = scenario.stage(update_time, 0, updated)
    scenario.write(time, sc.band_address(0, model.BAND_COMMIT), 2 | (model.UPDATE << 8))
    scenario.read(time + 100, sc.band_address(0, model.BAND_COMMIT_STATUS), 0x201, 0xF01)
    scenario.write(time + 101, sc.band_address(0, 0x50), 3, expect_ok=False)
    scenario.write(time + 102, sc.band_address(0, model.BAND_COMMIT), 5 | (1 << 8),
                   expect_ok=False)
    boundary = scenario.channel(0, 2).next_boundary()
    scenario.wait_commit(boundary + 450, 0)
    scenario.read(boundary + 451, sc.band_address(0, model.BAND_COMMIT_STATUS))

    # Retask from -30 kHz to +40 kHz in the middle of an integration
    retask_time = 20000 + 3 * PERIOD + PERIOD // 2
    boundary = scenario.channel(0, 1).next_boundary()
    while boundary < retask_time:
        scenario.channel(0, 1).advance(boundary)
        boundary = scenario.channel(0, 1).next_boundary()
    retask = sc.follow(signal_b, boundary + 3000, frequency_error=-1.0, phase_error=0.02)
    time, commit = scenario.commit(retask_time, 0, 1, model.START, retask)
    scenario.wait_commit(boundary + 450, 0)
    scenario.read(boundary + 451, sc.band_address(0, model.BAND_COMMIT_STATUS))
    scenario.read(boundary + 452, sc.channel_address(0, 1, 0x00), model.ARMED, 0x3)
    scenario.read(retask.start + PERIOD // 2, sc.channel_address(0, 1, 0x00), model.RUN, 0x3)

    # Stop of a running channel at its boundary
    stop_time = 21000 + 6 * PERIOD + PERIOD // 4
    time, _ = scenario.commit(stop_time, 0, 2, model.STOP, updated)
    boundary = scenario.channel(0, 2).next_boundary()
    scenario.wait_commit(boundary + 450, 0)
    scenario.read(boundary + 451, sc.channel_address(0, 2, 0x00), model.IDLE, 0x3)

    scenario.end(end)
    dumps = scenario.block.channels[0][1].dumps
    if not any(dump.words[0] >> 25 & 1 for dump in dumps):
        raise AssertionError("the retask dump is not marked LAST")
    return scenario
