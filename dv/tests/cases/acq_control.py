# ==============================================================================
# acq_control.py : job and result queues, abort, snapshot reuse and reset
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

GAIN = 6.0
ALL = am.MASK32
STATUS_FIELDS = am.STATUS_JOBS | am.STATUS_RESULTS | am.STATUS_BUSY | am.STATUS_SNAP_VALID \
    | am.STATUS_SNAP_BAND


def status(jobs=0, results=0, busy=False, snap_valid=False, snap_band=0):
    return (jobs | (results << 4) | (am.STATUS_BUSY if busy else 0)
            | (am.STATUS_SNAP_VALID if snap_valid else 0) | (snap_band << 10))


class Bench:
    """The script with the snapshot the engine holds, for the results of reuse jobs."""

    def __init__(self, script):
        self.script = script
        self.code = giove.code("l1b")
        self.chips = self.code.chips
        self.held = None
        self.segments = 0
        self.done = 0
        self.full = 0

    def job(self, **fields):
        values = dict(doppler=am.doppler_word(-375.0), step=am.doppler_word(125.0), bins=1,
                      first=3000, count=256, threshold=512)
        values.update(fields)
        return am.Job.gold(self.code, **values)

    def trial(self, band, hyp=3100.4, doppler=-250.0, count=None):
        self.segments += 1
        source = am.satellite(self.chips, doppler, am.phase_for(hyp, doppler), 47.0,
                              symbols=np.array([0, 1, 1, 0], dtype=np.uint8),
                              carrier_phase=0.1 * self.segments)
        return am.trial_of([source], 5000 + self.segments, GAIN, count)

    def write_job(self, job):
        for offset, value in job.registers():
            self.script.write(offset, value)

    def start_capture(self, job, trial):
        """Loads the segment and pushes a job that captures it."""
        self.script.load(job.band, trial)
        self.write_job(job)
        self.script.push()

    def capture(self, label, job, trial):
        self.start_capture(job, trial)
        self.script.wait_done(am.job_cycles(job))
        self.done += 1
        am.expect_capture(self.script, label, job, trial, self.chips)
        self.held = (job.band, trial, job.shift)
        self.script.snap_t0(job.band, am.CAPTURE_OFFSET)
        self.script.pop()

    def reuse_result(self, job):
        band, trial, shift = self.held
        assert job.band == band
        snap_i, snap_q = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, shift)
        return am.search(job, snap_i, snap_q, self.chips)

    def expect_reuse(self, label, job):
        expected = self.reuse_result(job)
        self.script.result(label, [(job.band, am.CAPTURE_OFFSET, expected, ALL, True, None)])

    def expect_aborted(self, label, job):
        self.script.result(label, [(job.band, am.ZERO_T0, am.aborted(job), ALL, True, None)])

    def events(self):
        self.script.events(self.done, self.full)


# ------------------------------------------------------------------------------
# Job queue, register fields and refused jobs
# ------------------------------------------------------------------------------

FIELD_MASKS = {
    am.ACQ_JOB_CODE: 0x010F3FFF,
    am.ACQ_JOB_TAPS: 0x3FFF3FFF,
    am.ACQ_JOB_INIT: 0x3FFF3FFF,
    am.ACQ_JOB_BASE: 0x00000FFF,
    am.ACQ_JOB_MODE: 0x0000F111,
    am.ACQ_JOB_DOPPLER: ALL,
    am.ACQ_JOB_STEP: ALL,
    am.ACQ_JOB_BINS: 0x000000FF,
    am.ACQ_JOB_HYP: 0x7FFF7FFF,
    am.ACQ_JOB_THRESHOLD: 0x0000FFFF,
    am.ACQ_JOB_TAG: 0x0000FFFF,
}


