# ==============================================================================
# acq_study.py : detection study of acquisition search variants
# ==============================================================================

import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
if sys.path and Path(sys.path[0] or ".").resolve() == ROOT / "dv" / "model":
    sys.path[0] = str(ROOT)

import argparse
import time
from multiprocessing import Pool

import numpy as np

from dv.model import acq_model as am
from dv.model import giove

DETECT_CASE = ROOT / "dv" / "tests" / "cases" / "acq_detect.py"

# Noise-only false-alarm rate that every decision is set to
FALSE_ALARM = 0.01

# Snapshot variants: name, decimator, requantization shift
SNAPSHOTS = [
    ("boxcar, shift 2", "boxcar", 2),
    ("boxcar, shift 1", "boxcar", 1),
    ("boxcar, shift 3", "boxcar", 3),
    ("flat, shift 2", "flat", 2),
]

# Search variants: name, cells, weight of the cosine phase
CELLS = [
    ("half-chip cells, cosine 1", "grid", 1.0),
    ("half-chip cells, cosine 1/2", "grid", 0.5),
    ("half-chip cells, cosine 1/4", "grid", 0.25),
    ("half-chip cells, cosine 0", "grid", 0.0),
    ("quarter-chip cells, cosine 1", "quarter", 1.0),
    ("quarter-chip cells, cosine 1/2", "quarter", 0.5),
    ("quarter-chip cells, cosine 1/4", "quarter", 0.25),
    ("quarter-chip cells, cosine 0", "quarter", 0.0),
]

FINALISTS = [CELLS[0][0], CELLS[4][0], CELLS[5][0], CELLS[7][0]]

DECISIONS = ["ratio", "bin mean", "job mean"]

# Seeds apart from those of the detection and noise-only tests
SIGNAL_SEED = 100000
NOISE_SEED = 200000


# ------------------------------------------------------------------------------
# Snapshot variants
# ------------------------------------------------------------------------------

def decimate_flat(codes, first, shift, count=am.SNAPSHOT):
    """Four-sample boxcar per output at the same output instants, with the noise scale kept."""
    pairs = -(-count // 2)
    levels = 2 * np.asarray(codes[first:first + pairs * am.PAIR], dtype=np.int64) + 1
    block = levels.reshape(pairs, am.PAIR)
    output_a = (11 * block[:, 2:6].sum(axis=1)) >> 2
    output_b = (11 * block[:, 9:13].sum(axis=1)) >> 2
    values = np.stack([output_a, output_b], axis=1).reshape(-1)[:count]
    return np.clip(values >> (shift + 1), am.CODE_MIN, am.CODE_MAX)


def snapshot_of(trial, kind, shift):
    if kind == "boxcar":
        return am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, shift)
    return (2 * decimate_flat(trial.i_codes, am.CAPTURE_OFFSET, shift) + 1,
            2 * decimate_flat(trial.q_codes, am.CAPTURE_OFFSET, shift) + 1)


# ------------------------------------------------------------------------------
# Partial sums and cell powers
# ------------------------------------------------------------------------------

def partial_sums(job, snap_i, snap_q, chips, hyps):
    """Sums [replica, bin, hypothesis, (I1, I2, Q1, Q2)] of the hypotheses given."""
    wraps = am.wrap_samples(job, hyps)
    quarters = am.replica_quarters(chips, job.boc)
    period = 4 * job.length
    n = np.arange(am.SNAPSHOT, dtype=np.int64)
    columns = []
    for index in range(job.bins):
        x_i, x_q = am.wipe_off(snap_i, snap_q, job.bin_word(index))
        columns += [x_i, x_q]
    wiped = np.stack(columns, axis=1).astype(np.float64)
    quarter = (2 * hyps[:, None] + n[None, :]) % period
    first = n[None, :] < wraps[:, None]
    sums = np.zeros((len(quarters), job.bins, len(hyps), 4), dtype=np.int64)
    for number, table in enumerate(quarters):
        replica = table[quarter].astype(np.float64)
        total = np.rint(replica @ wiped).astype(np.int64)
        one = np.rint((replica * first) @ wiped).astype(np.int64)
        two = total - one
        sums[number, :, :, 0] = one[:, 0::2].T
        sums[number, :, :, 1] = two[:, 0::2].T
        sums[number, :, :, 2] = one[:, 1::2].T
        sums[number, :, :, 3] = two[:, 1::2].T
    return sums


def replica_powers(sums):
    """max over the sign of the second sum, per replica: [replica, bin, hyp]."""
    i1, i2, q1, q2 = (sums[..., k] for k in range(4))
    plus = (i1 + i2) ** 2 + (q1 + q2) ** 2
    minus = (i1 - i2) ** 2 + (q1 - q2) ** 2
    return plus, minus


