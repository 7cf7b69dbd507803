# =============================================================================
# wtt_loop_acq.py : servo acquisition from link-up to PHASE_LOCK
# =============================================================================

from dataclasses import dataclass, field

import numpy as np

import wtt_loop_model as lm

# Units: time in clk cycles, offset in LSB (2^-16 ns), frequency in 2^-40,
# integrator and output word in 2^-16 of a DAC code
CYCLE_S = 1.875e-9
LSB_PER_CYCLE = 122880.0
MAX_I = (1 << 36) - 1
PRODUCT_LIMIT = 1 << 36
FREQ_LIMIT = (1 << 31) - 1
ONE_PPM = 1.0e-6 / lm.FREQ_UNIT

STATE_FREQ = 1
STATE_STEP = 2
STATE_PHASE = 3

# Ways a run ends
END_LOCKED = 0
END_TO_FREQ = 1
END_RESTEP = 2
END_TIMEOUT = 3
END_NO_FREQ_LOCK = 4
END_HOLDOVER = 5
END_NAMES = ("locked", "back to FREQ", "second step", "no PHASE_LOCK", "no FREQ_LOCK",
             "HOLDOVER")
END_SHORT = ("lock", "FREQ", "step2", "noPL", "noFL", "HOLD")


@dataclass
class AcqParams(lm.LoopParams):
    pull_limit_ppm: float = 50.0
    freq_noise_ppm: float = 0.36  # per frequency update
    offset_noise_ps: float = 6.0  # per record
    fiber_cycles: float = 26133.0  # 10 km one way
    record_latency: float = 700.0  # round trip to record, beyond the fibers
    load_latency: float = 26.0  # update to dac_load
    freq_lock_limit_ms: float = 3.0
    phase_limit: int = 330  # records after FREQ_LOCK before giving up
    restep_ends: bool = True  # a step in PHASE ends the run, or only counts
    recovery: bool = True  # recovery steps after a coarse record in PHASE

    @property
    def interval(self):
        return float(1 << self.sync_log2)

    @property
    def coarse_limit(self):
        """Clock difference (fraction) at which records turn coarse."""
        return self.fine_limit * lm.FREQ_UNIT

    @property
    def report_delay(self):
        """Last rx edge of a window to the update pulse: W + 7 helper edges, 142 clk."""
        return self.n / 8 + 7 + 142


@dataclass
class AcqResult:
    start_ppm: np.ndarray
    entry_offset: np.ndarray
    end: np.ndarray
    freq_lock_ms: np.ndarray
    records_to_lock: np.ndarray
    intervals_to_lock: np.ndarray
    steps: np.ndarray
    phase_steps: np.ndarray
    entered_by_step: np.ndarray
    worst_y_phase: np.ndarray
    worst_entry_offset: np.ndarray
    transfer_ppm: np.ndarray
    coarse_in_phase: np.ndarray
    recovery_steps: np.ndarray
    extra: dict = field(default_factory=dict)


def mul(mant, shift, e):
    """sign(e) x min(floor(mant x |e| / 2^shift), 2^36), exact on int64."""
    p = np.minimum((mant * np.abs(e)) >> shift, PRODUCT_LIMIT)
    return np.where(e < 0, -p, p)


def loop_step(integ, d, p):
    """Loop step with anti-windup on int64 arrays; returns (I', W')."""
    s = integ + d + p
    high = (d > 0) & (s > MAX_I)
    low = (d < 0) & (s < 0) & ~high
    i_high = np.maximum(integ, np.clip(MAX_I - p, 0, MAX_I))
    i_low = np.minimum(integ, np.clip(-p, 0, MAX_I))
    i_plain = np.clip(integ + d, 0, MAX_I)
    new = np.where(high, i_high, np.where(low, i_low, i_plain))
    return new, np.clip(new + p, 0, MAX_I)


def pi_step(integ, kp, ki, e):
    return loop_step(integ, mul(ki[0], ki[1], e), mul(kp[0], kp[1], e))


def phase_step(integ, kp, ki, e, bound):
    """Phase step with the term held at the bound; returns (I', W', flag)."""
    p0 = mul(kp[0], kp[1], e)
    at = np.abs(p0) > bound
    flag = np.where(at, np.sign(p0), 0)
    d = np.where(at, 0, mul(ki[0], ki[1], e))
    new, word = loop_step(integ, d, np.where(at, flag * bound, p0))
    return new, word, flag