def invalid_jobs(bench, num_bands):
    """Jobs that fail one check of the push each."""
    base = bench.job()
    gold = dict(stages=13, taps1=bench.code.taps1, taps2=bench.code.taps2)
    jobs = [
        ("stages 9", dict(stages=9, taps1=0x100, taps2=0x100, init1=0, init2=0)),
        ("stages 15", dict(stages=15, taps1=0x4000, taps2=0x4000)),
        ("length 0", dict(length=0, count=1, first=0)),
        ("taps1 without its top stage", dict(gold, taps1=0x0358)),
        ("taps2 above its stages", dict(gold, taps2=bench.code.taps2 | 0x2000)),
        ("init1 above its stages", dict(init1=0x2000)),
        ("init2 above its stages", dict(init2=0x3000)),
        ("memory length 10231", dict(memory=True, length=10231, first=0, count=256)),
        ("memory length 0", dict(memory=True, length=0, first=0, count=1)),
        ("memory words past the end", dict(memory=True, length=4092, base=4096 - 63)),
        ("bins 0", dict(bins=0)),
        ("count 0", dict(count=0)),
        ("count above 2L", dict(count=2 * 4092 + 1, first=0)),
        ("first at 2L", dict(first=2 * 4092)),
    ]
    if num_bands == 1:
        jobs.append(("band 1 in one band", dict(band=1)))
    for name, fields in jobs:
        job = am.Job(**{**base.__dict__, **fields})
        assert not job.valid(num_bands), name
        yield name, job

    # Limits that are accepted
    edges = [
        ("memory at the last word", dict(memory=True, length=4092, base=4096 - 64)),
        ("count 2L", dict(count=2 * 4092, first=2 * 4092 - 1)),
        ("stages 14", dict(stages=14, taps1=0x2001, taps2=0x3001, init1=0x3FFF, init2=0x2000)),
        ("stages 10", dict(stages=10, taps1=0x204, taps2=0x3A6, init1=0x3FF, init2=0x3EC)),
    ]
    for name, fields in edges:
        job = am.Job(**{**base.__dict__, **fields})
        assert job.valid(num_bands), name
        yield name, job


