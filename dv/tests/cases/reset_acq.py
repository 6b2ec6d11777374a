# ==============================================================================
# reset_acq.py : resets during acquisition jobs under traffic
# ==============================================================================

import numpy as np

from dv.model import chan_model as model
from dv.model import scenario as sc

BAND = 0
PERIOD = 30690
SEED = 23

# Acquisition registers
ADDR_ACQ = 0x02000
ACQ_STATUS = ADDR_ACQ + 0x000
ACQ_CMD = ADDR_ACQ + 0x004
ACQ_SNAP_T0_LO = ADDR_ACQ + 0x008
ACQ_SNAP_T0_HI = ADDR_ACQ + 0x00C
ACQ_JOB_CODE = ADDR_ACQ + 0x020
ACQ_JOB_BASE = ADDR_ACQ + 0x02C
ACQ_JOB_MODE = ADDR_ACQ + 0x030
ACQ_JOB_DOPPLER = ADDR_ACQ + 0x034
ACQ_JOB_STEP = ADDR_ACQ + 0x038
ACQ_JOB_BINS = ADDR_ACQ + 0x03C
ACQ_JOB_HYP = ADDR_ACQ + 0x040
ACQ_JOB_THRESHOLD = ADDR_ACQ + 0x044
ACQ_JOB_TAG = ADDR_ACQ + 0x048
ACQ_RES_STATUS = ADDR_ACQ + 0x060
PUSH, ABORT, POP = 1, 2, 4
BUSY = 1 << 8
SNAP_VALID = 1 << 9
STATUS_FIELDS = 0x777
IRQ_ACQ_DONE = 16

# A memory code of 4,092 chips searched in one bin over 2,048 hypotheses
# (eight passes of about 5,560 samples each). The capture takes 4 ms of input.
JOB_LENGTH = 4092
JOB_BASE = 3000
JOB_HYPOTHESES = 2048
CAPTURE_SAMPLES = 122760
SEARCH_SAMPLES = 8 * 5556

# Channels on memory codes keep the code SRAM busy around the first reset
WORDS = 160
CHANNELS = 4
LOAD_START = 1500
FIRST_START = 12000
FIRST_RESET_AFTER_PUSH = 40


def bases(channel):
    return 2 * WORDS * channel, 2 * WORDS * channel + WORDS


def load_job_code(scenario, time, chips):
    return scenario.load_code(time, BAND, JOB_BASE, chips)


def push_job(scenario, time, tag, reuse=False):
    values = ((ACQ_JOB_CODE, JOB_LENGTH | 1 << 24), (ACQ_JOB_BASE, JOB_BASE),
              (ACQ_JOB_MODE, BAND | int(reuse) << 8), (ACQ_JOB_DOPPLER, 0), (ACQ_JOB_STEP, 0),
              (ACQ_JOB_BINS, 1), (ACQ_JOB_HYP, JOB_HYPOTHESES << 16),
              (ACQ_JOB_THRESHOLD, 0x200), (ACQ_JOB_TAG, tag))
    for offset, (address, value) in enumerate(values):
        scenario.write(time + offset, address, value, expect_ok=True)
    time += len(values)
    scenario.write(time, ACQ_CMD, PUSH, expect_ok=True)
    return time + 1


def check_idle(scenario, time):
    """Nothing of a job survives a reset: no job, result, snapshot or cause."""
    scenario.read(time, ACQ_STATUS, 0, STATUS_FIELDS)
    scenario.read(time + 1, ACQ_SNAP_T0_LO, 0)
    scenario.read(time + 2, ACQ_SNAP_T0_HI, 0)
    scenario.read(time + 3, ACQ_RES_STATUS, 0)
    scenario.read(time + 4, 0x020, 0, 1 << IRQ_ACQ_DONE)
    scenario.command(time + 5, sc.OP_WRITE_ERROR, ACQ_CMD, POP)
    return time + 6


