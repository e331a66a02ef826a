import numpy as np

from .cnode import APP_MAX

LLR_MAX = 127
ROW_BLOCK = 64

K0_NUM = {1: (0, 17, 33, 56), 2: (0, 13, 25, 43)}


def cols(bg):
    return 68 if bg == 1 else 52


def sys_cols(bg):
    return 22 if bg == 1 else 10


def full_n(bg, z):
    return (66 if bg == 1 else 50) * z


def sat8(x):
    return np.clip(x, -LLR_MAX, LLR_MAX)


def to_signed8(values):
    """Reads bytes or ints as 8-bit two's complement, with -128 taken as -127."""
    values = np.asarray(values, dtype=np.int64)
    values = np.where(values > 127, values - 256, values)
    return np.maximum(values, -LLR_MAX)


def resolve_ncb(bg, z, ncb):
    return full_n(bg, z) if ncb == 0 else ncb


def k0(bg, z, ncb, rv):
    ncb = resolve_ncb(bg, z, ncb)
    if rv == 0:
        return 0
    n = full_n(bg, z)
    return (K0_NUM[bg][rv] * ncb // n) * z


def filler_range(bg, z, kp):
    """Filler positions of the circular buffer, as a half-open range of d indices."""
    k = sys_cols(bg) * z
    return kp - 2 * z, k - 2 * z


def selection_positions(bg, z, kp, ncb, rv, e):
    """d position of every e_k, k = 0..E-1 (bit selection of 38.212 5.4.2.1)."""
    ncb = resolve_ncb(bg, z, ncb)
    fill_lo, fill_hi = filler_range(bg, z, kp)
    walk = (k0(bg, z, ncb, rv) + np.arange(ncb)) % ncb
    walk = walk[(walk < fill_lo) | (walk >= fill_hi)]
    return walk[np.arange(e) % walk.size]


def deinterleave_index(e, qm):
    """Index into the received stream f of every e_k (38.212 5.4.2.2)."""
    rows = e // qm
    k = np.arange(e)
    i, j = k // rows, k % rows
    return i + j * qm


def emission_order(e, qm):
    """e indices in the order the front end adds them to the soft buffer."""
    rows = e // qm
    order = []
    for j0 in range(0, rows, ROW_BLOCK):
        j1 = min(j0 + ROW_BLOCK, rows)
        for i in range(qm):
            order.append(i * rows + np.arange(j0, j1))
    if not order:
        return np.zeros(0, dtype=np.int64)
    return np.concatenate(order)


def recover(llrs, base, bg, z, kp, ncb, rv, qm, e):
    ncb = resolve_ncb(bg, z, ncb)
    llrs = to_signed8(llrs)
    if llrs.size != e:
        raise ValueError(f"expected {e} LLRs, got {llrs.size}")
    if e % qm:
        raise ValueError("E must be a multiple of Qm")

    if base is None:
        soft = np.zeros(ncb, dtype=np.int64)
    else:
        soft = to_signed8(base).copy()
        if soft.size != ncb:
            raise ValueError(f"expected {ncb} base bytes, got {soft.size}")

    positions = selection_positions(bg, z, kp, ncb, rv, e)
    received = llrs[deinterleave_index(e, qm)]
    order = emission_order(e, qm)
    positions = positions[order]
    received = received[order]

    # sat8 makes the order of repeated contributions matter, so each
    # position takes its contributions in rank order, one rank per pass
    sorted_index = np.argsort(positions, kind="stable")
    sorted_pos = positions[sorted_index]
    group_start = np.r_[0, np.flatnonzero(np.diff(sorted_pos)) + 1]
    group_len = np.diff(np.r_[group_start, sorted_pos.size])
    rank = np.arange(sorted_pos.size) - np.repeat(group_start, group_len)
    for r in range(int(rank.max()) + 1 if rank.size else 0):
        pick = sorted_index[rank == r]
        soft[positions[pick]] = sat8(soft[positions[pick]] + received[pick])
    return soft


def filler_mask(bg, z, kp, count):
    fill_lo, fill_hi = filler_range(bg, z, kp)
    q = np.arange(count)
    return (q >= fill_lo) & (q < fill_hi)


def finalize_entries(soft, bg, z, kp, ncb):
    ncb = resolve_ncb(bg, z, ncb)
    count = (cols(bg) - 2) * z
    values = np.zeros(count, dtype=np.int64)
    used = min(ncb, count)
    values[:used] = np.asarray(soft, dtype=np.int64)[:used]
    return values, filler_mask(bg, z, kp, count)


def app_load(values, mask, bg, z):
    """APP words of all columns, shape (Ncols, Z), from finalize entries."""
    app = np.zeros(cols(bg) * z, dtype=np.int64)
    app[2 * z:] = np.where(mask, APP_MAX, values)
    return app.reshape(cols(bg), z)


def harq_writeback(soft, bg, z, kp, ncb):
    ncb = resolve_ncb(bg, z, ncb)
    stored = np.asarray(soft, dtype=np.int64)[:ncb].copy()
    stored[filler_mask(bg, z, kp, ncb)] = LLR_MAX
    return bytes((stored & 0xFF).astype(np.uint8))
