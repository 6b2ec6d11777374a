# ==============================================================================
# code_scrub_read.py : scrub reads swept across a generator's reads
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc

BAND = 0
WORDS = 160
PILOT_BASE = 0
DATA_BASE = WORDS
LENGTH = 10230
START = 6000
INTEGRATIONS = 6

# The generator asks for its next word every 64 chips, in a fixed cycle of a
# sample, and the scrubber for the next word every SCRUB_INTERVAL cycles. The
# interval is not a multiple of three, so the scrub request moves through the
# cycles of a sample. The code runs slower than 10.23 Mcps by RATE_OFFSET, so
# 64 chips take 576.7 cycles and the scrub request moves by 0.3 cycles a word
# on average against the generator's. Over the code it moves from about 24
# cycles before the generator's request of the same word to about 24 cycles
# after. Both orders are taken, and near CROSSING_WORD the two ask in the same
# cycle, where the generator is served first and the scrub read waits.
SCRUB_INTERVAL = 577
RATE_OFFSET = -1.2e-3
CROSSING_WORD = 80

# Cycles from a tick to the generator's request, and from a command's stamp to
# the end of its APB write, as the testbench and design are assumed to take
# them. An error of some tens of cycles only moves the crossing word.
REQUEST_LATENCY = 6
WRITE_LATENCY = 3


def scrub_write_sample(rate):
    """Sample of the CODE_SCRUB write that puts the crossing at CROSSING_WORD.

    The scrubber starts from word 0, so it asks for word w (w + 1) intervals
    after the write. The generator asks for word w when the prompt reaches chip
    64 (w - 1) - 2, two chips behind the generator.
    """
    chip = model.CODE_WORD_CHIPS * (CROSSING_WORD - 1) - 2
    request = 3 * (START + chip / rate) + REQUEST_LATENCY
    write = request - SCRUB_INTERVAL * (CROSSING_WORD + 1) - WRITE_LATENCY
    return int(round(write / 3))


def build(num_bands):
    chip_rate = 10.23e6 * (1.0 + RATE_OFFSET)
    rate = chip_rate / sc.SAMPLE_RATE
    pilot = sc.random_code("pilot", LENGTH, 801)
    data = sc.random_code("data", LENGTH, 802)
    track = sc.track(pilot, data, START, 0.0, code_offset=0.05, carrier_phase=0.4)
    signal = track.satellite
    signal.chip_rate = chip_rate
    signal.code_phase = LENGTH - rate * START + 0.05
    config = model.replace(track.config, base_rate=int(round(rate * 2 ** 32)),
                           aid_scale=int(round(chip_rate / signal.carrier * 2 ** 28)))
    track = sc.from_memory(sc.Track(signal, config), PILOT_BASE, DATA_BASE)
    end = START + INTEGRATIONS * 30690 + 2000
    samples = [sc.codes([signal], end + 1000, gain=200.0)]
    samples += [(samples[0][0] * 0, samples[0][1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    # Codes, then an error in every pilot word the generator fetches in turn
    scenario.wait_code_ready(1400, BAND)
    time = scenario.load_code(1500, BAND, PILOT_BASE, pilot.chips)
    time = scenario.load_code(time, BAND, DATA_BASE, data.chips)
    time += scenario.slack
    for word in range(PILOT_BASE + 2, PILOT_BASE + WORDS):
        scenario.flip(time, BAND, word, [(5 * word) % 72])
    time, _ = scenario.commit(time + 10, BAND, 0, model.START, track.config)
    scenario.wait_commit(time + 450, BAND)

    # The scrubber's pass, which must wait for the generators at least once
    write = scrub_write_sample(rate)
    if write < time + 500:
        raise AssertionError(f"the scrub write at {write} comes before the commit ends")
    scenario.write(write, sc.code_control(BAND, model.CODE_SCRUB), SCRUB_INTERVAL,
                   expect_ok=True)
    scenario.watch(write, BAND, PILOT_BASE + 2, PILOT_BASE + WORDS - 1, SCRUB_INTERVAL,
                   meet=True)

    # Every word repaired, nothing underrun
    time = write + (WORDS + 10) * SCRUB_INTERVAL // 3 + scenario.slack
    scenario.check_words(time, BAND, 0, model.CODE_WORDS - 1)
    scenario.read(time, sc.code_control(BAND, model.CODE_ECC_DOUBLE), 0, 0xFFFF)
    scenario.read(time + 1, sc.code_control(BAND, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.end(end)
    print(f"CODE_SCRUB written at sample {write} for a crossing at word {CROSSING_WORD}")
    return scenario