def build(num_bands):
    generator = np.random.default_rng(SEED)
    job_code = sc.random_code("acquired", JOB_LENGTH, SEED)
    second_push = LOAD_START + 2000
    second_reset = second_push + CAPTURE_SAMPLES + SEARCH_SAMPLES // 2
    third_push = LOAD_START + 2000
    end = third_push + CAPTURE_SAMPLES + 6000

    tracks = []
    for channel in range(CHANNELS):
        pilot = sc.random_code(f"pilot{channel}", 10230, 900 + 2 * channel)
        data = sc.random_code(f"data{channel}", 10230, 901 + 2 * channel)
        track = sc.track(pilot, data, FIRST_START + 37 * channel,
                         float(generator.uniform(-30000.0, 30000.0)),
                         code_offset=float(generator.uniform(-0.2, 0.2)),
                         carrier_phase=float(generator.uniform(0.0, 1.0)))
        tracks.append((sc.from_memory(track, *bases(channel)), pilot, data))
    signal = sc.codes([track.satellite for track, _, _ in tracks],
                      FIRST_START + 3 * PERIOD + second_reset + end + 2000, gain=60.0)
    samples = [signal] + [(signal[0] * 0, signal[1] * 0)] * (num_bands - 1)
    scenario = sc.Scenario(num_bands, samples)

    # ------------------------------------------------------------------
    # Reset during the replica fill and capture, channels running
    # ------------------------------------------------------------------

    scenario.wait_code_ready(LOAD_START - 100, BAND)
    time = LOAD_START
    for channel, (_, pilot, data) in enumerate(tracks):
        time = scenario.load_code(time, BAND, bases(channel)[0], pilot.chips)
        time = scenario.load_code(time, BAND, bases(channel)[1], data.chips)
    time = load_job_code(scenario, time, job_code.chips)
    for channel, (track, _, _) in enumerate(tracks):
        time, _ = scenario.commit(time + 10, BAND, channel, model.START, track.config)
        scenario.wait_commit(time + 450, BAND)
        time += 460
    if time + 500 > FIRST_START:
        raise AssertionError("commits overrun the first start")

    # Window reads go on across the push and the reset
    time = FIRST_START + 2 * PERIOD + 5000
    push = push_job(scenario, time, 0x0A01)
    scenario.read(push, ACQ_STATUS, BUSY, BUSY)
    scenario.read_until_reset(push + 1, sc.code_word_address(BAND, JOB_BASE + 5))
    scenario.reset(push + FIRST_RESET_AFTER_PUSH, cycles=10, first_read=ACQ_STATUS,
                   expected=0, mask=STATUS_FIELDS)

    # ------------------------------------------------------------------
    # Reset during the search, with the snapshot held
    # ------------------------------------------------------------------

    time = check_idle(scenario, 20)
    scenario.wait_code_ready(LOAD_START - 100, BAND)
    time = load_job_code(scenario, LOAD_START, job_code.chips)
    if time > second_push:
        raise AssertionError("the code load overruns the second push")
    push = push_job(scenario, second_push, 0x0A02)
    scenario.read(push + 1000, ACQ_STATUS, BUSY, BUSY | SNAP_VALID)
    scenario.read(second_reset - 2000, ACQ_STATUS, BUSY | SNAP_VALID, BUSY | SNAP_VALID)
    scenario.read(second_reset - 1999, 0x020, 0, 1 << IRQ_ACQ_DONE)
    scenario.read_until_reset(second_reset - 1000, ACQ_STATUS)
    scenario.reset(second_reset, cycles=12, first_read=ACQ_STATUS, expected=0,
                   mask=STATUS_FIELDS)

    # ------------------------------------------------------------------
    # After the reset: the job is gone and a reuse job captures afresh
    # ------------------------------------------------------------------

    time = check_idle(scenario, 20)
    scenario.wait_code_ready(LOAD_START - 100, BAND)
    time = load_job_code(scenario, LOAD_START, job_code.chips)
    if time > third_push:
        raise AssertionError("the code load overruns the third push")
    push = push_job(scenario, third_push, 0x0A03, reuse=True)
    scenario.read(push + 1000, ACQ_STATUS, BUSY, BUSY | SNAP_VALID)
    ready = third_push + CAPTURE_SAMPLES + 1500
    scenario.read(ready, ACQ_STATUS, BUSY | SNAP_VALID, BUSY | SNAP_VALID | 0x70)
    scenario.write(ready + 1, ACQ_CMD, ABORT, expect_ok=True)
    scenario.read(ready + 100, ACQ_STATUS, SNAP_VALID | 1 << 4, STATUS_FIELDS)
    scenario.read(ready + 101, ACQ_RES_STATUS, 0x0A03 << 16 | 0x5, model.MASK32)
    scenario.write(ready + 102, ACQ_CMD, POP, expect_ok=True)
    scenario.read(ready + 103, ACQ_STATUS, SNAP_VALID, STATUS_FIELDS)
    scenario.end(end)
    return scenario
