#!/usr/bin/env python3
# =============================================================================
# check_loop.py : logged servo behaviour against the loop model
# =============================================================================

import argparse
import os
import sys
import tempfile

import numpy as np

import wtt_loop_model as lm
from wtt_loop_model import clamp31


def parse_gain(text):
    mant, shift = text.split(":")
    return (int(mant, 0), int(shift, 0))


# =============================================================================
# Per-update gains: the word step of each update against the loop law
# =============================================================================

TOLERANCE = 2.0  # codes, quantization of the logged word and integrator


def check_updates(rows, params, rep):
    """Frequency loop, bounded phase, aid and recovery steps, and the PHASE entry rule."""
    fki = lm.gain_value(*params.freq_ki)
    fkp = lm.gain_value(*params.freq_kp)
    pki = lm.gain_value(*params.phase_ki)
    bound = float(params.phase_bound)
    word = lm.DAC_NOMINAL
    y_prev = None
    y_reg = 0
    term = 0.0      # phase term of the last step in PHASE, codes
    flag = 0        # bound flag: -1, 0 or +1
    recover = False  # recovery flag, set by a coarse record in PHASE
    pending = None  # error of a record whose load is due
    restart = False
    due = 0         # records seen since a frequency update that made no aid or recovery step
    due_recovery = False  # that update met the recovery flag
    worst = 0.0
    checked = 0
    bad = 0
    coarse = 0

    def fail(text):
        nonlocal bad
        bad += 1
        if bad <= 5:
            rep.fail(text)

    def phase_law(base, e, from_term):
        p0 = lm.mul_fixed(params.phase_kp, e)
        integ = base - from_term
        if abs(p0) <= params.bound:
            return integ + pki * e + p0 / 65536.0, p0 / 65536.0, 0
        h = 1 if p0 > 0 else -1
        return integ + h * bound, h * bound, h

    for i, r in enumerate(rows):
        nxt = rows[i + 1] if i + 1 < len(rows) else None
        rails = word in (0, lm.DAC_MAX) or r.dac_word in (0, lm.DAC_MAX)
        if r.state not in (lm.STATE_STEP, lm.STATE_PHASE):
            flag, term, pending, restart = 0, 0.0, None, False
            recover, due_recovery = False, False

        # A new FREQ_ERROR in PHASE after a coarse record or at the bound needs
        # its load by the next record
        if (r.state == lm.STATE_PHASE and (flag or recover) and r.freq_error != y_reg
                and r.kind == "X"):
            due = max(due, 1)
            due_recovery = due_recovery or recover
        if r.kind == "X" and due:
            due += 1
            if due > 2:
                step = "recovery" if due_recovery else "aid"
                fail(f"{r.time_ns:.0f} ns: frequency error {y_reg} made no {step} step")
                due, due_recovery = 0, False
        if not flag and not recover and not due_recovery:
            due = 0

        # Frequency loop: one load per update
        if r.kind == "D" and r.state in (lm.STATE_FREQ, lm.STATE_STEP):
            if y_prev is not None or params.freq_kp[0] == 0:
                expect = fki * r.freq_error + fkp * (r.freq_error - (y_prev or 0))
                err = (r.dac_word - word) - expect
                # A reset between two rows is not logged: the first update of
                # an acquisition may start from the nominal word
                if y_prev is None and i > 0 and rows[i - 1].state != r.state:
                    from_reset = (r.dac_word - lm.DAC_NOMINAL) - expect
                    if abs(from_reset) < abs(err):
                        err = from_reset
                if not rails:
                    checked += 1
                    worst = max(worst, abs(err))
                    if abs(err) > TOLERANCE:
                        fail(f"{r.time_ns:.0f} ns: frequency update y {r.freq_error} moved "
                             f"the word by {r.dac_word - word}, PI law {expect:.1f}")
            y_prev = r.freq_error
        if r.state != lm.STATE_STEP and r.state != lm.STATE_FREQ:
            y_prev = None

        # Records in STEP and PHASE
        if r.kind == "X" and r.state in (lm.STATE_STEP, lm.STATE_PHASE):
            if r.state == lm.STATE_PHASE:
                coarse += r.coarse
                recover = bool(r.coarse)
            if pending is not None:
                fail(f"{r.time_ns:.0f} ns: valid record before seq {r.seq} did not load the word")
                pending = None
            large = abs(r.offset) > params.step_thresh
            loads = nxt is not None and nxt.kind == "D" and nxt.state == lm.STATE_PHASE
            if not r.coarse and r.state == lm.STATE_STEP:
                # FREQ_ERROR reaches STATUS up to 80 cycles after its update
                soon = nxt is not None and nxt.time_ns - r.time_ns < 80 * lm.PERIOD_S * 1e9
                allowed = [abs(v) < params.entry_thresh for v in
                           (r.freq_error, nxt.freq_error if soon else r.freq_error)]
                if loads and not any(allowed):
                    fail(f"{r.time_ns:.0f} ns: record seq {r.seq} entered PHASE at frequency "
                         f"error {r.freq_error}, not below ENTRY_THRESH")
                if loads and large:
                    fail(f"{r.time_ns:.0f} ns: record seq {r.seq} with offset {r.offset} above "
                         "STEP_THRESH entered PHASE")
                if loads:
                    flag, term, restart, recover = 0, 0.0, False, False
                    pending = clamp31(-r.offset)
                elif large and any(allowed):
                    restart = True
                elif all(allowed) and not restart and nxt is not None:
                    # A record while a step is pending is ignored, so only one
                    # that follows no step must enter
                    fail(f"{r.time_ns:.0f} ns: record seq {r.seq} with offset {r.offset} at "
                         f"frequency error {r.freq_error} did not enter PHASE")
            elif not r.coarse:
                if large:
                    # A step may follow, and then the loop restarts from the word
                    restart = True
                else:
                    pending = clamp31(-r.offset)

        # Loads in PHASE: the pending record's step, a recovery or aid step, or HOLDOVER
        if r.kind == "D" and r.state == lm.STATE_PHASE:
            base = word
            options = []
            if pending is not None:
                starts = (term, 0.0) if restart else (term,)
                options += [("phase", phase_law(base, pending, t)) for t in starts]
            if recover or due_recovery:
                options.append(("recovery", (base - term + fki * r.freq_error, 0.0, 0)))
            elif flag:
                e = clamp31(r.freq_error + flag * params.bound_freq)
                options.append(("aid", (base - term + fki * e + flag * bound, term, flag)))
            options.append(("holdover", (base - term, term, flag)))
            name, (expect, new_term, new_flag) = min(
                options, key=lambda o: abs(r.dac_word - o[1][0]))
            err = r.dac_word - expect
            if name == "holdover" and abs(err) <= TOLERANCE and pending is None:
                pass
            elif not rails and r.dac_word not in (0, lm.DAC_MAX):
                checked += 1
                worst = max(worst, abs(err))
                if abs(err) > TOLERANCE or name == "holdover":
                    what = (f"record error {pending}" if pending is not None else
                            f"recovery at y {r.freq_error}" if recover or due_recovery else
                            f"aid at y {r.freq_error}, bound flag {flag}" if flag else
                            "no record and the bound flag clear")
                    fail(f"{r.time_ns:.0f} ns: load in PHASE to word {r.dac_word} from {base}, "
                         f"{what}: nearest law {name} gives {expect:.1f}")
            if name == "phase" or pending is not None and name == "holdover":
                pending, restart = None, False
            if name in ("aid", "recovery"):
                due, due_recovery = 0, False
            term, flag = new_term, new_flag
        y_reg = r.freq_error
        word = r.dac_word
    rep.info(f"per-update loop law: {checked} updates, worst word error {worst:.2f} codes "
             f"(quantization bound {TOLERANCE:.0f})")
    if coarse:
        rep.info(f"{coarse} coarse records in PHASE, each followed by recovery steps")
    if bad == 0 and checked > 0:
        rep.ok("every update follows the loop law within the quantization bound")
    elif checked == 0:
        rep.info("no update to check")


