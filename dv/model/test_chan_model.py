# ==============================================================================
# test_chan_model.py : self-checks of the bit-true channel model
# ==============================================================================

import math
import sys
from pathlib import Path

# Keep signal.py in this folder from hiding the standard signal module
ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import numpy as np

from dv.model import chan_model as model
from dv.model import giove, lfsr

# ------------------------------------------------------------------------------
# Tables and arithmetic
# ------------------------------------------------------------------------------


def test_carrier_table():
    check = {0: (384, 1), 1: (384, 4), 2: (384, 6), 127: (272, 271), 128: (271, 272),
             255: (1, 384), 256: (-1, 384)}
    for index, (cosine, sine) in check.items():
        assert (model.COS[index], model.SIN[index]) == (cosine, sine)
    quarter = np.arange(256)
    assert (model.SIN[quarter] == model.COS[255 - quarter]).all()
    assert (model.COS[quarter + 256] == -model.SIN[quarter]).all()
    assert (model.SIN[quarter + 256] == model.COS[quarter]).all()
    assert (model.COS[512:] == -model.COS[:512]).all()
    assert (model.SIN[512:] == -model.SIN[:512]).all()
    assert (np.abs(model.COS) + np.abs(model.SIN)).max() == 543


def test_rtl_carrier_table():
    from dv.model import carrier_table
    assert carrier_table.TARGET.read_text() == carrier_table.text()


def test_angle_table():
    for index, angle in enumerate(model.ANGLES):
        assert angle == round(math.atan(2.0 ** -index) / (2 * math.pi) * 2 ** 24)


def test_cordic_against_float():
    generator = np.random.default_rng(5)
    for _ in range(2000):
        x, y = (int(value) for value in generator.integers(-2 ** 31, 2 ** 31, 2))
        angle, magnitude = model.cordic(x, y, True)
        expected = math.atan2(y, x) / (2 * math.pi) * 2 ** 24
        error = (angle - expected + 2 ** 23) % 2 ** 24 - 2 ** 23
        assert abs(error) < 64
        assert abs(magnitude - 1.6467602 * math.hypot(x, y)) < 1e-5 * math.hypot(x, y) + 64
        half, _ = model.cordic(x, y, False)
        assert -2 ** 22 - 64 <= half <= 2 ** 22 + 64


