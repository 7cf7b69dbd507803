#!/usr/bin/env python3
# =============================================================================
# sweep_lock.py : acquisition sweep over interval, entry offset and residual
# =============================================================================

import argparse
import sys
import time

import numpy as np

import wtt_loop_acq as acq
import wtt_loop_model as lm

# Offset of the first fine record in PHASE after the step, in units of
# STEP_THRESH, and NaN for the offset that the plant gives
ENTRY_FRACTIONS = (-1.0, -0.75, -0.5, -0.25, -0.125, -0.0625, -0.015625, 0.0, 0.015625, 0.0625,
                   0.125, 0.25, 0.5, 0.75, 1.0, np.nan)
LOCK_TARGET = 300
RESET_STEP_THRESH = 0x0003_0000
# Records after FREQ_LOCK before a run counts as never reaching PHASE_LOCK
PHASE_LIMIT = 1500


def step_thresh_for(sync_log2):
    """STEP_THRESH as software sets it for the interval 2^S."""
    return RESET_STEP_THRESH << (sync_log2 - 14)


# =============================================================================
# Integer law against the scalar model
# =============================================================================

def check_integer_law(rng):
    """The vectorized loop, phase and aid steps must equal the scalar ones."""
    count = 4000
    integ = rng.integers(0, acq.MAX_I + 1, size=count, dtype=np.int64)
    integ[:200] = acq.MAX_I - rng.integers(0, 1 << 20, size=200)
    integ[200:400] = rng.integers(0, 1 << 20, size=200)
    e = rng.integers(-(1 << 31), 1 << 31, size=count, dtype=np.int64)
    e[:50] = -(1 << 31)
    e[400:2000] = rng.integers(-(1 << 18), 1 << 18, size=1600)
    kp = (rng.integers(0, 1 << 16, size=count, dtype=np.int64),
          rng.integers(0, 32, size=count, dtype=np.int64))
    ki = (rng.integers(0, 1 << 16, size=count, dtype=np.int64),
          rng.integers(0, 32, size=count, dtype=np.int64))
    bound = rng.integers(0, 1 << 16, size=count, dtype=np.int64) << 16
    bound_freq = rng.integers(0, 1 << 32, size=count, dtype=np.int64)
    flag = rng.choice(np.array([-1, 1], dtype=np.int64), size=count)
    got_pi = acq.pi_step(integ, kp, ki, e)
    got_phase = acq.phase_step(integ, kp, ki, e, bound)
    got_aid = acq.aid_step(integ, ki, e, flag, bound, bound_freq)
    for j in range(count):
        gkp = (int(kp[0][j]), int(kp[1][j]))
        gki = (int(ki[0][j]), int(ki[1][j]))
        cases = (
            ("loop", lm.pi_fixed(int(integ[j]), gkp, gki, int(e[j])), got_pi),
            ("phase", lm.phase_fixed(int(integ[j]), gkp, gki, int(e[j]), int(bound[j])), got_phase),
            ("aid", lm.aid_fixed(int(integ[j]), gki, int(e[j]), int(flag[j]), int(bound[j]),
                                 int(bound_freq[j])), got_aid),
        )
        for name, want, got in cases:
            have = tuple(int(g[j]) for g in got)
            if have != tuple(want):
                return f"{name} step {j}: vector {have}, scalar {tuple(want)}"
    return None


# =============================================================================
# Sweep
# =============================================================================

def run_sweep(p, starts, draws):
    """Every entry offset at every start, draws times with fresh noise."""
    ppm, frac = np.meshgrid(starts, np.array(ENTRY_FRACTIONS), indexing="ij")
    ppm = np.tile(ppm.ravel(), draws)
    entry = np.tile(frac.ravel(), draws) * p.step_thresh
    return acq.simulate(p, ppm, entry, p.seed)


def failed_runs(res):
    """No PHASE_LOCK, a return to FREQ or HOLDOVER, a second step in PHASE, or a
    natural entry that misses the 300-exchange target."""
    natural = np.isnan(res.entry_offset)
    return (res.end != acq.END_LOCKED) | (res.phase_steps > 1) | \
        (natural & (res.records_to_lock > LOCK_TARGET))


def worst_records(res, mask):
    ok = mask & (res.end == acq.END_LOCKED)
    return int(res.records_to_lock[ok].max()) if ok.any() else -1


def summarize(p, res):
    lines = [f"S = {p.sync_log2}, N = 2^{p.log2n}: residual at PHASE entry "
             f"{np.nanmin(res.transfer_ppm):+.3f} to {np.nanmax(res.transfer_ppm):+.3f} ppm "
             f"(RMS {np.sqrt(np.nanmean(res.transfer_ppm ** 2)):.3f}), clock difference in PHASE "
             f"up to {res.worst_y_phase.max():.3f} ppm against F = "
             f"{p.coarse_limit / 1.0e-6:.3f} ppm",
             f"  {'entry ns':>9} {'runs':>5} {' '.join(f'{n:>5}' for n in acq.END_SHORT)} "
             f"{'coarse':>6} {'recov':>6} {'PHstep':>6} {'rec max':>7} {'fail':>5}"]
    bad = failed_runs(res)
    natural = np.isnan(res.entry_offset)
    for value in [*np.unique(res.entry_offset[~natural]), np.nan]:
        m = natural if np.isnan(value) else res.entry_offset == value
        ok = m & (res.end == acq.END_LOCKED)
        recs = res.records_to_lock[ok]
        label = "natural" if np.isnan(value) else f"{value / 65536.0:+9.3f}"
        counts = " ".join(f"{int((res.end[m] == k).sum()):>5}" for k in range(len(acq.END_NAMES)))
        lines.append(f"  {label:>9} {int(m.sum()):>5} {counts} "
                     f"{int((res.coarse_in_phase[m] > 0).sum()):>6} "
                     f"{int((res.recovery_steps[m] > 0).sum()):>6} "
                     f"{int((res.phase_steps[m] > 0).sum()):>6} {recs.max() if recs.size else -1:>7} "
                     f"{int(bad[m].sum()):>5}")
    return lines


