import numpy as np

QUARTER = np.pi / 2


def mod_quarter(v):
    return np.mod(v, QUARTER)


# FLOATING-POINT REFERENCES
def serial_dpll(theta, kp, ki):
    """Serial second-order decision-directed DPLL (the reference paper, Section 2.2)."""
    psi = np.empty(len(theta))
    prev, acc = 0.0, 0.0
    for n, angle in enumerate(theta):
        err = mod_quarter(angle - prev) - np.pi / 4
        prev = prev + kp * err + ki * acc
        acc += err
        psi[n] = prev
    return psi


def parallel_dpll(theta, p, kp, ki, latency_blocks=1):
    """Low-latency parallel DPLL of the reference paper (Section 2.3) with integral latency L = lP."""
    blocks = len(theta) // p
    psi = np.empty(blocks * p)
    psi_p, psi_i = 0.0, 0.0
    acc_hist = [0.0] * latency_blocks
    k = np.arange(p)
    for b in range(blocks):
        ebar = acc_hist[-latency_blocks]
        phi_hat = theta[b * p:(b + 1) * p] - psi_i - k * ki * ebar
        err = mod_quarter(phi_hat - psi_p) - np.pi / 4
        lane_p = psi_p + kp * np.cumsum(err)
        lane_i = psi_i + (k + 1) * ki * ebar
        psi[b * p:(b + 1) * p] = lane_p + lane_i
        lane_err = mod_quarter(phi_hat - np.concatenate(([psi_p], lane_p[:-1]))) - np.pi / 4
        acc_hist.append(acc_hist[-1] + lane_err.sum())
        psi_p, psi_i = lane_p[-1], lane_i[-1]
    return psi


def qpsk_errors(sym, bits, psi):
    """Bit errors of QPSK symbols derotated by psi, resolving no quadrant ambiguity."""
    z = sym[:len(psi)] * np.exp(-1j * psi)
    hard0 = (z.real < 0).astype(np.int64)
    hard1 = (z.imag < 0).astype(np.int64)
    return (hard0 != bits[:len(psi), 0]) + (hard1 != bits[:len(psi), 1])


# BIT-TRUE MODEL
LAT_OUT = 37
LAT_ERR = 38
AID_DELAY = 5  # blocks from an aid block sum to the frequency that takes it
CLEAR_CYCLES = 34  # cycles from a block's no-lock request to the block it clears
REARM_CYCLES = 1  # cycles from a pilot lock fall to the re-arm request
IDLE_MAX = (1 << 16) - 1
UP_MAX = (1 << 12) - 1
AID_SHIFT_DEFAULT, AID_COUNT_DEFAULT, AID_THRESH_DEFAULT, NOLOCK_DEFAULT = 3, 16, 1049, 1536
REOPEN_THRESH_DEFAULT = {32: 2048, 96: 640}
REOPEN_SHIFT_DEFAULT, REOPEN_COUNT_DEFAULT = 9, 64
W = 14
MASK40 = (1 << 40) - 1
AT = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5]
SIN_TABLE = np.floor(4096 * np.sin(2 * np.pi * np.arange(257) / 1024) + 0.5).astype(np.int64)


def loop_bits(p):
    """M and F of a build: the block sum scale and the fraction bits of the loop."""
    m_bits = (p - 1).bit_length()
    return m_bits, 47 + m_bits


def reset_cfg(p, **overrides):
    """cfg_cpr_t at the register reset values of a build."""
    cfg = dict(vv_en=0, vv_n=8, dpll_en=1, kp_shift=5 if p == 32 else 6, ki_shift=10, l2=0, aid_en=1,
               aid_shift=AID_SHIFT_DEFAULT, aid_count=AID_COUNT_DEFAULT, aid_thresh=AID_THRESH_DEFAULT,
               nolock_blocks=NOLOCK_DEFAULT, reopen_thresh=REOPEN_THRESH_DEFAULT[p],
               reopen_shift=REOPEN_SHIFT_DEFAULT, reopen_count=REOPEN_COUNT_DEFAULT)
    cfg.update(overrides)
    return cfg

# 16QAM RINGS
QAM_D = 229
INNER, MIDDLE, OUTER = 0, 1, 2
RING_LIMITS = (314646, 734174)  # 6 d^2 and 14 d^2
MIDDLE_NEAR, MIDDLE_FAR = 3356, 13028  # 2^13 -/+ round(2^14 * atan(1/2) / (pi/2))
CMA_RADIUS = (1 << 19, 692221)
RDE_RADIUS = (104882, 524410, 943938)
DECISION_AMPLITUDE = (512, QAM_D)


def rsat(v, shift, width):
    v = np.asarray(v, dtype=np.int64)
    lo, hi = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip((v + (1 << (shift - 1))) >> shift, lo, hi)


