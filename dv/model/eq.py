import numpy as np

from model.fixed import rnd, sat

TAPS = 15
HISTORY = 13
LAT = 10
PAIR_DELAY = 56  # error cycle minus input cycle
ACC_STAGE = 6  # error cycle to accumulation stage
READY_DELAY = 8  # error cycle of the completing block to the new tap set
LEAD = 64  # valid input blocks from the completing block to the first one filtered with its update
UNITY = 16384
FILTERS = ("xx", "xy", "yx", "yy")
ERR_NONE, ERR_CMA, ERR_RDE, ERR_DD = range(4)
PHASE_X, PHASE_JOINT, PHASE_DD = range(3)


def initial_taps():
    taps = {name: [np.zeros(TAPS, dtype=np.int64), np.zeros(TAPS, dtype=np.int64)] for name in FILTERS}
    taps["xx"][0][7] = UNITY
    taps["yy"][0][7] = UNITY
    return taps


def copy_taps(taps):
    return {name: [h[0].copy(), h[1].copy()] for name, h in taps.items()}


def neg16(v):
    return np.minimum(-np.asarray(v, dtype=np.int64), 32767)


# FILTER
def tap_index(p):
    """Window index of x[2j+1-t] for every output j and tap t, window starting at x[-13]."""
    j = np.arange(p)[:, None]
    t = np.arange(TAPS)[None, :]
    return 2 * j + 1 - t + HISTORY


def fir(taps, win_re, win_im, index):
    """Rounded products of one filter, summed over taps: (re, im) per output symbol."""
    hr, hi = taps
    xr, xi = win_re[index], win_im[index]
    pr = rnd(hr * xr - hi * xi, 8)
    pi = rnd(hr * xi + hi * xr, 8)
    return pr.sum(axis=1), pi.sum(axis=1)


def butterfly(taps, xwin, ywin, index):
    out = []
    for first, second in (("xx", "xy"), ("yx", "yy")):
        ar, ai = fir(taps[first], xwin[0], xwin[1], index)
        br, bi = fir(taps[second], ywin[0], ywin[1], index)
        out.append((sat(rnd(ar + br, 4), 12), sat(rnd(ai + bi, 4), 12)))
    return out


