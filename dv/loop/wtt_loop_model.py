# =============================================================================
# wtt_loop_model.py : floating-point servo loop model on the VCXO
# =============================================================================

import csv
from dataclasses import dataclass, field

import numpy as np
from scipy import stats

# Units: offset in 2^-16 ns (LSB), frequency error in 2^-40, DAC word in codes
LSB_PER_PS = 65.536
FREQ_UNIT = 2.0 ** -40
DAC_MAX = (1 << 20) - 1
DAC_NOMINAL = 1 << 19
PERIOD_S = 1.875e-9
LSB_PER_S = 65536.0e9

STATE_FREQ = 1
STATE_STEP = 2
STATE_PHASE = 3
STATE_HOLDOVER = 4


def gain_value(mant, shift):
    """Gain in DAC codes per error unit (mant / 2^shift / 2^16)."""
    return mant / float(1 << shift) / 65536.0


# The phase-loop shifts of the reset values hold at S = 17 and move with S
RESET_SYNC_LOG2 = 17
RESET_PHASE_KP = (47787, 3)
RESET_PHASE_KI = (54613, 7)


def interval_gain(gain, sync_log2):
    return (gain[0], gain[1] + sync_log2 - RESET_SYNC_LOG2)


@dataclass
class LoopParams:
    sync_log2: int = 14
    log2n: int = 14
    avg_log2: int = -1           # -1: the reset value 15 - log2n
    freq_kp: tuple = (0, 0)
    freq_ki: tuple = (28000, 7)
    phase_kp: tuple = None       # None: the reset value for sync_log2
    phase_ki: tuple = None
    freq_thresh: int = 0x0010_0000
    freq_unlock: int = 0x0080_0000
    phase_thresh: int = 0x0000_0800
    phase_unlock: int = 0x0000_4000
    step_thresh: int = 0x0003_0000
    phase_bound: int = 0x1000
    bound_freq: int = 0x0006_8DB9
    entry_thresh: int = 0x0004_0000
    freq_lock_run: int = 3
    phase_lock_run: int = 16
    unlock_run: int = 4
    step_run: int = 4
    missed_run: int = 8
    phase_tol: int = 255
    ppm_per_code: float = 50.0 / (1 << 19)
    meas_noise_ps: float = 0.0   # 0: estimated from the log
    freq_noise: float = 0.0      # 2^-40 units, 0: estimated from the log
    runs: int = 400
    seed: int = 1

    def __post_init__(self):
        if self.phase_kp is None:
            self.phase_kp = interval_gain(RESET_PHASE_KP, self.sync_log2)
        if self.phase_ki is None:
            self.phase_ki = interval_gain(RESET_PHASE_KI, self.sync_log2)

    @property
    def n(self):
        return 1 << self.log2n

    @property
    def k(self):
        return self.avg_log2 if self.avg_log2 >= 0 else min(max(15 - self.log2n, 0), 7)

    @property
    def interval_s(self):
        return (1 << self.sync_log2) * PERIOD_S

    @property
    def update_cycles(self):
        """Frequency updates come once per window of 2^k beats."""
        return float((1 << self.k) * (self.n + 1))

    @property
    def bound(self):
        """Phase-term bound B on the 36-bit word."""
        return self.phase_bound << 16

    @property
    def fine_limit(self):
        """Clock difference (2^-40) beyond which the DDMTD's records turn coarse."""
        return self.phase_tol * (1 << 26) / self.n

    @property
    def code_freq(self):
        """Frequency change per DAC code, 2^-40 units."""
        return self.ppm_per_code * 1e-6 / FREQ_UNIT

    @property
    def code_offset(self):
        """Offset change per DAC code per sync interval, LSB."""
        return self.ppm_per_code * 1e-6 * self.interval_s * LSB_PER_S


def default_params(sync_log2):
    return LoopParams(sync_log2=sync_log2)


# =============================================================================
# Log
# =============================================================================

@dataclass
class Row:
    kind: str
    time_ns: float
    seq: int
    offset: int
    true_offset_ps: float
    freq_error: int
    dac_word: int
    state: int
    freq_lock: int
    phase_lock: int
    coarse: int


COLUMNS = ["kind", "time_ns", "seq", "offset", "true_offset_ps", "freq_error", "dac_word",
           "state", "freq_lock", "phase_lock", "coarse"]


def read_log(path):
    rows = []
    with open(path, newline="") as f:
        reader = csv.DictReader(line for line in f if not line.startswith("#"))
        missing = [c for c in COLUMNS if c not in (reader.fieldnames or [])]
        if missing:
            raise ValueError(f"{path}: missing columns {missing}")
        for r in reader:
            # A run stopped mid-line leaves a short last row
            if r["kind"] not in ("X", "D") or any(r[c] in (None, "") for c in COLUMNS):
                continue
            rows.append(Row(r["kind"], float(r["time_ns"]), int(r["seq"]), int(r["offset"]),
                            float(r["true_offset_ps"]), int(r["freq_error"]),
                            int(r["dac_word"]), int(r["state"]), int(r["freq_lock"]),
                            int(r["phase_lock"]), int(r["coarse"])))
    return rows