# =============================================================================
# Frequency acquisition: updates to FREQ_LOCK
# =============================================================================

def freq_segments(rows):
    segs = []
    cur = []
    for r in rows:
        if r.kind == "D" and r.state == lm.STATE_FREQ:
            cur.append(r)
        elif cur and r.state != lm.STATE_FREQ:
            segs.append((cur, r.state == lm.STATE_STEP and r.freq_lock == 1))
            cur = []
    if cur:
        segs.append((cur, False))
    return segs


def freq_noise(rows, params):
    step_y = [r.freq_error for r in rows if r.kind == "D" and r.state == lm.STATE_STEP]
    return params.freq_noise or (float(np.std(step_y)) if len(step_y) >= 8 else 4.0e5)


def check_freq(rows, params, rep, rng):
    noise = freq_noise(rows, params)
    rep.info(f"frequency noise per update {noise * lm.FREQ_UNIT * 1e6:.3f} ppm")
    word = lm.DAC_NOMINAL
    index = {id(r): i for i, r in enumerate(rows)}
    for seg, locked in freq_segments(rows):
        first = seg[0]
        i = index[id(first)]
        w0 = rows[i - 1].dac_word if i > 0 else word
        y0 = first.freq_error
        if any(r.dac_word in (0, lm.DAC_MAX) for r in seg):
            rep.info(f"{first.time_ns:.0f} ns: acquisition at a rail, not compared with the model")
            continue
        if abs(y0) < params.freq_thresh:
            continue
        if not locked:
            rep.info(f"{first.time_ns:.0f} ns: acquisition of {len(seg)} updates ended without "
                     "FREQ_LOCK")
            continue
        steps = max(4 * len(seg), 60)
        worst = 0
        for lag in (0.0, 0.2):
            seen = lm.simulate_freq(params, y0, w0, steps, noise, rng, lag)
            done = lm.updates_to_lock(seen, params.freq_thresh, params.freq_lock_run)
            worst = max(worst, float(np.quantile(done, 0.999)))
        bound = int(np.ceil(1.25 * worst)) + 2
        text = (f"{first.time_ns:.0f} ns: FREQ_LOCK after {len(seg)} updates from "
                f"{y0 * lm.FREQ_UNIT * 1e6:.2f} ppm, model bound {bound}")
        if len(seg) > bound:
            rep.fail(text)
        else:
            rep.ok(text)


