# ==============================================================================
# memory_early.py : memory-code starts refused during the clear
# ==============================================================================

from dv.model import chan_model as model
from dv.model import scenario as sc

BAND = 0
PERIOD = 30690
MEMORY = 0
GOLD = 2
GOLD_START = 700
MEMORY_START = 36000
INTEGRATIONS = 4
BASES = (320, 480)

# The refused commits must end before the model's ambiguous window around
# the end of the clear
CLEAR_LIMIT = model.CLEAR_SAMPLES - model.CLEAR_MARGIN - 400


def refused(scenario, time, channel, config):
    """A start of a memory code during the clear, ended with NOT_READY."""
    time, commit = scenario.commit(time, BAND, channel, model.START, config)
    if commit.result != model.NOT_READY or commit.checks:
        raise AssertionError(f"start of channel {channel} at {time}: result "
                             f"{commit.result}, checks {commit.checks:#x}")
    scenario.wait_commit(time + 30, BAND)
    scenario.read(time + 31, sc.band_address(BAND, model.BAND_COMMIT_STATUS),
                  (model.NOT_READY << 4) | (channel << 8), 0x00FF0F31)
    return time + 32


def build(num_bands):
    pilot = sc.random_code("pilot", 10230, 1301)
    data = sc.random_code("data", 10230, 1302)
    end = MEMORY_START + INTEGRATIONS * PERIOD + 2000
    memory = sc.from_memory(sc.track(pilot, data, MEMORY_START, -3400.0, code_offset=0.1,
                                     carrier_phase=0.7), *BASES)
    gold = sc.track("e5aq", "e5ai", GOLD_START, 2100.0, code_offset=0.05, carrier_phase=0.1)
    signal = sc.codes([memory.satellite, gold.satellite], end + 1000, gain=80.0)
    samples = [signal] + [(signal[0] * 0, signal[1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    # Gold channel started during the clear
    scenario.read(10, sc.code_control(BAND, model.CODE_STATUS), 0, 1)
    time, commit = scenario.commit(20, BAND, GOLD, model.START, gold.config)
    if commit.result != model.APPLIED:
        raise AssertionError(f"Gold start ended with {commit.result}")
    scenario.wait_commit(time + 150, BAND)
    time += 160

    # Memory start of an idle channel, then of the running Gold channel
    time = refused(scenario, max(time, GOLD_START + 20), MEMORY, memory.config)
    time = refused(scenario, time, GOLD, memory.config)
    if time > CLEAR_LIMIT:
        raise AssertionError(f"refused commits end at {time}, past the clear")
    scenario.read(time, sc.channel_address(BAND, MEMORY, 0x00), model.IDLE, 0x3)
    scenario.read(time + 1, sc.channel_address(BAND, GOLD, 0x00), model.RUN, 0x3)
    scenario.read(time + 2, 0x020, 1 << model.IRQ_COMMIT_ERR, 1 << model.IRQ_COMMIT_ERR)
    scenario.write(time + 3, 0x020, 1 << model.IRQ_COMMIT_ERR, expect_ok=True)

    # Nothing underruns, and the same start after READY runs bit-exact
    scenario.wait_code_ready(1500, BAND)
    time = 1600
    scenario.read(time, sc.code_control(BAND, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    time = scenario.load_code(time + 10, BAND, BASES[0], pilot.chips)
    time = scenario.load_code(time, BAND, BASES[1], data.chips)
    time, commit = scenario.commit(time + 10, BAND, MEMORY, model.START, memory.config)
    scenario.wait_commit(time + 450, BAND)
    if time + 500 > MEMORY_START:
        raise AssertionError("the memory commit overruns its start")
    scenario.read(time + 460, 0x020, 0, 1 << model.IRQ_COMMIT_ERR)
    scenario.read(end - 1500, sc.code_control(BAND, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.read(end - 1499, 0x020, 0, 1 << model.IRQ_CODE_UNDERRUN)
    scenario.end(end - 1000)
    if commit.result != model.APPLIED:
        raise AssertionError(f"memory start after READY ended with {commit.result}")
    for channel in (MEMORY, GOLD):
        if len(scenario.channel(BAND, channel).dumps) < INTEGRATIONS - 1:
            raise AssertionError(f"too few dumps of channel {channel}")
    return scenario
