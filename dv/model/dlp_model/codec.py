from dataclasses import dataclass

import numpy as np

from . import crc
from .frontend import cols, full_n, resolve_ncb, selection_positions, sys_cols
from .tables import all_z, base_graph, entry_shift, legal_z

LLR_SCALE = 4.0
NOISELESS_LLR = 64


@dataclass(frozen=True)
class Segmentation:
    tbs: int
    bg: int
    b: int
    c: int
    l: int
    kp: int
    z: int

    @property
    def k(self):
        return sys_cols(self.bg) * self.z

    @property
    def fillers(self):
        return self.k - self.kp

    @property
    def payload(self):
        return self.kp - self.l


def min_z(bg, b, kp):
    if bg == 1:
        kb = 22
    elif b > 640:
        kb = 10
    elif b > 560:
        kb = 9
    elif b > 192:
        kb = 8
    else:
        kb = 6
    return min(z for z in all_z() if kb * z >= kp)


def segment_params(tbs, bg, z=None):
    """Code-block segmentation of 38.212 clause 5.2.2 for a TB of tbs bits."""
    b = tbs + crc.tb_crc_length(tbs)
    kcb = 8448 if bg == 1 else 3840
    if b <= kcb:
        c, l, b_prime = 1, 0, b
    else:
        l = 24
        c = -(-b // (kcb - l))
        b_prime = b + c * l
    if b_prime % c:
        raise ValueError(f"TBS {tbs} does not split into equal code blocks")
    kp = b_prime // c
    if z is None:
        z = min_z(bg, b, kp)
    if not legal_z(z) or sys_cols(bg) * z < kp:
        raise ValueError(f"Z = {z} cannot carry K' = {kp}")
    return Segmentation(tbs, bg, b, c, l, kp, z)


def attach_tb_crc(payload_bits):
    return crc.attach(payload_bits, crc.tb_crc_name(len(payload_bits)))


def code_blocks(tb_with_crc, seg):
    """Info bits c_0..c_{K-1} of every code block, fillers as 0."""
    blocks = np.zeros((seg.c, seg.k), dtype=np.uint8)
    for r in range(seg.c):
        part = tb_with_crc[r * seg.payload:(r + 1) * seg.payload]
        if seg.c > 1:
            part = crc.attach(part, "24B")
        blocks[r, :seg.kp] = part
    return blocks


def _rot(x, s):
    return np.roll(x, -s)


def _rot_inv(x, s):
    return np.roll(x, s)


def ldpc_encode(info, bg, z):
    """Full codeword of Ncols * Z bits (38.212 clause 5.3.2), fillers already 0."""
    graph = base_graph(bg)
    kb = sys_cols(bg)
    word = np.zeros((graph.cols, z), dtype=np.uint8)
    word[:kb] = np.asarray(info, dtype=np.uint8).reshape(kb, z)
    rows = [[(graph.col[e], entry_shift(bg, e, z)) for e in range(graph.row_start[r], graph.row_start[r + 1])]
            for r in range(graph.rows)]

    # core rows: lambda per row from the info columns
    lam = [np.zeros(z, dtype=np.uint8) for _ in range(4)]
    for r in range(4):
        for c, s in rows[r]:
            if c < kb:
                lam[r] ^= _rot(word[c], s)

    # sum of the core rows leaves one parity circulant
    count = {}
    for r in range(4):
        for c, s in rows[r]:
            if c >= kb:
                count[(c, s)] = count.get((c, s), 0) ^ 1
    odd = [key for key, v in count.items() if v]
    if len(odd) != 1:
        raise AssertionError("core parity is not dual diagonal")
    first_col, first_shift = odd[0]
    total = lam[0] ^ lam[1] ^ lam[2] ^ lam[3]
    word[first_col] = _rot_inv(total, first_shift)
    known = {first_col}

    # remaining core columns, one unknown per row
    while len(known) < 4:
        for r in range(4):
            unknown = [(c, s) for c, s in rows[r] if c >= kb and c not in known]
            if len(unknown) != 1:
                continue
            acc = lam[r].copy()
            for c, s in rows[r]:
                if c >= kb and c in known:
                    acc ^= _rot(word[c], s)
            word[unknown[0][0]] = _rot_inv(acc, unknown[0][1])
            known.add(unknown[0][0])

    # extension rows have an identity on their own parity column
    for r in range(4, graph.rows):
        acc = np.zeros(z, dtype=np.uint8)
        own = kb + r
        for c, s in rows[r]:
            if c != own:
                acc ^= _rot(word[c], s)
        word[own] = acc
    return word.reshape(-1)


def rate_match(codeword, seg, ncb, rv, qm, e):
    """Bit selection (5.4.2.1) and bit interleaving (5.4.2.2) of one code block."""
    d = np.asarray(codeword, dtype=np.uint8)[2 * seg.z:]
    sel = d[selection_positions(seg.bg, seg.z, seg.kp, ncb, rv, e)]
    return sel.reshape(qm, e // qm).T.reshape(-1)


def split_e(g, c, qm):
    """E split of 38.212 clause 5.4.2.1 for one layer: (e0, e0_count, e1)."""
    symbols = g // qm
    e0 = qm * (symbols // c)
    e1 = qm * (-(-symbols // c))
    return e0, c - symbols % c, e1


def e_of(r, e0, e0_count, e1):
    return e0 if r < e0_count else e1


def channel_llrs(bits, snr_db, qm, rng):
    """Quantized LLRs of bits sent over AWGN, positive for bit 0."""
    bits = np.asarray(bits, dtype=np.int64)
    if snr_db is None:
        return (1 - 2 * bits) * NOISELESS_LLR
    n0 = 10.0 ** (-snr_db / 10.0)
    amp = 1.0 if qm == 1 else np.sqrt(0.5)
    sigma2 = n0 / 2.0
    y = amp * (1 - 2 * bits) + np.sqrt(sigma2) * rng.standard_normal(bits.size)
    llr = 2.0 * amp * y / sigma2
    return np.clip(np.rint(llr * LLR_SCALE), -128, 127).astype(np.int64)


def pack_bits(bits):
    """Bytes of a bit stream, bit 0 in the MSB of byte 0."""
    return np.packbits(np.asarray(bits, dtype=np.uint8)).tobytes()


def info_bits(hard, seg):
    return np.asarray(hard, dtype=np.uint8).reshape(-1)[:seg.kp]


def encode_stream(payload_bits, seg, ncb, rv, qm, e0, e0_count, e1):
    """Rate-matched bits of a whole transport block, code block after code block."""
    blocks = code_blocks(attach_tb_crc(payload_bits), seg)
    return np.concatenate([rate_match(ldpc_encode(blocks[r], seg.bg, seg.z), seg, ncb, rv, qm, e_of(r, e0, e0_count, e1))
                           for r in range(seg.c)])