def test_divider():
    assert model.divide(5, 0) == 0
    assert model.divide(1, 1) == 65535
    assert model.divide(-1, 2) == -32768
    assert model.divide(3, 7) == (3 << 16) // 7
    assert model.divide(-3, 7) == -((3 << 16) // 7)


def test_rate_clamp():
    base = 0x55555555
    assert model.clamp_rate(base, 1 << 30, 0) == base + (base >> 7)
    assert model.clamp_rate(base, -(1 << 30), 0) == base - (base >> 7)
    assert model.clamp_rate(base, 10, -3) == base + 7


def test_slew_steps():
    steps, left = model.slew_steps(-(128 << 24), 0x55555555, 10)
    assert left == 0 and steps.sum() == -(128 << 24) and steps.min() >= -0x55555555
    steps, left = model.slew_steps(1 << 31, 0x55555555, 3)
    assert list(steps) == [1 << 29] * 3 and left == (1 << 31) - 3 * (1 << 29)


# ------------------------------------------------------------------------------
# Generators
# ------------------------------------------------------------------------------


def test_generators_match_references():
    for name in giove.GIOVE_NAMES + ("gps_ca_1",):
        code = giove.code(name)
        assert np.array_equal(model.gold_generator(code).chips(), code.chips), name


def test_truncated_length():
    code = giove.code("e5aq")
    generator = model.Generator(stages=14, length=1000, taps1=code.taps1, taps2=code.taps2,
                                init1=code.init1, init2=code.init2)
    behavioural = lfsr.gold(code.taps1, code.init1, code.taps2, code.init2, 14, 1000, 1000)
    assert np.array_equal(generator.chips(), behavioural)


def test_field_examples():
    assert giove.taps_field((13, 10, 9, 7, 5, 4)) == 0x1358
    assert giove.init_field("1001111111100") == 0x13FC


def test_staging_round_trip():
    config = model.ChannelConfig(
        pilot=model.Generator(sec_length=100, sec_start=99, sec_bits=(1 << 100) - 3),
        pilot_weights=(-8, 7, -1), data_weights=(3, -4, 5), early=16, very_early=32,
        epochs=20, ref_data=1, aid_scale=-(1 << 23), init_carrier=-5, start=(7 << 32) + 9,
        loop=model.LoopConfig(costas=1, lock_shift=15, jump_count=255, dll1=-(1 << 31)))
    assert model.ChannelConfig.from_words(config.words()) == config


# ------------------------------------------------------------------------------
# One integration, vectorized against a plain per-sample loop
# ------------------------------------------------------------------------------


def plain_integration(config, nco, begin, samples_i, samples_q):
    """Per-sample transcription of the datapath text, with a slew."""
    chip, fraction, phase, remainder = nco.chip, nco.fraction, nco.phase, nco.slew
    target = (chip // config.reference().length + config.epochs) * config.reference().length
    sums = [0] * 12
    time = begin

    def value(generator, weights, index, offset):
        if index < 0:
            return 0
        bit = int(generator.chips()[index % generator.length])
        if generator.sec_length:
            period = index // generator.length
            bit ^= (generator.sec_bits >> ((generator.sec_start + period)
                                           % generator.sec_length)) & 1
        boc11 = 1 if offset < 2 ** 31 else -1
        boc61 = -1 if ((12 * offset) >> 32) & 1 else 1
        return (1 - 2 * bit) * (weights[0] + weights[1] * boc11 + weights[2] * boc61)

    while True:
        table = phase >> 22
        wiped_i = samples_i[time] * model.COS[table] + samples_q[time] * model.SIN[table]
        wiped_q = samples_q[time] * model.COS[table] - samples_i[time] * model.SIN[table]
        taps = (-config.very_early, -config.early, 0, config.early, config.very_early)
        for number, tap in enumerate(taps):
            shifted = fraction + tap * 2 ** 28
            replica = value(config.pilot, config.pilot_weights, chip + (shifted >> 32),
                            shifted % 2 ** 32)
            sums[2 * number] += int(wiped_i) * replica
            sums[2 * number + 1] += int(wiped_q) * replica
        replica = value(config.data, config.data_weights, chip, fraction)
        sums[10] += int(wiped_i) * replica
        sums[11] += int(wiped_q) * replica

        if remainder > 0:
            step = min(remainder, 2 ** 29, 2 ** 32 - 1 - nco.rate)
        elif remainder < 0:
            step = -min(-remainder, 2 ** 29, nco.rate)
        else:
            step = 0
        remainder -= step
        total = fraction + nco.rate + step
        chip, fraction = chip + (total >> 32), total % 2 ** 32
        phase = (phase + nco.carrier) % 2 ** 32
        time += 1
        if chip == target:
            return time, sums, chip, fraction, remainder


def test_integration_matches_plain_loop():
    generator = np.random.default_rng(11)
    samples_i = 2 * generator.integers(-8, 8, 40000) + 1
    samples_q = 2 * generator.integers(-8, 8, 40000) + 1
    pilot = model.gold_generator(giove.code("gps_ca_1"), 7, 5, 0x55)
    data = model.Generator(stages=10, length=1023, taps1=0x204, taps2=0x3A6, init1=0x155,
                           init2=0x2AA, sec_length=3, sec_bits=0b101)
    config = model.ChannelConfig(pilot=pilot, data=data, pilot_weights=(1, 3, -2),
                                 data_weights=(-2, 0, 5), early=3, very_early=11, epochs=1)
    nco = model.Nco(chip=0, fraction=0xFFFFF000, phase=0x12345678, carrier=-987654,
                    rate=0x08888889 + 1234, slew=-(37 << 24))
    result = model.integrate(config, nco, 100, samples_i, samples_q)
    end, sums, chip, fraction, remainder = plain_integration(config, nco, 100, samples_i,
                                                             samples_q)
    assert result.end == end
    assert result.accumulators == sums
    assert (result.nco_end.chip, result.nco_end.fraction, result.nco_end.slew) == \
        (chip, fraction, remainder)


# ------------------------------------------------------------------------------
# Commit checks
# ------------------------------------------------------------------------------


def test_commit_limits():
    pilot = model.gold_generator(giove.code("e5aq"))
    chips = 10230 << 32
    low, high = chips // model.INTEG_MIN, -(-chips // model.INTEG_MAX)
    for rate, checks in ((low, 0), (low + 1, 1 << 5), (high, 0), (high - 1, 1 << 5)):
        config = model.ChannelConfig(pilot=pilot, data=pilot, base_rate=rate)
        assert config.failed_checks(0, model.START) == checks
    config = model.ChannelConfig(pilot=pilot, data=pilot, base_rate=0x55555555)
    assert config.failed_checks(12, model.START) == 1 << 6
    assert config.failed_checks(0, 3) == 1 << 6


# ------------------------------------------------------------------------------
# Override registers and the set taken at a boundary
# ------------------------------------------------------------------------------


def override_block():
    generator = np.random.default_rng(3)
    samples = (2 * generator.integers(-8, 8, 200000) + 1,
               2 * generator.integers(-8, 8, 200000) + 1)
    block = model.Block(1, [samples], slack=20)
    pilot = model.gold_generator(giove.code("gps_ca_1"))
    config = model.ChannelConfig(pilot=pilot, data=pilot, aid_scale=1 << 20,
                                 init_carrier=5000, start=200,
                                 loop=model.LoopConfig(carrier_open=1))
    block.staging[0] = config.words()
    assert block.write(10, model.ADDR_BAND + model.BAND_COMMIT, model.START << 8)
    return block, config


def commit_update(block, time, config):
    block.advance_all(time)
    block.settle_commit(0, time)
    block.staging[0] = config.words()
    assert block.write(time, model.ADDR_BAND + model.BAND_COMMIT, model.UPDATE << 8)


def test_closing_the_carrier_loop_keeps_the_override_word():
    block, config = override_block()
    channel = block.channels[0][0]
    carrier = model.ADDR_BAND + model.BAND_CHANNEL + 0x04
    assert block.write(15000, carrier, 7777)
    assert channel.loop_carrier == 7777
    commit_update(block, 45000, replace_loop(config, carrier_open=0))
    dumps = block.finish(150000)
    words = [dump.words[15] for dump in dumps]
    assert words[:4] == [7777, 7777, 7777, 7777], words


def test_commit_changes_are_taken_at_the_next_boundary():
    block, config = override_block()
    channel = block.channels[0][0]
    window = model.ADDR_BAND + model.BAND_CHANNEL
    assert block.write(15000, window + 0x04, 5000)
    assert block.write(15001, window + 0x08, 1 << 16)
    assert channel.loop_code == 0
    changed = model.replace(replace_loop(config, code_open=1), aid_scale=-(1 << 20))
    commit_update(block, 45000, changed)
    dumps = block.finish(150000)
    boundary = dumps[1].time
    assert [dump.words[16] for dump in dumps[:3]] == [0, 0, 1 << 16]
    old_rate = model.clamp_rate(config.base_rate, 0, model.aiding(5000, 1 << 20))
    new_rate = model.clamp_rate(config.base_rate, 1 << 16, model.aiding(5000, -(1 << 20)))
    assert channel.view(boundary)[0x14] == old_rate
    assert channel.view(dumps[2].time)[0x14] == new_rate


def replace_loop(config, **changes):
    return model.replace(config, loop=model.replace(config.loop, **changes))


if __name__ == "__main__":
    failures = 0
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            try:
                function()
                print(f"PASS  {name}")
            except AssertionError as error:
                failures += 1
                print(f"FAIL  {name}: {error}")
    sys.exit(1 if failures else 0)
