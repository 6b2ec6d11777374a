# ==============================================================================
# code_wait.py : window reads behind 24 generator fetches and a channel arm
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc

BAND = 0
SEED = 29

# Every channel runs from one start sample at nearly one Doppler. The pilot
# generator runs two chips further ahead of the prompt than the data
# generator, so with codes of one length their fetches come 18 cycles apart.
# A data code two chips shorter than the pilot code takes those two chips
# back at its first wrap, and through the second pilot period all 24
# generators step into a new word on the same sample every 64 chips.
PILOT_LENGTH = 10177
DATA_LENGTH = 10175
EPOCHS = 2
WORDS = 160
DOPPLER = 1500.0
DOPPLER_SPREAD = 20.0
INTEGRATIONS = 4
LOAD_START = 1500
SAMPLES_PER_CHIP = 3

# The last channel is started again at the end of the first integration, so
# it is armed, and fetches its first two words, under the reads.
REARMED = 11

# Window reads every fourth sample through the aligned period. The testbench
# starts each read 0 to 3 cycles after the last one ends, so the reads meet
# the bursts at every cycle offset, and the scrubber, asked every cycle,
# takes the gaps between them, so a read can also arrive behind a scrub read.
READ_STEP = 4
MARGIN = 300
SCRUB_INTERVAL = 1


def bases(channel):
    return 2 * WORDS * channel, 2 * WORDS * channel + WORDS


def build(num_bands):
    generator = np.random.default_rng(SEED)
    period = PILOT_LENGTH * EPOCHS * SAMPLES_PER_CHIP
    load_end = LOAD_START + 2 * model.CHANNELS * WORDS * 4
    start = load_end + model.CHANNELS * 460 + 2000
    end = start + INTEGRATIONS * period + 3000
    aligned = (start + PILOT_LENGTH * SAMPLES_PER_CHIP + MARGIN,
               start + 2 * DATA_LENGTH * SAMPLES_PER_CHIP - MARGIN)

    tracks = []
    for channel in range(model.CHANNELS):
        pilot = sc.random_code(f"pilot{channel}", PILOT_LENGTH, SEED * 100 + 2 * channel)
        data = sc.random_code(f"data{channel}", DATA_LENGTH, SEED * 100 + 2 * channel + 1)
        doppler = DOPPLER + float(generator.uniform(-DOPPLER_SPREAD, DOPPLER_SPREAD))
        track = sc.track(pilot, data, start, doppler, epochs=EPOCHS,
                         code_offset=float(generator.uniform(-0.2, 0.2)),
                         carrier_phase=float(generator.uniform(0.0, 1.0)))
        tracks.append((sc.from_memory(track, *bases(channel)), pilot, data))
    signal = sc.codes([track.satellite for track, _, _ in tracks], end + 1000, gain=60.0)
    samples = [signal] + [(signal[0] * 0, signal[1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    scenario.wait_code_ready(LOAD_START - 100, BAND)
    time = LOAD_START
    for channel, (_, pilot, data) in enumerate(tracks):
        time = scenario.load_code(time, BAND, bases(channel)[0], pilot.chips)
        time = scenario.load_code(time, BAND, bases(channel)[1], data.chips)
    for channel, (track, _, _) in enumerate(tracks):
        time, _ = scenario.commit(time + 10, BAND, channel, model.START, track.config)
        scenario.wait_commit(time + 450, BAND)
        time += 460
    if time + 500 > start:
        raise AssertionError("commits overrun the start")
    scenario.write(start - 200, sc.code_control(BAND, model.CODE_SCRUB), SCRUB_INTERVAL,
                   expect_ok=True)

    # Reads through the aligned period and across the boundary of the restart
    words = [base + offset for channel in range(model.CHANNELS) for base in bases(channel)
             for offset in (0, 1, WORDS - 1)]
    boundary = start + period
    restart = sc.follow(tracks[REARMED][0], boundary + 200)
    time = aligned[0]
    committed = False
    while time < boundary + 2000:
        if time >= boundary - 2000 and not committed:
            time, _ = scenario.commit(time, BAND, REARMED, model.START, restart)
            committed = True
        word = words[int(generator.integers(len(words)))]
        scenario.read(time, sc.code_word_address(BAND, word, time % 2 == 1))
        time += READ_STEP
    scenario.read(boundary + 2010, sc.channel_address(BAND, REARMED, 0x00), model.ARMED, 0x3)

    # No underrun and no ECC event over the run
    time = end - 2500
    scenario.read(time, sc.code_control(BAND, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.read(time + 1, sc.code_control(BAND, model.CODE_ECC_SINGLE), 0, 0xFFFF)
    scenario.read(time + 2, sc.code_control(BAND, model.CODE_ECC_DOUBLE), 0, 0xFFFF)
    causes = ((1 << model.IRQ_ECC_SINGLE) | (1 << model.IRQ_ECC_DOUBLE)
              | (1 << model.IRQ_CODE_UNDERRUN))
    scenario.read(time + 3, 0x020, 0, causes)

    scenario.end(end - 2000)
    print(f"window reads from sample {aligned[0]} to {boundary + 2000}, all generators "
          f"aligned up to {aligned[1]}, restart at {boundary}")
    for channel in range(model.CHANNELS):
        dumps = scenario.channel(BAND, channel).dumps
        if len(dumps) < INTEGRATIONS - (2 if channel == REARMED else 1):
            raise AssertionError(f"channel {channel}: {len(dumps)} dumps")
    return scenario