# =============================================================================
# Phase loop: step response envelope and steady state
# =============================================================================

def phase_stretches(rows, step_thresh):
    """Records from a PHASE entry to the last record before PHASE is left."""
    out = []
    cur = []
    for r in rows:
        if r.kind != "X":
            if cur and r.state not in (lm.STATE_PHASE, lm.STATE_STEP):
                out.append(cur)
                cur = []
            continue
        if r.state == lm.STATE_STEP:
            if cur:
                out.append(cur)
            cur = [r]
        elif r.state == lm.STATE_PHASE:
            # A large offset in PHASE is a disturbance the model does not know
            # (master step): the stretch ends before it
            if not r.coarse and abs(r.offset) > step_thresh:
                if cur:
                    out.append(cur)
                cur = []
                continue
            cur.append(r)
        elif cur:
            out.append(cur)
            cur = []
    if cur:
        out.append(cur)
    return [s for s in out if sum(1 for r in s if r.state == lm.STATE_PHASE) >= 10]


def check_phase(rows, params, rep, rng, targets):
    stretches = phase_stretches(rows, params.step_thresh)
    if not stretches:
        rep.info("no PHASE stretch of 10 records or more")
        return
    for recs in stretches:
        # Entry: the record that left STEP, or the first one after a step
        if recs[0].state == lm.STATE_STEP and abs(recs[0].offset) > params.step_thresh:
            recs = recs[1:]
        if len(recs) < 10:
            continue
        seq0 = recs[0].seq
        steps = (recs[-1].seq - seq0) % 65536 + 1
        valid = np.zeros(steps, dtype=bool)
        coarse_at = np.zeros(steps, dtype=bool)
        logged = np.zeros(steps)
        words = np.full(steps, np.nan)
        for r in recs:
            n = (r.seq - seq0) % 65536
            words[n] = r.dac_word
            if not r.coarse:
                valid[n] = True
                logged[n] = r.offset
            else:
                coarse_at[n] = True
        w0 = recs[0].dac_word
        x0 = recs[0].offset
        g = params.code_offset

        # Plant: the offset moves by g x (word - w_eq) per interval, with the
        # word of the record `delay` intervals back (identified from the log)
        after = np.full(steps, np.nan)
        for r in recs[1:]:
            after[(r.seq - seq0) % 65536 - 1] = r.dac_word
        for n in range(steps):
            if np.isnan(after[n]):
                after[n] = after[n - 1] if n else w0
        pairs = [n for n in range(steps - 1) if valid[n] and valid[n + 1]]
        if len(pairs) < 5:
            rep.info(f"seq {seq0}: too few consecutive records for the plant")
            continue
        dx = np.array([logged[n + 1] - logged[n] for n in pairs])

        # Words loaded before the entry, from every row of the log
        t0 = recs[0].time_ns
        interval_ns = params.interval_s * 1e9
        history = []
        for k in range(-10, 0):
            t = t0 + k * interval_ns
            before = [r.dac_word for r in rows if r.time_ns <= t]
            history.append(before[-1] if before else lm.DAC_NOMINAL)
        history[-1] = w0

        def word_of(k):
            return after[k] if k >= 0 else history[len(history) + k]

        best = None
        for d in range(0, 9):
            for f in (0.0, 0.25, 0.5, 0.75):
                wa = np.array([f * word_of(n - d - 1) + (1 - f) * word_of(n - d) for n in pairs])
                w_eq_d = float(np.median(wa - dx / g))
                cost = float(np.sum((dx - g * (wa - w_eq_d)) ** 2))
                if best is None or cost < best[0]:
                    best = (cost, d, f, wa, w_eq_d)
        _, delay, frac, wa, w_eq = best
        fit = np.polyfit(wa, dx, 1) if np.ptp(wa) * g > 50.0 * lm.LSB_PER_PS else None
        # Whatever the plant law leaves unexplained (measurement noise of both
        # ends, VCXO noise, word history before the entry) is plant noise
        resid = dx - g * (wa - w_eq)
        plant_sigma = float(np.std(resid))
        noise = params.meas_noise_ps * lm.LSB_PER_PS
        if noise == 0.0:
            noise = max(plant_sigma / np.sqrt(2.0), 1.0 * lm.LSB_PER_PS)
        rep.info(f"seq {seq0}: PHASE stretch of {steps} intervals from offset {x0} "
                 f"({x0 / lm.LSB_PER_PS:.1f} ps), word {w0}, plant word {w_eq:.0f}, delay {delay + frac:.2f}, "
                 f"measurement noise {noise / lm.LSB_PER_PS:.2f} ps, plant noise "
                 f"{plant_sigma / lm.LSB_PER_PS:.2f} ps per interval")
        if fit is not None:
            ratio = fit[0] / g
            text = f"seq {seq0}: plant gain {ratio:.2f} x the VCXO model"
            if 0.5 <= ratio <= 2.0:
                rep.ok(text)
            else:
                rep.fail(text + " (outside 0.5 .. 2)")

        # Envelope of the float model, widened by the quantization of the integer law
        shape = (params.runs, steps)
        draws = rng.normal(0.0, noise, size=shape)
        walk = rng.normal(0.0, plant_sigma, size=shape)
        _, meas, _ = lm.simulate_phase(params, x0, w0, w_eq, steps, noise, rng, noise=draws,
                                       delay=delay, frac=frac, history=history, process=walk,
                                       valid=valid, coarse=coarse_at)
        small = lm.LoopParams(**{**params.__dict__, "runs": min(40, params.runs)})
        t_float, _, _ = lm.simulate_phase(small, x0, w0, w_eq, steps, noise, rng,
                                          noise=draws[:small.runs], delay=delay, frac=frac,
                                          history=history, process=walk[:small.runs],
                                          valid=valid, coarse=coarse_at)
        t_fixed, _, _ = lm.simulate_phase(small, x0, w0, w_eq, steps, noise, rng, fixed=True,
                                          noise=draws[:small.runs], delay=delay, frac=frac,
                                          history=history, process=walk[:small.runs],
                                          valid=valid, coarse=coarse_at)
        quant = float(np.max(np.abs(t_fixed - t_float)))
        lo = np.quantile(meas, 0.0005, axis=0)
        hi = np.quantile(meas, 0.9995, axis=0)
        mid = 0.5 * (lo + hi)
        # Widened for the word history before the entry, known only roughly
        half = 0.5 * (hi - lo) * 1.5 + quant + 3.0 * noise + 0.05 * abs(x0)
        outside = [n for n in range(steps) if valid[n] and abs(logged[n] - mid[n]) > half[n]]
        rep.info(f"seq {seq0}: quantization error of the integer law at most "
                 f"{quant / lm.LSB_PER_PS:.3f} ps")
        if outside:
            n = outside[0]
            rep.fail(f"seq {seq0}: {len(outside)} offsets outside the model envelope, first at "
                     f"interval {n}: {logged[n]:.0f} against {mid[n] - half[n]:.0f} .. "
                     f"{mid[n] + half[n]:.0f}")
        else:
            rep.ok(f"seq {seq0}: all {int(valid.sum())} offsets inside the model envelope")

        # Steady state once the model's spread stays within 1.5 times its final level
        spread = np.quantile(np.abs(meas), 0.999, axis=0)
        final = float(np.median(spread[(3 * steps) // 4:])) if steps >= 40 else 0.0
        below = spread < max(1.5 * final, 6.0 * noise) + quant
        stays = np.flip(np.cumprod(np.flip(below)))
        settle = int(np.argmax(stays)) if stays.any() else steps
        tail = [n for n in range(settle, steps) if valid[n]]
        if settle == 0 or len(tail) < 20:
            rep.info(f"seq {seq0}: fewer than 20 records after the settling time ({settle})")
            continue
        rms_log = float(np.sqrt(np.mean(logged[tail] ** 2)))
        rms_model = float(np.quantile(np.sqrt(np.mean(meas[:, tail] ** 2, axis=1)), 0.999))
        bound = 1.25 * rms_model + quant
        text = (f"seq {seq0}: steady offset RMS {rms_log / lm.LSB_PER_PS:.2f} ps over "
                f"{len(tail)} records, model bound {bound / lm.LSB_PER_PS:.2f} ps")
        if rms_log > bound:
            rep.fail(text)
        else:
            rep.ok(text)
        true_ps = np.array([r.true_offset_ps for r in recs
                            if not r.coarse and (r.seq - seq0) % 65536 >= settle])
        rep.info(f"seq {seq0}: true offset after settling: mean {true_ps.mean():.2f} ps, "
                 f"RMS {np.sqrt(np.mean(true_ps ** 2)):.2f} ps ({len(true_ps)} records)")
        if targets and len(true_ps) >= 100:
            if abs(true_ps.mean()) > 50.0 or np.sqrt(np.mean((true_ps - true_ps.mean()) ** 2)) > 15.0:
                rep.fail(f"seq {seq0}: steady-state target (mean 50 ps, RMS 15 ps) missed")


def check_range(rows, rep):
    bad = [r for r in rows if not 0 <= r.dac_word <= lm.DAC_MAX]
    if bad:
        rep.fail(f"{len(bad)} rows with the DAC word out of range")


def check_log(path, params, targets=False):
    rep = lm.Report()
    rng = np.random.default_rng(params.seed)
    rows = lm.read_log(path)
    params = lm.LoopParams(**{**params.__dict__, "freq_noise": freq_noise(rows, params)})
    rep.info(f"{path}: {len(rows)} rows")
    if not rows:
        rep.fail("empty log")
        return rep
    check_range(rows, rep)
    check_updates(rows, params, rep)
    check_freq(rows, params, rep, rng)
    check_phase(rows, params, rep, rng, targets)
    return rep


# =============================================================================
# Self-test on synthetic logs
# =============================================================================

def synthetic_log(path, params, seed, fault=None):
    """A lock from -20 ppm written by the exact integer servo on the VCXO model.

    The phase loop starts by a direct entry at 1.2 ns, so it runs at the
    bound with aid steps on every second interval before its linear part.
    Two records in PHASE are coarse, one at the bound and one after it, and
    each is followed by a recovery step.
    """
    rng = np.random.default_rng(seed)
    rows = []
    e_local = -20.0e-6 + 3.0e-6 * rng.standard_normal()
    k = params.ppm_per_code * 1e-6
    integ = lm.DAC_NOMINAL << 16
    word = integ
    t = 0.0
    x = 0.0
    interval = params.interval_s
    window = interval * 2
    freq_ki = params.freq_ki
    phase_kp = params.phase_kp
    if fault == "freq_gain":
        freq_ki = (freq_ki[0], freq_ki[1] - 1)
    if fault == "phase_gain":
        phase_kp = (phase_kp[0] // 4, phase_kp[1])
    bound = 1 << 40 if fault == "no_bound" else params.bound

    def freq_now():
        return e_local + k * ((word >> 16) - lm.DAC_NOMINAL)

    def measure():
        return int(-freq_now() / lm.FREQ_UNIT + rng.normal(0.0, 1.0e5))

    def row(kind, y, state, offset=0, coarse=0, seq=0, lock=(1, 0)):
        rows.append(lm.Row(kind, t * 1e9, seq, int(offset), x / lm.LSB_PER_PS, y, word >> 16,
                           state, lock[0], lock[1], coarse))

    # Frequency loop, then STEP until the error allows an entry
    ok = 0
    y = 0
    state = lm.STATE_FREQ
    for _ in range(80):
        t += window
        x += freq_now() * window * lm.LSB_PER_S
        y = measure()
        integ, word = lm.pi_fixed(integ, params.freq_kp, freq_ki, y)
        row("D", y, state, lock=(int(state == lm.STATE_STEP), 0))
        if state == lm.STATE_FREQ:
            ok = ok + 1 if abs(y) < params.freq_thresh else 0
            if ok >= params.freq_lock_run:
                state = lm.STATE_STEP
        elif abs(y) < params.entry_thresh:
            break
    if fault == "entry":
        y = params.entry_thresh

    # Direct entry below STEP_THRESH, then records and frequency updates
    seq = 100
    x = 1.2e3 * lm.LSB_PER_PS
    noise = 2.0 * lm.LSB_PER_PS
    flag = 0
    recover = False
    for n in range(400):
        t += interval
        x += freq_now() * interval * lm.LSB_PER_S
        coarse = 1 if n in (41, 201) else 0
        meas = int(round(x + rng.normal(0.0, noise))) + (40000 if coarse else 0)
        state = lm.STATE_STEP if n == 0 else lm.STATE_PHASE
        row("X", y, state, meas, coarse, seq)
        seq += 1
        if n == 0:
            integ = word
        used = not coarse or fault == "coarse_used"
        recover = not used
        if used and fault != "stuck":
            integ, word, flag = lm.phase_fixed(integ, phase_kp, params.phase_ki,
                                               clamp31(-meas), bound)
            row("D", y, lm.STATE_PHASE)
        if n % 2:
            y = measure()
            if recover and fault != "no_recovery":
                integ, word = lm.pi_fixed(integ, params.freq_kp, freq_ki, y)
                flag = 0
                row("D", y, lm.STATE_PHASE)
            elif flag and fault != "no_aid":
                integ, word = lm.aid_fixed(integ, params.freq_ki, y, flag, bound,
                                           params.bound_freq)
                row("D", y, lm.STATE_PHASE)
    lm.write_log(path, rows)


FAULTS = ("freq_gain", "phase_gain", "stuck", "no_bound", "no_aid", "no_recovery", "coarse_used",
          "entry")


def self_test(params):
    failures = 0
    with tempfile.TemporaryDirectory() as tmp:
        for case in (None, *FAULTS):
            path = os.path.join(tmp, f"synthetic_{case or 'good'}.csv")
            synthetic_log(path, params, 7, case)
            rep = check_log(path, params)
            passed = not rep.failures
            expect = case is None
            verdict = "as expected" if passed == expect else "WRONG"
            print(f"self-test {case or 'good'}: {'pass' if passed else 'fail'} ({verdict})")
            for line in rep.failures[:2]:
                print(f"    {line}")
            if passed != expect:
                failures += 1
                print("\n".join(rep.lines))
    return failures


def logged_interval(path):
    """Sync interval exponent from the log's closing comment, if it has one."""
    found = None
    with open(path) as f:
        for line in f:
            if line.startswith("# sync_log2"):
                found = int(line.split()[2])
    return found


def main():
    ap = argparse.ArgumentParser(description="Check a logged servo run against the loop model")
    ap.add_argument("logs", nargs="*", help="exchange logs (CSV)")
    ap.add_argument("--self-test", action="store_true", help="run on generated logs")
    ap.add_argument("--sync-log2", type=int, dest="sync_log2_given",
                    help="sync interval exponent (default: from the log, else 14)")
    ap.add_argument("--freq-ki", type=parse_gain)
    ap.add_argument("--freq-kp", type=parse_gain)
    ap.add_argument("--phase-kp", type=parse_gain)
    ap.add_argument("--phase-ki", type=parse_gain)
    ap.add_argument("--step-thresh", type=int)
    ap.add_argument("--meas-noise-ps", type=float, default=0.0)
    ap.add_argument("--targets", action="store_true",
                    help="also check the steady-state targets on the true offset")
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()

    params = lm.default_params(args.sync_log2_given or 14)
    for name in ("freq_ki", "freq_kp", "phase_kp", "phase_ki", "step_thresh"):
        if getattr(args, name) is not None:
            setattr(params, name, getattr(args, name))
    params.meas_noise_ps = args.meas_noise_ps
    params.seed = args.seed

    failed = 0
    if args.self_test:
        failed += self_test(params)
    for path in args.logs:
        if not os.path.isfile(path):
            print(f"FAIL loop {os.path.basename(path)}: no such log ({path})")
            failed += 1
            continue
        log_params = params
        sync_log2 = logged_interval(path)
        if sync_log2 is not None and args.sync_log2_given is None:
            log_params = lm.default_params(sync_log2)
            for name in ("freq_ki", "freq_kp", "phase_kp", "phase_ki", "step_thresh"):
                if getattr(args, name) is not None:
                    setattr(log_params, name, getattr(args, name))
            log_params.meas_noise_ps = args.meas_noise_ps
            log_params.seed = args.seed
            print(f"{os.path.basename(path)}: sync interval 2^{sync_log2} from the log")
        rep = check_log(path, log_params, args.targets)
        print("\n".join(rep.lines))
        print(f"{'PASS' if not rep.failures else 'FAIL'} loop {os.path.basename(path)}")
        failed += 1 if rep.failures else 0
    if not args.logs and not args.self_test:
        ap.error("give logs or --self-test")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
