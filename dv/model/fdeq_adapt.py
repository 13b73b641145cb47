import numpy as np

from model import cd, eq, fdeq
from model.fixed import rnd, sat

TAPS = 65
CENTRE = 32
ROUND = 32
LAT = eq.pkg_int("LAT_FDEQ")
MULT_STAGE = 19  # block t meets the bank in cycle t + 19
LAT_FFT = 18
D_E = (LAT - MULT_STAGE) + eq.pkg_int("LAT_FOE") + eq.pkg_int("LAT_CPR_ERR") + 4
S_MARK = (-D_E) % ROUND
FIFO_DEPTH = 8
START_TAP = 16384
TAP_WORDS = 4 * TAPS
FILTERS = eq.FILTERS
ERR_NONE, ERR_CMA, ERR_RDE, ERR_DD = eq.ERR_NONE, eq.ERR_CMA, eq.ERR_RDE, eq.ERR_DD
PHASE_X, PHASE_JOINT, PHASE_DD, PHASE_RDE = eq.PHASE_X, eq.PHASE_JOINT, eq.PHASE_DD, eq.PHASE_RDE
MOD_QPSK, MOD_16QAM = eq.MOD_QPSK, eq.MOD_16QAM
CORR_LAG = 32  # lags -32 .. 32
CORR_FIRST = 16  # first later symbol of a pair
GUARD_UPDATES = 32
RESTART_XX = eq.RESTART_XX
RESTART_XY = eq.RESTART_XY

# Engine slots of each pass within its round
PASS_ONE_READ = (0, 1)
PASS_TWO_ACC = (22, 23, 24, 25)
PASS_TWO_DECIDE = 26
PASS_TWO_WRITE = 27
PASS_THREE_READ = (7, 8, 9, 10)
PASS_THREE_WRITE = (26, 27, 28, 29)
PASS_THREE_FLIP = 31


def frame_len(p):
    return 2 * p + 64


def log2(n):
    return n.bit_length() - 1


