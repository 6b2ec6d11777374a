# ==============================================================================
# code_upset.py : code SRAM bit flips corrected, scrubbed and flagged
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc
from dv.model import secded

PERIOD = 30690
WORDS = 160
LOAD_START = 1500
FIRST_START = 14000
SCRUB_INTERVAL = 16
SWEEP_SAMPLES = model.CODE_WORDS * SCRUB_INTERVAL // 3

# Channels 0 and 1 run from the first start. Channel 2 starts on codes that the
# scrubber has repaired, and channel 3 on codes with double errors in them.
CHANNELS = 4
DOPPLERS = (-12000.0, 27000.0, 4100.0, -35500.0)
SPARE_WORDS = (1300, 2000, 2500, 3000, 4095)
PATTERN_SEED = 99


def bases(channel):
    return 2 * WORDS * channel, 2 * WORDS * channel + WORDS


def code_status(scenario, band, time, single=None, double=None, single_address=None,
                double_address=None):
    """Reads the counters and captured words that are given."""
    for offset, value, mask in ((model.CODE_ECC_SINGLE, single, 0xFFFF),
                                (model.CODE_ECC_SINGLE_ADDR, single_address, 0xFFF),
                                (model.CODE_ECC_DOUBLE, double, 0xFFFF),
                                (model.CODE_ECC_DOUBLE_ADDR, double_address, 0xFFF)):
        if value is not None:
            scenario.read(time, sc.code_control(band, offset), value, mask)
            time += 1
    return time


def latest(windows_by_word, time):
    """The word whose last fetch before time is the latest one, or None when two are close."""
    ends = sorted((max([end for _, end in windows if end < time], default=-1), word)
                  for word, windows in windows_by_word.items())
    if len(ends) > 1 and ends[-1][0] - ends[-2][0] < 200:
        return None
    return ends[-1][1] if ends[-1][0] >= 0 else None


