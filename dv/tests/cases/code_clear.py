# ==============================================================================
# code_clear.py : code SRAM clear, resets, refused and partial accesses
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc

# A reset 300 samples into a clear. Had the clear not restarted, READY would
# rise 1,066 samples after the second reset instead of 1,366.
SECOND_RESET = 300
EARLY_READY = model.CLEAR_SAMPLES - SECOND_RESET
READY_PROBE = 1200
LOADED_WORDS = (0, 1, 2, 100, 2047, 2048, 4094, 4095)
SEED = 12

# Scrub intervals in cycles, each with the first of 16 words flipped for it.
# Nothing is granted in the two cycles after a scrub read and the write-back
# takes the third, so words that all hold an error are repaired every
# max(INTERVAL, 4) cycles, and a pass over clean words takes max(INTERVAL, 3)
# cycles a word. The scrubber wraps from the last word to word 0 on its way to
# the second range. The first pace starts from word 0 after reset, so its
# first repair is also timed from the write of CODE_SCRUB.
WATCHED_WORDS = 16
DOUBLE_WORD = 2222
SCRUB_PACES = ((40, 3000), (2, 100), (7, 4080), (1, 1000))

# Written while the block is still in reset, with the master holding the
# transfer, and cleared by a reset of one edge
IRQ_ENABLE = 0x024
HELD_ENABLE = 0x000A5A5A


def status_address(band):
    return sc.code_control(band, model.CODE_STATUS)


def refused_during_clear(scenario, time, band):
    scenario.read(time, status_address(band), 0, 1)
    scenario.read_error(time + 1, sc.code_word_address(band, 9))
    scenario.read_error(time + 2, sc.code_word_address(band, 9, True))
    scenario.write(time + 3, sc.code_word_address(band, 9), 0x1234, expect_ok=False)
    scenario.write(time + 4, sc.code_word_address(band, 9, True), 0x5678, expect_ok=False)
    return time + 5


