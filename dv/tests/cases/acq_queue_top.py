# ==============================================================================
# acq_queue_top.py : acquisition commands meeting full queues at the top level
# ==============================================================================

import numpy as np

from dv.model import scenario as sc

BAND = 0

# Acquisition registers
ADDR_ACQ = 0x02000
ACQ_STATUS = ADDR_ACQ + 0x000
ACQ_CMD = ADDR_ACQ + 0x004
ACQ_JOB_CODE = ADDR_ACQ + 0x020
ACQ_JOB_TAPS = ADDR_ACQ + 0x024
ACQ_JOB_INIT = ADDR_ACQ + 0x028
ACQ_JOB_MODE = ADDR_ACQ + 0x030
ACQ_JOB_DOPPLER = ADDR_ACQ + 0x034
ACQ_JOB_STEP = ADDR_ACQ + 0x038
ACQ_JOB_BINS = ADDR_ACQ + 0x03C
ACQ_JOB_HYP = ADDR_ACQ + 0x040
ACQ_JOB_THRESHOLD = ADDR_ACQ + 0x044
ACQ_JOB_TAG = ADDR_ACQ + 0x048
ACQ_RES_STATUS = ADDR_ACQ + 0x060

PUSH, ABORT, POP = 1, 2, 4
STATUS_FIELDS = 0x777
RESULT_FIELDS = 0xFFFF001F
VALID, ABORTED = 1, 4

IRQ_STATUS = 0x020
ACQ_DONE = 1 << 16
ACQ_QUEUE_FULL = 1 << 17
ACQ_CAUSES = ACQ_DONE | ACQ_QUEUE_FULL

# A Gold job of 1,023 chips over every hypothesis. Its capture alone takes
# 122,760 samples, so every job below is still capturing when it is aborted.
JOB_LENGTH = 1023
JOB_STAGES = 10
JOB_TAPS = 0x204 | 0x3A6 << 16
JOB_INIT = 0x3FF | 0x3FF << 16

# Samples allowed for an abort to write its result
SETTLE = 100

END = 4000


def status(jobs=0, results=0, busy=False):
    return jobs | results << 4 | int(busy) << 8


class Steps:
    """Commands stamped one sample apart, in order."""

    def __init__(self, scenario, time):
        self.scenario = scenario
        self.time = time

    def next(self, gap=1):
        time = self.time
        self.time += gap
        return time

    def write(self, address, value):
        self.scenario.write(self.next(), address, value, expect_ok=True)

    def refused(self, address, value):
        self.scenario.command(self.next(), sc.OP_WRITE_ERROR, address, value)

    def read(self, address, expected, mask):
        self.scenario.read(self.next(), address, expected, mask)

    def settle(self):
        self.time += SETTLE


def build(num_bands):
    samples = [(np.zeros(END, dtype=np.int64), np.zeros(END, dtype=np.int64))
               for _ in range(num_bands)]
    scenario = sc.Scenario(num_bands, samples)
    steps = Steps(scenario, 100)

    # Job registers
    for address, value in ((ACQ_JOB_CODE, JOB_LENGTH | JOB_STAGES << 16),
                           (ACQ_JOB_TAPS, JOB_TAPS), (ACQ_JOB_INIT, JOB_INIT),
                           (ACQ_JOB_MODE, BAND), (ACQ_JOB_DOPPLER, 0), (ACQ_JOB_STEP, 0),
                           (ACQ_JOB_BINS, 1), (ACQ_JOB_HYP, (2 * JOB_LENGTH) << 16),
                           (ACQ_JOB_THRESHOLD, 0x200)):
        steps.write(address, value)
    steps.read(ACQ_STATUS, status(), STATUS_FIELDS)

    # One job running and four waiting, then a fifth push is refused
    for tag in range(0x10, 0x15):
        steps.write(ACQ_JOB_TAG, tag)
        steps.write(ACQ_CMD, PUSH)
    steps.read(ACQ_STATUS, status(jobs=4, busy=True), STATUS_FIELDS)
    steps.write(ACQ_JOB_TAG, 0x15)
    steps.refused(ACQ_CMD, PUSH)
    steps.read(ACQ_STATUS, status(jobs=4, busy=True), STATUS_FIELDS)
    steps.read(IRQ_STATUS, ACQ_QUEUE_FULL, ACQ_CAUSES)

    # ABORT and PUSH in one write to the full queue: the queue is emptied and
    # the running job aborted first, so the push fits and its job starts
    steps.write(ACQ_CMD, ABORT | PUSH)
    steps.settle()
    steps.read(ACQ_STATUS, status(results=1, busy=True), STATUS_FIELDS)
    steps.read(ACQ_RES_STATUS, 0x10 << 16 | ABORTED | VALID, RESULT_FIELDS)
    steps.read(IRQ_STATUS, ACQ_CAUSES, ACQ_CAUSES)
    steps.write(IRQ_STATUS, ACQ_CAUSES)

    # PUSH and POP in one write both act; with no result left the pair is
    # refused whole, and so is a POP alone
    steps.write(ACQ_JOB_TAG, 0x16)
    steps.write(ACQ_CMD, PUSH | POP)
    steps.read(ACQ_STATUS, status(jobs=1, busy=True), STATUS_FIELDS)
    steps.write(ACQ_JOB_TAG, 0x17)
    steps.refused(ACQ_CMD, PUSH | POP)
    steps.refused(ACQ_CMD, POP)
    steps.read(ACQ_STATUS, status(jobs=1, busy=True), STATUS_FIELDS)
    steps.read(IRQ_STATUS, 0, ACQ_CAUSES)

    # ABORT with a job waiting: one ABORTED result, of the running job
    steps.write(ACQ_CMD, ABORT)
    steps.settle()
    steps.read(ACQ_STATUS, status(results=1), STATUS_FIELDS)
    steps.read(ACQ_RES_STATUS, 0x15 << 16 | ABORTED | VALID, RESULT_FIELDS)
    steps.read(IRQ_STATUS, ACQ_DONE, ACQ_CAUSES)
    steps.write(ACQ_CMD, POP)
    steps.read(ACQ_STATUS, status(), STATUS_FIELDS)

    # Four ABORTED results fill the result queue, and a fifth abort finds it
    # full: its result is dropped and ACQ_DONE stays clear
    for tag in range(0x20, 0x24):
        steps.write(ACQ_JOB_TAG, tag)
        steps.write(ACQ_CMD, PUSH)
        steps.write(ACQ_CMD, ABORT)
        steps.settle()
    steps.read(ACQ_STATUS, status(results=4), STATUS_FIELDS)
    steps.write(IRQ_STATUS, ACQ_CAUSES)
    steps.write(ACQ_JOB_TAG, 0x24)
    steps.write(ACQ_CMD, PUSH)
    steps.read(ACQ_STATUS, status(results=4, busy=True), STATUS_FIELDS)
    steps.write(ACQ_CMD, ABORT)
    steps.settle()
    steps.read(ACQ_STATUS, status(results=4), STATUS_FIELDS)
    steps.read(IRQ_STATUS, 0, ACQ_CAUSES)

    # Results leave oldest first
    for tag in range(0x20, 0x24):
        steps.read(ACQ_RES_STATUS, tag << 16 | ABORTED | VALID, RESULT_FIELDS)
        steps.write(ACQ_CMD, POP)
    steps.read(ACQ_STATUS, status(), STATUS_FIELDS)
    steps.refused(ACQ_CMD, POP)
    if steps.time + 500 > END:
        raise AssertionError(f"commands end at {steps.time}, past the stimulus")
    scenario.end(END)
    return scenario