def combine(plus, minus, weight):
    return np.maximum(plus[0] + weight * plus[1], minus[0] + weight * minus[1])


def odd_lag(sums, count):
    """Sums of the replicas one snapshot sample later than each hypothesis.

    The sine and cosine replicas of hypotheses h and h + 1 span both replicas
    shifted by a quarter chip, so these are exact combinations.
    """
    sine, cosine = sums[0, :, :count], sums[1, :, :count]
    sine_next, cosine_next = sums[0, :, 1:count + 1], sums[1, :, 1:count + 1]
    return np.stack([(sine + sine_next + cosine - cosine_next) // 2,
                     (sine_next - sine - cosine - cosine_next) // 2])


def cell_powers(sums, count, cells, weight):
    """Power [bin, i] of the job's count hypotheses, sums holding count + 1."""
    plus, minus = replica_powers(sums[:, :, :count])
    grid = combine(plus, minus, weight)
    if cells == "grid":
        return (grid / 2 ** am.POWER_SHIFT).astype(np.int64)
    plus, minus = replica_powers(odd_lag(sums, count))
    between = combine(plus, minus, weight)
    return (np.maximum(grid, between) / 2 ** am.POWER_SHIFT).astype(np.int64)


# ------------------------------------------------------------------------------
# Statistics of one trial
# ------------------------------------------------------------------------------

def statistics(job, table, true_hyp, true_bin):
    """Ratios of each decision, and whether the main peak is in the true cell."""
    hyps = am.hypotheses(job)
    best_bin, best_index = divmod(int(np.argmax(table)), job.count)
    main = float(table[best_bin, best_index])
    far = am.circular_distance(hyps, hyps[best_index], 2 * job.length) > 2
    second = float(np.where(far, table[best_bin], -1).max()) if far.any() else 0.0
    values = {
        "ratio": main / max(second, 1.0),
        "bin mean": main / max(float(table[best_bin].mean()), 1.0),
        "job mean": main / max(float(table.mean()), 1.0),
    }
    right = True
    if true_hyp is not None:
        offset = abs(((hyps[best_index] - true_hyp) + job.length) % (2 * job.length)
                     - job.length)
        right = offset <= 1.0 and abs(best_bin - true_bin) <= 1.0
    return values, right


CACHE = {}


def engine(job, trial, code, true_hyp, true_bin):
    """Bit-true result: main to bin mean ratio, detection at the job's threshold, right cell."""
    snap_i, snap_q = am.snapshot(trial.i_codes, trial.q_codes, am.CAPTURE_OFFSET, job.shift)
    result = am.search(job, snap_i, snap_q, code.chips)
    ratio = job.count * result.main / max(result.floor, 1)
    right = True
    if true_hyp is not None:
        offset = abs(((result.hyp - true_hyp) + job.length) % (2 * job.length) - job.length)
        right = offset <= 1.0 and abs(result.bin - true_bin) <= 1.0
    return ratio, result.detected, right


def run_trial(arguments):
    kind, seed, cn0, final = arguments
    if not CACHE:
        CACHE["case"] = am.load_case(DETECT_CASE)
        CACHE["code"] = giove.code("l1b")
    case, code = CACHE["case"], CACHE["code"]
    case.CN0 = cn0
    if kind in ("signal", "window"):
        job, trial = case.signal_trial(seed, code)
        true_hyp = trial.true_hypothesis(am.CAPTURE_OFFSET, code.length)
        true_bin = (trial.true_word() - am.signed32(job.doppler)) / am.signed32(job.step)
    else:
        job, trial = case.noise_trial(seed, code)
        true_hyp = true_bin = None
    if kind.startswith("window"):
        job.first = 0
        job.count = 2 * code.length
        if kind == "window":
            true_hyp = trial.true_hypothesis(am.CAPTURE_OFFSET, code.length)
            true_bin = (trial.true_word() - am.signed32(job.doppler)) / am.signed32(job.step)
        return {"engine": engine(job, trial, code, true_hyp, true_bin)}
    rows = {"engine": engine(job, trial, code, true_hyp, true_bin)}
    hyps = (job.first + np.arange(job.count + 1, dtype=np.int64)) % (2 * job.length)
    for snap_name, decimator, shift in SNAPSHOTS[:1] if final else SNAPSHOTS:
        snap_i, snap_q = snapshot_of(trial, decimator, shift)
        sums = partial_sums(job, snap_i, snap_q, code.chips, hyps)
        for cell_name, cells, weight in CELLS:
            if snap_name != SNAPSHOTS[0][0] and cell_name != CELLS[0][0]:
                continue
            if final and cell_name not in FINALISTS:
                continue
            table = cell_powers(sums, job.count, cells, weight)
            rows[(snap_name, cell_name)] = statistics(job, table, true_hyp, true_bin)
    return rows


# ------------------------------------------------------------------------------
# Study
# ------------------------------------------------------------------------------

def run_set(pool, kind, seeds, cn0, final):
    return pool.map(run_trial, [(kind, seed, cn0, final) for seed in seeds], chunksize=4)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Detection of acquisition search variants.")
    parser.add_argument("--signal", type=int, default=200, help="signal trials per C/N0")
    parser.add_argument("--noise", type=int, default=1000, help="noise-only trials")
    parser.add_argument("--cn0", type=float, nargs="+", default=[40.0, 38.5])
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--final", action="store_true", help="finalists only")
    parser.add_argument("--window", action="store_true",
                        help="the engine on every hypothesis of the code, signal trials only")
    args = parser.parse_args(argv)

    start = time.time()
    case = am.load_case(DETECT_CASE)
    if args.window:
        with Pool(min(args.jobs, 3)) as pool:
            noise = run_set(pool, "window noise", range(NOISE_SEED, NOISE_SEED + args.noise),
                            0.0, True)
            values = np.sort([row["engine"][0] for row in noise])
            threshold = float(values[int(np.ceil((1.0 - FALSE_ALARM) * len(values))) - 1])
            print(f"every hypothesis of the code, five bins: noise-only 99th percentile "
                  f"{threshold:.3f} on {len(noise)} trials")
            for cn0 in args.cn0:
                rows = run_set(pool, "window", range(case.SIGNAL_SEED,
                                                     case.SIGNAL_SEED + args.signal), cn0, True)
                right = sum(row["engine"][2] for row in rows)
                hits = sum(row["engine"][0] > threshold and row["engine"][2] for row in rows)
                print(f"{cn0:.1f} dB-Hz: main peak in the right cell in {right} of {len(rows)}, "
                      f"detected there at threshold {threshold:.3f} in {hits} of {len(rows)}, "
                      f"{time.time() - start:.0f} s")
        return 0

    with Pool(min(args.jobs, 3)) as pool:
        noise = run_set(pool, "noise", range(NOISE_SEED, NOISE_SEED + args.noise), 0.0,
                        args.final)
        signal = {cn0: run_set(pool, "signal", range(SIGNAL_SEED, SIGNAL_SEED + args.signal),
                               cn0, args.final)
                  for cn0 in args.cn0}

    print(f"{args.noise} noise-only trials, {args.signal} signal trials per C/N0, "
          f"false-alarm rate {FALSE_ALARM:.2%}, {time.time() - start:.0f} s")
    header = f"{'snapshot':<16} {'cells':<32} {'decision':<9} {'threshold':>9}"
    header += "".join(f" {cn0:>5.1f} dB-Hz" for cn0 in args.cn0)
    print(header)
    fixed = case.THRESHOLD / 256
    values = np.sort([trial["engine"][0] for trial in noise])
    line = (f"engine, threshold {fixed:.3f}: noise-only 99th percentile "
            f"{values[int(np.ceil((1.0 - FALSE_ALARM) * len(values))) - 1]:.3f}, "
            f"{sum(trial['engine'][1] for trial in noise)} of {len(noise)} noise-only detected")
    for cn0 in args.cn0:
        hits = sum(trial["engine"][1] and trial["engine"][2] for trial in signal[cn0])
        line += f", {hits} of {len(signal[cn0])} at {cn0:.1f} dB-Hz"
    print(line)

    for key in noise[0]:
        if key == "engine":
            continue
        for decision in DECISIONS:
            values = np.sort([trial[key][0][decision] for trial in noise])
            threshold = float(values[int(np.ceil((1.0 - FALSE_ALARM) * len(values))) - 1])
            line = f"{key[0]:<16} {key[1]:<32} {decision:<9} {threshold:>9.3f}"
            for cn0 in args.cn0:
                hits = sum(trial[key][0][decision] > threshold and trial[key][1]
                           for trial in signal[cn0])
                line += f" {hits:>4}/{len(signal[cn0]):<6}"
            print(line)
        if key == list(noise[0])[1]:
            fixed = sum(trial[key][0]["ratio"] >= 2.0 for trial in noise)
            line = f"{key[0]:<16} {key[1]:<32} {'ratio':<9} {2.0:>9.3f}"
            for cn0 in args.cn0:
                hits = sum(trial[key][0]["ratio"] >= 2.0 and trial[key][1]
                           for trial in signal[cn0])
                line += f" {hits:>4}/{len(signal[cn0]):<6}"
            print(line + f"  ({fixed} noise detections)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