def queue(bench, num_bands):
    script = bench.script
    script.comment("state after reset")
    script.read(am.ACQ_STATUS, 0)
    for offset in range(am.ACQ_RES_STATUS, am.ACQ_RES_T0_HI + 4, 4):
        script.read(offset, 0)
    script.read(am.ACQ_SNAP_T0_LO, 0)
    script.read(am.ACQ_SNAP_T0_HI, 0)

    script.comment("job register fields and byte strobes")
    for offset, mask in FIELD_MASKS.items():
        script.write(offset, ALL)
        script.read(offset, mask)
        script.write(offset, 0)
        script.read(offset, 0)
    script.write(am.ACQ_JOB_DOPPLER, 0x11223344)
    script.write(am.ACQ_JOB_DOPPLER, 0xAABBCCDD, strobes=0x5)
    script.read(am.ACQ_JOB_DOPPLER, 0x11BB33DD)
    script.write(am.ACQ_JOB_MODE, 0x0000F111, strobes=0x2)
    script.read(am.ACQ_JOB_MODE, 0x0000F100)

    script.comment("refused commands")
    script.pop(error=True)
    script.write(am.ACQ_CMD, am.CMD_PUSH, error=True, strobes=0x7)
    script.write(am.ACQ_CMD, am.CMD_PUSH, error=True, strobes=0x1)
    for name, job in invalid_jobs(bench, num_bands):
        script.comment(name)
        bench.write_job(job)
        if job.valid(num_bands):
            # Accepted and removed again before it can end
            script.push()
            script.abort()
            bench.done += 1
            script.wait_done(1000)
            bench.expect_aborted(name.replace(" ", "_"), job)
            script.pop()
        else:
            script.push(error=True)
        script.read(am.ACQ_STATUS, status())
    bench.events()

    script.comment("a held snapshot")
    bench.capture("capture", bench.job(tag=1), bench.trial(0))

    script.comment("four jobs wait behind a long one, a fifth is refused")
    long_job = bench.job(reuse=True, bins=4, count=2048, tag=2)
    bench.write_job(long_job)
    script.push()
    short_jobs = [bench.job(reuse=True, first=3000 + 40 * index, tag=3 + index)
                  for index in range(5)]
    for job in short_jobs[:4]:
        bench.write_job(job)
        script.push()
    script.read(am.ACQ_STATUS, status(jobs=4, busy=True, snap_valid=True))
    bench.write_job(short_jobs[4])
    script.push(error=True)
    bench.full += 1
    script.read(am.ACQ_STATUS, status(jobs=4, busy=True, snap_valid=True))
    bench.events()

    script.comment("ABORT and PUSH in one write: the queue is emptied, then the push fits")
    script.write(am.ACQ_CMD, am.CMD_ABORT | am.CMD_PUSH)
    bench.done += 2
    script.wait_done(1000)
    script.wait_done(am.job_cycles(short_jobs[4], capture=False))
    bench.expect_aborted("long_aborted", long_job)
    script.pop()
    bench.expect_reuse("pushed_with_abort", short_jobs[4])
    script.pop()
    script.read(am.ACQ_STATUS, status(snap_valid=True))
    bench.events()

    script.comment("command bits in one write act in order, and a refused write has no effect")
    valid = short_jobs[0]
    invalid = am.Job(**{**valid.__dict__, "bins": 0})
    bench.write_job(valid)
    script.write(am.ACQ_CMD, am.CMD_PUSH | am.CMD_POP, error=True)
    script.read(am.ACQ_STATUS, status(snap_valid=True))
    script.write(am.ACQ_CMD, am.CMD_PUSH)
    bench.done += 1
    script.wait_done(am.job_cycles(valid, capture=False))
    script.read(am.ACQ_STATUS, status(results=1, snap_valid=True))
    bench.write_job(invalid)
    script.write(am.ACQ_CMD, am.CMD_PUSH | am.CMD_POP, error=True)
    script.read(am.ACQ_STATUS, status(results=1, snap_valid=True))
    bench.write_job(long_job)
    script.push()
    bench.write_job(invalid)
    script.write(am.ACQ_CMD, am.CMD_ABORT | am.CMD_PUSH, error=True)
    script.idle(100)
    script.read(am.ACQ_STATUS, status(results=1, busy=True, snap_valid=True))
    bench.events()

    script.comment("ABORT and POP in one write: the old result leaves, the ABORTED one enters")
    script.write(am.ACQ_CMD, am.CMD_ABORT | am.CMD_POP)
    bench.done += 1
    script.wait_done(1000)
    script.read(am.ACQ_STATUS, status(results=1, snap_valid=True))
    bench.expect_aborted("aborted_after_pop", long_job)
    script.pop()

    script.comment("PUSH and POP in one write: both act")
    bench.write_job(valid)
    script.push()
    bench.done += 1
    script.wait_done(am.job_cycles(valid, capture=False))
    second = bench.job(reuse=True, first=3077, tag=0x30)
    bench.write_job(second)
    script.write(am.ACQ_CMD, am.CMD_PUSH | am.CMD_POP)
    bench.done += 1
    script.wait_done(am.job_cycles(second, capture=False))
    script.read(am.ACQ_STATUS, status(results=1, snap_valid=True))
    bench.expect_reuse("pushed_with_pop", second)
    script.pop()
    for offset in range(am.ACQ_RES_STATUS, am.ACQ_RES_T0_HI + 4, 4):
        script.read(offset, 0)
    bench.events()

    script.comment("read-only registers refuse writes, unmapped offsets answer an error")
    for offset in (am.ACQ_STATUS, am.ACQ_SNAP_T0_LO, am.ACQ_SNAP_T0_HI, am.ACQ_RES_STATUS,
                   am.ACQ_RES_MAIN, am.ACQ_RES_T0_HI):
        script.write(offset, ALL, error=True)
    script.read(am.ACQ_STATUS, status(snap_valid=True))
    for offset in (0x010, 0x01C, 0x04C, 0x05C, 0x07C, 0x100, 0xFFC):
        script.read(offset, 0, error=True)
        script.write(offset, ALL, error=True)

    script.comment("ABORT with no job running")
    bench.write_job(short_jobs[0])
    script.abort()
    script.read(am.ACQ_STATUS, status(snap_valid=True))
    script.snap_t0(0, am.CAPTURE_OFFSET)
    bench.events()


# ------------------------------------------------------------------------------
# Result queue full
# ------------------------------------------------------------------------------

