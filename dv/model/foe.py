import numpy as np

from model.fixed import rnd, sat

LAT = 8
EST_DELAY = 31  # valid blocks from the last block of a window to the first block using it
HOLD_DELAY = 9
INFLIGHT = 22  # windows ending this many blocks before a hold are still in the pipeline
CORDIC_ANGLES = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304, 652, 326, 163,
                 81, 41, 20, 10, 5]
COS_TABLE = [round(4096 * np.cos(2 * np.pi * n / 1024)) for n in range(257)]


# DEROTATION
def sincos(theta):
    u = ((np.asarray(theta, dtype=np.int64) + 32) >> 6) % 1024
    q, r = u >> 8, u % 256
    table = np.array(COS_TABLE, dtype=np.int64)
    c0, s0 = table[r], table[256 - r]
    cos = np.choose(q, [c0, -s0, -c0, s0])
    sin = np.choose(q, [s0, c0, -s0, -c0])
    return cos, sin


def derotate(re, im, theta):
    cos, sin = sincos(theta)
    return sat(rnd(re * cos + im * sin, 12), 12), sat(rnd(im * cos - re * sin, 12), 12)


# FOURTH-POWER DIFFERENTIAL
def cmul_conj(ar, ai, br, bi):
    return ar * br + ai * bi, ai * br - ar * bi


def block_sum(pols, last):
    """Sum of the rounded fourth powers of one block; last[p] is (re, im) of y_-1."""
    total_re, total_im = 0, 0
    for pol, (re, im) in enumerate(pols):
        prev_re = np.concatenate(([last[pol][0]], re[:-1]))
        prev_im = np.concatenate(([last[pol][1]], im[:-1]))
        dr, di = cmul_conj(re, im, prev_re, prev_im)
        dr, di = rnd(dr, 12), rnd(di, 12)
        sr, si = rnd(dr * dr - di * di, 7), rnd(2 * dr * di, 7)
        qr, qi = rnd(sr * sr - si * si, 7), rnd(2 * sr * si, 7)
        total_re += int(qr.sum())
        total_im += int(qi.sum())
    return total_re, total_im


# ANGLE
def redundant_sign_bits(v, width=52):
    return width - 1 - (v if v >= 0 else ~v).bit_length()


def window_angle(s_re, s_im):
    n = min(redundant_sign_bits(s_re), redundant_sign_bits(s_im))
    x, y = (s_re << n) >> 28, (s_im << n) >> 28
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 19
    for i, step in enumerate(CORDIC_ANGLES):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + step
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - step
    a = (((z % (1 << 20)) + 8) >> 4) % (1 << 16)
    return a - (1 << 16) if a >= 1 << 15 else a


def wrap_signed(v, width):
    v &= (1 << width) - 1
    return v - (1 << width) if v >> (width - 1) else v


# CYCLE MODEL
class FoeModel:
    """Feed one cycle at a time in input order; returns the output record of each valid block.

    The estimate timing counts valid blocks, so idle cycles only carry restart pulses.
    """

    def __init__(self, p):
        self.p = p
        self.last = [(0, 0), (0, 0)]
        self.in_epoch = None
        self.index = 0
        self.restart()

    def restart(self):
        self.state = "hold"
        self.est = 0
        self.ph0 = 0
        self.pending = []
        self.window = None
        self.dw_est_value = 0

    @staticmethod
    def _hold(est):
        """The estimate within one turn."""
        return wrap_signed(est, 32)

    def _apply_events(self, index):
        self.pending.sort(key=lambda ev: ev[0])
        while self.pending and self.pending[0][0] <= index:
            _, kind, angle, shift, _ = self.pending.pop(0)
            if kind == "load":
                self.est = self._hold(angle << 16)
            elif kind == "update":
                diff = wrap_signed((angle << 16) - self.est, 32)
                self.est = self._hold(self.est + int(rnd(diff, shift)))
            elif kind == "clear":
                self.est = 0
            self.dw_est_value = int(rnd(self.est, 18)) % (1 << 16)

    def _accumulate(self, index, block, usable, cfg, new_epoch):
        if not cfg["en"] or not usable:
            self.pending = [ev for ev in self.pending
                            if ev[1] == "clear" or ev[4] < index - INFLIGHT]
            self.pending.append((index + HOLD_DELAY, "clear", None, None, index))
            self.state = "hold"
            self.window = None
            return
        size = 1 << cfg["win_log2"]
        if self.state == "hold":
            self.state = "acquire"
            self.window = [0, 0, 0]
        elif new_epoch:
            self.window = [0, 0, 0]
        elif self.window is None:
            self.window = [0, 0, 0]
        self.window[0] += block[0]
        self.window[1] += block[1]
        self.window[2] += 1
        target = 4 * size if self.state == "acquire" else size
        if self.window[2] >= target:
            s_re, s_im, _ = self.window
            empty = s_re == 0 and s_im == 0
            if self.state == "acquire":
                angle = 0 if empty else window_angle(s_re, s_im)
                self.pending.append((index + EST_DELAY, "load", angle, None, index))
                self.state = "track"
            elif not empty:
                self.pending.append((index + EST_DELAY, "update", window_angle(s_re, s_im),
                                     cfg["avg_shift"], index))
            self.window = None

    def cycle(self, valid, epoch, usable, x, y, cfg, restart=False):
        if restart:
            self.restart()
        if not valid:
            return None
        self._apply_events(self.index)
        new_epoch = self.in_epoch is not None and epoch != self.in_epoch
        if self.in_epoch is None or new_epoch:
            self.cfg = dict(cfg)
        self.in_epoch = epoch
        dw = self.dw_est_value if self.cfg["en"] else self.cfg["dw_manual"] % (1 << 16)
        ph0 = self.ph0
        theta = (ph0 + np.arange(self.p) * dw) % (1 << 16)
        out_x = derotate(x[0], x[1], theta)
        out_y = derotate(y[0], y[1], theta)
        self.ph0 = (ph0 + self.p * dw) % (1 << 16)
        block = block_sum((x, y), self.last)
        self.last = [(int(x[0][-1]), int(x[1][-1])), (int(y[0][-1]), int(y[1][-1]))]
        self._accumulate(self.index, block, usable, self.cfg, new_epoch)
        self.index += 1
        return out_x, out_y, ph0, dw
