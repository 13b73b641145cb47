import numpy as np

PRBS_LEN = 511
SEED_X = 0x1FF
SEED_Y = 0x130


# PILOT SEQUENCE
def prbs_bits(seed, count):
    bits = [(seed >> k) & 1 for k in range(9)]
    while len(bits) < count:
        bits.append(bits[-4] ^ bits[-9])
    return np.array(bits[:count], dtype=np.int64)


def pilot_bits(pol, count, first=0):
    """Bit pairs (b0, b1) of pilots first .. first+count-1 of polarization pol."""
    seq = prbs_bits(SEED_X if pol == 0 else SEED_Y, PRBS_LEN)
    m = np.arange(first, first + count)
    return seq[(2 * m) % PRBS_LEN], seq[(2 * m + 1) % PRBS_LEN]


def qpsk(b0, b1):
    return ((1 - 2 * np.asarray(b0)) + 1j * (1 - 2 * np.asarray(b1))) / np.sqrt(2)


def pilot_symbols(pol, count, first=0):
    return qpsk(*pilot_bits(pol, count, first))


# QUADRANTS AND BITS
def quadrant(re, im):
    sr, si = int(re < 0), int(im < 0)
    return 2 * si + (sr ^ si)


def bit0(u):
    return ((u >> 1) ^ u) & 1


def bit1(u):
    return (u >> 1) & 1


def rotate(re, im, rot):
    """Multiply by (-j)^rot with saturating negation."""
    def neg(v):
        return np.minimum(-np.asarray(v, dtype=np.int64), 2047)
    re, im = np.asarray(re, dtype=np.int64), np.asarray(im, dtype=np.int64)
    return [(re, im), (im, neg(re)), (neg(re), neg(im)), (neg(im), re)][rot]


ADVANCE_MASKS = [0x028, 0x050, 0x0A0, 0x140, 0x0A1, 0x142, 0x0A5, 0x14A, 0x0B5]


def advance(w):
    return sum((bin(w & mask).count("1") & 1) << i for i, mask in enumerate(ADVANCE_MASKS))


def next_window(w):
    """The window one pilot later."""
    return ((((w >> 6) ^ (w >> 1)) & 1) << 8) | ((((w >> 5) ^ w) & 1) << 7) | (w >> 2)


def lat_pilot(p, eq_fd=False):
    return (256 + p - 1) // p + 6 + int(bool(eq_fd))


def reach(eq_fd):
    """Symbols by which X and Y are realigned: every distance of the 15-tap filters, and in the FD builds the
    largest that the pilot grids tell apart at the smallest spacing."""
    return 15 if eq_fd else 7


# LOCK STATE MACHINE
class PilotTracker:
    def __init__(self):
        self.reset()

    def reset(self):
        self.state = "SEARCH"
        self.off = 0
        self.qh = [0] * 5
        self.fill = 0
        self.alive = 0xF
        self.checks = 0
        self.rot = 0
        self.w = 0
        self.win_cnt = 0
        self.win_err = 0
        self.err_count = 0
        self.slip_count = 0
        self.pend = None  # (rotation, position of the pilot that gave it)

    def start(self, candidates, run):
        if self.state == "SEARCH" and candidates:
            self.state = "VERIFY"
            self.off = min(candidates, key=lambda o: (-int(run[o]), o))
            self.fill = 0
            self.alive = 0xF
            self.checks = 0

    def _verify(self, q, lock_count):
        checked = False
        if self.fill < 5:
            self.fill += 1
        else:
            checked = True
            u = [q] + self.qh
            for r in range(4):
                if not self.alive >> r & 1:
                    continue
                v = [(x - r) % 4 for x in u]
                if not (bit0(v[0]) == bit0(v[2]) ^ bit1(v[5]) and bit1(v[0]) == bit1(v[2]) ^ bit0(v[4])):
                    self.alive &= ~(1 << r)
            self.checks = min(self.checks + 1, 15)
        self.qh = [q] + self.qh[:4]
        if not checked:
            return
        if self.alive == 0:
            self.state = "SEARCH"
        elif self.checks >= max(lock_count, 6) and bin(self.alive).count("1") == 1:
            self.rot = self.alive.bit_length() - 1
            w = 0
            for i in range(5):
                u = (self.qh[i] - self.rot) % 4
                w |= bit1(u) << (8 - 2 * i)
                if i < 4:
                    w |= bit0(u) << (7 - 2 * i)
            self.w = w
            self.win_cnt = 0
            self.win_err = 0
            self.pend = None
            self.state = "LOCK" if w else "SEARCH"
        elif self.checks == 15:
            self.state = "SEARCH"

    def _lock(self, q, err_limit, position):
        """One pilot in LOCK; returns (continue, slip) with slip (change point, old, new) or None."""
        w = self.w
        e0 = ((w >> 5) ^ w) & 1
        e1 = ((w >> 6) ^ (w >> 1)) & 1
        self.w = (e1 << 8) | (e0 << 7) | (w >> 2)
        rho = (q - (2 * e1 + (e0 ^ e1))) % 4
        slip = None
        if rho == self.rot:
            self.pend = None
        elif self.pend is not None and self.pend[0] == rho:
            slip = (self.pend[1], self.rot, rho)
            self.rot = rho
            self.slip_count = min(self.slip_count + 1, 65535)
            self.pend = None
        else:
            self.win_err += 1
            self.err_count = min(self.err_count + 1, 65535)
            self.pend = (rho, position)
        if self.win_err > err_limit:
            self.state = "SEARCH"
            return False, slip
        self.win_cnt += 1
        if self.win_cnt == 64:
            self.win_cnt = 0
            self.win_err = 0
        return True, slip

    def pilot(self, q, lock_count, err_limit, position):
        """Process one pilot at the locked-on offset; returns (continue, slip)."""
        if self.state == "VERIFY":
            self._verify(q, lock_count)
        elif self.state == "LOCK":
            return self._lock(q, err_limit, position)
        return True, None