def results(bench, num_bands):
    script = bench.script
    bench.capture("capture", bench.job(tag=1), bench.trial(0))

    script.comment("five short jobs fill the result queue, the fifth waits")
    jobs = [bench.job(reuse=True, first=2900 + 50 * index, bins=1 + index % 2,
                      doppler=am.doppler_word(-375.0 + 60 * index), tag=0x10 + index)
            for index in range(7)]
    for job in jobs[:5]:
        bench.write_job(job)
        script.push()
    waiting = status(results=4, busy=True, snap_valid=True)
    script.poll(am.ACQ_STATUS, waiting, STATUS_FIELDS, 5 * am.job_cycles(jobs[0], False))
    bench.done += 4
    bench.write_job(jobs[5])
    script.push()
    script.idle(40_000)
    script.read(am.ACQ_STATUS, waiting | 1)
    bench.events()

    script.comment("one pop lets the waiting result in, the queued job then runs and waits")
    bench.expect_reuse("first", jobs[0])
    script.pop()
    bench.done += 1
    script.wait_done(100)
    script.read(am.ACQ_STATUS, status(results=4, busy=True, snap_valid=True))
    script.idle(am.job_cycles(jobs[5], False))
    bench.events()

    script.comment("ABORT keeps a finished result that waits for room")
    bench.write_job(jobs[6])
    script.push()
    script.write(am.ACQ_CMD, am.CMD_ABORT)
    script.read(am.ACQ_STATUS, waiting)
    for index in range(1, 6):
        bench.expect_reuse(f"job{index}", jobs[index])
        script.pop()
        if index == 1:
            bench.done += 1
            script.wait_done(100)
    script.read(am.ACQ_STATUS, status(snap_valid=True))
    bench.events()


    script.comment("an ABORTED result that finds the result queue full is dropped")
    for job in jobs[:4]:
        bench.write_job(job)
        script.push()
    script.poll(am.ACQ_STATUS, status(results=4, snap_valid=True), STATUS_FIELDS,
                5 * am.job_cycles(jobs[0], False))
    bench.done += 4
    long_job = bench.job(reuse=True, bins=4, count=1024, tag=0x20)
    bench.write_job(long_job)
    script.push()
    script.idle(100_000)
    script.read(am.ACQ_STATUS, status(results=4, busy=True, snap_valid=True))
    script.abort()
    script.idle(200)
    script.read(am.ACQ_STATUS, status(results=4, snap_valid=True))
    bench.events()
    for index in range(4):
        bench.expect_reuse(f"kept{index}", jobs[index])
        script.pop()
    script.read(am.ACQ_STATUS, status(snap_valid=True))
    bench.events()


def queued(bench, num_bands):
    """A capture job that waits in the queue captures from the pair after its start.

    The job before it fills a truncated Gold code of a different length each
    time, so the start falls at every few cycles of a decimator pair.
    """
    script = bench.script
    bench.capture("capture", bench.job(tag=0x60), bench.trial(0))
    short = giove.code("gps_ca_1")
    for step in range(8):
        length = 1000 + 6 * step
        before = am.Job.gold(short, length=length, reuse=True, first=0, count=256,
                             doppler=am.doppler_word(-375.0), step=am.doppler_word(125.0),
                             tag=0x61 + 2 * step)
        # The job before runs its fill, one pass and a final drain
        earliest = (length + am.SNAPSHOT) // 3
        latest = (length + am.PASS_CYCLES + 1000) // 3 + am.PAIR
        trial = bench.trial(0, hyp=3000.3 + 20 * step,
                            count=latest + am.SEGMENT_LENGTH)
        later_hyp = int(trial.true_hypothesis(earliest, bench.code.length))
        capture = bench.job(tag=0x62 + 2 * step, first=later_hyp - 128)
        starts = list(range(earliest - earliest % am.PAIR, latest + am.PAIR, am.PAIR))
        snapshots = [am.snapshot(trial.i_codes, trial.q_codes, t0, capture.shift)
                     for t0 in starts]
        results = am.search_many(capture, snapshots, bench.chips, starts)
        candidates = [(0, t0, expected, ALL, True, None) for t0, expected in zip(starts, results)]

        script.comment(f"capture queued behind a fill of {length} chips")
        script.load(0, trial)
        bench.write_job(before)
        script.push()
        bench.write_job(capture)
        script.push()
        script.wait_done(am.job_cycles(before, capture=False))
        script.result(f"before{step}", [(0, am.SEEN_T0, am.Result(before.status()), 0x0000FFFD, False,
                                         None)])
        script.pop()
        script.wait_done(am.job_cycles(capture))
        script.result(f"queued{step}", candidates)
        script.start_t0(bench.done)
        script.pop()
        bench.done += 2
    bench.events()


