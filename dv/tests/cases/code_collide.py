# ==============================================================================
# code_collide.py : scrubs meeting APB writes and generator reads
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc

BAND = 0
PERIOD = 30690
WORDS = 160
LOAD_START = 1500
CODE_WORDS_USED = 2 * model.CHANNELS * WORDS

# The scrubber is asked for one word every cycle, so it passes every word in
# 4,096 cycles and longer by the accesses that go first and by its own
# write-backs. A pass is taken as at most four cycles a word.
SCRUB_INTERVAL = 1
SWEEP_SAMPLES = 4 * model.CODE_WORDS // 3

# High-half writes in bursts, each a full word write with the held low half, to
# a word that the testbench keeps holding a single-bit error. Each pass of the
# scrubber finds the error and writes the word back, while a new APB write is
# waiting in about one cycle in five, so over the passes some of them meet a
# scrub read or its write-back.
HAMMER_WORD = 3900
HAMMER_BURST = 80
HAMMER_BURST_SPACING = 250
HAMMER_SAMPLES = 120000

# Every generator read meets the scrubber on the same word in the same cycle
# with a chance of one in 4,096. Twelve channels fetch 24 words per 576 cycles.
RUN_PERIODS = 10
START_STEP = 37
SEED = 41


def bases(channel):
    return 2 * WORDS * channel, 2 * WORDS * channel + WORDS


def build(num_bands):
    generator = np.random.default_rng(SEED)
    hammer_start = LOAD_START
    hammer_end = hammer_start + HAMMER_SAMPLES
    load_start = hammer_end + 3 * SWEEP_SAMPLES
    load_end = load_start + 2 * model.CHANNELS * WORDS * 4
    first_start = load_end + model.CHANNELS * 460 + 2000
    run_end = first_start + RUN_PERIODS * PERIOD
    end = run_end + 3 * SWEEP_SAMPLES + 3000

    tracks = []
    for channel in range(model.CHANNELS):
        pilot = sc.random_code(f"pilot{channel}", 10230, 700 + 2 * channel)
        data = sc.random_code(f"data{channel}", 10230, 701 + 2 * channel)
        track = sc.track(pilot, data, first_start + START_STEP * channel,
                         float(generator.uniform(-40000.0, 40000.0)),
                         code_offset=float(generator.uniform(-0.2, 0.2)),
                         carrier_phase=float(generator.uniform(0.0, 1.0)))
        tracks.append((sc.from_memory(track, *bases(channel)), pilot, data))
    samples = [sc.codes([track.satellite for track, _, _ in tracks], end + 1000, gain=60.0)]
    samples += [(samples[0][0] * 0, samples[0][1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    # ------------------------------------------------------------------
    # APB word writes against scrub write-backs of the same word
    # ------------------------------------------------------------------

    scenario.wait_code_ready(hammer_start - 100, BAND)
    scenario.write(hammer_start - 90, sc.code_control(BAND, model.CODE_SCRUB), SCRUB_INTERVAL,
                   expect_ok=True)
    scenario.write(hammer_start - 80, sc.code_word_address(BAND, HAMMER_WORD), 0x600DF00D,
                   expect_ok=True)
    scenario.inject(hammer_start - 70, BAND, HAMMER_WORD, HAMMER_WORD)
    time = hammer_start
    while time < hammer_end:
        for value in generator.integers(0, 1 << 32, HAMMER_BURST, dtype=np.int64):
            scenario.write(time, sc.code_word_address(BAND, HAMMER_WORD, True), int(value),
                           expect_ok=True)
        time += HAMMER_BURST_SPACING
    scenario.inject_stop(time + scenario.slack, BAND)
    time = scenario.read_code_word(time + scenario.slack + 10, BAND, HAMMER_WORD)
    time += 2 * SWEEP_SAMPLES
    scenario.check_words(time, BAND, 0, model.CODE_WORDS - 1)

    # ------------------------------------------------------------------
    # Generator reads against scrub reads of the same word
    # ------------------------------------------------------------------

    time = load_start
    for channel, (_, pilot, data) in enumerate(tracks):
        time = scenario.load_code(time, BAND, bases(channel)[0], pilot.chips)
        time = scenario.load_code(time, BAND, bases(channel)[1], data.chips)
    scenario.inject(time + scenario.slack, BAND, 0, CODE_WORDS_USED - 1)
    time += scenario.slack + 10
    for channel, (track, _, _) in enumerate(tracks):
        time, _ = scenario.commit(time, BAND, channel, model.START, track.config)
        scenario.wait_commit(time + 450, BAND)
        time += 460
    if time + 500 > first_start:
        raise AssertionError("commits overrun the first start")

    # Errors stop, one more pass of the scrubber repairs them all
    scenario.inject_stop(run_end, BAND)
    time = run_end + 2 * SWEEP_SAMPLES
    scenario.check_words(time, BAND, 0, model.CODE_WORDS - 1)
    scenario.read(time, sc.code_control(BAND, model.CODE_ECC_SINGLE), 0xFFFF, 0xFFFF)
    scenario.read(time + 1, sc.code_control(BAND, model.CODE_ECC_DOUBLE), 0, 0xFFFF)
    scenario.read(time + 2, sc.code_control(BAND, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.read(time + 3, 0x020, 1 << model.IRQ_ECC_SINGLE,
                  (1 << model.IRQ_ECC_SINGLE) | (1 << model.IRQ_ECC_DOUBLE)
                  | (1 << model.IRQ_CODE_UNDERRUN))
    scenario.read(time + 4, sc.code_control(BAND, model.CODE_SCRUB), SCRUB_INTERVAL)

    scenario.end(end)
    fetches = 2 * model.CHANNELS * RUN_PERIODS * PERIOD * 3 / 576
    print(f"about {fetches:.0f} generator fetches, {fetches / 4096:.1f} expected to meet the "
          "scrubber on their word in their cycle")
    for channel in range(model.CHANNELS):
        if len(scenario.channel(BAND, channel).dumps) < RUN_PERIODS - 1:
            raise AssertionError(f"channel {channel}: too few dumps")
    return scenario