# GRADIENT
def block_gradient(err, win8, phase_c, p):
    """g[t] = sum_i e[i] * conj(v[2j+1-t]) with j = 4i + c, exact."""
    er, ei = (np.asarray(v, dtype=np.int64) for v in err)
    j = 4 * np.arange(p // 4) + phase_c
    index = 2 * j[:, None] + 1 - np.arange(TAPS)[None, :] + HISTORY
    vr, vi = win8[0][index], win8[1][index]
    gr = (er[:, None] * vr + ei[:, None] * vi).sum(axis=0)
    gi = (ei[:, None] * vr - er[:, None] * vi).sum(axis=0)
    return gr, gi


# CYCLE MODEL
class EqModel:
    """Feed cycles in order; returns the output record of each cycle (filter side)."""

    def __init__(self, p):
        self.p = p
        self.tap_index = tap_index(p)
        self.index = 0  # valid input blocks since reset
        self.hist = [np.zeros(HISTORY, dtype=np.int64) for _ in range(4)]  # x re, x im, y re, y im
        self.words = {}
        self.cfg = None
        self.cfg_epoch = None
        self.restart(-1)

    def restart(self, cycle):
        self.taps = initial_taps()
        self.phase = PHASE_X
        self.count = 0
        self.updates = 0
        self.window = self._empty_window()
        self.live = {"taps": copy_taps(self.taps), "phase": PHASE_X, "updates": 0}
        self.waiting = []
        self.last_restart = cycle

    def _empty_window(self):
        return {"count": 0, "sums": {name: [np.zeros(TAPS, dtype=np.int64)] * 2 for name in FILTERS}}

    def _update(self, cycle, source):
        cfg = self.cfg
        shift = cfg["mu_dd_shift"] if self.phase == PHASE_DD else cfg["mu_cma_shift"]
        adapted = ("xx", "xy") if self.phase == PHASE_X else FILTERS
        for name in adapted:
            h = self.taps[name]
            g = self.window["sums"][name]
            h[0] = sat(h[0] + rnd(g[0], shift), 16)
            h[1] = sat(h[1] + rnd(g[1], shift), 16)
        self.window = self._empty_window()
        self.updates = (self.updates + 1) % (1 << 16)
        self.count = min(self.count + 1, 65535)
        dd_ok = cfg["dd_en"] and cfg["mod"] == 0
        if self.phase == PHASE_X and self.count >= max(cfg["cma_x_updates"], 1):
            xx, xy = self.taps["xx"], self.taps["xy"]
            self.taps["yy"] = [xx[0][::-1].copy(), neg16(xx[1][::-1])]
            self.taps["yx"] = [neg16(xy[0][::-1]), xy[1][::-1].copy()]
            self.phase = PHASE_JOINT
            self.count = 0
        elif self.phase == PHASE_JOINT and self.count >= max(cfg["cma_xy_updates"], 1) and dd_ok:
            self.phase = PHASE_DD
        elif self.phase == PHASE_DD and not dd_ok:
            self.phase = PHASE_JOINT
        self.waiting.append({"ready": cycle + READY_DELAY - ACC_STAGE, "target": source + LEAD,
                             "taps": copy_taps(self.taps), "phase": self.phase, "updates": self.updates})

    def cycle(self, t, inp, err, cfg, restart=False):
        """inp: dict valid, epoch, x (re, im), y (re, im); err: dict valid, epoch, x, y, phase."""
        if restart:
            self.restart(t)

        # updates put in force: by their block, or early when the next one is ready
        if any(w["ready"] == t for w in self.waiting):
            while self.waiting and self.waiting[0]["ready"] < t:
                self._in_force(self.waiting.pop(0))
        if inp["valid"]:
            while self.waiting and self.waiting[0]["target"] <= self.index:
                self._in_force(self.waiting.pop(0))

        # filter
        live = self.live
        xwin = (np.concatenate((self.hist[0], inp["x"][0])), np.concatenate((self.hist[1], inp["x"][1])))
        ywin = (np.concatenate((self.hist[2], inp["y"][0])), np.concatenate((self.hist[3], inp["y"][1])))
        mode = ERR_DD if live["phase"] == PHASE_DD else ERR_CMA
        record = {"valid": inp["valid"], "epoch": inp["epoch"], "mode": mode if inp["valid"] else ERR_NONE,
                  "usable": int(live["phase"] != PHASE_X)}
        if inp["valid"]:
            record["out"] = butterfly(live["taps"], xwin, ywin, self.tap_index)
            for k, v in enumerate((xwin[0], xwin[1], ywin[0], ywin[1])):
                self.hist[k] = v[-HISTORY:]
        self.words[t] = {"valid": inp["valid"], "phase": live["phase"], "index": self.index,
                         "x8": tuple(sat(rnd(v, 2), 8) for v in xwin),
                         "y8": tuple(sat(rnd(v, 2), 8) for v in ywin)}
        self.words.pop(t - PAIR_DELAY - ACC_STAGE - 2, None)
        self.index += int(inp["valid"])

        # accumulation of the error block of cycle t - 6
        if err is not None and err["valid"]:
            if self.cfg is None or err["epoch"] != self.cfg_epoch:
                self.cfg = dict(cfg)
                self.cfg_epoch = err["epoch"]
            word = self.words.get(t - ACC_STAGE - PAIR_DELAY)
            if (word is not None and word["valid"] and t - ACC_STAGE - PAIR_DELAY >= self.last_restart
                    and word["phase"] == self.phase):
                pairs = [("xx", err["x"], word["x8"]), ("xy", err["x"], word["y8"])]
                if self.phase != PHASE_X:
                    pairs += [("yx", err["y"], word["x8"]), ("yy", err["y"], word["y8"])]
                for name, e, win in pairs:
                    gr, gi = block_gradient(e, win, err["phase"], self.p)
                    sums = self.window["sums"][name]
                    self.window["sums"][name] = [sums[0] + gr, sums[1] + gi]
                self.window["count"] += 1
                if self.window["count"] == 4:
                    self._update(t, word["index"])
        return record

    def _in_force(self, update):
        self.live = {"taps": update["taps"], "phase": update["phase"], "updates": update["updates"]}