def cordic_angle(x, y):
    """Vectoring CORDIC on integer arrays, 16-bit binary angle out."""
    x = np.asarray(x, dtype=np.int64).copy()
    y = np.asarray(y, dtype=np.int64).copy()
    neg = x < 0
    x[neg], y[neg] = -x[neg], -y[neg]
    z = np.where(neg, 1 << 19, 0).astype(np.int64)
    for i, step in enumerate(AT):
        up = y >= 0
        x, y, z = (np.where(up, x + (y >> i), x - (y >> i)),
                   np.where(up, y - (x >> i), y + (x >> i)),
                   np.where(up, z + step, z - step))
    return ((z + 8) >> 4) % (1 << 16)


def table_cos_sin(angle):
    n = ((np.asarray(angle, dtype=np.int64) + 32) >> 6) % 1024
    h, r = n >> 8, n % 256
    a, b = SIN_TABLE[256 - r], SIN_TABLE[r]
    cos = np.choose(h, [a, -b, -a, b])
    sin = np.choose(h, [b, a, -b, -a])
    return cos, sin


def rings(re, im, mod):
    """Ring class of every symbol; a QPSK block is all outer."""
    re, im = np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)
    if mod == 0:
        return np.full(re.shape, OUTER)
    m = re * re + im * im
    return np.where(m < RING_LIMITS[0], INNER, np.where(m < RING_LIMITS[1], MIDDLE, OUTER))


def ring_fourth_power(re, im, ring):
    """Fourth power with inner symbols scaled by 3 and middle symbols left out."""
    scale = np.where(ring == INNER, 3, 1)
    vr, vi = fourth_power(re * scale, im * scale)
    keep = ring != MIDDLE
    return np.where(keep, vr, 0), np.where(keep, vi, 0)


def fourth_power(re, im):
    qr = rsat(re * re - im * im, 10, 14)
    qi = rsat(2 * re * im, 10, 14)
    return rsat(qr * qr - qi * qi, 10, 14), rsat(2 * qr * qi, 10, 14)


def signed(v, width):
    if isinstance(v, int):
        v %= 1 << width
        return v - (1 << width) if v >> (width - 1) else v
    v = np.asarray(v, dtype=np.int64) % (1 << width)
    return np.where(v >= 1 << (width - 1), v - (1 << width), v)


