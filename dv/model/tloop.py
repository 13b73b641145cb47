import numpy as np

from model.fixed import sat

DISCARD = 16  # CD blocks dropped after reset or restart
HOLD = 16  # cycles after the pulse before EB blocks are used
DELTA_MAX = 1 << 16
INT_MAX = 1 << 24
METRIC_MAX = 65535
TIMEOUT_MAX = 65535
CENT_SKIP = 1024  # centroid pulses after lock rises that are not used
CENT_LEAK = 9  # the centroid integrator loses A >> 9 on every pulse while enabled
FREQ_LEAD = 1  # stat_o.freq shows an update one cycle before nco_delta_o does
ANGLE_W = 20
ATAN = (131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163, 81, 41, 20, 10, 5)

START, ACQ, SOLVE, WAIT, TRACK = range(5)


DET_EXTRA = 4  # determinant stages on every path that uses it
DET_LOCK_EXTRA = 4  # and the magnitudes of the lock detector


def latencies(p, det=False):
    """(block E to pulse, D_EXT, EB block to step) in cycles."""
    base = (30, 31, 9) if p == 32 else (31, 32, 10)
    return tuple(v + DET_EXTRA for v in base) if det else base


def detector_width(p):
    """Width of the block error S, to which the centroid bias saturates."""
    return 28 if p == 32 else 30


def lock_delay(p, det=False):
    """EB block ending a lock window to its metric and lock on stat_o."""
    return (22 if p == 32 else 23) + (DET_EXTRA + DET_LOCK_EXTRA if det else 0)


def midpoint_share(block_x, block_y):
    """(mid, cen): power on the odd and on the even positions of one EB block, both polarizations."""
    mid = cen = 0
    for block in (block_x, block_y):
        re = np.real(block).astype(np.int64)
        im = np.imag(block).astype(np.int64)
        power = re * re + im * im
        mid += int(power[1::2].sum())
        cen += int(power[0::2].sum())
    return mid, cen


