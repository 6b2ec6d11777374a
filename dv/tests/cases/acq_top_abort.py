# ==============================================================================
# acq_top_abort.py : ABORT at each phase of a job, with a job queued behind
# ==============================================================================

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

ALL = am.MASK32
DOPPLER_HZ = -250.0
STEP_HZ = 125.0
PEAK = 3100
STATUS_IDLE = am.STATUS_JOBS | am.STATUS_RESULTS | am.STATUS_BUSY


class Bench:
    def __init__(self, script):
        self.script = script
        self.code = giove.code("l1b")
        self.short = giove.code("gps_ca_1")
        self.snap = None

    def window(self, code, **fields):
        values = dict(doppler=am.doppler_word(DOPPLER_HZ - STEP_HZ),
                      step=am.doppler_word(STEP_HZ), bins=1, first=0, count=256, reuse=True,
                      threshold=512)
        values.update(fields)
        return am.Job.gold(code, **values)

    def expected(self, job, code):
        return am.search(job, *self.snap, code.chips)

    def capture(self):
        source = am.satellite(self.code.chips, DOPPLER_HZ, am.phase_for(PEAK + 0.4, DOPPLER_HZ),
                              50.0, symbols=np.array([0, 1, 1, 0], dtype=np.uint8),
                              carrier_phase=0.2)
        trial = am.trial_of([source], 7301, 6.0)
        job = self.window(self.code, reuse=False, bins=3, first=PEAK - 100, tag=0x300)
        self.script.job(job)
        self.script.load(0, trial)
        self.script.push()
        self.script.wait_done(am.job_cycles(job))
        am.expect_capture(self.script, "capture", job, trial, self.code.chips)
        self.script.pop()
        self.snap = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, job.shift)

    def run(self, label, job, code):
        """A job that runs to its end, its result exact against the model."""
        expected = self.expected(job, code)
        self.script.job(job)
        self.script.push()
        self.script.wait_done(am.job_cycles(job, capture=False) + job.length)
        self.script.result(label, [(0, am.CAPTURE_OFFSET, expected, ALL, True, None)])
        self.script.pop()
        return expected

    def lap(self, name, job):
        """Cycles from the push of the job to its ACQ_DONE, for the sweeps."""
        self.script.job(job)
        self.script.mark(name)
        self.script.push()
        self.script.wait_done(am.job_cycles(job, capture=False) + job.length)
        self.script.lap(name)
        self.script.result(name, [(0, am.CAPTURE_OFFSET, self.expected(job, self.short), ALL,
                                   True, None)])
        self.script.pop()

    def sweep(self, name, job, first, last, stride, queued_tag):
        own = self.expected(job, self.short)
        self.script.candidates([(0, am.CAPTURE_OFFSET, own, ALL, True, None),
                                (0, am.ZERO_T0, am.aborted(job), ALL, True, None)])
        self.script.line(f"race {name} {first} {last} {stride} {queued_tag} 2")

    def abort_after(self, label, job, cycles, queued, follow, code):
        """ABORT a fixed time after the push, a copy queued behind, then a checked job."""
        script = self.script
        script.comment(label)
        script.job(job)
        script.push()
        if queued:
            script.write(am.ACQ_JOB_TAG, job.tag + 1)
            script.push()
        script.idle(cycles)
        script.read(am.ACQ_STATUS, am.STATUS_BUSY | int(queued), STATUS_IDLE)
        script.abort()
        script.read(am.ACQ_STATUS, 0, am.STATUS_JOBS)
        script.wait_done(200)
        script.read(am.ACQ_STATUS, 1 << 4, STATUS_IDLE)
        script.result(label, [(0, am.ZERO_T0, am.aborted(job), ALL, True, None)])
        script.pop()

        # The queued copy was dropped, with no result
        script.idle(2 * am.PASS_CYCLES)
        script.read(am.ACQ_STATUS, am.STATUS_SNAP_VALID)
        script.read(am.ACQ_RES_STATUS, 0)
        script.snap_t0(0, am.CAPTURE_OFFSET)
        expected = self.run(f"{label}_next", follow, code)
        print(f"{label}: next job hyp {expected.hyp} main {expected.main}")


def build(script, options):
    bench = Bench(script)
    script.limit(12_000_000)
    bench.capture()
    code = bench.code

    # Hypothesis PEAK is the last of pass 0, so its correlator waits a pass
    # for its neighbour. The job after starts far from the signal, where a
    # leftover of the strong correlator would stand out.
    held = bench.window(code, first=PEAK - 255, count=300, bins=2, tag=0x310)
    follow = bench.window(code, first=PEAK + 700, count=300, bins=1, tag=0x320)
    assert bench.expected(held, code).hyp == PEAK
    fill = code.length + 100
    phases = [
        ("mid_pass_0", fill + am.PASS_CYCLES // 2),
        ("mid_pass_1", fill + am.PASS_CYCLES + am.PASS_CYCLES // 2),
        ("bin_1_load", fill + 2 * am.PASS_CYCLES + 120),
        ("mid_bin_1", fill + 3 * am.PASS_CYCLES + am.PASS_CYCLES // 3),
    ]
    for label, cycles in phases:
        bench.abort_after(label, held, cycles, True, follow, code)
        follow = am.Job(**{**follow.__dict__, "tag": follow.tag + 1})

    # Sweeps of a short code. One pass ends in a final drain of 256
    # correlators, and with two bins the drain of bin 0 meets the load of bin 1.
    short = bench.short
    one_pass = bench.window(short, first=2000, count=256, tag=0x330)
    bench.lap("one_pass", one_pass)
    bench.sweep("one_pass", one_pass, -330, -40, 6, 0x331)
    bench.sweep("one_pass", one_pass, -39, 4, 1, 0x331)
    bench.run("after_end_sweep", bench.window(code, first=PEAK - 50, count=100, tag=0x332), code)

    # The last pass holds one correlator, and the one before it waits for
    # that neighbour through the final drain
    held_end = bench.window(short, first=2000, count=257, tag=0x350)
    bench.lap("held_end", held_end)
    bench.sweep("held_end", held_end, -64, 4, 2, 0x351)
    bench.run("after_drain_sweep", bench.window(code, first=PEAK - 50, count=100, tag=0x352),
              code)

    two_bins = bench.window(short, first=2000, count=256, bins=2, tag=0x340)
    bench.lap("two_bins", two_bins)
    edge = -am.PASS_CYCLES
    bench.sweep("two_bins", two_bins, edge - 420, edge + 180, 8, 0x341)
    bench.run("after_bin_sweep", bench.window(code, first=PEAK - 50, count=100, tag=0x342), code)
