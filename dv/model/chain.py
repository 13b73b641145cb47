import numpy as np

from model.pilot import pilot_bits, qpsk

SYM_ONE = 512
QAM16_LEVELS = np.array([-3, -1, 1, 3])


# TRANSMITTER
def gray2(bit_sign, bit_inner):
    """16QAM level of one component: sign bit then inner/outer bit, Gray."""
    return (1 - 2 * bit_sign) * np.where(bit_inner == 0, 3, 1)


def tx_stream(rng, count, mod="qpsk", spacing=None, first=0):
    """Transmitted symbols of both polarizations, unit average power.

    Returns (symbols[2, count], bits[2, count, 4], pilot[count]); symbol n of
    the stream has index first + n, and pilots sit where that index mod spacing is 0.
    """
    index = np.arange(first, first + count)
    pilot = np.zeros(count, dtype=bool) if spacing is None else (index % spacing == 0)
    bits = rng.integers(0, 2, size=(2, count, 4))
    if mod == "qpsk":
        sym = qpsk(bits[..., 0], bits[..., 1])
        bits[..., 2:] = 0
    else:
        sym = (gray2(bits[..., 0], bits[..., 2]) + 1j * gray2(bits[..., 1], bits[..., 3])) / np.sqrt(10)
    if spacing is not None and pilot.any():
        m = index[pilot] // spacing
        for pol in range(2):
            seq0, seq1 = pilot_bits(pol, int(m.max()) + 1)
            bits[pol, pilot, 0] = seq0[m]
            bits[pol, pilot, 1] = seq1[m]
            bits[pol, pilot, 2:] = 0
            sym[pol, pilot] = qpsk(seq0[m], seq1[m])
            if mod != "qpsk":
                sym[pol, pilot] *= 3 / np.sqrt(5)  # outer corner
    return sym, bits, pilot


# CHANNEL
def carrier(count, rng, offset=0.0, linewidth_t=0.0, jitter_amp=0.0, jitter_freq=0.0, phase0=0.0):
    """Carrier phase per symbol: offset and jitter in cycles per symbol, Wiener noise by linewidth times T."""
    n = np.arange(count)
    phase = phase0 + 2 * np.pi * offset * n
    if jitter_amp:
        phase += jitter_amp / jitter_freq * np.sin(2 * np.pi * jitter_freq * n)
    if linewidth_t:
        phase += np.cumsum(rng.normal(0, np.sqrt(2 * np.pi * linewidth_t), count))
    return phase


def awgn(sym, rng, snr_db):
    """Complex noise at SNR = Es/N0, the reference paper's 2/sigma^2 for symbols of power 2."""
    if snr_db is None:
        return sym
    sigma = np.sqrt(1 / 10 ** (snr_db / 10))
    return sym + sigma * (rng.normal(size=sym.shape) + 1j * rng.normal(size=sym.shape)) / np.sqrt(2)


def to_fixed(sym, width=12):
    """Scale unit-power QPSK to components of +/-SYM_ONE and quantize with saturation."""
    scaled = sym * np.sqrt(2) * SYM_ONE
    lim = (1 << (width - 1)) - 1
    re = np.clip(np.floor(scaled.real + 0.5), -lim - 1, lim).astype(np.int64)
    im = np.clip(np.floor(scaled.imag + 0.5), -lim - 1, lim).astype(np.int64)
    return re, im


# VALID PATTERN
def idle_pattern(rng, cycles, p, density=1.0):
    """Valid flags with single idles at least 2P cycles apart, as the EB emits them.

    density 1.0 places an idle every 2P + 1 .. 3P cycles, lower values space them further.
    """
    valid = np.ones(cycles, dtype=bool)
    t = int(rng.integers(1, 2 * p))
    while t < cycles:
        valid[t] = False
        gap = 2 * p + 1 + int(rng.integers(0, p))
        t += int(gap / max(density, 1e-3))
    return valid


# TWO SAMPLES PER SYMBOL
def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * beta * t)
    denom = 1 - (2 * beta * t) ** 2
    edge = np.abs(denom) < 1e-9
    out[~edge] /= denom[~edge]
    out[edge] = np.pi / 4 * np.sinc(1 / (2 * beta))
    return out


def two_sps(sym, beta=0.25, span=10):
    """Raised-cosine pulses sampled at T/2; even samples are the symbol centres."""
    up = np.zeros(sym.shape[:-1] + (2 * sym.shape[-1],), dtype=complex)
    up[..., ::2] = sym
    taps = raised_cosine(np.arange(-2 * span, 2 * span + 1) / 2, beta)
    return np.apply_along_axis(lambda v: np.convolve(v, taps)[2 * span:2 * span + v.size], -1, up)