def write_log(path, rows):
    with open(path, "w", newline="") as f:
        w = csv.writer(f)
        w.writerow(COLUMNS)
        for r in rows:
            w.writerow([r.kind, f"{r.time_ns:.3f}", r.seq, r.offset, f"{r.true_offset_ps:.2f}",
                        r.freq_error, r.dac_word, r.state, r.freq_lock, r.phase_lock, r.coarse])


# =============================================================================
# Exact integer update of the servo, for quantization bounds and self-test
# =============================================================================

MAX_I = (1 << 36) - 1


def clamp31(v):
    return max(-(1 << 31), min((1 << 31) - 1, v))


def mul_fixed(gain, e):
    mant, shift = gain
    p = min((mant * abs(e)) >> shift, 1 << 36)
    return -p if e < 0 else p


def step_fixed(integ, d, p):
    """Loop step with anti-windup from dI and P; returns (integrator, word)."""
    s = integ + d + p
    if d > 0 and s > MAX_I:
        integ = max(integ, min(max(MAX_I - p, 0), MAX_I))
    elif d < 0 and s < 0:
        integ = min(integ, min(max(-p, 0), MAX_I))
    else:
        integ = min(max(integ + d, 0), MAX_I)
    return integ, min(max(integ + p, 0), MAX_I)


def pi_fixed(integ, kp, ki, e):
    return step_fixed(integ, mul_fixed(ki, e), mul_fixed(kp, e))


def phase_fixed(integ, kp, ki, e, bound):
    """Phase step with the bounded term; returns (integrator, word, flag of -1, 0 or 1)."""
    p0 = mul_fixed(kp, e)
    if abs(p0) <= bound:
        return (*pi_fixed(integ, kp, ki, e), 0)
    h = 1 if p0 > 0 else -1
    return (*step_fixed(integ, 0, h * bound), h)


def aid_fixed(integ, ki, y, h, bound, bound_freq):
    """Aid step on a frequency update while the flag h is set."""
    return step_fixed(integ, mul_fixed(ki, clamp31(y + h * bound_freq)), h * bound)


# =============================================================================
# Closed-loop simulations, vectorized over runs
# =============================================================================

