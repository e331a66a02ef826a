from dataclasses import dataclass

import numpy as np

APP_MAX = 511
MAG_MAX = 255
DEG_MAX = 19


def sat10(x):
    return np.clip(x, -APP_MAX, APP_MAX)


@dataclass
class C2vRecord:
    min1: np.ndarray
    min2: np.ndarray
    idx: np.ndarray
    signs: np.ndarray

    def __iter__(self):
        return iter((self.min1, self.min2, self.idx, self.signs))


def zero_record(lanes):
    zeros = np.zeros(lanes, dtype=np.int64)
    return C2vRecord(zeros.copy(), zeros.copy(), zeros.copy(), zeros.copy())


def _as_record(rec):
    min1, min2, idx, signs = rec
    return (np.asarray(min1, dtype=np.int64), np.asarray(min2, dtype=np.int64),
            np.asarray(idx, dtype=np.int64), np.asarray(signs, dtype=np.int64))


def _parity(signs):
    folded = signs ^ (signs >> 16)
    for shift in (8, 4, 2, 1):
        folded = folded ^ (folded >> shift)
    return folded & 1


def c2v(rec, pos, offset):
    min1, min2, idx, signs = _as_record(rec)
    mag = np.where(idx == pos, min2, min1)
    mag = np.maximum(mag - offset, 0)
    sign = _parity(signs) ^ ((signs >> pos) & 1)
    return np.where(sign == 1, -mag, mag)


def v2c(app, rec_old, pos, zero, offset):
    app = np.asarray(app, dtype=np.int64)
    if zero:
        return sat10(app)
    return sat10(app - c2v(rec_old, pos, offset))


def accumulate(v2c_list):
    values = np.stack([np.asarray(v, dtype=np.int64) for v in v2c_list])
    mags = np.minimum(np.abs(values), MAG_MAX)

    # argmin returns the first position on a tie, as the record needs
    idx = np.argmin(mags, axis=0)
    min1 = np.take_along_axis(mags, idx[None, ...], axis=0)[0]
    rest = mags.copy()
    np.put_along_axis(rest, idx[None, ...], MAG_MAX + 1, axis=0)
    min2 = np.min(rest, axis=0) if len(v2c_list) > 1 else np.full_like(min1, MAG_MAX)

    signs = np.zeros(values.shape[1:], dtype=np.int64)
    for pos in range(values.shape[0]):
        signs |= (values[pos] < 0).astype(np.int64) << pos
    return C2vRecord(min1, min2, idx.astype(np.int64), signs)


def app_update(v2c_value, rec, pos, offset):
    return sat10(np.asarray(v2c_value, dtype=np.int64) + c2v(rec, pos, offset))


def pack_record(rec):
    """Packs a record into the dlp_c2v_rec_t layout, min1 in the low bits."""
    min1, min2, idx, signs = _as_record(rec)
    return min1 | (min2 << 8) | (idx << 16) | (signs << 21)


def unpack_record(word):
    word = np.asarray(word, dtype=np.int64)
    return C2vRecord(word & 0xFF, (word >> 8) & 0xFF, (word >> 16) & 0x1F,
                     (word >> 21) & ((1 << DEG_MAX) - 1))