def build(num_bands):
    """Everything on the last band, the other band silent."""
    band = num_bands - 1
    generator = np.random.default_rng(3)
    second_start = FIRST_START + 7 * PERIOD
    third_start = second_start + PERIOD + 5000
    end = third_start + 6 * PERIOD
    horizon = end - PERIOD - 1000

    # Signals and channels
    tracks, codes = [], []
    starts = (FIRST_START, FIRST_START + 1100, second_start, third_start)
    for channel in range(CHANNELS):
        pilot = sc.random_code(f"pilot{channel}", 10230, 500 + 2 * channel)
        data = sc.random_code(f"data{channel}", 10230, 501 + 2 * channel)
        track = sc.track(pilot, data, starts[channel], DOPPLERS[channel],
                         code_offset=float(generator.uniform(-0.2, 0.2)),
                         carrier_phase=float(generator.uniform(0.0, 1.0)))
        tracks.append(sc.from_memory(track, *bases(channel)))
        codes.append((pilot, data))
    signal = sc.codes([track.satellite for track in tracks], end + 1000, gain=100.0)
    samples = [(signal[0] * 0, signal[1] * 0)] * (num_bands - 1) + [signal]
    scenario = sc.Scenario(num_bands, samples)

    # Codes and spare words with a pattern
    patterns = {word: int(value) for word, value in
                zip(SPARE_WORDS, np.random.default_rng(PATTERN_SEED).integers(
                    0, 1 << 63, len(SPARE_WORDS), dtype=np.int64))}
    scenario.read(LOAD_START - 10, sc.code_control(band, model.CODE_SCRUB), 0)
    scenario.read(LOAD_START - 9, sc.code_control(band, model.CODE_SCRUB_ADDR), 0, 0xFFF)
    scenario.wait_code_ready(LOAD_START - 8, band)
    time = LOAD_START
    for channel, (pilot, data) in enumerate(codes):
        time = scenario.load_code(time, band, bases(channel)[0], pilot.chips)
        time = scenario.load_code(time, band, bases(channel)[1], data.chips)
    for word, value in patterns.items():
        scenario.write_code_word(time, band, word, value)
        time += 4
    time += scenario.slack + 10
    scenario.check_words(time, band, 0, model.CODE_WORDS - 1)

    # Channels 0 and 1
    time += 20
    for channel in (0, 1):
        time, _ = scenario.commit(time, band, channel, model.START, tracks[channel].config)
        scenario.wait_commit(time + 450, band)
        time += 460
    if time + 500 > FIRST_START:
        raise AssertionError("commits overrun the first start")

    # ------------------------------------------------------------------
    # Single flips in running codes, the scrubber off
    # ------------------------------------------------------------------

    flip_time = FIRST_START + PERIOD + 9000
    read_time = FIRST_START + 5 * PERIOD + 3000
    zero, one = scenario.channel(band, 0), scenario.channel(band, 1)
    for channel in (zero, one):
        channel.advance(end)
    pilot_word = bases(0)[0] + 50
    data_word = bases(1)[1] + 100
    windows = {pilot_word: sc.fetch_windows(zero, zero.config.pilot, pilot_word, horizon),
               data_word: sc.fetch_windows(one, one.config.data, data_word, horizon)}
    every = windows[pilot_word] + windows[data_word]
    flip_time = sc.quiet_read_time(every, flip_time, 0)
    scenario.flip(flip_time, band, pilot_word, [17])
    scenario.flip(flip_time, band, data_word, [66])
    def reads_before(time):
        return sum(sc.count_before(windows[word], time, scenario.slack + 10)
                   - sc.count_before(windows[word], flip_time, 0) for word in windows)
    read_time = sc.quiet_read_time(every, read_time, scenario.slack + 10)
    reads = reads_before(read_time)
    if reads < 6:
        raise AssertionError(f"only {reads} reads of the flipped words")
    captured = latest(windows, read_time)
    code_status(scenario, band, read_time, single=reads, double=0, single_address=captured)
    scenario.read(read_time + 5, 0x020, 1 << model.IRQ_ECC_SINGLE,
                  (1 << model.IRQ_ECC_SINGLE) | (1 << model.IRQ_ECC_DOUBLE)
                  | (1 << model.IRQ_CODE_UNDERRUN))
    scenario.peek(read_time + 6, band, pilot_word,
                  secded.word(scenario.block.code[band].delivered(pilot_word)) ^ (1 << 17))

    # An APB read of a spare word with a flipped bit, then the same word written again
    spare = SPARE_WORDS[1]
    time = sc.quiet_read_time(every, read_time + 20, scenario.slack + 10)
    scenario.flip(time, band, spare, [40])
    scenario.read(time + 1, sc.code_word_address(band, spare, True), patterns[spare] >> 32)
    time = code_status(scenario, band, time + 2, single=reads_before(time) + 1,
                       single_address=spare)

    # The flipped words written whole again, away from their fetches
    time = sc.quiet_read_time(every, time + 10, scenario.slack + 10)
    for word in windows:
        scenario.write_code_word(time, band, word, scenario.block.code[band].delivered(word))
        time += 2
    scenario.peek(time + scenario.slack, band, pilot_word)
    scenario.peek(time + scenario.slack, band, data_word)

    # ------------------------------------------------------------------
    # Scrubbing of channel 2's codes and spare words
    # ------------------------------------------------------------------

    time += scenario.slack + 100
    pilot2, data2 = bases(2)
    upsets = {pilot2: 0, pilot2 + 1: 63, pilot2 + 77: 64, pilot2 + WORDS - 1: 31,
              data2 + 3: 71, data2 + 150: 8, SPARE_WORDS[0]: 55, SPARE_WORDS[3]: 68,
              SPARE_WORDS[4]: 1}
    for word, bit in upsets.items():
        scenario.flip(time, band, word, [bit])

    # The spare word read over APB above still holds its error
    repaired = sorted(list(upsets) + [SPARE_WORDS[1]])
    scenario.write(time + 1, sc.code_control(band, model.CODE_CLEAR), 1, expect_ok=True)
    scenario.write(time + 2, 0x020, 1 << model.IRQ_ECC_SINGLE, expect_ok=True)
    scenario.read(time + 3, sc.code_control(band, model.CODE_ECC_SINGLE), 0, 0xFFFF)
    scenario.read(time + 4, 0x020, 0, 1 << model.IRQ_ECC_SINGLE)
    scenario.write(time + 4, 0x024, 1 << model.IRQ_ECC_SINGLE, expect_ok=True)
    scenario.irq(time + 4, 0)
    scenario.read(time + 5, sc.code_control(band, model.CODE_SCRUB_ADDR), 0, 0xFFF)
    scenario.write(time + 6, sc.code_control(band, model.CODE_SCRUB), SCRUB_INTERVAL,
                   expect_ok=True)
    time += 6 + scenario.slack + SWEEP_SAMPLES + 2000
    scenario.read(time, sc.code_control(band, model.CODE_SCRUB), SCRUB_INTERVAL)
    time = code_status(scenario, band, time + 1, single=len(repaired), double=0,
                       single_address=repaired[-1])
    scenario.read(time, 0x020, 1 << model.IRQ_ECC_SINGLE, 1 << model.IRQ_ECC_SINGLE)
    scenario.irq(time, 1)
    scenario.write(time, 0x024, 0, expect_ok=True)
    scenario.irq(time, 0)
    for word in repaired:
        scenario.peek(time + 1, band, word)
    scenario.check_words(time + 2, band, 0, model.CODE_WORDS - 1)

    # Channel 2 on the repaired codes
    time += 10
    time, _ = scenario.commit(time, band, 2, model.START, tracks[2].config)
    scenario.wait_commit(time + 450, band)
    time += 460
    if time + 500 > second_start:
        raise AssertionError("the scrub phase overruns channel 2's start")
    scenario.write(time, sc.code_control(band, model.CODE_SCRUB), 0, expect_ok=True)
    time += scenario.slack + 10

    # ------------------------------------------------------------------
    # Double flips, the scrubber stopped
    # ------------------------------------------------------------------

    spare = SPARE_WORDS[2]
    scenario.flip(time, band, spare, [3, 60])
    scenario.read(time + 1, sc.code_word_address(band, spare),
                  (patterns[spare] ^ (1 << 3)) & model.MASK32)
    code_status(scenario, band, time + 2, double=1, double_address=spare)
    scenario.read(time + 4, 0x020, 1 << model.IRQ_ECC_DOUBLE, 1 << model.IRQ_ECC_DOUBLE)

    # Channel 3 starts on codes read as they are, with double errors in steady
    # words of both codes and in the data code's first word, which is read once
    # after the arm. A single error in the pilot's second word is read after the
    # arm and again at every wrap.
    pilot3, data3 = bases(3)
    doubles = {pilot3 + 20: [5, 70], data3 + 77: [10, 65], data3: [2, 64]}
    second = pilot3 + 1
    time += 10
    for word, bits in doubles.items():
        scenario.flip(time, band, word, bits)
    scenario.flip(time, band, second, [33])
    time, commit = scenario.commit(time + 1, band, 3, model.START, tracks[3].config)
    for generator, code, chips in ((commit.config.pilot, codes[3][0], [64 * 20 + 5]),
                                   (commit.config.data, codes[3][1], [2, 64 * 77 + 10])):
        wrong = np.flatnonzero(generator.chips() != code.chips)
        if wrong.tolist() != chips:
            raise AssertionError(f"the model reads chips {wrong} wrong, not {chips}")
    scenario.wait_commit(time + 450, band)
    if time + 500 > third_start:
        raise AssertionError("the double flips overrun channel 3's start")
    three = scenario.channel(band, 3)
    three.advance(end)
    config = three.config
    windows = {word: sc.fetch_windows(three, generator, word, horizon)
               for word, generator in zip(doubles, (config.pilot, config.data, config.data))}
    second_windows = sc.fetch_windows(three, config.pilot, second, horizon)
    every = sum(windows.values(), []) + second_windows
    read_time = sc.quiet_read_time(every, third_start + 4 * PERIOD, scenario.slack + 20)
    reads = sum(sc.count_before(found, read_time, scenario.slack) for found in windows.values())
    second_reads = sc.count_before(second_windows, read_time, scenario.slack)
    if second_reads < 4:
        raise AssertionError(f"{second_reads} reads of the second word")
    steady = {word: windows[word] for word in (pilot3 + 20, data3 + 77)}
    code_status(scenario, band, read_time, single=len(repaired) + second_reads,
                double=1 + reads, double_address=latest(steady, read_time))
    scenario.read(read_time + 5, sc.code_control(band, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.read(read_time + 6, 0x020, 0, 1 << model.IRQ_CODE_UNDERRUN)

    # CODE_CLEAR acts only with strobe 0 and clears only the counts it names
    clear = sc.code_control(band, model.CODE_CLEAR)
    scenario.write_partial(read_time + 7, clear, 2, 0xE, expect_ok=True)
    code_status(scenario, band, read_time + 8, double=1 + reads)
    scenario.write(read_time + 9, clear, 2, expect_ok=True)
    code_status(scenario, band, read_time + 10, single=len(repaired) + second_reads, double=0)

    scenario.end(end)
    for channel in range(CHANNELS):
        dumps = scenario.channel(band, channel).dumps
        if len(dumps) < 3:
            raise AssertionError(f"channel {channel}: {len(dumps)} dumps")
    return scenario