def simulate_phase(params, x0, w0, w_eq, steps, noise_lsb, rng, fixed=False, noise=None,
                   delay=0, frac=0.0, history=None, process=None, valid=None, coarse=None):
    """Offsets after a PHASE entry at offset x0 and word w0.

    Returns (true offsets, measured offsets, words), each runs x steps.
    The plant moves the offset by code_offset x (word - w_eq) per interval,
    with the word set delay intervals earlier (the record arrives a round
    trip after its SYNC). A fraction frac of each interval still runs on the
    word before that; history[k] is the word after record k - len(history).
    process holds per-interval offset noise of the plant (runs x steps).
    Intervals without a valid record (coarse or missing) make no phase step.
    While the phase term is held at the bound, the frequency updates of each
    interval make aid steps, with params.freq_noise on the measured error.
    After an interval whose record was coarse (coarse[n]) they make recovery
    steps instead, until the next valid record.
    """
    if history is None:
        history = [w0] * (delay + 1)

    def word_at(words, k):
        if k >= 0:
            return words[:, k]
        return np.full(runs, float(history[len(history) + k]))

    runs = params.runs
    g = params.code_offset
    kc = params.code_freq
    kp = gain_value(*params.phase_kp)
    ki = gain_value(*params.phase_ki)
    fki = gain_value(*params.freq_ki)
    fkp = gain_value(*params.freq_kp)
    bound = float(params.phase_bound)
    per_interval = float(1 << params.sync_log2) / params.update_cycles
    if noise is None:
        noise = rng.normal(0.0, noise_lsb, size=(runs, steps))
    x = np.full(runs, float(x0))
    true = np.zeros((runs, steps))
    meas = np.zeros((runs, steps))
    words = np.zeros((runs, steps))
    flag = np.zeros(runs)
    if fixed:
        integ = [int(w0) << 16] * runs
        flags = [0] * runs
        w_fixed = [int(w0) << 16] * runs
    else:
        integ = np.full(runs, float(w0))
    w = np.full(runs, float(w0))
    recovering = False
    # Aid noise from its own generator, so the fixed and float runs see the same
    aid_rng = np.random.default_rng(params.seed + 1)
    for n in range(steps):
        if valid is not None and valid[n]:
            recovering = False
        if coarse is not None and coarse[n]:
            recovering = True
        m = x + noise[:, n]
        true[:, n] = x
        meas[:, n] = m
        held = np.abs(m) > params.step_thresh
        if valid is not None and not valid[n]:
            held = np.ones(runs, dtype=bool)
        if fixed:
            for r in range(runs):
                if held[r]:
                    continue
                e = clamp31(-int(round(m[r])))
                integ[r], w_fixed[r], flags[r] = phase_fixed(integ[r], params.phase_kp,
                                                             params.phase_ki, e, params.bound)
        else:
            e = -m
            p0 = kp * e
            at = np.abs(p0) > bound
            new_integ = np.where(at, integ, np.clip(integ + ki * e, 0.0, DAC_MAX))
            new_w = np.clip(new_integ + np.clip(p0, -bound, bound), 0.0, DAC_MAX)
            w = np.where(held, w, new_w)
            integ = np.where(held, integ, new_integ)
            flag = np.where(held, flag, np.where(at, np.sign(p0), 0.0))
        aids = int(np.floor((n + 1) * per_interval + 0.5) - np.floor(n * per_interval + 0.5))
        for _ in range(aids):
            y_noise = aid_rng.normal(0.0, params.freq_noise, size=runs) if params.freq_noise else 0.0
            if fixed:
                for r in range(runs):
                    if not (flags[r] or recovering):
                        continue
                    y = int(-kc * ((w_fixed[r] >> 16) - w_eq) + (y_noise[r] if params.freq_noise
                                                                   else 0.0))
                    if recovering:
                        integ[r], w_fixed[r] = pi_fixed(integ[r], (0, 0), params.freq_ki, y)
                        flags[r] = 0
                    else:
                        integ[r], w_fixed[r] = aid_fixed(integ[r], params.freq_ki, y, flags[r],
                                                         params.bound, params.bound_freq)
            elif recovering:
                y = -kc * (w - w_eq) + y_noise
                integ = np.clip(integ + fki * y, 0.0, DAC_MAX)
                w = integ
                flag = np.zeros(runs)
            else:
                y = -kc * (w - w_eq) + y_noise
                on = flag != 0
                integ = np.where(on, np.clip(integ + fki * (y + flag * params.bound_freq), 0.0,
                                             DAC_MAX), integ)
                w = np.where(on, np.clip(integ + flag * bound, 0.0, DAC_MAX), w)
        if fixed:
            w = np.array([v >> 16 for v in w_fixed], dtype=float)
        words[:, n] = w
        w_eff = frac * word_at(words, n - delay - 1) + (1.0 - frac) * word_at(words, n - delay)
        x = x + g * (w_eff - w_eq)
        if process is not None:
            x = x + process[:, n]
    return true, meas, words


def simulate_freq(params, y0, w0, steps, noise, rng, lag_fraction):
    """Frequency errors seen by successive updates of the frequency loop."""
    runs = params.runs
    kc = params.code_freq
    ki = gain_value(*params.freq_ki)
    kp = gain_value(*params.freq_kp)
    w = np.full(runs, float(w0))
    w_prev = w.copy()
    integ = w.copy()
    seen = np.zeros((runs, steps))
    for k in range(steps):
        w_eff = (1.0 - lag_fraction) * w + lag_fraction * w_prev
        y = y0 - kc * (w_eff - w0) + rng.normal(0.0, noise, size=runs)
        seen[:, k] = y
        integ = np.clip(integ + ki * y, 0.0, DAC_MAX)
        w_prev = w
        w = np.clip(integ + kp * y, 0.0, DAC_MAX)
    return seen


def updates_to_lock(seen, thresh, run):
    """Per run, the update index at which run consecutive |y| < thresh end."""
    ok = np.abs(seen) < thresh
    count = np.zeros(seen.shape[0], dtype=int)
    done = np.full(seen.shape[0], seen.shape[1] + 1)
    for k in range(seen.shape[1]):
        count = np.where(ok[:, k], count + 1, 0)
        hit = (count >= run) & (done > seen.shape[1])
        done = np.where(hit, k + 1, done)
    return done


def rms_upper(sample_rms, n, confidence=0.999):
    """Upper confidence bound of an RMS from n roughly independent samples."""
    if n < 2:
        return float("inf")
    return sample_rms * np.sqrt((n - 1) / stats.chi2.ppf(1.0 - confidence, n - 1))


@dataclass
class Report:
    failures: list = field(default_factory=list)
    lines: list = field(default_factory=list)

    def fail(self, text):
        self.failures.append(text)
        self.lines.append("FAIL  " + text)

    def info(self, text):
        self.lines.append("      " + text)

    def ok(self, text):
        self.lines.append("ok    " + text)
