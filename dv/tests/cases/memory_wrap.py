# ==============================================================================
# memory_wrap.py : 24 memory-code generators started on one sample
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc

# Lengths with L mod 64 = 1, 2 and 3, four channels each, pilot and data alike.
# Every generator enters its short last word within a few chips of the others.
LENGTHS = (10177, 10178, 10179)
EPOCHS = 2
WORDS_PER_CODE = 160
INTEGRATIONS = 5
LOAD_START = 1500
SEED = 7

# Bits past the end of each code in its last word, which must never be read
TAIL = 0x5A3C_96E1_A5C3_691E


def channel_length(index, lengths):
    return lengths[index % len(lengths)]


def bases(index, words):
    return 2 * words * index, 2 * words * index + words


def build_case(num_bands, lengths=LENGTHS, epochs=EPOCHS, words=WORDS_PER_CODE,
               integrations=INTEGRATIONS, seed=SEED, scrub=0):
    """Every channel of the last band on memory codes, the other band silent. A
    scrub interval other than zero runs the scrubber from the load on."""
    generator = np.random.default_rng(seed)
    band = num_bands - 1
    period = int(max(lengths) * epochs * 3)
    load_end = LOAD_START + 2 * model.CHANNELS * words * 4
    start = load_end + model.CHANNELS * 460 + 2000
    end = start + integrations * period + 3000

    # Signals on the last band, each channel on its own pair of codes
    tracks = []
    for index in range(model.CHANNELS):
        length = channel_length(index, lengths)
        pilot = sc.random_code(f"pilot{index}", length, seed * 100 + 2 * index)
        data = sc.random_code(f"data{index}", length, seed * 100 + 2 * index + 1)
        track = sc.track(pilot, data, start, float(generator.uniform(-40000.0, 40000.0)),
                         epochs=epochs,
                         code_offset=float(generator.uniform(-0.2, 0.2)),
                         phase_error=float(generator.uniform(-0.05, 0.05)),
                         frequency_error=float(generator.uniform(-3.0, 3.0)),
                         carrier_phase=float(generator.uniform(0.0, 1.0)))
        tracks.append((sc.from_memory(track, *bases(index, words)), pilot, data))
    signal = sc.codes([track.satellite for track, _, _ in tracks], end, gain=60.0)
    samples = [(signal[0] * 0, signal[1] * 0)] * (num_bands - 1) + [signal]
    scenario = sc.Scenario(num_bands, samples)

    # Code words after the clear
    scenario.read(20, sc.code_control(band, model.CODE_STATUS), 0, 1)
    scenario.wait_code_ready(LOAD_START - 100, band)
    if scrub:
        scenario.write(LOAD_START - 50, sc.code_control(band, model.CODE_SCRUB), scrub,
                       expect_ok=True)
    time = LOAD_START
    for index, (_, pilot, data) in enumerate(tracks):
        pilot_base, data_base = bases(index, words)
        time = scenario.load_code(time, band, pilot_base, pilot.chips, tail=TAIL)
        time = scenario.load_code(time, band, data_base, data.chips, tail=~TAIL)

    # Words read back across the map, the last words of each code among them
    for index in range(0, model.CHANNELS, 5):
        for base in bases(index, words):
            length = channel_length(index, lengths)
            for word in (base, base + sc.code_words_needed(length) - 1):
                time = scenario.read_code_word(time + 1, band, word)

    # Every channel started on one sample
    time += 100
    for index, (track, pilot, data) in enumerate(tracks):
        time, commit = scenario.commit(time, band, index, model.START, track.config)
        scenario.wait_commit(time + 450, band)
        time += 460
        if not (np.array_equal(commit.config.pilot.chips(), pilot.chips)
                and np.array_equal(commit.config.data.chips(), data.chips)):
            raise AssertionError(f"channel {index}: the model's image differs from the code")
    if time + 500 > start:
        raise AssertionError("commits overrun the start")

    # No underrun and no ECC event over the run
    time = end - 2500
    scenario.read(time, sc.code_control(band, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.read(time + 1, sc.code_control(band, model.CODE_ECC_SINGLE), 0, 0xFFFF)
    scenario.read(time + 2, sc.code_control(band, model.CODE_ECC_DOUBLE), 0, 0xFFFF)
    causes = ((1 << model.IRQ_ECC_SINGLE) | (1 << model.IRQ_ECC_DOUBLE)
              | (1 << model.IRQ_CODE_UNDERRUN))
    scenario.read(time + 3, 0x020, 0, causes)

    scenario.end(end - 2000)
    for index in range(model.CHANNELS):
        dumps = scenario.channel(band, index).dumps
        if len(dumps) < integrations - 1:
            raise AssertionError(f"channel {index}: {len(dumps)} dumps")
    return scenario


def build(num_bands):
    return build_case(num_bands)