def build(num_bands):
    generator = np.random.default_rng(SEED)
    patterns = [[int(value) for value in generator.integers(0, 1 << 63, len(LOADED_WORDS),
                                                            dtype=np.int64)]
                for _ in range(num_bands)]
    end = 200000
    samples = [(np.zeros(end * 3, dtype=np.int64), np.zeros(end * 3, dtype=np.int64))
               for _ in range(num_bands)]
    scenario = sc.Scenario(num_bands, samples)

    # Accesses during the clear after the first reset. The scrubber is started
    # during the clear and runs at its fastest pace from then on.
    time = 10
    for band in range(num_bands):
        time = refused_during_clear(scenario, time, band)
        scenario.write(time, sc.code_control(band, model.CODE_SCRUB), 2, expect_ok=True)
        scenario.read(time + 1, sc.code_control(band, model.CODE_SCRUB), 2)
        time += 2

    # Words written and read back once the memory is ready
    time = 1500
    for band in range(num_bands):
        scenario.wait_code_ready(time, band)
        time += 1
        for word, value in zip(LOADED_WORDS, patterns[band]):
            scenario.write_code_word(time, band, word, value)
            time += 2
        for word in LOADED_WORDS:
            time = scenario.read_code_word(time, band, word)

    # Partial writes are refused and leave the held low half and the word alone
    time += 10
    for band in range(num_bands):
        word = LOADED_WORDS[3]
        scenario.write(time, sc.code_word_address(band, word), 0xA5A5A5A5, expect_ok=True)
        for strobe in (0x3, 0x1, 0x0, 0x7):
            scenario.write_partial(time + 1, sc.code_word_address(band, word), 0x0BADF00D, strobe,
                                   expect_ok=False)
            scenario.write_partial(time + 2, sc.code_word_address(band, word, True), 0x0BADF00D,
                                   strobe, expect_ok=False)
            time += 2
        scenario.read(time + 1, sc.code_word_address(band, word, True),
                      patterns[band][3] >> 32)
        scenario.write(time + 2, sc.code_word_address(band, word, True), 0x5A5A5A5A,
                       expect_ok=True)
        time = scenario.read_code_word(time + 3, band, word)
        scenario.peek(time + scenario.slack, band, word)
        time += 1
    time += scenario.slack + 10
    for band in range(num_bands):
        scenario.check_words(time, band, 0, model.CODE_WORDS - 1)
    causes = ((1 << model.IRQ_ECC_SINGLE) | (1 << model.IRQ_ECC_DOUBLE)
              | (1 << model.IRQ_CODE_UNDERRUN))
    scenario.read(time + 1, 0x020, 0, causes)

    # A reset under forwarded reads and scrub write-backs of errors that the
    # testbench keeps putting into every word. The first access reads READY low.
    # Resets last 12 cycles, so an access that a reset ends always sees it.
    for band in range(num_bands):
        scenario.inject(time + 2, band, 0, model.CODE_WORDS - 1)
    scenario.read_until_reset(time + 20, sc.code_word_address(0, LOADED_WORDS[-1]))
    scenario.reset(time + 500, cycles=12, first_read=status_address(0), expected=0, mask=1)

    # A reset in the middle of the clear
    time = 20
    for band in range(num_bands):
        time = refused_during_clear(scenario, time, band)
    scenario.reset(SECOND_RESET, cycles=12, first_read=status_address(num_bands - 1),
                   expected=0, mask=1)

    # No band ready when the first clear would have ended. With no channel running
    # the testbench serves this read within a few samples of its stamp, well short
    # of the 300 samples that separate the two outcomes.
    time = 20
    for band in range(num_bands):
        time = refused_during_clear(scenario, time, band)
    if not EARLY_READY + 100 < READY_PROBE < model.CLEAR_SAMPLES - 100:
        raise AssertionError("the probe does not separate the two clears")
    for band in range(num_bands):
        scenario.command(READY_PROBE + band, sc.OP_READ, status_address(band), 0, 1)

    # Every word zero with valid check bits after the clear, old words gone
    time = 1500
    for band in range(num_bands):
        scenario.wait_code_ready(time, band)
        time += 1
    time += scenario.slack
    for band in range(num_bands):
        scenario.check_words(time, band, 0, model.CODE_WORDS - 1)
        for word in LOADED_WORDS[:3]:
            scenario.peek(time + 1, band, word, 0)
            time = scenario.read_code_word(time + 1, band, word)
    for band in range(num_bands):
        scenario.read(time, sc.code_control(band, model.CODE_ECC_SINGLE), 0, 0xFFFF)
        scenario.read(time + 1, sc.code_control(band, model.CODE_ECC_DOUBLE), 0, 0xFFFF)
        scenario.read(time + 2, sc.code_control(band, model.CODE_UNDERRUN), 0, 0xFFFFFF)
        scenario.read(time + 3, sc.code_control(band, model.CODE_SCRUB), 0)
        time += 4
    scenario.read(time, 0x020, 0, causes)

    # The memory works again. The held low half is zero after reset and stays
    # after a word write.
    for band in range(num_bands):
        scenario.write(time + 10, sc.code_word_address(band, 78, True), 0x0000CAFE,
                       expect_ok=True)
        scenario.write_code_word(time + 11, band, 77, 0x0123456789ABCDEF)
        scenario.write(time + 13, sc.code_word_address(band, 79, True), 0xFEDCBA98,
                       expect_ok=True)
        scenario.read(time + 14, sc.code_word_address(band, 78), 0)
        scenario.read(time + 15, sc.code_word_address(band, 79), 0x89ABCDEF)
        scenario.read_code_word(time + 16, band, 77)
        time += 18
    scenario.peek(time + scenario.slack, 0, 77)
    scenario.peek(time + scenario.slack, 0, 79)

    # Byte strobes on CODE_SCRUB, which takes the strobed byte alone
    time += scenario.slack + 10
    for band in range(num_bands):
        scenario.write_partial(time, sc.code_control(band, model.CODE_SCRUB), 0x00ABCDEF, 0x2,
                               expect_ok=True)
        scenario.read(time + 1, sc.code_control(band, model.CODE_SCRUB), 0x0000CD00)
        scenario.write(time + 2, sc.code_control(band, model.CODE_SCRUB), 0, expect_ok=True)
        time += 3

    # The scrubber's pace, from the cycles at which it repairs flipped words. On
    # the first pass it also reads a word with a double error, which it counts
    # and leaves as it is.
    time += scenario.slack + 10
    for interval, first in SCRUB_PACES:
        for band in range(num_bands):
            for word in range(first, first + WATCHED_WORDS):
                scenario.flip(time, band, word, [(word * 7 + band) % 72])
            if interval == SCRUB_PACES[0][0]:
                scenario.flip(time, band, DOUBLE_WORD, [7, 40])
            scenario.write(time + 1, sc.code_control(band, model.CODE_SCRUB), interval,
                           expect_ok=True)
            scenario.watch(time + 2, band, first, first + WATCHED_WORDS - 1,
                           max(interval, 4), from_write=first == SCRUB_PACES[0][1])
        if interval == SCRUB_PACES[0][0]:
            # After the watched words, so that no APB access delays the pass
            seen = time + (first + WATCHED_WORDS + 100) * interval // 3
            for band in range(num_bands):
                scenario.read(seen, sc.code_control(band, model.CODE_ECC_DOUBLE), 1, 0xFFFF)
                scenario.read(seen + 1, sc.code_control(band, model.CODE_ECC_DOUBLE_ADDR),
                              DOUBLE_WORD, 0xFFF)
                scenario.read(seen + 2, sc.code_control(band, model.CODE_ECC_SINGLE),
                              WATCHED_WORDS, 0xFFFF)
                scenario.read(seen + 3, sc.code_word_address(band, DOUBLE_WORD, True), 1 << 8)
                scenario.write_code_word(seen + 4, band, DOUBLE_WORD, 0)
                seen += 6
            scenario.read(seen, 0x020, 1 << model.IRQ_ECC_DOUBLE, 1 << model.IRQ_ECC_DOUBLE)
        time += model.CODE_WORDS * max(interval, 3) // 3 + 2000
    for band in range(num_bands):
        scenario.write(time, sc.code_control(band, model.CODE_SCRUB), 0, expect_ok=True)
        scenario.check_words(time + scenario.slack, band, 0, model.CODE_WORDS - 1)

    # A write set up at the first edge with rst_n high takes effect, and a reset
    # of one edge resets the block whole and restarts the clear
    time += scenario.slack + 100
    scenario.reset(time, cycles=12, held_write=(IRQ_ENABLE, HELD_ENABLE))
    scenario.read(20, IRQ_ENABLE, HELD_ENABLE)
    scenario.read(21, 0x020, 0, model.MASK32)
    scenario.reset(100, cycles=1, first_read=IRQ_ENABLE, expected=0, mask=model.MASK32)
    time = 20
    for band in range(num_bands):
        time = refused_during_clear(scenario, time, band)
    time = 1500
    for band in range(num_bands):
        scenario.wait_code_ready(time, band)
        time += 1
    time += scenario.slack
    for band in range(num_bands):
        scenario.check_words(time, band, 0, model.CODE_WORDS - 1)
    scenario.end(time + 100)
    return scenario