class CprPolarization:
    def __init__(self, p):
        self.p = p
        self.m_bits, self.frac = loop_bits(p)
        self.wrap = 1 << (16 + self.frac)
        self.limit = 1 << (self.frac + 13)  # 1/(8T)
        self.clear()
        self.lock = False
        self.stat_freq = 0
        self.rearm_at = []
        self.blocks_seen = 0

    def clear(self):
        p = self.p
        self.prev_v = (np.zeros(p, dtype=np.int64), np.zeros(p, dtype=np.int64))
        self.carry = 0
        self.raw = 0
        self.clear_dpll()
        self.clear_at = None
        self.hold_idle = False

    def clear_dpll(self):
        self.psi = 0
        self.f_hist = [0, 0, 0]  # f(b-1), f(b-2), f(b-3), signed, F fraction bits
        self.d_hist = [0, 0]  # D(b-1), D(b-2)
        self.aid_hist = [0] * AID_DELAY  # a(b-1) .. a(b-5)
        self.last_eps = 0
        self.average = 0
        self.idle = 0
        self.rearm()

    def rearm(self):
        self.aid_on = True
        self.run = 0
        self.slow = 0
        self.up = 0

    def pilot_loss(self, cycle):
        """pilot_lock_i of this polarization fell in this cycle."""
        self.rearm_at.append(cycle + REARM_CYCLES)

    def vv_phase(self, v, next_v, cfg):
        p = self.p
        n = min(cfg["vv_n"], 16)
        vr = np.concatenate((self.prev_v[0], v[0], next_v[0]))
        vi = np.concatenate((self.prev_v[1], v[1], next_v[1]))
        cr, ci = np.concatenate(([0], np.cumsum(vr))), np.concatenate(([0], np.cumsum(vi)))
        lanes = np.arange(p) + p
        sum_re = cr[lanes + n + 1] - cr[lanes - n]
        sum_im = ci[lanes + n + 1] - ci[lanes - n]
        self.prev_v = v
        if not cfg["vv_en"]:
            self.carry, self.raw = 0, 0
            return np.zeros(p, dtype=np.int64)
        a = cordic_angle(sum_re, sum_im)
        r = signed(a - (1 << 15), 16) >> 2
        d = signed(np.diff(np.concatenate(([self.raw], r))), W)
        u = (self.carry + np.cumsum(d)) % (1 << 16)
        self.carry, self.raw = int(u[-1]), int(r[-1])
        return u

    def flags(self, cycle):
        """Clear and re-arm requests that mark the block entering in this cycle."""
        if self.clear_at is not None and cycle >= self.clear_at:
            self.clear_at = None
            self.hold_idle = False
            self.clear_dpll()
        marked = [t for t in self.rearm_at if t <= cycle]
        if marked:
            self.rearm_at = [t for t in self.rearm_at if t > cycle]
            if not self.aid_on:
                self.average = 0
                self.rearm()

    def dpll_phase(self, phi, cfg, ring=None):
        p, frac = self.p, self.frac
        enabled = bool(cfg["dpll_en"])
        kp, ki = cfg["kp_shift"], cfg["ki_shift"]
        lat = 2 if cfg["l2"] else 1
        k = np.arange(p, dtype=np.int64)

        # frequency
        stored = self.f_hist[0]
        clamped = max(-self.limit, min(self.limit, stored))
        jump = self.d_hist[lat - 1] << (31 - ki)
        f_now = clamped + jump + (self.aid_hist[-1] << (frac - 24)) if enabled else 0
        block_freq = f_now % self.wrap

        # ramp and lane errors
        g = (self.f_hist[2] >> (frac - 24)) & MASK40
        c = ((((np.asarray(phi, dtype=np.int64) << 24) - k * g) & MASK40) >> 24) % (1 << W)
        low = (self.psi >> frac) % (1 << W)
        ring = np.full(p, OUTER) if ring is None else np.asarray(ring)
        t = (c - low) % (1 << W)
        middle = np.where(t < (1 << (W - 1)), MIDDLE_NEAR, MIDDLE_FAR)
        eps = np.where(ring == MIDDLE, t - middle, t - (1 << (W - 1)))

        # ramp correction, sums and lane phases
        if enabled:
            delta = int(signed((self.f_hist[0] - self.f_hist[2]) >> (frac - 8), 24))
            total8 = int(eps.sum()) * (1 << 8) - (p * (p - 1) // 2) * delta
            weighted = int(((p - 1 - k) * eps).sum())
            d_now = total8 * (1 << 8) - weighted * (1 << (16 - kp))
            lanes = self.lane_phases(eps, delta, block_freq, kp)
            self.psi = (self.psi + total8 * (1 << (frac - 8 - kp)) + p * block_freq) % self.wrap
        else:
            d_now = 0
            lanes = np.zeros(p, dtype=np.int64)
            self.psi = 0
        self.f_hist = [f_now] + self.f_hist[:2]
        self.d_hist = [d_now] + self.d_hist[:1]
        self.stat_freq = f_now
        self.eps = eps
        return lanes

    def lane_phases(self, eps, delta, block_freq, kp):
        """w_m >> F, with the lane base kept to 24 fraction bits as in the unit."""
        frac, shift = self.frac, self.frac - 8 - kp
        base = [((self.psi + m * block_freq - (m * (m + 1) // 2) * delta * (1 << shift)) % self.wrap)
                >> (frac - 24) for m in range(self.p)]
        prefix = np.cumsum(eps) << (24 - kp)
        return ((np.array(base, dtype=np.int64) + prefix) >> 24) % (1 << 16)

    def aid(self, eps, cfg, cycle):
        p = self.p
        diffs = np.diff(np.concatenate(([self.last_eps], eps)))
        aid_sum = int(signed(diffs, W).sum())
        self.last_eps = int(eps[-1])
        increment = aid_sum << (24 - self.m_bits - cfg["aid_shift"]) if cfg["aid_en"] and self.aid_on else 0
        self.aid_hist = [increment] + self.aid_hist[:-1]
        self.average += aid_sum - (self.average >> 3)

        # close and reopen rules
        if self.aid_on:
            self.run = self.run + 1 if 2 * abs(self.average) < p * cfg["aid_thresh"] else 0
            if self.run >= max(cfg["aid_count"], 1):
                self.aid_on = False
                self.run = 0
        else:
            k, thresh = cfg.get("reopen_shift", 0), cfg.get("reopen_thresh", 0)
            self.slow += aid_sum - (self.slow >> k)
            high = thresh and 16 * abs(self.slow) >= (p * thresh) << k
            self.up = min(self.up + 1, UP_MAX) if high else 0
            if self.up >= max(cfg.get("reopen_count", 0), 1):
                self.rearm()
        self.lock = not self.aid_on

        # no-lock count
        if self.hold_idle:
            self.idle = 0
        elif self.aid_on:
            self.idle = min(self.idle + 1, IDLE_MAX)
        else:
            self.idle = 0
        if cfg["nolock_blocks"] and self.idle == cfg["nolock_blocks"]:
            self.clear_at = cycle + CLEAR_CYCLES
            self.hold_idle = True

    def block(self, re, im, next_re, next_im, cfg, next_mod=None, cycle=None):
        """next_mod is the format of the next valid block, whose rings are its own. cycle is the
        block's input cycle, which places clears and re-arms; without it blocks follow each other."""
        mod = cfg.get("mod", 0)
        ring = rings(re, im, mod)
        next_ring = rings(next_re, next_im, mod if next_mod is None else next_mod)
        theta = cordic_angle(re, im)
        v = ring_fourth_power(re, im, ring)
        vv = self.vv_phase(v, ring_fourth_power(next_re, next_im, next_ring), cfg)
        dpll = self.dpll_block((theta - vv) % (1 << 16), cfg, ring, cycle)
        return (dpll + vv) % (1 << 16)

    def dpll_block(self, phi, cfg, ring=None, cycle=None):
        """DPLL and aid of one block on its input phases; alone, it stands for runs with V&V off throughout."""
        cycle = self.blocks_seen if cycle is None else cycle
        self.blocks_seen = cycle + 1
        self.flags(cycle)
        dpll = self.dpll_phase(phi, cfg, ring)
        self.aid(self.eps, cfg, cycle)
        return dpll

    @property
    def freq(self):
        return int(signed(self.stat_freq >> self.frac, 16))


def rotate_out(re, im, phase):
    co, si = table_cos_sin(phase)
    return rsat(re * co + im * si, 12, 12), rsat(im * co - re * si, 12, 12)


def decision_levels(v, mod):
    sign = np.where(v >= 0, 1, -1)
    if mod == 0:
        return sign
    return sign * np.where(np.abs(v) >= 2 * QAM_D, 3, 1)


def equalizer_error(re, im, phase, foe_phase, mode, mod=0):
    re, im = np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)
    cf, sf = table_cos_sin(foe_phase)
    yr = rsat(re * cf - im * sf, 12, 12)
    yi = rsat(im * cf + re * sf, 12, 12)
    power = re * re + im * im
    if mode in (1, 2):
        if mode == 1:
            radius = CMA_RADIUS[mod]
        elif mod == 0:
            radius = CMA_RADIUS[0]
        else:
            radius = np.choose(rings(re, im, mod), RDE_RADIUS)
        gain = radius - power
        return rsat(yr * gain, 19, 12), rsat(yi * gain, 19, 12)
    if mode == 3:
        zr, zi = rotate_out(re, im, phase)
        sr, si = decision_levels(zr, mod), decision_levels(zi, mod)
        cb, sb = table_cos_sin((phase + foe_phase) % (1 << 16))
        amplitude = DECISION_AMPLITUDE[mod]
        er = (((sr * cb - si * sb) * amplitude + (1 << 11)) >> 12) - yr
        ei = (((sr * sb + si * cb) * amplitude + (1 << 11)) >> 12) - yi
        return np.clip(er, -2048, 2047), np.clip(ei, -2048, 2047)
    return np.zeros_like(re), np.zeros_like(im)


class CprModel:
    """Valid blocks in arrival order; restart before a block makes it block 0."""

    def __init__(self, p, eq_fd=False):
        self.p = p
        self.eq_fd = eq_fd
        self.pols = [CprPolarization(p), CprPolarization(p)]
        self.count = 0

    def restart(self):
        for pol in self.pols:
            pol.clear()
        self.count = 0

    @property
    def lock(self):
        return [int(pol.lock) for pol in self.pols]

    def pilot_loss(self, pol, cycle):
        self.pols[pol].pilot_loss(cycle)

    def block(self, pols, next_pols, mode, ph0, dw, cfg, next_mod=None, cycle=None, mark=False):
        """pols and next_pols: ((re, im) of X, (re, im) of Y) as int64 arrays; cfg carries mod.

        With EQ_FD the errors are those of all P lanes of a marked block, lane order, and
        empty for any other block.
        """
        p = self.p
        phase_c = self.count % 4
        if self.eq_fd:
            lanes = np.arange(p if mark else 0)
        else:
            lanes = np.arange(phase_c, p, 4)
        foe_phase = (ph0 + lanes * dw) % (1 << 16)
        out, err = [], []
        for state, (re, im), (next_re, next_im) in zip(self.pols, pols, next_pols):
            phase = state.block(re, im, next_re, next_im, cfg, next_mod, cycle)
            out.append(rotate_out(re, im, phase))
            err.append(equalizer_error(re[lanes], im[lanes], phase[lanes], foe_phase, mode, cfg.get("mod", 0)))
        self.count += 1
        return out, err, phase_c
