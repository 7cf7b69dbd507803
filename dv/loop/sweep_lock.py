#!/usr/bin/env python3
# =============================================================================
# sweep_lock.py : acquisition sweep over start error, entry offset and gains
# =============================================================================

import argparse
import sys
import time

import numpy as np

import wtt_loop_acq as acq
import wtt_loop_model as lm


# =============================================================================
# Sweep axes
# =============================================================================

# Offset of the first fine record in PHASE after the step, in units of
# STEP_THRESH, and NaN for the offset that the plant gives
ENTRY_FRACTIONS = (-1.0, -0.75, -0.5, -0.25, -0.125, -0.0625, -0.03125, -0.015625, -0.01171875,
                   -0.0078125, -0.00390625, 0.0, 0.00390625, 0.0078125, 0.01171875, 0.015625,
                   0.03125, 0.0625, 0.125, 0.25, 0.5, 0.75, 1.0)


def start_errors(count):
    return np.linspace(-20.0, 20.0, count)


def gain_sets(sync_log2):
    """The phase-loop gains that the Interface Specification (section 13.10) allows:
    the reset values with both shifts moved by S - 17 (section 13.9)."""
    return [("reset, shifts for S", {
        "freq_kp": (0, 0),
        "freq_ki": (28000, 7),
        "phase_kp": (47787, 3 + sync_log2 - 17),
        "phase_ki": (54613, 7 + sync_log2 - 17),
    })]


# =============================================================================
# Integer law against the scalar model
# =============================================================================

def check_integer_law(rng):
    """The vectorized loop step must equal the scalar one of the loop model."""
    count = 4000
    integ = rng.integers(0, acq.MAX_I + 1, size=count, dtype=np.int64)
    integ[:200] = acq.MAX_I - rng.integers(0, 1 << 20, size=200)
    integ[200:400] = rng.integers(0, 1 << 20, size=200)
    e = rng.integers(-(1 << 31), 1 << 31, size=count, dtype=np.int64)
    e[:50] = -(1 << 31)
    kp = (rng.integers(0, 1 << 16, size=count, dtype=np.int64),
          rng.integers(0, 32, size=count, dtype=np.int64))
    ki = (rng.integers(0, 1 << 16, size=count, dtype=np.int64),
          rng.integers(0, 32, size=count, dtype=np.int64))
    got_i, got_w = acq.pi_step(integ, kp, ki, e)
    for j in range(count):
        want_i, want_w = lm.pi_fixed(int(integ[j]), (int(kp[0][j]), int(kp[1][j])),
                                     (int(ki[0][j]), int(ki[1][j])), int(e[j]))
        if want_i != int(got_i[j]) or want_w != int(got_w[j]):
            return f"loop step {j}: I {int(got_i[j])} W {int(got_w[j])}, scalar {want_i} {want_w}"
    return None


# =============================================================================
# Sweep
# =============================================================================

def run_sweep(p, sets, starts, seeds, natural):
    """Forced entries at every start, seeds draws each, and natural draws per start."""
    grid_ppm, grid_frac = np.meshgrid(starts, np.array(ENTRY_FRACTIONS), indexing="ij")
    grid_ppm = np.concatenate((grid_ppm.ravel(), np.repeat(starts, natural)))
    grid_x = np.concatenate((grid_frac.ravel() * p.step_thresh,
                             np.full(starts.size * natural, np.nan)))
    cells = grid_ppm.size
    ppm = np.tile(grid_ppm, len(sets) * seeds)
    x0 = np.tile(grid_x, len(sets) * seeds)
    index = np.repeat(np.tile(np.arange(len(sets)), seeds), cells)
    gains = {}
    for name in ("freq_kp", "freq_ki", "phase_kp", "phase_ki"):
        mant = np.array([s[1][name][0] for s in sets], dtype=np.int64)[index]
        shift = np.array([s[1][name][1] for s in sets], dtype=np.int64)[index]
        gains[name] = (mant, shift)
    res = acq.simulate(p, ppm, x0, p.seed, gains)
    return res, index


def outcome_counts(end):
    return " ".join(f"{(end == k).sum():>5}" for k in range(len(acq.END_NAMES)))


OUTCOME_HEAD = " ".join(f"{name:>5}" for name in acq.END_SHORT)