# TRANSACTION MODEL
class PilotModel:
    """Valid blocks in, corrected blocks, flags and status out.

    block() returns the blocks whose records are final, oldest first. A record stays open for
    the D blocks that follow it, because a slip rewrites the rotation of records still in the
    delay line; release() and flush() close records early, as the output port does.
    """

    def __init__(self, p, eq_fd=False):
        self.p = p
        self.reach = reach(eq_fd)
        self.depth = lat_pilot(p) - 6
        self.epoch = None
        self.spacing = None
        self.cfg = None
        self.held = []
        self.prev = [self._empty_lanes(), self._empty_lanes()]  # T_p
        self.qref = [0, 0]  # Q_o
        self.count = 0
        self.gen = 0
        self.reset_state(32)

    def _empty_lanes(self):
        zero = np.zeros(self.p, dtype=np.int64)
        return {"re": zero, "im": zero, "rot": zero, "flag": zero}

    def reset_state(self, spacing):
        self.spacing = spacing
        self.pos0 = 0
        self.hist = np.zeros((2, spacing), dtype=np.int64)
        self.run = np.zeros((2, spacing), dtype=np.int64)
        self.candidates = [set(), set()]
        self.track = [PilotTracker(), PilotTracker()]
        self.swap = 0
        self.shift = [0, 0]
        self.gen += 1

    def block(self, x, y, epoch, cfg, restart=False, tag=None):
        if self.epoch is None or epoch != self.epoch:
            spacing = min(max(cfg["spacing"], 32), 256)
            if spacing != self.spacing:
                restart = True
            self.cfg = dict(cfg)
            self.cfg_spacing = spacing
        self.epoch = epoch
        spacing = self.cfg_spacing
        lock_count = max(self.cfg["lock_count"], 1)
        err_limit = self.cfg["err_limit"]
        if restart:
            self.reset_state(spacing)
        p = self.p
        number = self.count
        self.count += 1
        pols = (x, y)
        quads = [[quadrant(pols[pol][0][k], pols[pol][1][k]) for k in range(p)] for pol in range(2)]

        # STAGE ONE
        for pol in range(2):
            self.track[pol].start(self.candidates[pol], self.run[pol])
            for k in range(p):
                o = (self.pos0 + k) % spacing
                c = bit0(quads[pol][k]) ^ bit1(quads[pol][k])
                h = int(self.hist[pol, o])
                chk = c ^ (h & 1) ^ (h >> 3 & 1) ^ (h >> 4 & 1) ^ (h >> 8 & 1) ^ (h >> 9 & 1)
                run = int(self.run[pol, o])
                if run < 10:
                    run += 1
                elif chk == 0:
                    run = min(run + 1, 31)
                else:
                    run = 10
                self.run[pol, o] = run
                self.hist[pol, o] = ((h << 1) | c) & 0x3FF

        # LOCK STATE MACHINES
        slips = [[], []]
        for pol in range(2):
            tr = self.track[pol]
            d = (tr.off - self.pos0) % spacing
            for k in range(d, p, spacing):
                if tr.state == "SEARCH":
                    break
                going, slip = tr.pilot(quads[pol][k], lock_count, err_limit, (number, k))
                if slip is not None:
                    slips[pol].append(slip)
                if not going:
                    break
            self.candidates[pol] = {o for o in range(spacing)
                                    if self.run[pol, o] >= 10 + lock_count}

        # X/Y ASSIGNMENT AND REALIGNMENT
        tx, ty = self.track
        if tx.state == "LOCK" and ty.state == "LOCK":
            d = (ty.off - tx.off) % spacing
            if d == 0:
                if ty.w == advance(tx.w):
                    self.swap = 0
                elif tx.w == advance(ty.w):
                    self.swap = 1
            elif 1 <= d <= self.reach or spacing - self.reach <= d:
                ax, ay = advance(tx.w), advance(ty.w)
                if ty.w in (ax, next_window(ax)) or next_window(ty.w) == ax:
                    self.swap = 0
                elif tx.w in (ay, next_window(ay)) or next_window(tx.w) == ay:
                    self.swap = 1
            if 1 <= d <= self.reach:
                self.shift = [d, 0]
            elif d and spacing - self.reach <= d:
                self.shift = [0, spacing - d]
            else:
                self.shift = [0, 0]

        # RECORD AND SLIP REWRITES
        record = {"tag": tag, "number": number, "gen": self.gen, "swap": self.swap, "shift": list(self.shift),
                  "diff_en": int(self.cfg["diff_en"]), "pols": []}
        for pol in range(2):
            tr = self.track[pol]
            locked = tr.state == "LOCK"
            flag = np.zeros(p, dtype=np.int64)
            rot = np.zeros(p, dtype=np.int64)
            if locked:
                flag[np.arange((tr.off - self.pos0) % spacing, p, spacing)] = 1
                rot[:] = tr.rot
                inside = [sl for sl in slips[pol] if sl[0][0] == number]
                if inside:
                    (_, lane), old, _ = inside[0]
                    rot[:lane] = old
            record["pols"].append({"lock": int(locked), "re": np.asarray(pols[pol][0], dtype=np.int64),
                                   "im": np.asarray(pols[pol][1], dtype=np.int64), "rot": rot, "flag": flag})
            earlier = [sl for sl in slips[pol] if sl[0][0] < number]
            if slips[pol] and slips[pol][0] in earlier:
                (start, lane), _, new = slips[pol][0]
                assert number - start <= self.depth, "slip change point beyond the held records"
                for held in self.held:
                    entry = held["pols"][pol]
                    if held["gen"] != self.gen or not entry["lock"] or held["number"] < start:
                        continue
                    entry["rot"] = entry["rot"].copy()
                    entry["rot"][lane if held["number"] == start else 0:] = new
        self.pos0 = (self.pos0 + p) % spacing
        self.held.append(record)
        released = []
        while len(self.held) > self.depth:
            released.append(self._output(self.held.pop(0)))
        return released

    def release(self, tag):
        """Close every open record up to the one with this tag."""
        released = []
        while self.held and any(h["tag"] == tag for h in self.held):
            released.append(self._output(self.held.pop(0)))
        return released

    def flush(self):
        released = [self._output(h) for h in self.held]
        self.held = []
        return released

    def _output(self, record):
        p = self.p
        shifted = []
        for pol in range(2):
            lanes, before, sh = record["pols"][pol], self.prev[pol], record["shift"][pol]
            shifted.append({key: np.concatenate((before[key][p - sh:], lanes[key][:p - sh]))
                            for key in ("re", "im", "rot", "flag")})
            self.prev[pol] = {key: lanes[key] for key in ("re", "im", "rot", "flag")}
        out = {"tag": record["tag"], "lock": [], "flags": [], "sym": []}
        for o in range(2):
            src = 1 - o if record["swap"] else o
            lanes = shifted[src]
            re_out = np.zeros(p, dtype=np.int64)
            im_out = np.zeros(p, dtype=np.int64)
            ref = self.qref[o]
            for k in range(p):
                r = int(lanes["rot"][k])
                if record["diff_en"] and not lanes["flag"][k]:
                    r = ref
                re_out[k], im_out[k] = (int(v) for v in rotate(lanes["re"][k], lanes["im"][k], r))
                if not lanes["flag"][k]:
                    ref = quadrant(lanes["re"][k], lanes["im"][k])
            self.qref[o] = ref
            out["sym"].append((re_out, im_out))
            out["flags"].append(lanes["flag"].copy())
            out["lock"].append(record["pols"][src]["lock"])
        return out

    def status(self):
        return {
            "lock": [int(t.state == "LOCK") for t in self.track],
            "err_count": [t.err_count for t in self.track],
            "slip_count": [t.slip_count for t in self.track],
            "offset": [t.off for t in self.track],
        }