def traffic(bench, num_bands):
    """Random pushes, pops, aborts and resets on a held snapshot, checked by tag."""
    script = bench.script
    rng = np.random.default_rng(8000 + num_bands)
    bench.capture("capture", bench.job(tag=0xFFFF), bench.trial(0))
    snap = bench.held

    # Cell powers do not depend on the window, so one table per replica serves every job
    widest = {boc: bench.job(reuse=True, first=2900, count=700, bins=2, boc=boc)
              for boc in (False, True)}
    tables = {boc: am.cell_tables(job, [am.snapshot(snap[1].i_codes, snap[1].q_codes,
                                                    am.CAPTURE_OFFSET, snap[2])], bench.chips)[0]
              for boc, job in widest.items()}
    script.tally_start()
    tag = 0
    for step in range(300):
        draw = rng.uniform()
        if draw < 0.45:
            job = bench.job(reuse=True, first=int(rng.integers(2900, 3300)),
                            count=int(rng.integers(1, 300)), bins=int(rng.integers(1, 3)),
                            boc=bool(rng.integers(0, 2)), tag=tag)
            start = job.first - 2900
            own, quarter = (cells[:job.bins, start:start + job.count]
                            for cells in tables[job.boc])
            script.tag_result(tag, am.peak_search(job, *am.combine_cells(own, quarter)))
            bench.write_job(job)
            script.push_any()
            tag += 1
        elif draw < 0.75:
            script.pop_any()
        elif draw < 0.80:
            script.abort()
        elif draw < 0.802:
            script.reset(int(rng.integers(1, 20)))
            bench.capture(f"capture{step}", bench.job(tag=0xFFFF), snap[1])
            script.tally_start()
        script.idle(int(rng.integers(0, 12_000)))
    script.drain(2_000_000)
    script.tally()


def race(bench, num_bands):
    """ABORT in every cycle around the end of a job gives exactly one result."""
    script = bench.script
    bench.capture("capture", bench.job(tag=1), bench.trial(0))
    job = bench.job(reuse=True, tag=0x50)
    bench.write_job(job)
    script.push()
    script.mark("short")
    bench.done += 1
    script.wait_done(am.job_cycles(job, capture=False))
    script.lap("short")
    bench.expect_reuse("short", job)
    script.pop()
    script.race("short", -30, 3, [(0, am.CAPTURE_OFFSET, bench.reuse_result(job), ALL, True, None),
                                  (0, am.ZERO_T0, am.aborted(job), ALL, True, None)])
    script.read(am.ACQ_STATUS, status(snap_valid=True))


# ------------------------------------------------------------------------------
# Abort during the capture, the fill and the search
# ------------------------------------------------------------------------------

def abort(bench, num_bands):
    script = bench.script
    script.comment("ABORT during the capture clears the snapshot")
    job = bench.job(tag=0x21)
    bench.start_capture(job, bench.trial(0))
    script.idle(150_000)
    script.read(am.ACQ_STATUS, status(busy=True))
    script.abort()
    bench.done += 1
    script.wait_done(100)
    bench.expect_aborted("capture_aborted", job)
    script.pop()
    script.read(am.ACQ_STATUS, status())
    script.snap_t0(0, am.ZERO_T0)
    bench.events()

    script.comment("a reuse job after the aborted capture captures anew")
    bench.capture("reuse_captures", bench.job(reuse=True, tag=0x22), bench.trial(0))

    script.comment("ABORT during the fill keeps the snapshot")
    job = bench.job(reuse=True, tag=0x23)
    bench.write_job(job)
    script.push()
    script.idle(1000)
    script.abort()
    bench.done += 1
    script.wait_done(100)
    bench.expect_aborted("fill_aborted", job)
    script.pop()
    script.read(am.ACQ_STATUS, status(snap_valid=True))
    script.snap_t0(0, am.CAPTURE_OFFSET)

    script.comment("ABORT during the search keeps the snapshot")
    job = bench.job(reuse=True, bins=6, count=1024, tag=0x24)
    bench.write_job(job)
    script.push()
    script.idle(200_000)
    script.read(am.ACQ_STATUS, status(busy=True, snap_valid=True))
    script.abort()
    bench.done += 1
    script.wait_done(100)
    bench.expect_aborted("search_aborted", job)
    script.pop()
    script.snap_t0(0, am.CAPTURE_OFFSET)

    script.comment("ABORT during a memory fill with reads in flight and one held off")
    memory = am.code_words(bench.chips, 2000)
    script.code(0, memory)
    job = am.Job(**{**bench.job(reuse=True).__dict__, "memory": True, "base": 2000,
                    "tag": 0x26})
    assert (am.job_chips(job, memory) == bench.chips).all()
    bench.write_job(job)
    script.push()
    script.idle(20)
    script.fill_hold(0, True)
    script.idle(3)
    script.abort()
    bench.done += 1
    script.wait_done(100)
    bench.expect_aborted("memory_aborted", job)
    script.pop()
    job.tag = 0x27
    bench.write_job(job)
    script.push()
    script.idle(50)
    script.fill_hold(0, False)
    bench.done += 1
    script.wait_done(am.job_cycles(job, capture=False))
    bench.expect_reuse("memory_after_abort", job)
    script.pop()

    script.comment("the held snapshot still gives the model's result")
    job = bench.job(reuse=True, bins=2, count=700, first=2800, tag=0x25)
    bench.write_job(job)
    script.push()
    bench.done += 1
    script.wait_done(am.job_cycles(job, capture=False))
    bench.expect_reuse("after_aborts", job)
    script.pop()
    bench.events()