def lock_metric(mid, total):
    return METRIC_MAX if total == 0 else min((mid << 16) // total, METRIC_MAX)


def clog2(v):
    return (v - 1).bit_length()


def to_signed(v, width):
    v &= (1 << width) - 1
    return v - (1 << width) if v >> (width - 1) else v


def spectral_line(x, y, last, p):
    """Z of one CD block; `last` holds the previous valid block's last u samples (x, y)."""
    ux = (np.real(x).astype(np.int64) >> 2) + 1j * (np.imag(x).astype(np.int64) >> 2)
    uy = (np.real(y).astype(np.int64) >> 2) + 1j * (np.imag(y).astype(np.int64) >> 2)
    px = np.concatenate([[last[0]], ux])
    py = np.concatenate([[last[1]], uy])
    power = np.zeros(2 * p, dtype=np.int64)
    quad = np.zeros(2 * p, dtype=np.int64)
    for u in (px, py):
        re = np.real(u).astype(np.int64)
        im = np.imag(u).astype(np.int64)
        power += re[1:] ** 2 + im[1:] ** 2
        quad += re[1:] * re[:-1] + im[1:] * im[:-1]
    sign = np.where(np.arange(2 * p) % 2 == 0, 1, -1)
    zs = clog2(2 * p) - 4
    zr = int(sat(int(np.sum(sign * power)) >> zs, 18))
    zi = int(sat(int(np.sum(sign * quad)) >> zs, 18))
    return (zr, zi), (ux[-1], uy[-1])


def normalize(a, b):
    a, b = to_signed(a, 40), to_signed(b, 40)
    lo, hi = -(1 << 39), (1 << 39) - 1
    shift = 0
    for s in range(39, -1, -1):
        if lo <= a << s <= hi and lo <= b << s <= hi:
            shift = s
            break
    return (a << shift) >> 16, (b << shift) >> 16


def cordic_angle(a, b):
    """Angle of (a, b) in units of 2^-20 turns, 0 .. 2^20-1."""
    if a == 0 and b == 0:
        return 0
    x0, y0 = normalize(a, b)
    if x0 < 0:
        x, y, z = -x0, -y0, 1 << 19
    else:
        x, y, z = x0, y0, 0
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
        x, y = to_signed(x, 27), to_signed(y, 27)
    return z & ((1 << ANGLE_W) - 1)


def solve(acc, z_last, parity, p):
    """Preload step d0 and NCO position from the accumulated rotation and Z of block E."""
    _, d_ext, _ = latencies(p)
    rot = to_signed(cordic_angle(*acc), ANGLE_W)
    ph = cordic_angle(*z_last)
    k = round((1 << 19) / p)
    d0 = min(max((-rot * k + (1 << 15)) >> 16, 0), DELTA_MAX)
    phl = (ph + (((2 * d_ext - 1) * rot) >> 2)) % (1 << ANGLE_W)
    c = (-phl) % (1 << ANGLE_W)
    phase = (c * 32 + parity * (1 << 24)) % (1 << 25)
    return d0, phase


def gardner(block_x, block_y, history, p):
    """Block error S and the new history (samples 2P-2, 2P-1 of both polarizations)."""
    total = 0
    for pol, block in enumerate((block_x, block_y)):
        stream = np.concatenate([history[pol], block])
        re = np.real(stream).astype(np.int64)
        im = np.imag(stream).astype(np.int64)
        j = np.arange(p)
        m, a, b = 2 * j + 1, 2 * j, 2 * j + 2  # offsets by the two history samples
        total += int(np.sum(re[m] * (re[a] - re[b]) + im[m] * (im[a] - im[b])))
    return total, (np.asarray(block_x)[-2:], np.asarray(block_y)[-2:])


# DETERMINANT FORM
def parts(v):
    return np.real(v).astype(np.int64), np.imag(v).astype(np.int64)


def quarter(v):
    """8-bit copy of every component, as complex integers."""
    re, im = parts(v)
    return (re >> 2) + 1j * (im >> 2)


def sat16(v):
    return int(sat(int(v), 16))


def determinant(qxx, qyy, qr, qi, gxx, gyy, gr, gi):
    """(Re_det, Im_det) of C = Q + jG from its 16-bit entries, exact."""
    im_det = qxx * gyy + gxx * qyy - 2 * (qr * gr + qi * gi)
    re_det = qxx * qyy - gxx * gyy + (gr * gr + gi * gi) - (qr * qr + qi * qi)
    return re_det, im_det


def entry_shift(p):
    return 6 if p == 32 else 7


def detector_det(block_x, block_y, history, p):
    """(Re_det, Im_det) of one EB block; history as for gardner()."""
    es = entry_shift(p)
    j = np.arange(p)
    m, a, b = 2 * j + 1, 2 * j, 2 * j + 2
    gardner_sum, quarters = [], []
    for pol, block in enumerate((block_x, block_y)):
        stream = np.concatenate([history[pol], block])
        re, im = parts(stream)
        gardner_sum.append(int(np.sum(re[m] * (re[a] - re[b]) + im[m] * (im[a] - im[b]))))
        quarters.append(parts(quarter(stream)))
    sign = np.where(np.arange(2 * p) % 2 == 0, 1, -1)
    (xr, xi), (yr, yi) = quarters
    cur = slice(2, 2 * p + 2)
    qxx = int(np.sum(sign * (xr[cur] ** 2 + xi[cur] ** 2)))
    qyy = int(np.sum(sign * (yr[cur] ** 2 + yi[cur] ** 2)))
    qxy_re = int(np.sum(sign * (xr[cur] * yr[cur] + xi[cur] * yi[cur])))
    qxy_im = int(np.sum(sign * (xi[cur] * yr[cur] - xr[cur] * yi[cur])))

    # H = sum mx conj(dy) + conj(my) dx
    mxr, mxi, myr, myi = xr[m], xi[m], yr[m], yi[m]
    dxr, dxi = xr[a] - xr[b], xi[a] - xi[b]
    dyr, dyi = yr[a] - yr[b], yi[a] - yi[b]
    h_re = int(np.sum(mxr * dyr + mxi * dyi + myr * dxr + myi * dxi))
    h_im = int(np.sum(mxi * dyr - mxr * dyi + myr * dxi - myi * dxr))

    return determinant(sat16(qxx >> (es - 4)), sat16(qyy >> (es - 4)), sat16(qxy_re >> (es - 4)),
                       sat16(qxy_im >> (es - 4)), sat16(gardner_sum[0] >> es), sat16(gardner_sum[1] >> es),
                       sat16(h_re >> (es - 3)), sat16(h_im >> (es - 3)))


def detector_output(re_im_det, p):
    """D, with the shift that brings its slope at lock nearest that of S."""
    return re_im_det[1] >> (6 if p == 32 else 5)


def det_share(re_im_det):
    """(mid, cen) of the determinant form's lock detector for one block."""
    re_det, im_det = re_im_det
    a = abs(im_det) >> 9
    b = abs(re_det) >> 9
    return (a + 2 * b, a) if re_det < 0 else (a, a + 2 * b)


def estimator_shift(p):
    return 1 if p == 32 else 3


def estimator_lag(p):
    """L, the distance in blocks between the tone matrices of the rate estimate."""
    return 8 if p == 32 else 4


def spectral_line_det(x, y, last, p):
    """Z and the matrix entries c[0..3] of one CD block in the determinant form, and the new history;
    `last` as for spectral_line().
    """
    ee = estimator_shift(p)
    ux, uy = quarter(x), quarter(y)
    (xr, xi), (yr, yi) = parts(np.concatenate([[last[0]], ux])), parts(np.concatenate([[last[1]], uy]))
    k, prev = slice(1, None), slice(None, -1)
    sign = np.where(np.arange(2 * p) % 2 == 0, 1, -1)
    txx = int(np.sum(sign * (xr[k] ** 2 + xi[k] ** 2)))
    tyy = int(np.sum(sign * (yr[k] ** 2 + yi[k] ** 2)))
    txy_re = int(np.sum(sign * (xr[k] * yr[k] + xi[k] * yi[k])))
    txy_im = int(np.sum(sign * (xi[k] * yr[k] - xr[k] * yi[k])))
    ixx = int(np.sum(sign * (xr[k] * xr[prev] + xi[k] * xi[prev])))
    iyy = int(np.sum(sign * (yr[k] * yr[prev] + yi[k] * yi[prev])))

    # K = sum s (ux[k] conj(uy[k-1]) + conj(uy[k]) ux[k-1])
    k_re = int(np.sum(sign * (xr[k] * yr[prev] + xi[k] * yi[prev] + yr[k] * xr[prev] + yi[k] * xi[prev])))
    k_im = int(np.sum(sign * (xi[k] * yr[prev] - xr[k] * yi[prev] + yr[k] * xi[prev] - yi[k] * xr[prev])))

    qxx, qyy, qr, qi = sat16(txx >> ee), sat16(tyy >> ee), sat16(txy_re >> ee), sat16(txy_im >> ee)
    gxx, gyy, gr, gi = sat16(ixx >> ee), sat16(iyy >> ee), sat16(k_re >> (ee + 1)), sat16(k_im >> (ee + 1))
    re_det, im_det = determinant(qxx, qyy, qr, qi, gxx, gyy, gr, gi)
    z = (int(sat(re_det >> 13, 18)), int(sat(im_det >> 13, 18)))
    entries = ((qxx, gxx), (qyy, gyy), (qr - gi, qi + gr), (qr + gi, gr - qi))
    return (z, entries), (ux[-1], uy[-1])


def inner_product(c, old):
    """(fr, fi) of the tone matrices of two blocks, the newer one first."""
    fr = sum(a[0] * b[0] + a[1] * b[1] for a, b in zip(c, old))
    fi = sum(a[1] * b[0] - a[0] * b[1] for a, b in zip(c, old))
    return fr, fi


def solve_det(acc, z_last, p):
    """Preload of the determinant form: acc turns by L blocks of the timing rate, and z_last, the sum of the
    phasors of blocks E-2 to E, at twice the rate from the middle of block E-1. No parity term."""
    _, d_ext, _ = latencies(p, det=True)
    lag = estimator_lag(p)
    rot = to_signed(cordic_angle(*acc), ANGLE_W)
    ph = cordic_angle(*z_last)
    k = round((1 << 20) / (lag * p))
    d0 = min(max((-rot * k + (1 << 15)) >> 16, 0), DELTA_MAX)
    phl = (ph + (((2 * d_ext + 1) * rot) >> clog2(lag))) % (1 << ANGLE_W)
    return d0, ((-phl) % (1 << ANGLE_W)) * 16


def joint_centroid(centroid, centroid_y, joint):
    """Centroid input of the determinant form: the rounded mean of X and Y, zero during X-only CMA."""
    return (centroid + centroid_y + 1) >> 1 if joint else 0


def gains_of(loop, cfg):
    return loop.loop_cfg[1] if loop.loop_cfg is not None else cfg


class TloopConfig:
    def __init__(self, acq_en=1, acq_log2=7, kp_shift=7, ki_shift=5, lock_win_log2=7, lock_on=31457,
                 lock_off=32113, cent_en=0, cent_shift=5, cent_dead=128, acq_timeout=0, ted_det=0):
        self.acq_en = int(acq_en)
        self.acq_log2 = int(acq_log2)
        self.kp_shift = int(kp_shift)
        self.ki_shift = int(ki_shift)
        self.lock_win_log2 = int(lock_win_log2)
        self.lock_on = int(lock_on)
        self.lock_off = int(lock_off)
        self.cent_en = int(cent_en)
        self.cent_shift = int(cent_shift)
        self.cent_dead = int(cent_dead)
        self.acq_timeout = int(acq_timeout)
        self.ted_det = int(ted_det)

    def pack(self):
        word = 0
        for value, width in ((self.acq_en, 1), (self.acq_log2, 4), (self.kp_shift, 5), (self.ki_shift, 5),
                             (self.lock_win_log2, 4), (self.lock_on, 16), (self.lock_off, 16),
                             (self.cent_en, 1), (self.cent_shift, 5), (self.cent_dead, 8),
                             (self.acq_timeout, 16), (self.ted_det, 1)):
            word = (word << width) | (value & ((1 << width) - 1))
        return word

    @staticmethod
    def recommended(p, form="trace"):
        det = int(form == "det")
        lock_on, lock_off = (24576, 28672) if det else (31457, 32113)
        if p == 32:
            return TloopConfig(1, 7, 8, 7, 7, lock_on, lock_off, 0, 10, 128, ted_det=det)
        return TloopConfig(1, 6, 11, 10, 5, lock_on, lock_off, 0, 10, 128, ted_det=det)


class Tloop:
    """Cycle model: output() gives this cycle's ports, step() takes this cycle's inputs."""

    def __init__(self, p):
        self.p = p
        self.cycle = 0
        self.history = (np.zeros(2, dtype=complex), np.zeros(2, dtype=complex))
        self.acq_cfg = None  # (epoch, cfg)
        self.loop_cfg = None

        # acquisition time-out, counting blocks while lock is low
        self.timeout_count = 0
        self.timeout_pulse = None  # cycle of the next acq_restart pulse
        self.restart_state()

    def restart_state(self):
        self.mode = START
        self.integ = 0
        self.delta = 0
        self.freq = 0
        self.pending = []  # (visible cycle, d)
        self.freq_pending = []  # (visible cycle, integrator)
        self.pulse = None  # (cycle, d0)
        self.pulse_det = False  # form of the acquisition that scheduled the pulse
        self.track_from = None
        self.count = 0
        self.lag = []
        self.acc = [0, 0]
        self.z_recent = []  # phasors of the last three blocks of the acquisition
        self.last_u = (0j, 0j)
        self.updates = 0
        self.acq_done = False
        self.load = False
        self.phase = 0

        # lock detector and centroid bias
        self.lock = False
        self.metric = METRIC_MAX
        self.lock_pending = []  # (visible cycle, metric, lock_on, lock_off)
        self.win_count = 0
        self.win_mid = 0
        self.win_total = 0
        self.cent_acc = 0  # A
        self.bias = 0  # B
        self.excess = 0  # x of a used pulse, taken into A a cycle later
        self.leak = False  # a pulse of the last cycle, leaking A in this one
        self.pulses = 0  # centroid pulses with lock high since lock rose
        self.filter_queue = []  # (loop filter cycle, S, gains)

    def output(self):
        while self.pending and self.pending[0][0] <= self.cycle:
            self.delta = self.pending.pop(0)[1]
        while self.freq_pending and self.freq_pending[0][0] <= self.cycle:
            self.freq = self.freq_pending.pop(0)[1]
        while self.lock_pending and self.lock_pending[0][0] <= self.cycle:
            _, self.metric, lock_on, lock_off = self.lock_pending.pop(0)
            if not self.lock and self.metric <= lock_on:
                self.lock = True
                self.pulses = 0
            elif self.lock and self.metric > lock_off:
                self.lock = False
        self.load = self.pulse is not None and self.pulse[0] == self.cycle
        if self.load:
            self.acq_done = True
        return {"delta": self.delta, "load": self.load, "phase": self.phase if self.load else None,
                "freq": self.freq, "acq_done": self.acq_done, "lock": self.lock, "lock_metric": self.metric,
                "acq_restart": self.timeout_pulse == self.cycle}

    def det_form(self):
        """The detector form of the CD working copy."""
        return self.acq_cfg is not None and bool(self.acq_cfg[1].ted_det)

    def reload_acq(self, cd_valid, cd_epoch, cfg):
        """Reload the CD working copy on a new epoch; True when the reload changes the form."""
        if not cd_valid or (self.acq_cfg is not None and self.acq_cfg[0] == cd_epoch):
            return False
        old = self.acq_cfg
        self.acq_cfg = (cd_epoch, cfg)
        return old is not None and bool(old[1].ted_det) != bool(cfg.ted_det)

    def step(self, cd_x, cd_y, cd_valid, cd_epoch, eb_x, eb_y, eb_valid, eb_epoch, parity,
             restart, cfg, centroid=0, centroid_valid=False, centroid_y=0, centroid_joint=False):
        c = self.cycle
        self.output()
        gains_then = gains_of(self, cfg)
        det_then = self.det_form()

        # PULSE
        if self.pulse is not None:
            when = self.pulse[0]
            if c == when - 1:
                if self.pulse_det:
                    d0, self.phase = solve_det(self.acc, self.z_last, self.p)
                else:
                    d0, self.phase = solve(self.acc, self.z_last, int(parity), self.p)
                self.pulse = (when, d0)
                self.pending = [(when, d0)]
                self.freq_pending = [(when, d0 * 256)]
            elif c == when:
                self.integ = self.pulse[1] * 256
                self.mode = WAIT
                self.track_from = c + HOLD
                self.pulse = None

        # The time-out pulse restarts the loop exactly as restart does in the same cycle
        if self.timeout_pulse == c:
            self.timeout_pulse = None
            restart = True
        if restart or self.lock:
            self.timeout_count = 0

        if restart:
            # A form change in a restart cycle is taken by that restart, with no pulse of its own
            self.reload_acq(cd_valid, cd_epoch, cfg)
            bias = int(sat(self.cent_acc >> gains_then.cent_shift, detector_width(self.p)))
            self.restart_state()
            self.bias = bias
            self.pending = [(c + 1, 0)]
            self.freq_pending = [(c + 1, 0)]
            self.cycle += 1
            return

        # LOOP FILTER
        while self.filter_queue and self.filter_queue[0][0] <= c:
            _, s, gains = self.filter_queue.pop(0)
            s -= self.bias
            self.integ = min(max(self.integ + (s >> gains.ki_shift), 0), INT_MAX)
            d = min(max((self.integ >> 8) + (s >> gains.kp_shift), 0), DELTA_MAX)
            self.pending.append((c + 3, d))
            self.freq_pending.append((c + 2, self.integ))

        # CENTROID
        # judged with the working copy as it stood at the start of the cycle
        gains = gains_then
        if det_then:
            centroid = joint_centroid(centroid, centroid_y, centroid_joint)
        excess = 0
        if centroid_valid and gains.cent_en and self.lock and self.pulses >= CENT_SKIP:
            if centroid > gains.cent_dead:
                excess = centroid - gains.cent_dead
            elif centroid < -gains.cent_dead:
                excess = centroid + gains.cent_dead
        if not self.lock:
            self.pulses = 0
        elif centroid_valid:
            self.pulses += 1
        self.bias = int(sat(self.cent_acc >> gains.cent_shift, detector_width(self.p)))
        if not gains.cent_en:
            self.cent_acc = 0
        elif self.leak:
            self.cent_acc = int(sat(self.cent_acc + self.excess * 256 - (self.cent_acc >> CENT_LEAK), 32))
        self.excess = excess
        self.leak = bool(centroid_valid and gains.cent_en)

        # SPECTRAL-LINE ESTIMATOR ON THE CD STREAM
        if cd_valid:
            form_change = self.reload_acq(cd_valid, cd_epoch, cfg)
            acq = self.acq_cfg[1]
            det = self.det_form()
            line = spectral_line_det if det else spectral_line
            z, self.last_u = line(cd_x, cd_y, self.last_u, self.p)
            if det:
                z, entries = z
            if self.mode == START:
                self.mode = ACQ if acq.acq_en else TRACK
                self.track_from = c + 1
                self.count = 0
            n = self.count
            if self.mode == ACQ:
                last = 17 + (1 << acq.acq_log2)
                lag = estimator_lag(self.p) if det else 2
                if n >= DISCARD:
                    self.lag.append(entries if det else z)
                if n >= DISCARD + lag:
                    old = self.lag[-lag - 1]
                    if det:
                        fr, fi = inner_product(entries, old)
                        self.acc[0] += fr >> 16
                        self.acc[1] += fi >> 16
                    else:
                        self.acc[0] += (z[0] * old[0] + z[1] * old[1]) >> 16
                        self.acc[1] += (z[1] * old[0] - z[0] * old[1]) >> 16
                self.z_recent = (self.z_recent + [z])[-3:]
                if n == last:
                    self.z_last = z
                    if det:
                        self.z_last = (sum(v[0] for v in self.z_recent), sum(v[1] for v in self.z_recent))
                    self.mode = SOLVE
                    self.pulse = (c + latencies(self.p, det)[0], 0)
                    self.pulse_det = det
            self.count += 1

            # TIME-OUT
            if not self.lock:
                self.timeout_count = min(self.timeout_count + 1, TIMEOUT_MAX)
                if acq.acq_timeout and self.timeout_count >= acq.acq_timeout:
                    self.timeout_count = 0
                    self.timeout_pulse = c + 1

            # A reload that changes the form restarts the loop as the time-out does
            if form_change:
                self.timeout_pulse = c + 1

        # GARDNER LOOP ON THE EB STREAM
        if eb_valid:
            if self.loop_cfg is None or self.loop_cfg[0] != eb_epoch:
                self.loop_cfg = (eb_epoch, cfg)
            gains = self.loop_cfg[1]
            det = self.det_form()
            entries = detector_det(eb_x, eb_y, self.history, self.p) if det else None
            s, self.history = gardner(eb_x, eb_y, self.history, self.p)
            if det:
                s = detector_output(entries, self.p)
            if self.mode in (WAIT, TRACK) and self.track_from is not None and c >= self.track_from:
                self.mode = TRACK
                self.filter_queue.append((c + latencies(self.p, det)[2] - 3, s, gains))
                self.updates += 1

                # lock window
                mid, cen = det_share(entries) if det else midpoint_share(eb_x, eb_y)
                self.win_mid += mid
                self.win_total += mid + cen
                if self.win_count >= (1 << gains.lock_win_log2) - 1:
                    self.lock_pending.append((c + lock_delay(self.p, det), lock_metric(self.win_mid, self.win_total),
                                              gains.lock_on, gains.lock_off))
                    self.win_count = self.win_mid = self.win_total = 0
                else:
                    self.win_count += 1
        self.cycle += 1


class TimingGroup:
    """Interpolator, EB and timing loop connected as in the design, one cycle per step()."""

    def __init__(self, p):
        from model.ebuf import Ebuf
        from model.interp import LAT_INTERP, Interp
        self.p = p
        self.latency = LAT_INTERP
        self.interp = Interp(p)
        self.ebuf = Ebuf(p)
        self.loop = Tloop(p)
        self.blocks = {}
        self.cycle = 0

    def step(self, bus, valid, epoch, restart, cfg, force=None, centroid=0, centroid_valid=False, centroid_y=0,
             centroid_joint=False):
        """bus: (4, 2P) x.re, x.im, y.re, y.im of the CD output. force: (delta, load, phase) or None.

        Returns the loop's port values, the interpolator block on its output port (or None) and
        the EB output registers of this cycle.
        """
        c = self.cycle
        ep = 2 * self.p
        loop = self.loop.output()
        delta, load, phase = force if force is not None else (loop["delta"], loop["load"],
                                                              loop["phase"] or 0)
        block = self.interp.step(bus, valid, epoch, delta, load, phase)
        if block is not None:
            self.blocks[block.cycle + self.latency] = block
        block = self.blocks.pop(c, None)
        if block is not None:
            eb = self.ebuf.step(block.data, block.skip, block.valid, block.epoch, block.position)
        else:
            eb = self.ebuf.step(np.zeros((4, ep), dtype=np.int64), False, False, 0)
        x = bus[0] + 1j * bus[1]
        y = bus[2] + 1j * bus[3]
        self.loop.step(x, y, valid, epoch, eb.data[0] + 1j * eb.data[1], eb.data[2] + 1j * eb.data[3],
                       eb.valid, eb.epoch, eb.parity, restart, cfg, centroid, centroid_valid, centroid_y,
                       centroid_joint)
        self.cycle += 1
        return loop, block, eb
