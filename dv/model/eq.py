import os
import re

import numpy as np

from model.fixed import rnd, sat


def pkg_int(name):
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "rtl", "svl_pkg.sv")
    with open(path) as source:
        return int(re.search(rf"localparam\s+int\s+{name}\s*=\s*(\d+);", source.read())[1])


TAPS = 15
HISTORY = 13
LAT = pkg_int("LAT_EQ")
PAIR_DELAY = pkg_int("LAT_FOE") + pkg_int("LAT_CPR_ERR") + LAT  # error cycle minus input cycle
ACC_STAGE = 6  # error cycle to accumulation stage
READY_DELAY = 8  # error cycle of the completing block to the new tap set
LEAD = PAIR_DELAY + 8  # valid input blocks from the completing block to the first one filtered with its update
UNITY = 16384
FILTERS = ("xx", "xy", "yx", "yy")
ERR_NONE, ERR_CMA, ERR_RDE, ERR_DD = range(4)
PHASE_X, PHASE_JOINT, PHASE_DD, PHASE_RDE = range(4)
PHASE_MODE = {PHASE_X: ERR_CMA, PHASE_JOINT: ERR_CMA, PHASE_DD: ERR_DD, PHASE_RDE: ERR_RDE}
MOD_QPSK, MOD_16QAM = range(2)
RING = {MOD_QPSK: 1 << 19, MOD_16QAM: 692221}
DISP_SYMBOLS = 32
CORR_LAST_FIRST, CORR_LAST_LAST = 8, 31  # later symbol of a pair
CORR_LAGS = range(-7, 8)
GUARD_UPDATES = 8
GUARD_SCALE = 1536  # M of one polarization on both outputs over the eight windows
RESTART_XX = 14189  # 4 cos 30 degrees
RESTART_XY = 8192
CENTROID_DELAY = 7  # cycle the set enters the filters to its centroid pulse
TAP_WORDS = 60


def initial_taps():
    taps = {name: [np.zeros(TAPS, dtype=np.int64), np.zeros(TAPS, dtype=np.int64)] for name in FILTERS}
    taps["xx"][0][7] = UNITY
    taps["yy"][0][7] = UNITY
    return taps


def copy_taps(taps):
    return {name: [h[0].copy(), h[1].copy()] for name, h in taps.items()}


def neg16(v):
    return np.minimum(-np.asarray(v, dtype=np.int64), 32767)


def restart_taps(taps, restarts):
    """Start r of the X filters after a time-out, Y filters untouched."""
    taps["xx"] = [np.zeros(TAPS, dtype=np.int64), np.zeros(TAPS, dtype=np.int64)]
    taps["xy"] = [np.zeros(TAPS, dtype=np.int64), np.zeros(TAPS, dtype=np.int64)]
    taps["xx"][0][7] = RESTART_XX
    u = (restarts - 1) % 4
    taps["xy"][u % 2][7] = RESTART_XY if u < 2 else -RESTART_XY


def seed_y(taps):
    xx, xy = taps["xx"], taps["xy"]
    taps["yy"] = [xx[0][::-1].copy(), neg16(xx[1][::-1])]
    taps["yx"] = [neg16(xy[0][::-1]), xy[1][::-1].copy()]


def centroid(taps):
    energy = sum((h[0] * h[0] + h[1] * h[1]) >> 16 for h in (taps["xx"], taps["xy"]))
    return int(sat(int(np.sum((np.arange(TAPS) - 7) * energy)), 16))


def tap_words(taps):
    """The 60 words of a tap snapshot, real part in bits 31:16."""
    words = []
    for name in FILTERS:
        hr, hi = taps[name]
        words += [((int(r) & 0xFFFF) << 16) | (int(i) & 0xFFFF) for r, i in zip(hr, hi)]
    return words


# BLOCK STATISTICS
def block_dispersion(out_x, mod):
    re, im = (np.asarray(v[:DISP_SYMBOLS], dtype=np.int64) for v in out_x)
    v = np.minimum(np.abs(re * re + im * im - RING[mod]) >> 8, 4095)
    return int(np.sum((v * v) >> 8))


def corr_symbols(d):
    """X symbols j of the pairs (X_j, Y_j+d) whose later symbol is 8 .. 31."""
    return np.arange(CORR_LAST_FIRST - max(d, 0), CORR_LAST_LAST - max(d, 0) + 1)


