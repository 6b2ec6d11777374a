# ==============================================================================
# memory_track.py : loops closed on 10,230-chip memory codes
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import giove
from dv.model import scenario as sc

START = 24000
DOPPLER = -23456.7
INTEGRATIONS = 30
PERIOD = 30690
DATA_SECONDARY = "00100110111111001010"

# Channel 0 reads E5a-Q and E5a-I from the code SRAM. Channel 1 tracks the same
# signal with the Gold generators and must dump the same words. Channel 2 takes
# its codes from the far end of the map, with the data code at the last words.
MEMORY_CHANNEL = 0
GOLD_CHANNEL = 1
FAR_CHANNEL = 2
PILOT_BASE = 7
DATA_BASE = 1000
FAR_PILOT_BASE = 3000
FAR_DATA_BASE = model.CODE_WORDS - 160
FAR_START = START + 3 * 1100
FAR_DOPPLER = 31000.0


def build(num_bands):
    band = 0
    end = START + PERIOD * INTEGRATIONS + 2000
    gold = sc.track("e5aq", "e5ai", START, DOPPLER, code_offset=0.08, phase_error=0.03,
                    frequency_error=2.0, carrier_phase=0.1, data_secondary=DATA_SECONDARY)
    memory = sc.from_memory(gold, PILOT_BASE, DATA_BASE)
    far_pilot = sc.variant("e5aq", 0x2468)
    far_data = sc.variant("e5ai", 0x2468 ^ 0x3FFF)
    far = sc.from_memory(sc.track(far_pilot, far_data, FAR_START, FAR_DOPPLER,
                                  code_offset=-0.12, carrier_phase=0.6),
                         FAR_PILOT_BASE, FAR_DATA_BASE)
    samples = [sc.codes([gold.satellite, far.satellite], end, gain=180.0)]
    samples += [(samples[0][0] * 0, samples[0][1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    # Codes written after the clear
    scenario.wait_code_ready(1400, band)
    time = 1500
    for base, code in ((PILOT_BASE, giove.code("e5aq")), (DATA_BASE, giove.code("e5ai")),
                       (FAR_PILOT_BASE, far_pilot), (FAR_DATA_BASE, far_data)):
        time = scenario.load_code(time, band, base, code.chips)
    time = scenario.read_code_word(time + 10, band, FAR_DATA_BASE + 159)

    time += 100
    for channel, track in ((MEMORY_CHANNEL, memory), (GOLD_CHANNEL, gold), (FAR_CHANNEL, far)):
        time, _ = scenario.commit(time, band, channel, model.START, track.config)
        scenario.wait_commit(time + 450, band)
        time += 460
    if time + 500 > START:
        raise AssertionError("commits overrun the start")

    # Loop state in the middle of chosen integrations
    for index in (1, 10, 20, 28):
        middle = START + index * PERIOD + PERIOD // 2
        for channel in (MEMORY_CHANNEL, FAR_CHANNEL):
            for offset in (0x00, 0x10, 0x14, 0x24, 0x28):
                sc.read_if_clear(scenario, middle, sc.channel_address(band, channel, offset))
                middle += 1

    scenario.read(end - 1500, sc.code_control(band, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.read(end - 1499, sc.code_control(band, model.CODE_ECC_SINGLE), 0, 0xFFFF)
    scenario.end(end - 1000)

    # The model itself: the memory channel equals the Gold one and both lock
    memory_dumps = scenario.channel(band, MEMORY_CHANNEL).dumps
    gold_dumps = scenario.channel(band, GOLD_CHANNEL).dumps
    if [dump.words for dump in memory_dumps] != [dump.words for dump in gold_dumps]:
        raise AssertionError("memory and Gold channels differ in the model")
    for channel in (MEMORY_CHANNEL, FAR_CHANNEL):
        loop = scenario.channel(band, channel).loop
        if not (loop.carrier_lock and loop.code_lock):
            raise AssertionError(f"channel {channel}: the model does not lock: {loop}")
    if len(memory_dumps) < INTEGRATIONS - 1:
        raise AssertionError(f"{len(memory_dumps)} dumps")
    return scenario
