import numpy as np

LAT_INTERP = 10
FRAC_W = 24
ONE = 1 << FRAC_W
DELTA_MAX = 1 << 16
MU_W = 12
INV6 = 10923  # 1/6 in units of 2^-16


def farrow(s0, s1, s2, s3, mu):
    """Cubic Lagrange section in Horner form, 6x integer coefficients."""
    c3 = -s0 + 3 * s1 - 3 * s2 + s3
    c2 = 3 * s0 - 6 * s1 + 3 * s2
    c1 = -2 * s0 - 3 * s1 + 6 * s2 - s3
    c0 = 6 * s1
    half = 1 << (MU_W - 1)
    v2 = c2 + ((mu * c3 + half) >> MU_W)
    v1 = c1 + ((mu * v2 + half) >> MU_W)
    v0 = c0 + ((mu * v1 + half) >> MU_W)
    return np.clip((v0 * INV6 + 32768) >> 16, -512, 511)


class Block:
    """One interpolated block, indexed by its input cycle."""

    def __init__(self, cycle, data, valid, epoch, skip, position):
        self.cycle = cycle
        self.data = data  # (4, 2P): x.re, x.im, y.re, y.im
        self.valid = valid
        self.epoch = epoch
        self.skip = skip
        self.position = position  # stream position of each output, in input samples

    @property
    def count(self):
        if not self.valid:
            return 0
        return self.data.shape[1] - 1 if self.skip else self.data.shape[1]


class Interp:
    """Block-by-block model. step() takes the bus of cycle c and returns block c-1."""

    def __init__(self, p):
        self.ep = 2 * p
        self.k = np.arange(self.ep, dtype=np.int64)
        self.cycle = 0
        self.nco = 0
        self.pending = None  # (cycle, bus, valid, epoch, T, d, W0)
        self.last_sample = np.zeros(4, dtype=np.int64)
        self.control = (0, False, 0)

    def next_position(self, t_value, d):
        s = t_value + (self.ep - 1) * d
        if s >= ONE:
            return s - ONE
        return t_value + self.ep * d

    def evaluate(self, bus, w0, lookahead, t_value, d):
        window = np.concatenate([w0[:, None], bus, lookahead[:, :3]], axis=1)
        position = t_value + self.k * d
        offset = position >> FRAC_W
        mu = (position >> (FRAC_W - MU_W)) & ((1 << MU_W) - 1)
        base = np.minimum(self.k + offset, self.ep)
        taps = [window[:, base + j] for j in range(4)]
        return farrow(*taps, mu), position

    def step(self, bus, valid, epoch, delta, load, phase):
        bus = np.asarray(bus, dtype=np.int64)
        if not valid:
            bus = np.zeros_like(bus)  # an invalid bus enters the window as zeros
        result = None

        # FINISH PREVIOUS BLOCK
        if self.pending is not None:
            cycle, old_bus, old_valid, old_epoch, t_value, d, w0 = self.pending
            data, position = self.evaluate(old_bus, w0, bus, t_value, d)
            skip = bool(old_valid) and t_value + (self.ep - 1) * d >= ONE
            stream = cycle * self.ep + self.k + position / ONE
            result = Block(cycle, data, bool(old_valid), int(old_epoch), skip, stream)
            prev_valid, prev_t, prev_d = old_valid, t_value, d
        else:
            prev_valid, prev_t, prev_d = False, 0, 0

        # NCO FOR THIS BLOCK
        c_delta, c_load, c_phase = self.control
        d = min(int(c_delta), DELTA_MAX)
        if c_load:
            t_value = int(c_phase)
        elif prev_valid:
            t_value = self.next_position(prev_t, prev_d)
        else:
            t_value = prev_t
        w0 = self.last_sample.copy()
        self.pending = (self.cycle, bus, valid, epoch, t_value, d, w0)
        self.last_sample = bus[:, -1].copy()
        self.control = (int(delta), bool(load), int(phase))
        self.cycle += 1
        return result


def lagrange_float(stream, position):
    """Float cubic Lagrange of a real stream at fractional positions."""
    base = np.floor(position).astype(np.int64)
    mu = position - base
    s0, s1, s2, s3 = (stream[base + j] for j in (-1, 0, 1, 2))
    return (s0 * (-mu * (mu - 1) * (mu - 2) / 6) + s1 * ((mu + 1) * (mu - 1) * (mu - 2) / 2)
            + s2 * (-(mu + 1) * mu * (mu - 2) / 2) + s3 * ((mu + 1) * mu * (mu - 1) / 6))