def block_correlation(out_x, out_y):
    """(A_d, B_d) for every lag d of CORR_LAGS."""
    qxr, qxi = (np.where(np.asarray(v) >= 0, 1, -1) for v in out_x)
    qyr, qyi = (np.where(np.asarray(v) >= 0, 1, -1) for v in out_y)
    a, b = [], []
    for d in CORR_LAGS:
        j = corr_symbols(d)
        a.append(int(np.sum(qxr[j] * qyr[j + d] + qxi[j] * qyi[j + d])))
        b.append(int(np.sum(qxi[j] * qyr[j + d] - qxr[j] * qyi[j + d])))
    return np.array(a, dtype=np.int64), np.array(b, dtype=np.int64)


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
        self.filter_mod = MOD_QPSK
        self.filter_epoch = None
        self.snapshot = [0] * TAP_WORDS
        self.centroid_events = []  # (cycle, centroid_o from then on, pulse)
        self.decisions = []  # phase, action and guard M (None when untested) of every update
        self.restart(-1)

    def restart(self, cycle):
        self.taps = initial_taps()
        self.phase = PHASE_X
        self.count = 0
        self.run = 0
        self.gen = 0
        self.restarts = 0
        self.reseeds = 0
        self.updates = 0
        self.clear_guard()
        self.window = self._empty_window()
        self.live = {"taps": copy_taps(self.taps), "phase": PHASE_X, "gen": 0, "updates": 0}
        self.waiting = []
        self.last_restart = cycle
        self.centroid_events = [e for e in self.centroid_events if e[0] <= cycle] + [(cycle + 1, 0, False)]

    def _empty_window(self):
        return {"count": 0, "sums": {name: [np.zeros(TAPS, dtype=np.int64)] * 2 for name in FILTERS},
                "disp": 0, "corr_a": np.zeros(len(CORR_LAGS), dtype=np.int64),
                "corr_b": np.zeros(len(CORR_LAGS), dtype=np.int64)}

    def clear_guard(self):
        self.guard_count = 0
        self.guard_a = np.zeros(len(CORR_LAGS), dtype=np.int64)
        self.guard_b = np.zeros(len(CORR_LAGS), dtype=np.int64)

    def _guard(self, cfg):
        """Adds the window to the guard; True for the eighth update of a correlated guard."""
        self.guard_a = self.guard_a + self.window["corr_a"]
        self.guard_b = self.guard_b + self.window["corr_b"]
        self.guard_count += 1
        if self.guard_count < GUARD_UPDATES:
            return False
        match = int(np.max(np.abs(self.guard_a) + np.abs(self.guard_b)))
        self.guard_match = match
        self.clear_guard()
        return cfg["corr_thresh"] != 0 and 65536 * match > GUARD_SCALE * cfg["corr_thresh"]

    def _decide(self, cfg):
        """Next phase of an update; returns 'seed', 'restart', 'reseed' or None."""
        n = self.count
        q = cfg["mod"] == MOD_16QAM
        dd_en = bool(cfg["dd_en"])
        window = self.window
        if self.phase == PHASE_X:
            disp = window["disp"] >> 7
            run = min(self.run + 1, 255) if disp < cfg["conv_thresh"] else 0
            conv_count = cfg["conv_count"]
            if conv_count == 0 and n >= max(cfg["cma_x_updates"], 1):
                return "seed"
            if conv_count != 0 and run >= conv_count:
                return "seed"
            if conv_count != 0 and n >= max(cfg["cma_x_updates"], 1):
                return "restart"
            self.run = run
            return None
        if self._guard(cfg):
            return "reseed"
        if self.phase == PHASE_JOINT:
            done = n >= max(cfg["cma_xy_updates"], 1)
            if done and q:
                self.phase, self.count = PHASE_RDE, 0
            elif done and dd_en:
                self.phase = PHASE_DD
            return None
        if self.phase == PHASE_RDE:
            if not q:
                self.phase = PHASE_JOINT
            elif n >= max(cfg["rde_updates"], 1) and dd_en:
                self.phase = PHASE_DD
            return None
        if not dd_en:
            self.phase = PHASE_RDE if q else PHASE_JOINT
        return None

    def _update(self, cycle, source):
        cfg = self.cfg
        if cfg["freeze"]:
            self.window = self._empty_window()
            return
        shift = {PHASE_X: cfg["mu_cma_shift"], PHASE_JOINT: cfg["mu_cma_shift"], PHASE_DD: cfg["mu_dd_shift"],
                 PHASE_RDE: cfg["mu_rde_shift"]}[self.phase]
        adapted = ("xx", "xy") if self.phase == PHASE_X else FILTERS
        for name in adapted:
            h = self.taps[name]
            g = self.window["sums"][name]
            h[0] = sat(h[0] + rnd(g[0], shift), 16)
            h[1] = sat(h[1] + rnd(g[1], shift), 16)
        self.updates = (self.updates + 1) % (1 << 16)
        self.count = min(self.count + 1, 65535)
        before = self.phase
        self.guard_match = None
        action = self._decide(cfg)
        self.decisions.append({"cycle": cycle, "phase": before, "action": action, "guard": self.guard_match,
                               "thresh": cfg["corr_thresh"]})
        self.window = self._empty_window()
        if action == "restart":
            self.restarts = (self.restarts + 1) % 256
            restart_taps(self.taps, self.restarts)
        elif action == "seed":
            seed_y(self.taps)
            self.phase = PHASE_JOINT
        elif action == "reseed":
            seed_y(self.taps)
            self.reseeds = (self.reseeds + 1) % 256
        if action is not None:
            self.clear_guard()
            self.gen ^= 1
            self.count = 0
            self.run = 0
        self.waiting.append({"ready": cycle + READY_DELAY - ACC_STAGE, "target": source + LEAD,
                             "taps": copy_taps(self.taps), "phase": self.phase, "gen": self.gen,
                             "updates": self.updates})

    def cycle(self, t, inp, err, cfg, restart=False, tap_snap=False):
        """inp: dict valid, epoch, x (re, im), y (re, im); err: dict valid, epoch, x, y, phase."""
        # The snapshot holds the taps as they stand in the pulse cycle, before a restart or an
        # update that takes effect at its end.
        if tap_snap:
            self.snapshot = tap_words(self.live["taps"])
        if restart:
            self.restart(t)

        # UPDATES PUT IN FORCE
        # by their block, or early when the next one is ready
        if any(w["ready"] == t for w in self.waiting):
            while self.waiting and self.waiting[0]["ready"] < t:
                self._in_force(self.waiting.pop(0), t)
        if inp["valid"]:
            while self.waiting and self.waiting[0]["target"] <= self.index:
                self._in_force(self.waiting.pop(0), t)

        # FILTER
        live = self.live
        if inp["valid"] and (self.filter_epoch is None or inp["epoch"] != self.filter_epoch):
            self.filter_epoch = inp["epoch"]
            self.filter_mod = cfg["mod"]
        xwin = (np.concatenate((self.hist[0], inp["x"][0])), np.concatenate((self.hist[1], inp["x"][1])))
        ywin = (np.concatenate((self.hist[2], inp["y"][0])), np.concatenate((self.hist[3], inp["y"][1])))
        mode = PHASE_MODE[live["phase"]]
        record = {"valid": inp["valid"], "epoch": inp["epoch"], "mode": mode if inp["valid"] else ERR_NONE,
                  "usable": int(live["phase"] != PHASE_X)}
        word = {"valid": inp["valid"], "phase": live["phase"], "gen": live["gen"], "index": self.index,
                "x8": tuple(sat(rnd(v, 2), 8) for v in xwin), "y8": tuple(sat(rnd(v, 2), 8) for v in ywin)}
        if inp["valid"]:
            record["out"] = butterfly(live["taps"], xwin, ywin, self.tap_index)
            for k, v in enumerate((xwin[0], xwin[1], ywin[0], ywin[1])):
                self.hist[k] = v[-HISTORY:]
            word["disp"] = block_dispersion(record["out"][0], self.filter_mod)
            word["corr"] = block_correlation(record["out"][0], record["out"][1])
        self.words[t] = word
        self.words.pop(t - PAIR_DELAY - ACC_STAGE - 2, None)
        self.index += int(inp["valid"])

        # ACCUMULATION
        # the error block of cycle t - 6
        if err is not None and err["valid"]:
            if self.cfg is None or err["epoch"] != self.cfg_epoch:
                self.cfg = dict(cfg)
                self.cfg_epoch = err["epoch"]
            word = self.words.get(t - ACC_STAGE - PAIR_DELAY)
            if (word is not None and word["valid"] and t - ACC_STAGE - PAIR_DELAY >= self.last_restart
                    and word["phase"] == self.phase and word["gen"] == self.gen):
                pairs = [("xx", err["x"], word["x8"]), ("xy", err["x"], word["y8"])]
                if self.phase != PHASE_X:
                    pairs += [("yx", err["y"], word["x8"]), ("yy", err["y"], word["y8"])]
                window = self.window
                for name, e, win in pairs:
                    gr, gi = block_gradient(e, win, err["phase"], self.p)
                    sums = window["sums"][name]
                    window["sums"][name] = [sums[0] + gr, sums[1] + gi]
                window["disp"] += word["disp"]
                window["corr_a"] = window["corr_a"] + word["corr"][0]
                window["corr_b"] = window["corr_b"] + word["corr"][1]
                window["count"] += 1
                if window["count"] == 4:
                    self._update(t, word["index"])
        return record

    def _in_force(self, update, t):
        self.live = {"taps": update["taps"], "phase": update["phase"], "gen": update["gen"],
                     "updates": update["updates"]}
        self.centroid_events.append((t + CENTROID_DELAY, centroid(update["taps"]), True))

    def centroid_ports(self, cycles):
        """centroid_o and centroid_valid_o for cycles 0 .. cycles-1, once those cycles have been fed."""
        value = np.zeros(cycles, dtype=np.int64)
        pulse = np.zeros(cycles, dtype=bool)
        for c, v, p in sorted(self.centroid_events, key=lambda e: e[0]):
            if c < cycles:
                value[max(c, 0):] = v
                pulse[max(c, 0)] = p
        return value, pulse

    def status(self):
        return {"phase": self.live["phase"], "updates": self.live["updates"], "restarts": self.restarts,
                "reseeds": self.reseeds}