def aid_step(integ, ki, y, flag, bound, bound_freq):
    e = np.clip(y + flag * bound_freq, -(1 << 31), FREQ_LIMIT)
    return loop_step(integ, mul(ki[0], ki[1], e), flag * bound)


class Plant:
    """Slave oscillator against the master, with a short history of its frequency."""

    DEPTH = 12

    def __init__(self, p, start_ppm, rng):
        runs = start_ppm.size
        self.p = p
        self.rng = rng
        self.start = start_ppm * 1.0e-6
        self.t = np.zeros(runs)
        self.x = np.zeros(runs)  # slave minus master, LSB
        self.hist_t = np.full((runs, self.DEPTH), -1.0e18)
        self.hist_e = np.zeros((runs, self.DEPTH))
        self.hist_x = np.zeros((runs, self.DEPTH))
        self.e = np.zeros(runs)
        self.set_word(np.full(runs, 1 << 19, dtype=np.int64), np.ones(runs, dtype=bool), 0.0)

    def frac(self, word, rows):
        pull = self.p.ppm_per_code * (word.astype(float) - float(1 << 19))
        pull = np.clip(pull, -self.p.pull_limit_ppm, self.p.pull_limit_ppm)
        return self.start[rows] + pull * 1.0e-6

    def advance(self, t_new, mask):
        dt = np.where(mask, t_new - self.t, 0.0)
        self.x = self.x + self.e * dt * LSB_PER_CYCLE
        self.t = np.where(mask, t_new, self.t)

    def set_word(self, word, mask, delay):
        """The DAC takes the word delay cycles after the plant's present time."""
        if not mask.any():
            return
        t_load = self.t + delay
        rows = np.nonzero(mask)[0]
        # x at the load instant, from the present value
        x_load = self.x[rows] + self.e[rows] * delay * LSB_PER_CYCLE
        self.hist_t[rows, :-1] = self.hist_t[rows, 1:]
        self.hist_e[rows, :-1] = self.hist_e[rows, 1:]
        self.hist_x[rows, :-1] = self.hist_x[rows, 1:]
        self.hist_t[rows, -1] = t_load[rows]
        self.hist_e[rows, -1] = self.frac(word[rows], rows)
        self.hist_x[rows, -1] = x_load
        self.pending = getattr(self, "pending", np.zeros(word.size, dtype=bool))
        self.pending[rows] = True

    def settle_loads(self, t_now):
        """Make loads that are due by t_now the running frequency."""
        if not hasattr(self, "pending"):
            return
        due = self.pending & (self.hist_t[:, -1] <= t_now)
        if due.any():
            self.advance(self.hist_t[:, -1], due)
            self.e = np.where(due, self.hist_e[:, -1], self.e)
            self.pending &= ~due

    def x_at(self, t):
        """Offset at a time at or before the present one (per run)."""
        # Load times are ascending per run, so the last one not after t applies
        j = (self.hist_t <= t[:, None]).sum(axis=1) - 1
        found = j >= 0
        j = np.maximum(j, 0)
        rows = np.arange(t.size)
        x = self.hist_x[rows, j] + self.hist_e[rows, j] * (t - self.hist_t[rows, j]) * LSB_PER_CYCLE
        return np.where(found, x, self.hist_x[:, 0])

    def x_now(self, t):
        """Offset at a time at or after the last load (before the next event)."""
        return self.x + self.e * (t - self.t) * LSB_PER_CYCLE


def gain_arrays(gain, runs):
    """A gain as (mantissa, shift) arrays, one element per run."""
    mant = np.broadcast_to(np.asarray(gain[0], dtype=np.int64), (runs,)).copy()
    shift = np.broadcast_to(np.asarray(gain[1], dtype=np.int64), (runs,)).copy()
    return mant, shift


