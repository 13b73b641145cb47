import numpy as np

LLR_W = 6
SLOTS = 4


def decode_llr(tdata_words, p):
    """LLRs of a list of beats as int array (beats, P, 2, 4): symbol, polarization, slot."""
    width = p * 2 * SLOTS * LLR_W
    raw = b"".join(int(w).to_bytes(width // 8, "little") for w in tdata_words)
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
    bits = bits.reshape(len(tdata_words), p * 2 * SLOTS, LLR_W).astype(np.int64)
    value = (bits << np.arange(LLR_W)).sum(axis=2)
    value = np.where(value >= 1 << (LLR_W - 1), value - (1 << LLR_W), value)
    return value.reshape(len(tdata_words), p, 2, SLOTS)


def decode_flags(tuser_words, p):
    """Pilot flags (beats, P, 2) and the format field of each beat."""
    tuser = [int(w) for w in tuser_words]
    flags = np.array([[(w >> (2 * k + pol)) & 1 for k in range(p) for pol in range(2)] for w in tuser])
    fmt = np.array([(w >> (2 * p)) & 3 for w in tuser])
    return flags.reshape(len(tuser), p, 2).astype(bool), fmt


def hard_bits(llr):
    """Hard decision of each LLR: a negative value means bit 1."""
    return (llr < 0).astype(np.int64)


def symbol_codes(bits, count=2):
    """One integer per symbol from its first `count` bits, for alignment."""
    return sum(bits[..., s] << s for s in range(count))


def find_alignment(out_codes, tx_codes, probe=64):
    """Offsets d with out[j] == tx[d + j] over the first `probe` output symbols."""
    if len(out_codes) < probe or len(tx_codes) < probe:
        return []
    windows = np.lib.stride_tricks.sliding_window_view(tx_codes, probe)
    hits = np.nonzero((windows == out_codes[:probe]).all(axis=1))[0]
    return [int(h) for h in hits]


def compare(out_bits, tx_bits, offset):
    """Bit errors of an aligned output stream (symbols, slots) against tx (symbols, slots)."""
    span = min(len(out_bits), len(tx_bits) - offset)
    ref = tx_bits[offset:offset + span, :out_bits.shape[1]]
    return np.nonzero((out_bits[:span] != ref).any(axis=1))[0], span
