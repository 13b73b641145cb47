import numpy as np

LAT_EB = 2
CNT_MASK = (1 << 48) - 1


class Output:
    def __init__(self, data, valid, epoch, parity, fill, wr, rd, position):
        self.data = data  # (4, 2P): x.re, x.im, y.re, y.im
        self.valid = valid
        self.epoch = epoch
        self.parity = parity
        self.fill = fill
        self.wr = wr
        self.rd = rd
        self.position = position


class Ebuf:
    """Cycle model: step() returns the registered outputs of this cycle, then applies the inputs."""

    def __init__(self, p):
        self.ep = 2 * p
        self.data = np.zeros((4, 2 * self.ep), dtype=np.int64)
        self.epoch = np.zeros(2 * self.ep, dtype=np.int64)
        self.position = np.full(2 * self.ep, np.nan)
        self.fill = 0
        self.wr = 0
        self.rd = 0
        self.out_data = np.zeros((4, self.ep), dtype=np.int64)
        self.out_valid = False
        self.out_epoch = 0
        self.out_position = np.full(self.ep, np.nan)

    def registered(self):
        return Output(self.out_data.copy(), self.out_valid, self.out_epoch, self.wr & 1,
                      self.fill, self.wr, self.rd, self.out_position.copy())

    def step(self, data, skip, valid, epoch, position=None):
        now = self.registered()
        ep = self.ep

        # READ SIDE
        emit = self.fill >= ep
        if emit:
            self.out_data = self.data[:, :ep].copy()
            self.out_valid = True
            self.out_epoch = int(self.epoch[0])
            self.out_position = self.position[:ep].copy()
            self.data[:, :ep] = self.data[:, ep:]
            self.epoch[:ep] = self.epoch[ep:]
            self.position[:ep] = self.position[ep:]
            rem = self.fill - ep
            self.rd = (self.rd + ep) & CNT_MASK
        else:
            self.out_valid = False
            rem = self.fill

        # WRITE SIDE
        count = (ep - 1 if skip else ep) if valid else 0
        if count:
            data = np.asarray(data, dtype=np.int64)
            self.data[:, rem:rem + count] = data[:, :count]
            self.epoch[rem:rem + count] = int(epoch)
            if position is not None:
                self.position[rem:rem + count] = position[:count]
        self.fill = rem + count
        self.wr = (self.wr + count) & CNT_MASK
        return now