# ------------------------------------------------------------------------------
# Snapshot reuse across bands and resets
# ------------------------------------------------------------------------------

def reuse(bench, num_bands):
    script = bench.script
    bench.capture("band0", bench.job(tag=0x31), bench.trial(0))
    job = bench.job(reuse=True, tag=0x32)
    bench.write_job(job)
    script.push()
    bench.done += 1
    script.wait_done(am.job_cycles(job, capture=False))
    bench.expect_reuse("band0_reuse", job)
    script.pop()

    script.comment("a reuse job of another band captures that band")
    bench.capture("band1_fresh", bench.job(band=1, reuse=True, tag=0x33),
                  bench.trial(1, hyp=3050.9, doppler=-310.0))
    script.read(am.ACQ_STATUS, status(snap_valid=True, snap_band=1))
    bench.capture("band0_fresh", bench.job(reuse=True, tag=0x34),
                  bench.trial(0, hyp=3200.2, doppler=-400.0))
    script.read(am.ACQ_STATUS, status(snap_valid=True, snap_band=0))
    bench.events()

    script.comment("reset clears the snapshot, an access in the first cycle after it")
    script.reset()
    script.read(am.ACQ_STATUS, 0)
    script.snap_t0(0, am.ZERO_T0)
    script.read(am.ACQ_RES_STATUS, 0)
    bench.capture("after_reset", bench.job(reuse=True, tag=0x35), bench.trial(0))
    script.events(bench.done, bench.full)


def reset(bench, num_bands):
    script = bench.script
    script.comment("reset during a capture, a register write in the first cycle after")
    job = bench.job(tag=0x41)
    bench.start_capture(job, bench.trial(0))
    script.idle(100_000)
    script.reset()
    script.write(am.ACQ_JOB_TAG, 0x1234)
    script.read(am.ACQ_STATUS, 0)
    script.read(am.ACQ_JOB_TAG, 0x1234)
    script.read(am.ACQ_RES_STATUS, 0)

    script.comment("reset during a search with jobs and results queued")
    bench.capture("capture", bench.job(tag=0x42), bench.trial(0))
    long_job = bench.job(reuse=True, bins=4, count=1024, tag=0x43)
    short_job = bench.job(reuse=True, tag=0x44)
    bench.write_job(short_job)
    script.push()
    bench.done += 1
    script.wait_done(am.job_cycles(short_job, capture=False))
    bench.write_job(long_job)
    script.push()
    script.push()
    script.idle(100_000)
    script.read(am.ACQ_STATUS, status(jobs=1, results=1, busy=True, snap_valid=True))
    script.reset(10)
    script.read(am.ACQ_STATUS, 0)
    script.read(am.ACQ_RES_STATUS, 0)
    script.snap_t0(0, am.ZERO_T0)
    script.pop(error=True)
    script.idle(100_000)
    script.read(am.ACQ_STATUS, 0)
    bench.events()

    script.comment("jobs run normally after the reset")
    bench.capture("after_reset", bench.job(tag=0x45), bench.trial(0))
    bench.events()

    script.comment("reset during a memory fill with reads in flight")
    memory = am.code_words(bench.chips, 500)
    script.code(0, memory)
    job = am.Job(**{**bench.job().__dict__, "memory": True, "base": 500, "reuse": True,
                    "tag": 0x46})
    bench.write_job(job)
    script.push()
    script.idle(30)
    script.reset()
    script.read(am.ACQ_STATUS, 0)
    job.tag = 0x47
    bench.capture("memory_after_reset", job, bench.trial(0))
    bench.events()


PARTS = {"queue": queue, "results": results, "queued": queued, "race": race, "abort": abort,
         "reuse": reuse, "reset": reset, "traffic": traffic}


def build(script, options):
    bench = Bench(script)
    script.limit(4_000_000)
    PARTS[options["part"]](bench, script.num_bands)
