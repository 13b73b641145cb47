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


def latencies(p):
    """(block E to pulse, D_EXT, EB block to step) in cycles."""
    return (30, 31, 9) if p == 32 else (31, 32, 10)


def detector_width(p):
    """Width of the block error S, to which the centroid bias saturates."""
    return 28 if p == 32 else 30


def lock_delay(p):
    """EB block ending a lock window to its metric and lock on stat_o."""
    return 22 if p == 32 else 23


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
    def recommended(p):
        if p == 32:
            return TloopConfig(1, 7, 8, 7, 7, 31457, 32113, 0, 10, 128)
        return TloopConfig(1, 6, 11, 10, 5, 31457, 32113, 0, 10, 128)


class Tloop:
    """Cycle model: output() gives this cycle's ports, step() takes this cycle's inputs."""

    def __init__(self, p):
        self.p = p
        self.to_pulse, self.d_ext, self.to_step = latencies(p)
        self.to_lock = lock_delay(p)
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
        self.track_from = None
        self.count = 0
        self.lag = []
        self.acc = [0, 0]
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

    def step(self, cd_x, cd_y, cd_valid, cd_epoch, eb_x, eb_y, eb_valid, eb_epoch, parity,
             restart, cfg, centroid=0, centroid_valid=False):
        c = self.cycle
        self.output()
        gains_then = gains_of(self, cfg)

        # PULSE
        if self.pulse is not None:
            when = self.pulse[0]
            if c == when - 1:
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
            if self.acq_cfg is None or self.acq_cfg[0] != cd_epoch:
                self.acq_cfg = (cd_epoch, cfg)
            acq = self.acq_cfg[1]
            z, self.last_u = spectral_line(cd_x, cd_y, self.last_u, self.p)
            if self.mode == START:
                self.mode = ACQ if acq.acq_en else TRACK
                self.track_from = c + 1
                self.count = 0
            n = self.count
            if self.mode == ACQ:
                last = 17 + (1 << acq.acq_log2)
                if n >= DISCARD:
                    self.lag.append(z)
                if n >= DISCARD + 2:
                    old = self.lag[-3]
                    self.acc[0] += (z[0] * old[0] + z[1] * old[1]) >> 16
                    self.acc[1] += (z[1] * old[0] - z[0] * old[1]) >> 16
                if n == last:
                    self.z_last = z
                    self.mode = SOLVE
                    self.pulse = (c + self.to_pulse, 0)
            self.count += 1

            # TIME-OUT
            if not self.lock:
                self.timeout_count = min(self.timeout_count + 1, TIMEOUT_MAX)
                if acq.acq_timeout and self.timeout_count >= acq.acq_timeout:
                    self.timeout_count = 0
                    self.timeout_pulse = c + 1

        # GARDNER LOOP ON THE EB STREAM
        if eb_valid:
            if self.loop_cfg is None or self.loop_cfg[0] != eb_epoch:
                self.loop_cfg = (eb_epoch, cfg)
            gains = self.loop_cfg[1]
            s, self.history = gardner(eb_x, eb_y, self.history, self.p)
            if self.mode in (WAIT, TRACK) and self.track_from is not None and c >= self.track_from:
                self.mode = TRACK
                self.filter_queue.append((c + self.to_step - 3, s, gains))
                self.updates += 1

                # lock window
                mid, cen = midpoint_share(eb_x, eb_y)
                self.win_mid += mid
                self.win_total += mid + cen
                if self.win_count >= (1 << gains.lock_win_log2) - 1:
                    self.lock_pending.append((c + self.to_lock, lock_metric(self.win_mid, self.win_total),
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

    def step(self, bus, valid, epoch, restart, cfg, force=None, centroid=0, centroid_valid=False):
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
                       eb.valid, eb.epoch, eb.parity, restart, cfg, centroid, centroid_valid)
        self.cycle += 1
        return loop, block, eb