def simulate(p, start_ppm, entry_offset, seed):
    """Runs from link-up, one per element of start_ppm and entry_offset.

    The two nodes start with unrelated times, so the first record that STEP
    acts on always steps. entry_offset forces the offset of the first fine
    record in PHASE after that step (NaN leaves it as the plant made it).
    """
    rng = np.random.default_rng(seed)
    start_ppm = np.asarray(start_ppm, dtype=float)
    entry_offset = np.asarray(entry_offset, dtype=float)
    runs = start_ppm.size
    f_kp, f_ki, p_kp, p_ki = (gain_arrays(getattr(p, name), runs)
                              for name in ("freq_kp", "freq_ki", "phase_kp", "phase_ki"))
    plant = Plant(p, start_ppm, rng)
    # Unrelated times of day, far above the step threshold
    plant.x[:] = rng.uniform(1.0e9, 1.0e12, size=runs) * rng.choice((-1.0, 1.0), size=runs)
    plant.hist_x[:] = plant.x[:, None]
    i64 = np.int64
    integ = np.full(runs, i64(1 << 19) << 16, dtype=i64)
    word = integ.copy()
    state = np.full(runs, STATE_FREQ)
    freq_ok = np.zeros(runs, dtype=i64)
    freq_bad = np.zeros(runs, dtype=i64)
    phase_ok = np.zeros(runs, dtype=i64)
    large_run = np.zeros(runs, dtype=i64)
    missed = np.zeros(runs, dtype=i64)
    end = np.full(runs, -1)
    freq_lock_t = np.full(runs, np.nan)
    lock_t = np.full(runs, np.nan)
    records_after = np.zeros(runs, dtype=i64)
    records_to_lock = np.full(runs, -1, dtype=i64)
    steps = np.zeros(runs, dtype=i64)
    phase_steps = np.zeros(runs, dtype=i64)
    stepped = np.zeros(runs, dtype=bool)
    worst_y = np.zeros(runs)
    entry_x = np.full(runs, np.nan)
    transfer = np.full(runs, np.nan)
    coarse_phase = np.zeros(runs, dtype=i64)
    recovery_steps = np.zeros(runs, dtype=i64)
    last_y = np.zeros(runs, dtype=i64)
    flag = np.zeros(runs, dtype=i64)
    recover = np.zeros(runs, dtype=bool)
    bound = i64(p.bound)

    beat0 = (p.n + 1.0)
    win = float(1 << p.k)

    def beat_of(e):
        return beat0 / np.maximum(1.0 - (p.n + 1.0) * e, 0.05)

    # DDMTD windows: the first update one to two windows after link-up
    t_freq = (1.0 + rng.random(runs)) * win * beat_of(plant.e + plant.start) + p.report_delay
    # SYNC arrivals at the slave, at a random phase of the interval
    t_sync = p.fiber_cycles + rng.random(runs) * p.interval
    rec_delay = p.fiber_cycles * 2.0 + p.record_latency
    q_depth = 8 + int(rec_delay // p.interval)
    q_t = np.full((runs, q_depth), np.inf)
    q_x = np.zeros((runs, q_depth))
    q_coarse = np.zeros((runs, q_depth), dtype=bool)
    q_epoch = np.zeros((runs, q_depth), dtype=i64)
    epoch = np.zeros(runs, dtype=i64)
    q_head = np.zeros(runs, dtype=i64)
    q_tail = np.zeros(runs, dtype=i64)
    rows = np.arange(runs)
    noise_y = p.freq_noise_ppm * ONE_PPM
    noise_x = p.offset_noise_ps * lm.LSB_PER_PS
    limit_t = p.freq_lock_limit_ms * 1.0e-3 / CYCLE_S
    lock_run = max(p.freq_lock_run, 1)
    unlock_run = max(p.unlock_run, 1)
    step_run = max(p.step_run, 1)
    phase_run = max(p.phase_lock_run, 1)

    active = np.ones(runs, dtype=bool)
    guard = 0
    while active.any():
        guard += 1
        if guard > 50_000_000:
            raise RuntimeError("acquisition model did not finish")
        t_rec = np.where(q_head < q_tail, q_t[rows, q_head % q_depth] + rec_delay, np.inf)
        t_next = np.minimum(np.minimum(t_freq, t_sync), t_rec)
        plant.settle_loads(t_next)
        plant.advance(t_next, active)

        # ---------------------------------------------------------------------
        # SYNC arrival: offset and fine-phase validity for its record
        # ---------------------------------------------------------------------
        m_sync = active & (t_sync <= t_freq) & (t_sync <= t_rec)
        if m_sync.any():
            r = rows[m_sync]
            beat = beat_of(plant.e)
            edge = t_next - p.report_delay
            span = win * beat
            y_win = (plant.x_at(edge) - plant.x_at(edge - span)) / (span * LSB_PER_CYCLE)
            y_beat = (plant.x - plant.x_at(t_next - beat)) / (beat * LSB_PER_CYCLE)
            coarse = np.maximum(np.abs(y_win), np.abs(y_beat)) >= p.coarse_limit
            slot = q_tail[r] % q_depth
            q_t[r, slot] = t_sync[r]
            q_x[r, slot] = plant.x[r] + rng.normal(0.0, noise_x, size=r.size)
            q_coarse[r, slot] = coarse[r]
            q_epoch[r, slot] = epoch[r]
            q_tail[r] += 1
            t_sync[r] += p.interval

        # ---------------------------------------------------------------------
        # Frequency update: window average of the frequency, then the loop
        # ---------------------------------------------------------------------
        m_freq = active & ~m_sync & (t_freq <= t_rec)
        if m_freq.any():
            edge = t_freq - p.report_delay
            period = win * beat_of(plant.e)
            frac = (plant.x_at(edge) - plant.x_at(edge - period)) / (period * LSB_PER_CYCLE)
            y_f = -frac / lm.FREQ_UNIT + rng.normal(0.0, noise_y, size=runs)
            y = np.clip(np.trunc(y_f), -FREQ_LIMIT, FREQ_LIMIT).astype(i64)
            mag = np.abs(y)
            in_freq = m_freq & (state == STATE_FREQ)
            in_step = m_freq & (state == STATE_STEP)
            in_phase = m_freq & (state == STATE_PHASE)
            loop = in_freq | in_step
            if loop.any():
                ni, nw = pi_step(integ, f_kp, f_ki, y)
                integ = np.where(loop, ni, integ)
                word = np.where(loop, nw, word)
                plant.set_word(word >> 16, loop, p.load_latency)
            # Recovery after a coarse record: the frequency loop step, bound flag clear
            recovery = in_phase & recover
            if recovery.any():
                ni, nw = pi_step(integ, f_kp, f_ki, y)
                integ = np.where(recovery, ni, integ)
                word = np.where(recovery, nw, word)
                flag = np.where(recovery, 0, flag)
                recovery_steps += recovery
                plant.set_word(word >> 16, recovery, p.load_latency)
            aid = in_phase & ~recover & (flag != 0)
            if aid.any():
                ni, nw = aid_step(integ, f_ki, y, flag, bound, p.bound_freq)
                integ = np.where(aid, ni, integ)
                word = np.where(aid, nw, word)
                plant.set_word(word >> 16, aid, p.load_latency)
            last_y = np.where(m_freq, y, last_y)
            freq_ok = np.where(in_freq, np.where(mag < p.freq_thresh, freq_ok + 1, 0), freq_ok)
            locked = in_freq & (freq_ok >= lock_run)
            if locked.any():
                state = np.where(locked, STATE_STEP, state)
                freq_lock_t = np.where(locked, t_next, freq_lock_t)
                for c in (freq_ok, freq_bad, phase_ok, large_run, missed):
                    c[locked] = 0
            watch = in_step | in_phase
            # Clock difference in PHASE over the window, without the measurement noise
            worst_y = np.where(in_phase, np.maximum(worst_y, np.abs(frac) / 1.0e-6), worst_y)
            freq_bad = np.where(watch, np.where(mag > p.freq_unlock, freq_bad + 1, 0), freq_bad)
            unlocked = watch & (freq_bad >= unlock_run)
            end = np.where(unlocked & (end < 0), END_TO_FREQ, end)
            late = in_freq & (t_next > limit_t)
            end = np.where(late & (end < 0), END_NO_FREQ_LOCK, end)
            t_freq = np.where(m_freq, t_freq + period, t_freq)

            # In PHASE with both flags clear an update only counts unlock, so
            # the updates up to the last one before the next record are skipped
            # to keep long intervals fast
            idle = m_freq & (state == STATE_PHASE) & (flag == 0) & ~recover
            if idle.any():
                upcoming = np.minimum(t_rec, t_sync + rec_delay)
                skip = np.floor(np.maximum(upcoming - t_freq, 0.0) / period)
                t_freq = np.where(idle & np.isfinite(skip), t_freq + skip * period, t_freq)

        # ---------------------------------------------------------------------
        # Record arrival
        # ---------------------------------------------------------------------
        m_rec = active & ~m_sync & ~m_freq
        if m_rec.any():
            r = rows[m_rec]
            slot = q_head[r] % q_depth
            meas = q_x[r, slot].copy()
            fine = ~q_coarse[r, slot]
            old = q_epoch[r, slot] != epoch[r]
            q_head[r] += 1
            st = state[r]
            counted = (st != STATE_FREQ) & ~old
            records_after[r[counted]] += 1

            # First fine record in PHASE after the step: offset forced when asked
            force = (st == STATE_PHASE) & ~old & fine & stepped[r] & np.isnan(entry_x[r])
            forced = force & ~np.isnan(entry_offset[r])
            if forced.any():
                f = r[forced]
                shift = entry_offset[f] - meas[forced]
                plant.x[f] += shift
                plant.hist_x[f] += shift[:, None]
                q_x[f] += shift[:, None]
                meas[forced] = entry_offset[f]
            entry_x[r[force]] = meas[force]

            mag = np.abs(meas)
            large = mag > p.step_thresh
            e_int = np.clip(-np.rint(meas), -(1 << 31), (1 << 31) - 1).astype(i64)

            # STEP acts only at a small frequency error: steps when large, else enters PHASE
            allowed = np.abs(last_y[r]) < p.entry_thresh
            in_step = (st == STATE_STEP) & ~old & fine & allowed
            direct = in_step & ~large
            step_now = in_step & large
            # PHASE: coarse records are misses, large ones held until step_run
            ph = (st == STATE_PHASE) & ~old
            ph_coarse = ph & ~fine
            ph_fine = ph & fine
            coarse_phase[r[ph_coarse]] += 1
            missed[r[ph_coarse]] += 1
            missed[r[ph_fine]] = 0
            recover[r[ph_coarse]] = p.recovery
            recover[r[ph_fine]] = False
            ph_small = ph_fine & ~large
            ph_large = ph_fine & large
            large_run[r[ph_large]] += 1
            large_run[r[ph_small]] = 0
            restep = ph_large & (large_run[r] >= step_run)
            hold = ph_coarse & (missed[r] >= p.missed_run) & (p.missed_run > 0)
            end[r[hold]] = np.where(end[r[hold]] < 0, END_HOLDOVER, end[r[hold]])

            for mask in (step_now, restep):
                if mask.any():
                    s = r[mask]
                    if mask is restep:
                        phase_steps[s] += 1
                    if mask is restep and p.restep_ends:
                        end[s] = np.where(end[s] < 0, END_RESTEP, end[s])
                    else:
                        transfer[s] = np.where(np.isnan(transfer[s]), -(plant.e[s]) / 1.0e-6,
                                               transfer[s])
                    plant.x[s] -= meas[mask]
                    plant.hist_x[s] -= meas[mask][:, None]
                    epoch[s] += 1
                    steps[s] += 1
                    stepped[s] = True
                    state[s] = STATE_PHASE
                    integ[s] = word[s]
                    flag[s] = 0
                    recover[s] = False
                    for c in (freq_ok, freq_bad, phase_ok, large_run, missed):
                        c[s] = 0

            if direct.any():
                d = r[direct]
                transfer[d] = np.where(np.isnan(transfer[d]), -(plant.e[d]) / 1.0e-6, transfer[d])
                state[d] = STATE_PHASE
                integ[d] = word[d]
                flag[d] = 0
                recover[d] = False
                entry_x[d] = np.where(np.isnan(entry_x[d]), meas[direct], entry_x[d])

            loop = np.zeros(runs, dtype=bool)
            loop[r[ph_small | direct]] = True
            if loop.any():
                e_all = np.zeros(runs, dtype=i64)
                e_all[r] = e_int
                ni, nw, nf = phase_step(integ, p_kp, p_ki, e_all, bound)
                integ = np.where(loop, ni, integ)
                word = np.where(loop, nw, word)
                flag = np.where(loop, nf, flag)
                plant.set_word(word >> 16, loop, p.load_latency)

            # Lock counting after every fine record in PHASE that issued no step
            counting = (ph_fine & ~restep) | direct
            c = r[counting]
            good = mag[counting] < p.phase_thresh
            phase_ok[c] = np.where(good, phase_ok[c] + 1, 0)
            got = c[(phase_ok[c] >= phase_run) & np.isnan(lock_t[c])]
            lock_t[got] = t_next[got]
            records_to_lock[got] = records_after[got]
            end[got] = np.where(end[got] < 0, END_LOCKED, end[got])
            too_long = r[counted & (records_after[r] > p.phase_limit)]
            end[too_long] = np.where(end[too_long] < 0, END_TIMEOUT, end[too_long])

        active = end < 0

    fl_ms = freq_lock_t * CYCLE_S * 1.0e3
    intervals = (lock_t - freq_lock_t) / p.interval
    return AcqResult(start_ppm, entry_offset, end, fl_ms, records_to_lock, intervals, steps,
                     phase_steps, stepped, worst_y, entry_x, transfer, coarse_phase,
                     recovery_steps)