def summarize(p, sets, res, index):
    """Table of natural entries per gain set, table of forced entries per offset."""
    lines = []
    bad = []
    natural = np.isnan(res.entry_offset)
    lines.append(f"S = {p.sync_log2}, N = 2^{p.log2n}, entry offset as the plant gives it")
    lines.append(f"  {'gain set':<34} {'runs':>5} {OUTCOME_HEAD} {'FL ms':>6} {'rec max':>7} "
                 f"{'rec p99':>7} {'y at step, ppm':>15} {'entry ps':>8} {'steps>1':>7}")
    for j, (name, _) in enumerate(sets):
        m = natural & (index == j)
        ok = m & (res.end == acq.END_LOCKED)
        recs = res.records_to_lock[ok]
        y = res.transfer_ppm[m]
        entry = np.abs(res.worst_entry_offset[m])
        lines.append(
            f"  {name:<34} {m.sum():>5} {outcome_counts(res.end[m])} "
            f"{np.nanmax(res.freq_lock_ms[m]):>6.3f} {recs.max() if recs.size else -1:>7} "
            f"{np.quantile(recs, 0.99) if recs.size else -1:>7.1f} "
            f"{np.nanmin(y):>+7.2f} {np.nanmax(y):>+7.2f} "
            f"{np.nanmax(entry) / lm.LSB_PER_PS if np.isfinite(entry).any() else -1:>8.1f} "
            f"{int((res.steps[m] > 1).sum()):>7}")
    lines.append(f"S = {p.sync_log2}, first fine record in PHASE forced, all gain sets and starts")
    lines.append(f"  {'entry ns':>8} {'runs':>5} {OUTCOME_HEAD} {'rec max':>7} {'|y| PHASE':>9} "
                 f"{'steps>1':>7}")
    for value in np.unique(res.entry_offset[~natural]):
        m = res.entry_offset == value
        ok = m & (res.end == acq.END_LOCKED)
        recs = res.records_to_lock[ok]
        lines.append(f"  {value / 65536.0:>+8.3f} {m.sum():>5} {outcome_counts(res.end[m])} "
                     f"{recs.max() if recs.size else -1:>7} {np.max(res.worst_y_phase[m]):>9.2f} "
                     f"{int((res.steps[m] > 1).sum()):>7}")
    forced = ~natural
    tolerated = 0.0
    for value in np.unique(np.abs(res.entry_offset[forced])):
        m = forced & (np.abs(res.entry_offset) <= value)
        if (res.end[m] != acq.END_LOCKED).any():
            break
        tolerated = value
    lines.append(f"S = {p.sync_log2}: every forced entry up to {tolerated / 65536.0:.3f} ns locks, "
                 f"natural entries reach {np.nanmax(np.abs(res.worst_entry_offset[natural])) / 65536.0:.3f} ns")
    for r in np.nonzero(res.end != acq.END_LOCKED)[0]:
        if len(bad) >= 12:
            break
        bad.append(f"S {p.sync_log2} {sets[index[r]][0]}: start {res.start_ppm[r]:+.2f} ppm, entry "
                   f"{res.entry_offset[r] / 65536.0:+.3f} ns: {acq.END_NAMES[res.end[r]]}")
    failed = int((res.end != acq.END_LOCKED).sum())
    ok = res.end == acq.END_LOCKED
    if (res.freq_lock_ms[ok] > 2.0).any() or (res.records_to_lock[ok] > 300).any():
        bad.append(f"S {p.sync_log2}: a lock target missed")
        failed += 1
    lines.append(f"S = {p.sync_log2}: {failed} of {res.end.size} runs miss the sequence")
    return lines, bad


def main():
    ap = argparse.ArgumentParser(description="Acquisition sweep of the servo loop model")
    ap.add_argument("--sync-log2", type=int, nargs="+", default=list(range(14, 25)))
    ap.add_argument("--log2n", type=int, default=14)
    ap.add_argument("--starts", type=int, default=17, help="start errors from -20 to +20 ppm")
    ap.add_argument("--seeds", type=int, default=4, help="noise draws per point")
    ap.add_argument("--natural", type=int, default=10,
                    help="draws per start and seed with the entry offset left to the plant")
    # 0.36 ppm is what check_loop.py estimates from lock_full_ratio at N = 2^14
    ap.add_argument("--freq-noise-ppm", type=float, default=0.36)
    ap.add_argument("--offset-noise-ps", type=float, default=6.0)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--bound", action="store_true",
                    help="print only the bound on records to PHASE_LOCK for the reset gains")
    args = ap.parse_args()

    failure = check_integer_law(np.random.default_rng(args.seed))
    if failure:
        print(f"FAIL integer loop law: {failure}")
        return 1

    failed = 0
    for s in args.sync_log2:
        p = acq.AcqParams(log2n=args.log2n, sync_log2=s, freq_noise_ppm=args.freq_noise_ppm,
                          offset_noise_ps=args.offset_noise_ps)
        p.seed = args.seed
        # A step in PHASE is allowed at long intervals (section 13.10), so the
        # run goes on and the step is counted
        p.restep_ends = False
        sets = gain_sets(s)
        started = time.time()
        res, index = run_sweep(p, sets, start_errors(args.starts), args.seeds, args.natural)
        lines, bad = summarize(p, sets, res, index)
        if args.bound:
            ok = res.end == acq.END_LOCKED
            worst = int(res.records_to_lock[ok].max()) if ok.any() else -1
            bound = int(np.ceil(1.25 * worst)) + 4
            print(f"S {s}: worst {worst} records from FREQ_LOCK to PHASE_LOCK over "
                  f"{ok.sum()} locked runs of {res.end.size}, bound {bound}, "
                  f"{int((res.steps > 1).sum())} runs with a step in PHASE")
            for r in np.nonzero(~ok)[0]:
                print(f"FAIL  S {s}: start {res.start_ppm[r]:+.2f} ppm, entry "
                      f"{res.entry_offset[r] / 65536.0:+.3f} ns, {res.steps[r]} steps: "
                      f"{acq.END_NAMES[res.end[r]]}")
            if not ok.all() or bound > 300:
                failed += 1
            continue
        print("\n".join(lines))
        print(f"({res.end.size} runs in {time.time() - started:.0f} s)")
        for line in bad:
            print("FAIL  " + line)
        failed += 1 if bad else 0
    print("PASS loop sweep" if failed == 0 else "FAIL loop sweep")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