def jones(theta, phi1, phi2):
    return np.array([[np.cos(theta) * np.exp(1j * phi1), -np.sin(theta) * np.exp(-1j * phi2)],
                     [np.sin(theta) * np.exp(1j * phi2), np.cos(theta) * np.exp(-1j * phi1)]])


def quantize(z, rms, width, rng=None, noise=0.0):
    """Scale to an RMS per component, add noise in LSB and round with saturation."""
    z = z * rms / np.sqrt(np.mean(np.abs(z) ** 2) / 2)
    if rng is not None and noise:
        z = z + noise * (rng.normal(size=z.shape) + 1j * rng.normal(size=z.shape))
    lim = 1 << (width - 1)
    return (np.clip(np.floor(z.real + 0.5), -lim, lim - 1).astype(np.int64),
            np.clip(np.floor(z.imag + 0.5), -lim, lim - 1).astype(np.int64))


# CHAIN MODEL
PILOT_STAT_LAG = 4  # cycles from a pilot input block to its stat_o


def lat_pilot(p, eq_fd=False):
    from model import pilot
    return pilot.lat_pilot(p, eq_fd)


class ChainModel:
    """Every unit model connected as in svl_top, the front half in batch and the rest cycle by cycle.

    cfgs holds one configuration per cycle: a dict with mod and the unit entries fe (FeConfig),
    cd (dict bypass, bank), tl (TloopConfig) and eq, foe, cpr, pilot, demap (dicts of their
    struct fields). epoch and restart are the register block's outputs per cycle.
    """

    def __init__(self, p, eq_fd=False):
        self.p = p
        self.eq_fd = bool(eq_fd)

    def front(self, lanes, epoch, cfgs, restart, coef=None, trace=None):
        from model.cd import CdModel
        from model.fe import LAT_FE, FeModel
        from model.tloop import TimingGroup
        p, cycles = self.p, len(lanes)
        ep = 2 * p
        fe = FeModel(p).run(lanes, epoch, [c["fe"] for c in cfgs], restart)

        # the loops behind the front end stay in restart from the cycle after LOS rises to the cycle it falls
        los = np.asarray(fe["los_trace"][:cycles], dtype=bool)
        self.loop_restart = np.asarray(restart, dtype=bool) | np.concatenate(([False], los[:-1]))
        x = np.zeros((cycles, ep), dtype=complex)
        y = np.zeros((cycles, ep), dtype=complex)
        x[LAT_FE:] = fe["x"][:cycles - LAT_FE]
        y[LAT_FE:] = fe["y"][:cycles - LAT_FE]
        valid = np.arange(cycles) >= LAT_FE
        cd_epoch = np.concatenate((np.zeros(LAT_FE, dtype=np.int64), np.asarray(epoch)[:cycles - LAT_FE]))
        coef = coef or {}
        cd = CdModel(p).run(x, y, valid, cd_epoch, [c["cd"]["bypass"] for c in cfgs],
                            [c["cd"]["bank"] for c in cfgs], **coef)
        if trace is not None:
            trace["fe"] = {"x": x, "y": y, "valid": valid, "epoch": cd_epoch}
            trace["cd"] = cd
        group = TimingGroup(p)
        eb = []
        tl_lock = np.zeros(cycles, dtype=bool)
        tl_metric = np.zeros(cycles, dtype=np.int64)
        timeout = np.zeros(cycles, dtype=bool)
        for c in range(cycles):
            bus = np.stack([cd["x"][c].real, cd["x"][c].imag, cd["y"][c].real, cd["y"][c].imag]).astype(np.int64)
            loop, _, out = group.step(bus, bool(cd["valid"][c]), int(cd["epoch"][c]), bool(self.loop_restart[c]),
                                      cfgs[c]["tl"])
            tl_lock[c], tl_metric[c], timeout[c] = loop["lock"], loop["lock_metric"], loop["acq_restart"]
            eb.append(out)

        # the acquisition time-out restarts the units behind the EB in the cycle of its pulse, as a relock does
        self.back_restart = self.loop_restart | timeout
        if trace is not None:
            trace["tl"] = {"lock": tl_lock, "metric": tl_metric, "acq_restart": timeout,
                           "restarts": int(timeout.sum())}
        return eb

    def run(self, lanes, epoch, cfgs, restart=None, eb=None, coef=None, trace=None):
        """Returns the EB outputs and the demapper's beats in order; trace collects unit outputs.

        A beat carries the cycle its block entered the demapper. With tready held high it is on
        the AXI4-Stream port six cycles later, and demap.fifo_cycles gives drops under backpressure.
        """
        from model import cpr, demap, eq, fdeq_adapt, foe, pilot
        p, cycles = self.p, len(lanes) if eb is None else len(eb)
        restart = np.zeros(cycles, dtype=bool) if restart is None else np.asarray(restart, dtype=bool)
        if eb is None:
            eb = self.front(lanes, epoch, cfgs, restart, coef, trace)
            restart = self.back_restart
        lp = lat_pilot(p, self.eq_fd)
        eq_model = fdeq_adapt.FdeqModel(p) if self.eq_fd else eq.EqModel(p)
        foe_model, cpr_model = foe.FoeModel(p), cpr.CprModel(p, self.eq_fd)
        pilot_model, demap_model = pilot.PilotModel(p, self.eq_fd), demap.DemapModel(p)
        if trace is not None:
            trace["units"] = {"eq": eq_model, "cpr": cpr_model, "pilot": pilot_model}
        eq_out, foe_out, cpr_out, cpr_err, pilot_out = {}, {}, {}, {}, {}
        beats = []
        cpr_state = {"pending": None, "restart": False, "epoch": None, "cfg": None}
        pilot_state = {"restart": False}
        pilot_lock = [0, 0]
        pilot_epoch = {}
        demap_state = {"restart": False, "epoch": None, "working": None}
        for c in range(cycles):
            cfg = cfgs[c]

            # equalizer, with the error returned by the CPR for its input of cycle c - 44
            data = eb[c].data
            inp = {"valid": bool(eb[c].valid), "epoch": int(eb[c].epoch), "x": (data[0], data[1]),
                   "y": (data[2], data[3])}
            if self.eq_fd:
                eq_out[c] = self._fdeq_cycle(eq_model, inp, cpr_err.pop(c, None), cfg, bool(restart[c]))
                if trace is not None:
                    trace.setdefault("eq", []).append(eq_out[c])
            else:
                err = cpr_err.get(c - eq.ACC_STAGE)
                eq_out[c + eq.LAT] = eq_model.cycle(c, inp, err, dict(cfg["eq"], mod=cfg["mod"]),
                                                    restart=bool(restart[c]))
                if trace is not None:
                    trace.setdefault("eq", []).append(eq_out[c + eq.LAT])

            # frequency offset
            rec = eq_out.pop(c, None)
            if rec is not None and rec["valid"]:
                result = foe_model.cycle(True, rec["epoch"], bool(rec["usable"]), rec["out"][0], rec["out"][1],
                                         cfg["foe"], restart=bool(restart[c]))
                foe_out[c + foe.LAT] = dict(rec, out=result[:2], ph0=result[2], dw=result[3])
                if trace is not None:
                    trace.setdefault("foe", []).append(foe_out[c + foe.LAT])
            else:
                foe_model.cycle(False, 0, False, None, None, cfg["foe"], restart=bool(restart[c]))
                foe_out[c + foe.LAT] = rec

            # carrier phase, one block late for the V&V lookahead
            rec = foe_out.pop(c, None)
            cpr_state["restart"] |= bool(restart[c - 1]) if c else False
            if rec is not None and rec["valid"]:
                if cpr_state["epoch"] is None or rec["epoch"] != cpr_state["epoch"]:
                    cpr_state["epoch"], cpr_state["cfg"] = rec["epoch"], dict(cfg["cpr"], mod=cfg["mod"])
                pending = cpr_state["pending"]
                if pending is not None:
                    self._cpr_block(cpr_model, pending, rec, cpr_out, cpr_err, trace, cpr_state["cfg"]["mod"],
                                    self.eq_fd)
                if cpr_state["restart"]:
                    cpr_model.restart()
                    cpr_state["restart"] = False
                cpr_state["pending"] = dict(rec, cycle=c, cfg=cpr_state["cfg"])
            elif rec is not None:
                cpr_out[c + cpr.LAT_OUT] = {"valid": False, "epoch": rec["epoch"]}

                # the four error cycles of a marked block go on through idles
                if not self.eq_fd:
                    cpr_err[c + cpr.LAT_ERR] = {"valid": False, "epoch": rec["epoch"]}

            # pilot sync, whose records stay open while a slip may still rewrite them
            pilot_state["restart"] |= bool(restart[c])
            rec = cpr_out.pop(c, None)
            released = []
            if rec is not None and rec["valid"]:
                pilot_epoch[c + lp] = rec["epoch"]
                released = pilot_model.block(rec["out"][0], rec["out"][1], rec["epoch"], cfg["pilot"],
                                             pilot_state["restart"], tag=c + lp)
                pilot_state["restart"] = False

                # a pilot lock fall shows on stat_o four cycles later and re-arms the CPR aid
                for pol, lock in enumerate(pilot_model.status()["lock"]):
                    if pilot_lock[pol] and not lock:
                        cpr_model.pilot_loss(pol, c + PILOT_STAT_LAG)
                    pilot_lock[pol] = lock
            if c in pilot_epoch:
                released += pilot_model.release(c)
            for out in released:
                (ox, oy), (fx, fy) = out["sym"], out["flags"]
                pilot_out[out["tag"]] = {"valid": True, "epoch": pilot_epoch.pop(out["tag"]), "x": ox, "y": oy,
                                         "fx": fx, "fy": fy, "lock": out["lock"]}
                if trace is not None:
                    trace.setdefault("pilot", []).append(pilot_out[out["tag"]])

            # demapper
            demap_state["restart"] |= bool(restart[c])
            rec = pilot_out.pop(c, None)
            if rec is not None:
                if demap_state["restart"]:
                    demap_model.restart()
                    demap_state["restart"] = False
                if demap_state["epoch"] is None or rec["epoch"] != demap_state["epoch"]:
                    demap_state["epoch"] = rec["epoch"]
                    demap_state["working"] = (cfg["mod"], cfg["demap"]["noise_shift"])
                mod, shift = demap_state["working"]
                tdata, tuser = demap_model.block(rec["x"], rec["y"], rec["fx"], rec["fy"], mod, shift, rec["lock"])
                beats.append({"cycle": c, "tdata": tdata, "tuser": tuser})
        return {"beats": beats, "eb": eb}

    def _fdeq_cycle(self, model, inp, err, cfg, restart):
        """One cycle of svl_fdeq with the error ports of that cycle; its record in the EQ form."""
        inp = dict(inp, cfg=cfg["fdeq"], mod=cfg["mod"], restart=restart, tap_snap=False, tap_addr=0, tap_we=False,
                   tap_wdata=0)
        if err is None:
            inp.update(err_valid=False, err_epoch=0, err_phase=0, err_x=None, err_y=None)
        else:
            inp.update(err_valid=True, err_epoch=err["epoch"], err_phase=err["phase"], err_x=err["x"],
                       err_y=err["y"])
        rec = model.cycle(inp)
        if rec["valid"]:
            rec["out"] = (rec["x"], rec["y"])
        return rec

    @staticmethod
    def _cpr_block(model, block, nxt, out, err, trace, next_mod, eq_fd=False):
        from model import cpr
        (x, y) = block["out"]
        mark = bool(block.get("mark")) if eq_fd else False
        result, errors, phase = model.block((x, y), nxt["out"], block["mode"], block["ph0"], block["dw"],
                                            block["cfg"], next_mod, cycle=block["cycle"], mark=mark)
        c = block["cycle"]
        out[c + cpr.LAT_OUT] = {"valid": True, "epoch": block["epoch"], "out": result}
        if trace is not None:
            trace.setdefault("cpr", []).append(result)
        if not eq_fd:
            err[c + cpr.LAT_ERR] = {"valid": True, "epoch": block["epoch"], "x": errors[0], "y": errors[1],
                                    "phase": phase}
            return

        # a marked block returns a quarter of its lanes per cycle
        if mark:
            quarter = len(x[0]) // 4
            for part in range(4):
                lanes = slice(part * quarter, (part + 1) * quarter)
                err[c + cpr.LAT_ERR + part] = {
                    "valid": True, "epoch": block["epoch"], "phase": part,
                    "x": (errors[0][0][lanes], errors[0][1][lanes]), "y": (errors[1][0][lanes], errors[1][1][lanes])}


def config_from_word(word, structs=None):
    """Unit configurations for ChainModel.run from a packed cfg_t value (the register block's cfg_o)."""
    from model.fe import FeConfig
    from model.tloop import TloopConfig
    from tb.bus import pkg_structs, unpack_struct
    structs = structs or pkg_structs()
    top = unpack_struct(structs["cfg_t"], word)
    unit = {name: unpack_struct(structs[f"cfg_{name}_t"], top[name])
            for name in ("fe", "cd", "tl", "eq", "fdeq", "foe", "cpr", "pilot", "demap")}
    fe = unit["fe"]
    deskew = [(fe["deskew"] >> (5 * lane)) & 31 for lane in range(4)]
    return {
        "mod": top["mod"],
        "fe": FeConfig(deskew, fe["dc_en"], fe["dc_shift"], fe["agc_en"], fe["agc_target"], fe["agc_shift"]),
        "cd": unit["cd"],
        "tl": TloopConfig(**unit["tl"]),
        "eq": unit["eq"], "fdeq": unit["fdeq"], "foe": unit["foe"], "cpr": unit["cpr"], "pilot": unit["pilot"],
        "demap": unit["demap"],
    }