# TRANSFORM OF THE ENGINE
def transform(re, im):
    """Forward N-point transform with block floating point: rows in, natural order and exponent out."""
    re = np.atleast_2d(np.asarray(re, dtype=np.int64))
    im = np.atleast_2d(np.asarray(im, dtype=np.int64))
    n = re.shape[1]
    exponent = np.zeros(re.shape[0], dtype=np.int64)
    for group in (n, n // 4, n // 16, n // 64):
        re, im = cd.section(re, im, group, False)
        re, im, s = cd.bfp(re, im)
        exponent += s
    rev = cd.bitrev(n)
    return re[:, rev], im[:, rev], exponent


def inverse(re, im):
    """Unnormalized inverse by conjugation at both ends, the input one saturating to 16 bits."""
    out_re, out_im, exponent = transform(re, np.minimum(-np.asarray(im, dtype=np.int64), 32767))
    return out_re, -out_im, exponent


def scale(v, r):
    v = np.asarray(v, dtype=np.int64)
    return rnd(v, r) if r >= 0 else v << (-r)


def start_transform(n):
    """Bank words of the start taps: rows xx, xy, yx, yy."""
    return fdeq.start_bank(n)


# PASSES
def error_frame(err_re, err_im, n):
    """Pass one input: 16 * e(j) on frame sample 64 + 2j, zero elsewhere."""
    eps_re = np.zeros(n, dtype=np.int64)
    eps_im = np.zeros(n, dtype=np.int64)
    eps_re[64::2] = 16 * np.asarray(err_re, dtype=np.int64)
    eps_im[64::2] = 16 * np.asarray(err_im, dtype=np.int64)
    return eps_re, eps_im


def pass_one(err_re, err_im, n):
    eps_re, eps_im = error_frame(err_re, err_im, n)
    re, im, e = transform(eps_re, eps_im)
    return re[0], im[0], int(e[0])


def gradient(err_spec, in_spec):
    """Pass two up to the lag vector: g over all N lags and its total exponent.

    g * 2^(exponent + 5 - log2(N)) is the cross-correlation sum of the error and input frames.
    """
    er, ei, e_err = err_spec
    xr, xi, e_in = in_spec
    qr = rnd(er * xr + ei * xi, 15)
    qi = rnd(ei * xr - er * xi, 15)
    qr, qi, e_q = cd.bfp(qr[None, :], qi[None, :])
    gr, gi, e_g = inverse(qr, qi)
    return gr[0], gi[0], int(e_err + e_in + e_q[0] + e_g[0])


def tap_step(err_spec, in_spec, shift, n):
    """Step added to the 65 taps of one filter: sat16(scale(g[m], r)) per component."""
    gr, gi, exponent = gradient(err_spec, in_spec)
    r = shift + log2(n) - 3 - exponent
    return sat(scale(gr[:TAPS], r), 16), sat(scale(gi[:TAPS], r), 16)


def pass_three(taps_re, taps_im, n):
    """Bank words of one filter from its 65 taps."""
    t_re = np.zeros(n, dtype=np.int64)
    t_im = np.zeros(n, dtype=np.int64)
    t_re[:TAPS], t_im[:TAPS] = taps_re, taps_im
    re, im, e = transform(t_re, t_im)
    return sat(re[0] << e[0], 16), sat(im[0] << e[0], 16)


# TAPS
def start_taps():
    taps = {name: [np.zeros(TAPS, dtype=np.int64), np.zeros(TAPS, dtype=np.int64)] for name in FILTERS}
    taps["xx"][0][CENTRE] = START_TAP
    taps["yy"][0][CENTRE] = START_TAP
    return taps


def copy_taps(taps):
    return {name: [h[0].copy(), h[1].copy()] for name, h in taps.items()}


def restart_x(taps, restarts):
    taps["xx"] = [np.zeros(TAPS, dtype=np.int64), np.zeros(TAPS, dtype=np.int64)]
    taps["xy"] = [np.zeros(TAPS, dtype=np.int64), np.zeros(TAPS, dtype=np.int64)]
    taps["xx"][0][CENTRE] = RESTART_XX
    u = (restarts - 1) % 4
    taps["xy"][u % 2][CENTRE] = RESTART_XY if u < 2 else -RESTART_XY


def seed_y(taps):
    xx, xy = taps["xx"], taps["xy"]
    taps["yy"] = [xx[0][::-1].copy(), eq.neg16(xx[1][::-1])]
    taps["yx"] = [eq.neg16(xy[0][::-1]), xy[1][::-1].copy()]


def centroids(taps):
    energy = {name: (h[0] * h[0] + h[1] * h[1]) >> 16 for name, h in taps.items()}
    lag = np.arange(TAPS) - CENTRE
    cx = int(sat(int(np.sum(lag * (energy["xx"] + energy["xy"]))), 16))
    cy = int(sat(int(np.sum(lag * (energy["yx"] + energy["yy"]))), 16))
    return cx, cy


def tap_words(taps):
    words = []
    for name in FILTERS:
        hr, hi = taps[name]
        words += [((int(r) & 0xFFFF) << 16) | (int(i) & 0xFFFF) for r, i in zip(hr, hi)]
    return words


# BLOCK STATISTICS
def block_dispersion(out_x, mod):
    """D = S >> 5 over X symbols 0 to 31."""
    return eq.block_dispersion(out_x, mod) >> 5


def quadrants(block):
    return [np.where(np.asarray(v) >= 0, 1, -1) for v in block]


def block_correlation(out_x, out_y, prev_x, prev_y, p):
    """A_d and B_d for d = -32 .. 32 (index d + 32), later symbols 16 .. P-1, earlier ones reaching into the
    previous valid output block."""
    qx = [np.concatenate([a[-CORR_LAG:], b]) for a, b in zip(quadrants(prev_x), quadrants(out_x))]
    qy = [np.concatenate([a[-CORR_LAG:], b]) for a, b in zip(quadrants(prev_y), quadrants(out_y))]
    j = np.arange(CORR_FIRST, p) + CORR_LAG
    corr_a = np.zeros(2 * CORR_LAG + 1, dtype=np.int64)
    corr_b = np.zeros(2 * CORR_LAG + 1, dtype=np.int64)
    for d in range(-CORR_LAG, CORR_LAG + 1):
        if d >= 0:
            (ar, ai), (br, bi) = (qx[0][j], qx[1][j]), (qy[0][j - d], qy[1][j - d])
        else:
            (ar, ai), (br, bi) = (qy[0][j], qy[1][j]), (qx[0][j + d], qx[1][j + d])
        corr_a[d + CORR_LAG] = np.sum(ar * br + ai * bi)
        corr_b[d + CORR_LAG] = np.sum(ai * br - ar * bi)
    return corr_a, corr_b


def guard_statistic(guard_a, guard_b):
    """M = max over d of |GA_d| + |GB_d|."""
    return int(np.max(np.abs(guard_a) + np.abs(guard_b)))


def guard_limit(p, corr_thresh):
    """M above which the guard re-seeds, as the right side of 65536 * M > limit."""
    return 64 * (p - CORR_FIRST) * corr_thresh


# START-UP SEQUENCE
class Sequence:
    """Phase, counts and the decision of one update (the rules of svl_eq)."""

    guard_updates = GUARD_UPDATES

    def __init__(self):
        self.phase = PHASE_X
        self.count = 0
        self.run = 0
        self.restarts = 0
        self.reseeds = 0
        self.clear_guard()

    def clear_guard(self):
        self.guard_count = 0
        self.guard_a = np.zeros(2 * CORR_LAG + 1, dtype=np.int64)
        self.guard_b = np.zeros(2 * CORR_LAG + 1, dtype=np.int64)

    def guard(self, cfg, match, p):
        """Adds the block's lag sums; True when this update closes a correlated guard."""
        self.guard_a += match[0]
        self.guard_b += match[1]
        self.guard_count += 1
        if self.guard_count < self.guard_updates:
            return False
        statistic = guard_statistic(self.guard_a, self.guard_b)
        self.clear_guard()
        return cfg["corr_thresh"] != 0 and 65536 * statistic > guard_limit(p, cfg["corr_thresh"])

    def decide(self, cfg, disp, match, p):
        """Next phase after an update; returns 'seed', 'reseed', 'restart' or None.

        match is the (A_d, B_d) pair of the update's block."""
        self.count = min(self.count + 1, 65535)
        n = self.count
        q = cfg["mod"] == MOD_16QAM
        dd_en = bool(cfg["dd_en"])
        action = None
        correlated = self.phase != PHASE_X and self.guard(cfg, match, p)
        if correlated:
            action = "reseed"
        elif self.phase == PHASE_X:
            run = min(self.run + 1, 255) if disp < cfg["conv_thresh"] else 0
            conv_count = cfg["conv_count"]
            if conv_count == 0 and n >= max(cfg["cma_x_updates"], 1):
                action = "seed"
            elif conv_count != 0 and run >= conv_count:
                action = "seed"
            elif conv_count != 0 and n >= max(cfg["cma_x_updates"], 1):
                action = "restart"
            else:
                self.run = run
        elif self.phase == PHASE_JOINT:
            done = n >= max(cfg["cma_xy_updates"], 1)
            if done and q:
                self.phase, self.count = PHASE_RDE, 0
            elif done and dd_en:
                self.phase = PHASE_DD
        elif self.phase == PHASE_RDE:
            if not q:
                self.phase = PHASE_JOINT
            elif n >= max(cfg["rde_updates"], 1) and dd_en:
                self.phase = PHASE_DD
        elif not dd_en:
            self.phase = PHASE_RDE if q else PHASE_JOINT
        if action == "seed":
            self.phase = PHASE_JOINT
        elif action == "reseed":
            self.reseeds = (self.reseeds + 1) % 256
        elif action == "restart":
            self.restarts = (self.restarts + 1) % 256
        if action is not None:
            self.count = 0
            self.run = 0
        return action


def step_shift(cfg, phase):
    return {PHASE_X: cfg["mu_cma_shift"], PHASE_JOINT: cfg["mu_cma_shift"], PHASE_DD: cfg["mu_dd_shift"],
            PHASE_RDE: cfg["mu_rde_shift"]}[phase]


# UNIT MODEL
class Update:
    def __init__(self, step, epoch, block_epoch, cfg, phase, spectra, disp, match):
        self.step = step
        self.round = step // ROUND
        self.epoch = epoch
        self.block_epoch = block_epoch
        self.cfg = cfg  # working copy of the marking step, with mod
        self.phase = phase  # phase in force when the block was filtered
        self.spectra = spectra  # (re, im, exponent) of X and of Y
        self.disp = disp
        self.match = match
        self.err_spec = [None, None]
        self.decided_phase = None
        self.taps_after = None  # taps after this update's own step, for the bank check


class FdeqModel:
    """Cycle model of svl_fdeq: feed the ports of each cycle in order, get the outputs of that cycle."""

    sequence_class = Sequence

    def __init__(self, p):
        self.p = p
        self.n = frame_len(p)
        self.history = np.zeros((4, 64), dtype=np.int64)  # x re, x im, y re, y im
        self.last_out = [np.zeros((2, p), dtype=np.int64)] * 2  # previous valid output block, kept over restart
        self.line = {}  # cycle of input -> block at the bin product stage later
        self.out = {}  # record cycle -> output of a block
        self.step = 0
        self.mark_u = None
        self.work_cfg = None
        self.work_epoch = None
        self.decision_cfg = None
        self.filter_mod = None
        self.filter_epoch = None
        self.snapshot = [0] * TAP_WORDS
        self.rdata = 0
        self.centroid = (0, 0, 0)  # centroid_o, centroid_y_o, centroid_joint_o
        self.pulse = False
        self.flips = []  # cycle, update step (None for a refresh), bank check, phase
        self.cycle_now = 0
        self._restart()

    def _restart(self):
        self.taps = start_taps()
        self.bank_re = [None, None]
        self.bank_im = [None, None]
        start_re, start_im = start_transform(self.n)
        for b in range(2):
            self.bank_re[b], self.bank_im[b] = start_re.copy(), start_im.copy()
        self.sel = 0
        self.phase_in_force = PHASE_X
        self.seq = self.sequence_class()
        self.update_count = 0
        self.epoch = getattr(self, "epoch", 0) + 1
        self.updates = []
        self.err_re = np.zeros((2, self.p), dtype=np.int64)
        self.err_im = np.zeros((2, self.p), dtype=np.int64)
        self.collect = set()  # cycles of the error cycles of marked blocks
        self.hold = False
        self.change_cycle = -1
        self.refresh = False
        self.refresh_round = None
        self.read_cycle = {}
        self.pass_three_taps = {}
        self.centroid = (0, 0, 0)

    # FILTER PATH
    def _frame(self, x, y, valid):
        ep = 2 * self.p
        block = np.stack([np.asarray(v, dtype=np.int64) for v in (x[0], x[1], y[0], y[1])])
        frame = np.concatenate([self.history, block], axis=1)
        if valid:
            self.history = block[:, ep - 64:].copy()
        return frame

    def _filter(self, spectra):
        (xr, xi, ex), (yr, yi, ey) = spectra
        bank_re, bank_im = self.bank_re[self.sel], self.bank_im[self.sel]
        (xr, xi), (yr, yi) = fdeq.filter_spectra(xr, xi, ex, yr, yi, ey, bank_re, bank_im)
        return (xr[0], xi[0]), (yr[0], yi[0])

    def cycle(self, inp):
        """inp: x, y ((re, im) of 2P), valid, epoch, cfg (cfg_fdeq_t fields), mod, restart,
        tap_snap, tap_addr, tap_we, tap_wdata, err_valid, err_epoch, err_phase, err_x, err_y ((re, im) of P/4).
        Returns the outputs seen in this cycle."""
        c = self.cycle_now
        self.cycle_now += 1
        record = {"centroid": self.centroid[0], "centroid_y": self.centroid[1], "joint": self.centroid[2],
                  "centroid_valid": int(self.pulse), "rdata": self.rdata}
        record.update(self.out.pop(c, {"valid": 0, "epoch": None, "mode": ERR_NONE, "mark": 0,
                                       "usable": None}))
        self.pulse = False

        # DISPERSION RING AT THE OUTPUT
        if record["valid"]:
            if self.filter_mod is None or record["epoch"] != self.filter_epoch:
                self.filter_mod, self.filter_epoch = int(inp["mod"]), record["epoch"]
            update = record.pop("update", None)
            if update is not None:
                update.disp = block_dispersion(record["x"], self.filter_mod)

        # FRAME AND FORWARD TRANSFORM
        frame = self._frame(inp["x"], inp["y"], inp["valid"])
        f_re = np.stack([frame[0], frame[2]])
        f_im = np.stack([frame[1], frame[3]])
        s_re, s_im, s_exp = fdeq.spectra(f_re, f_im)
        self.line[c] = {"valid": bool(inp["valid"]), "epoch": int(inp["epoch"]),
                        "spectra": ((s_re[0], s_im[0], int(s_exp[0])), (s_re[1], s_im[1], int(s_exp[1])))}

        # BIN PRODUCTS
        block = self.line.pop(c - MULT_STAGE, None)
        out = {"valid": 0, "epoch": None, "mode": ERR_NONE, "mark": 0, "usable": int(self.phase_in_force != PHASE_X)}
        changes = []
        if block is not None:
            out["epoch"] = block["epoch"]
        if block is not None and block["valid"]:
            out["valid"] = 1
            out["mode"] = eq.PHASE_MODE[self.phase_in_force]
            (xr, xi), (yr, yi) = self._filter(block["spectra"])
            out["x"], out["y"] = (xr, xi), (yr, yi)
            changes = self._engine(c, block, out, inp)
            self.last_out = [out["x"], out["y"]]
        self.out[c + LAT - MULT_STAGE] = out

        # ERROR BUFFER
        if inp["err_valid"] and c in self.collect:
            self.collect.discard(c)
            lanes = slice(inp["err_phase"] * (self.p // 4), (inp["err_phase"] + 1) * (self.p // 4))
            for a, key in enumerate(("err_x", "err_y")):
                self.err_re[a, lanes] = inp[key][0]
                self.err_im[a, lanes] = inp[key][1]

        # TAP ACCESS
        addr = int(inp["tap_addr"])
        self.rdata_next = self.snapshot[addr] if addr < TAP_WORDS else 0
        if inp["tap_snap"]:
            self.snapshot = tap_words(self.taps)
        for apply in changes:
            apply()
        if inp["tap_we"] and addr < TAP_WORDS:
            word = int(inp["tap_wdata"])
            re, im = word >> 16, word & 0xFFFF
            re, im = re - (re >> 15 << 16), im - (im >> 15 << 16)
            name = FILTERS[addr // TAPS]
            self.taps[name][0][addr % TAPS] = re
            self.taps[name][1][addr % TAPS] = im
            self._change(c)
            self.refresh = True

        # RESTART
        if inp["restart"]:
            self._restart()
            self.pulse = False
        self.rdata = self.rdata_next
        return record

    def _change(self, c):
        self.epoch += 1
        self.seq.clear_guard()
        self.hold = True
        self.change_cycle = c

    # ENGINE
    def _engine(self, c, block, out, inp):
        """One step: marking and the actions of every pass in this slot. Returns the end-of-cycle writes."""
        k = self.step
        self.step += 1
        slot, round_index = k % ROUND, k // ROUND
        cfg_now = dict(inp["cfg"], mod=int(inp["mod"]))
        changes = []
        x_out, y_out = out["x"], out["y"]

        # WORKING COPY, MARKING COPY AND MARK
        self._load_working(block["epoch"], cfg_now, slot)
        if (slot == S_MARK and (round_index % max(self.mark_u // ROUND, 1)) == 0 and not self.hold
                and not inp["restart"]):
            out["mark"] = 1
            update = Update(k, self.epoch, block["epoch"], self.work_cfg, self.phase_in_force, block["spectra"],
                            None, block_correlation(x_out, y_out, *self.last_out, self.p))
            out["update"] = update
            self.updates.append(update)
            self.collect.update(c + D_E - 4 + cc for cc in range(4))
            waiting = [u for u in self.updates if round_index - u.round <= 4]
            assert len(waiting) <= FIFO_DEPTH, "spectrum FIFO overflow"

        # REFRESH REQUEST
        if slot == 0 and self.refresh:
            self.refresh = False
            self.refresh_round = round_index

        self.updates = [u for u in self.updates if round_index - u.round <= 5]
        passes = {round_index - u.round - 2: u for u in self.updates}
        epoch = self.epoch

        # PASS ONE
        u = passes.get(1)
        if u is not None and slot in PASS_ONE_READ and u.epoch == epoch:
            a = PASS_ONE_READ.index(slot)
            u.err_spec[a] = pass_one(self.err_re[a], self.err_im[a], self.n)

        # PASS TWO
        u = passes.get(2)
        if u is not None and self.refresh_round == round_index:
            u = None
        if u is not None and slot == PASS_TWO_WRITE and getattr(u, "action", None) is not None:
            taps_write = (lambda: restart_x(self.taps, self.seq.restarts)) if u.action == "restart" else (
                lambda: seed_y(self.taps))
            changes.append(taps_write)
            live = u.epoch == epoch
            self._change(c)
            if live:
                u.epoch = self.epoch
                changes.append(lambda u=u: setattr(u, "taps_after", copy_taps(self.taps)))
        elif u is not None and u.epoch == epoch:
            if slot == 0:
                self._load_decision(c, u, cfg_now)
            cfg = self.decision_cfg
            if cfg["freeze"]:
                u.epoch = None
            elif slot in PASS_TWO_ACC:
                f = PASS_TWO_ACC.index(slot)
                name = FILTERS[f]
                if u.phase != PHASE_X or name in ("xx", "xy"):
                    err = u.err_spec[f // 2]
                    spec = u.spectra[f % 2]
                    sr, si = tap_step(err, spec, step_shift(cfg, u.phase), self.n)
                    h = self.taps[name]
                    changes.append(lambda h=h, sr=sr, si=si: self._accumulate(h, sr, si))
            elif slot == PASS_TWO_DECIDE:
                u.action = self.seq.decide(cfg, u.disp, u.match, self.p)
                u.decided_phase = self.seq.phase
            elif slot == PASS_TWO_WRITE:
                changes.append(lambda u=u: setattr(u, "taps_after", copy_taps(self.taps)))

        # PASS THREE
        u = passes.get(3)
        forced = self.refresh_round == round_index
        live = forced or (u is not None and u.epoch == epoch)
        if slot in PASS_THREE_READ:
            f = PASS_THREE_READ.index(slot)
            if f == 0:
                self.pass_three_taps = {}
                self.read_cycle[round_index] = c
            self.pass_three_taps[FILTERS[f]] = [v.copy() for v in self.taps[FILTERS[f]]]
        if live and slot in PASS_THREE_WRITE:
            f = PASS_THREE_WRITE.index(slot)
            wr, wi = pass_three(*self.pass_three_taps[FILTERS[f]], self.n)
            inactive = 1 - self.sel
            changes.append(lambda b=inactive, f=f, wr=wr, wi=wi: self._bank_write(b, f, wr, wi))
        if live and slot == PASS_THREE_FLIP:
            phase = self.phase_in_force if forced else u.decided_phase
            check = None
            if not forced and u is not None and u.taps_after is not None:
                check = all(np.array_equal(u.taps_after[name][i], self.pass_three_taps[name][i])
                            for name in FILTERS for i in range(2))
            changes.append(lambda phase=phase, c=c, u=u, check=check, forced=forced: self._flip(c, phase, u, check,
                                                                                              forced))
        return changes

    def _load_working(self, epoch, cfg_now, slot):
        if self.work_cfg is None or epoch != self.work_epoch:
            self.work_cfg, self.work_epoch = cfg_now, epoch
        if slot == 0:
            self.mark_u = 1 << int(self.work_cfg["u_log2"])

    def _load_decision(self, c, u, cfg_now):
        old_mod = None if self.decision_cfg is None else self.decision_cfg["mod"]
        self.decision_cfg = u.cfg
        if old_mod is not None and old_mod != u.cfg["mod"]:
            self._change(c)
            u.epoch = self.epoch

    def _accumulate(self, h, sr, si):
        h[0] = sat(h[0] + sr, 16)
        h[1] = sat(h[1] + si, 16)

    def _bank_write(self, bank, f, wr, wi):
        self.bank_re[bank][f] = wr
        self.bank_im[bank][f] = wi

    def _flip(self, c, phase, u, check, forced):
        self.sel ^= 1
        if not forced:
            self.update_count = (self.update_count + 1) % (1 << 16)
        self.phase_in_force = phase
        taps = self.pass_three_taps
        cx, cy = centroids(taps)
        self.centroid = (cx, cy, int(phase != PHASE_X))
        self.pulse = True
        round_index = max(self.read_cycle)
        if self.hold and self.read_cycle[round_index] > self.change_cycle:
            self.hold = False
        self.flips.append({"cycle": c, "update": None if forced or u is None else u.step, "check": check,
                           "phase": phase})
