# ==============================================================================
# memory_early.py : a memory-code channel started during the clear
# ==============================================================================

from dv.model import chan_model as model
from dv.model import scenario as sc

BAND = 0
PERIOD = 30690
EARLY = 0
LATE = 1
EARLY_START = 1000
LATE_START = 36000
INTEGRATIONS = 4

# The early channel starts before the clear ends, so it fetches nothing and
# steps without its first word. Its dumps are left out of the comparison,
# since its chips are undefined until it is armed again.
EARLY_BASES = (0, 160)
LATE_BASES = (320, 480)
UNDERRUN_BITS = 0x3 << (2 * EARLY)


def build(num_bands):
    pilot = sc.random_code("pilot", 10230, 1301)
    data = sc.random_code("data", 10230, 1302)
    end = LATE_START + INTEGRATIONS * PERIOD + 2000
    early = sc.from_memory(sc.track(pilot, data, EARLY_START, 2100.0, carrier_phase=0.1),
                           *EARLY_BASES)
    late = sc.from_memory(sc.track(pilot, data, LATE_START, -3400.0, code_offset=0.1,
                                   carrier_phase=0.7), *LATE_BASES)
    signal = sc.codes([late.satellite], end + 1000, gain=80.0)
    samples = [signal] + [(signal[0] * 0, signal[1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)
    scenario.mask_dumps(BAND, EARLY, 0)

    # Start during the clear
    scenario.read(10, sc.code_control(BAND, model.CODE_STATUS), 0, 1)
    time, _ = scenario.commit(20, BAND, EARLY, model.START, early.config)
    scenario.wait_commit(time + 450, BAND)
    if time + 500 > EARLY_START:
        raise AssertionError("the early commit overruns its start")

    # Its underrun flags once the clear is over, then the flags cleared
    scenario.wait_code_ready(1500, BAND)
    time = 1600
    scenario.read(time, sc.code_control(BAND, model.CODE_UNDERRUN), UNDERRUN_BITS, 0xFFFFFF)
    scenario.read(time + 1, 0x020, 1 << model.IRQ_CODE_UNDERRUN, 1 << model.IRQ_CODE_UNDERRUN)
    time, _ = scenario.commit(time + 10, BAND, EARLY, model.STOP)
    scenario.wait_commit(time + PERIOD, BAND)
    time += PERIOD + 10
    scenario.write(time, sc.code_control(BAND, model.CODE_CLEAR), 0x4, expect_ok=True)
    scenario.write(time + 1, 0x020, 1 << model.IRQ_CODE_UNDERRUN, expect_ok=True)
    scenario.read(time + 2, sc.code_control(BAND, model.CODE_UNDERRUN), 0, 0xFFFFFF)

    # A channel started after READY runs with no underrun
    time = scenario.load_code(time + 10, BAND, LATE_BASES[0], pilot.chips)
    time = scenario.load_code(time, BAND, LATE_BASES[1], data.chips)
    time, _ = scenario.commit(time + 10, BAND, LATE, model.START, late.config)
    scenario.wait_commit(time + 450, BAND)
    if time + 500 > LATE_START:
        raise AssertionError("the late commit overruns its start")
    scenario.read(end - 1500, sc.code_control(BAND, model.CODE_UNDERRUN), 0, 0xFFFFFF)
    scenario.read(end - 1499, 0x020, 0, 1 << model.IRQ_CODE_UNDERRUN)
    scenario.end(end - 1000)
    if len(scenario.channel(BAND, LATE).dumps) < INTEGRATIONS - 1:
        raise AssertionError("too few dumps of the late channel")
    return scenario