def failure_lines(p, res, limit):
    """Failing runs, the smallest residual first."""
    bad = np.nonzero(failed_runs(res))[0]
    order = bad[np.argsort(np.abs(res.transfer_ppm[bad]))]
    out = []
    for r in order[:limit]:
        entry = "natural" if np.isnan(res.entry_offset[r]) else \
            f"{res.entry_offset[r] / 65536.0:+.3f} ns"
        out.append(f"S {p.sync_log2}, entry {entry} (first record "
                   f"{res.worst_entry_offset[r] / 65536.0:+.3f} ns), residual "
                   f"{res.transfer_ppm[r]:+.3f} ppm, start {res.start_ppm[r]:+.1f} ppm: "
                   f"{acq.END_NAMES[res.end[r]]}, {int(res.coarse_in_phase[r])} coarse in PHASE, "
                   f"{int(res.recovery_steps[r])} recovery steps, {int(res.phase_steps[r])} "
                   f"steps in PHASE, {int(res.records_to_lock[r])} records to lock")
    return out


def main():
    ap = argparse.ArgumentParser(description="Acquisition sweep of the servo loop model")
    ap.add_argument("--sync-log2", type=int, nargs="+", default=list(range(14, 24)))
    ap.add_argument("--log2n", type=int, default=14)
    ap.add_argument("--starts", type=int, default=5, help="start errors from -20 to +20 ppm")
    ap.add_argument("--draws", type=int, default=12, help="noise draws per start and offset")
    # 0.36 ppm is what check_loop.py estimates from lock_full_ratio at N = 2^14
    ap.add_argument("--freq-noise-ppm", type=float, default=0.36)
    ap.add_argument("--offset-noise-ps", type=float, default=6.0)
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--show", type=int, default=6, help="failing runs listed per S")
    ap.add_argument("--no-recovery", action="store_true",
                    help="coarse records in PHASE make no recovery step")
    ap.add_argument("--bound", action="store_true",
                    help="print only a bound on records to PHASE_LOCK from natural entries")
    args = ap.parse_args()

    failure = check_integer_law(np.random.default_rng(args.seed))
    if failure:
        print(f"FAIL integer loop law: {failure}")
        return 1
    print("ok    integer loop, phase and aid steps equal the scalar law")

    failed = []
    summary = []
    for s in args.sync_log2:
        p = acq.AcqParams(sync_log2=s, log2n=args.log2n, freq_noise_ppm=args.freq_noise_ppm,
                          offset_noise_ps=args.offset_noise_ps, seed=args.seed,
                          step_thresh=step_thresh_for(s), phase_limit=PHASE_LIMIT)
        # A step in PHASE is counted, and the run goes on to its lock or its limit
        p.restep_ends = False
        p.recovery = not args.no_recovery
        started = time.time()
        res = run_sweep(p, np.linspace(-20.0, 20.0, args.starts), args.draws)
        ok = res.end == acq.END_LOCKED
        natural = np.isnan(res.entry_offset)
        if args.bound:
            top = worst_records(res, natural)
            print(f"S {s}: worst {top} records from FREQ_LOCK to PHASE_LOCK over "
                  f"{int((ok & natural).sum())} natural entries, bound "
                  f"{int(np.ceil(1.25 * top)) + 4}")
            continue
        print("\n".join(summarize(p, res)))
        bad = int(failed_runs(res).sum())
        print(f"  ({res.end.size} runs in {time.time() - started:.0f} s)")
        for line in failure_lines(p, res, args.show):
            print("FAIL  " + line)
        summary.append(f"  {s:>2} {p.step_thresh / 65536.0:>11.0f} {res.end.size:>5} "
                       f"{worst_records(res, natural):>7} {worst_records(res, ~natural):>6} "
                       f"{LOCK_TARGET:>6} {int((res.end != acq.END_LOCKED).sum()):>6} "
                       f"{int((res.phase_steps > 0).sum()):>6} {int((res.phase_steps > 1).sum()):>6} "
                       f"{int((res.coarse_in_phase > 0).sum()):>6} {bad:>6}")
        if bad:
            failed.append(s)
    if args.bound:
        return 0
    print("Worst records from FREQ_LOCK to PHASE_LOCK over the locked runs, natural and "
          "forced entries")
    print(f"  {'S':>2} {'thresh ns':>11} {'runs':>5} {'natural':>7} {'forced':>6} "
          f"{'target':>6} {'noLock':>6} {'PHstep':>6} {'PHst>1':>6} {'coarse':>6} {'failed':>6}")
    print("\n".join(summary))
    print("PASS loop sweep" if not failed else
          f"FAIL loop sweep at S = {', '.join(str(s) for s in failed)}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
