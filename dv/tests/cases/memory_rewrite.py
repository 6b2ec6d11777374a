# ==============================================================================
# memory_rewrite.py : code words rewritten under a running generator
# ==============================================================================

from dataclasses import replace

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc

BAND = 0
PERIOD = 30690
START = 6000
PILOT_BASE = 100
DATA_BASE = 400
RESTART_BASE = 700
REWRITE_PERIOD = 3
RESTART_PERIOD = 7
INTEGRATIONS = 11

# Words of the pilot code rewritten with inverted chips in the middle of a code
# period, after that period's fetches of them. The first word is held in the
# generator from the arm, so its new chips take effect only at the next start.
# The second word is fetched again at the wrap and a steady word once a period,
# so both take effect from the next period on.
REWRITTEN = (0, 1, 50)

# The restart moves the pilot to a second copy of the original code. It comes
# at a boundary, which is a wrap, where the generator has just fetched the
# rewritten second word of the old copy, so a word kept from before the new
# arm would show as 64 wrong chips.


def build(num_bands):
    pilot = sc.random_code("pilot", 10230, 1101)
    data = sc.random_code("data", 10230, 1102)
    track = sc.from_memory(sc.track(pilot, data, START, 15300.0, code_offset=0.06,
                                    carrier_phase=0.3), PILOT_BASE, DATA_BASE)
    end = START + INTEGRATIONS * PERIOD + 2000
    samples = [sc.codes([track.satellite], end + 1000, gain=200.0)]
    samples += [(samples[0][0] * 0, samples[0][1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    scenario.wait_code_ready(1400, BAND)
    time = scenario.load_code(1500, BAND, PILOT_BASE, pilot.chips)
    time = scenario.load_code(time, BAND, DATA_BASE, data.chips)
    time = scenario.load_code(time, BAND, RESTART_BASE, pilot.chips)
    time, _ = scenario.commit(time + 10, BAND, 0, model.START, track.config)
    scenario.wait_commit(time + 450, BAND)

    # Rewrites in the middle of a period, well clear of the fetches
    channel = scenario.channel(BAND, 0)
    middle = START + REWRITE_PERIOD * PERIOD + PERIOD // 2
    words = model.chip_words(pilot.chips)
    for index in REWRITTEN:
        scenario.write_code_word(middle + 2 * index, BAND, PILOT_BASE + index,
                                 ~words[index] & ((1 << 64) - 1))
    scenario.read_code_word(middle + 200, BAND, PILOT_BASE)

    # The model's generator takes the new chips of all but the first word from
    # the next boundary, which with K = 1 is the next code period
    channel.advance(middle + 500)
    boundary = channel.next_boundary()
    channel.advance(boundary)
    image = channel.config.pilot.chips().copy()
    for index in REWRITTEN[1:]:
        chips = slice(model.CODE_WORD_CHIPS * index, model.CODE_WORD_CHIPS * (index + 1))
        image[chips] ^= 1
    channel.config = replace(channel.config, pilot=replace(channel.config.pilot, image=image))
    channel.cached = None

    # A restart arms the generator again on the second copy
    channel.advance(START + RESTART_PERIOD * PERIOD)
    boundary = channel.next_boundary()
    restart = sc.follow(track, boundary + 3000)
    restart = replace(restart, pilot=replace(restart.pilot, base=RESTART_BASE))
    scenario.commit(boundary - 9000, BAND, 0, model.START, restart)
    scenario.wait_commit(boundary + 450, BAND)
    scenario.end(end)

    # The model itself: each stage runs on the chips it should
    dumps = channel.dumps
    if len(dumps) < INTEGRATIONS - 4:
        raise AssertionError(f"{len(dumps)} dumps")
    if not np.array_equal(channel.config.pilot.chips(), pilot.chips):
        raise AssertionError("the restarted channel does not read the second copy")
    return scenario
