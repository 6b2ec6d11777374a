# ==============================================================================
# memory_short.py : memory codes of one to three words, retask and reset
# ==============================================================================

from dataclasses import replace

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc

BAND = 0
PERIOD = 30690
FIRST_START = 6000
START_STEP = 700
INTEGRATIONS = 6
SEED = 61

# Bits past the end of each code in its last word, which must never be read
TAIL = 0x0F1E_2D3C_4B5A_6978

# 1.023 Mcps codes around one and two words, each with the fewest epochs that
# make an integration of at least 1 ms. A code of at most 64 chips is fetched
# once and never again.
LENGTHS = (52, 64, 65, 127, 128, 129)

# Channel 0 is retasked in mid-integration to a 1,023-chip memory code
RETASK_CHANNEL = 0
RETASK_LENGTH = 1023

# A reset while every channel runs, then two channels started again
RESTART_CHANNELS = (1, 5)
RESTART_INTEGRATIONS = 3


def epochs(length):
    return -(-1022 // length)


def allocate(lengths):
    bases, word = [], 0
    for length in lengths:
        bases.append((word, word + sc.code_words_needed(length)))
        word += 2 * sc.code_words_needed(length)
    return bases


def quiet_time(scenario, time, before=1500, after=200):
    """First sample from time on with no boundary within the margins."""
    while True:
        near = []
        for channel in scenario.block.channels[BAND]:
            channel.advance(time - before)
            boundary = channel.next_boundary()
            if boundary is not None and time - before <= boundary <= time + after:
                near.append(boundary)
        if not near:
            return time
        time = max(near) + before + 1


def build(num_bands):
    generator = np.random.default_rng(SEED)
    lengths = LENGTHS + (RETASK_LENGTH,)
    bases = allocate(lengths)
    reset_at = FIRST_START + INTEGRATIONS * PERIOD + 5000
    end = reset_at + 6000 + (RESTART_INTEGRATIONS + 1) * PERIOD + 2000

    # One signal a code pair, the last for the retask
    tracks, codes = [], []
    for index, length in enumerate(lengths):
        pilot = sc.random_code(f"pilot{index}", length, 900 + 2 * index)
        data = sc.random_code(f"data{index}", length, 901 + 2 * index)
        start = FIRST_START + index * START_STEP
        track = sc.track(pilot, data, start, float(generator.uniform(-30000.0, 30000.0)),
                         band="e1", epochs=epochs(length),
                         code_offset=float(generator.uniform(-0.1, 0.1)),
                         carrier_phase=float(generator.uniform(0.0, 1.0)))
        tracks.append(sc.from_memory(track, *bases[index]))
        codes.append((pilot, data))
    samples = [sc.codes([track.satellite for track in tracks], end + 1000, gain=90.0)]
    samples += [(samples[0][0] * 0, samples[0][1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    def load(time):
        scenario.wait_code_ready(time, BAND)
        time += 100
        for index, (pilot, data) in enumerate(codes):
            time = scenario.load_code(time, BAND, bases[index][0], pilot.chips, tail=TAIL)
            time = scenario.load_code(time, BAND, bases[index][1], data.chips, tail=~TAIL)
        return time

    # Codes, then one channel a length
    time = load(1400)
    for index in range(len(LENGTHS)):
        time, _ = scenario.commit(time, BAND, index, model.START, tracks[index].config)
        scenario.wait_commit(time + 450, BAND)
        time += 460
    if time + 500 > FIRST_START:
        raise AssertionError("commits overrun the first start")

    # Channel 0 retasked to the 1,023-chip code, committed in mid-integration
    channel = scenario.channel(BAND, RETASK_CHANNEL)
    retask_time = FIRST_START + 2 * PERIOD + PERIOD // 2
    channel.advance(retask_time)
    boundary = channel.next_boundary()
    if not retask_time + 2000 < boundary:
        raise AssertionError(f"retask at {retask_time} meets the boundary at {boundary}")
    config = sc.follow(tracks[-1], boundary + 3000)
    scenario.commit(retask_time, BAND, RETASK_CHANNEL, model.START, config)
    scenario.wait_commit(boundary + 450, BAND)
    scenario.read(config.start + PERIOD // 2, sc.channel_address(BAND, RETASK_CHANNEL, 0x00),
                  model.RUN, 0x3)

    # Forwarded reads of the code SRAM while every channel runs, ended by a reset
    # that no boundary comes near, so every dump before it is read
    reset_at = quiet_time(scenario, reset_at)
    scenario.read(reset_at - 1200, sc.code_control(BAND, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.read(reset_at - 1199, sc.code_control(BAND, model.CODE_ECC_SINGLE), 0, 0xFFFF)
    scenario.read_until_reset(reset_at - 1000, sc.code_word_address(BAND, bases[3][1] + 1))
    scenario.reset(reset_at, cycles=12, first_read=sc.code_control(BAND, model.CODE_STATUS),
                   expected=0, mask=1)
    for index in range(len(LENGTHS)):
        if len(scenario.segments[0].block.channels[BAND][index].dumps) < INTEGRATIONS - 2:
            raise AssertionError(f"channel {index}: too few dumps before the reset")

    # The memory is zero after the reset, and two channels start again on reloaded codes
    scenario.check_words(1400 + scenario.slack, BAND, 0, model.CODE_WORDS - 1)
    time = load(1400 + scenario.slack + 10)
    first = scenario.segments[-1].first
    for number, index in enumerate(RESTART_CHANNELS):
        config = sc.follow(tracks[index], first + time + 2000 + number * START_STEP)
        config = replace(config, start=config.start - first)
        time, _ = scenario.commit(time, BAND, index, model.START, config)
        scenario.wait_commit(time + 450, BAND)
        time += 460
    scenario.end(end - first)
    for index in RESTART_CHANNELS:
        dumps = scenario.channel(BAND, index).dumps
        if len(dumps) < RESTART_INTEGRATIONS or dumps[0].sequence != 1:
            raise AssertionError(f"channel {index}: {len(dumps)} dumps after the restart")
    return scenario
