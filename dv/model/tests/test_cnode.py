import numpy as np

from dlp_model import cnode


def scalar_layer(apps, old, zero, offset):
    """One lane of one layer, written straight from the decode rules."""
    deg = len(apps)
    v = []
    for k in range(deg):
        c_old = 0
        if not zero:
            min1, min2, idx, signs = old
            mag = min2 if k == idx else min1
            mag = max(mag - offset, 0)
            parity = bin(signs).count("1") & 1
            sign = parity ^ ((signs >> k) & 1)
            c_old = -mag if sign else mag
        v.append(max(-511, min(511, apps[k] - c_old)))
    mags = [min(abs(x), 255) for x in v]
    min1 = min(mags)
    idx = mags.index(min1)
    min2 = min(mags[:idx] + mags[idx + 1:])
    signs = sum((1 << k) for k in range(deg) if v[k] < 0)
    new = []
    parity = bin(signs).count("1") & 1
    for k in range(deg):
        mag = min2 if k == idx else min1
        mag = max(mag - offset, 0)
        sign = parity ^ ((signs >> k) & 1)
        new.append(max(-511, min(511, v[k] + (-mag if sign else mag))))
    return (min1, min2, idx, signs), new


def test_layer_matches_scalar():
    rng = np.random.default_rng(1)
    lanes = 64
    for trial in range(40):
        deg = int(rng.integers(3, 20))
        offset = int(rng.integers(0, 16))
        zero = trial % 3 == 0
        apps = rng.integers(-511, 512, size=(deg, lanes))
        if trial % 4 == 1:
            apps = rng.integers(-3, 4, size=(deg, lanes))
        old = cnode.C2vRecord(rng.integers(0, 256, lanes), rng.integers(0, 256, lanes),
                              rng.integers(0, deg, lanes), rng.integers(0, 1 << deg, lanes))
        old.min2 = np.maximum(old.min1, old.min2)
        v = [cnode.v2c(apps[k], old, k, zero, offset) for k in range(deg)]
        rec = cnode.accumulate(v)
        new = [cnode.app_update(v[k], rec, k, offset) for k in range(deg)]
        for lane in range(lanes):
            lane_old = tuple(int(x[lane]) for x in old)
            exp_rec, exp_new = scalar_layer([int(a[lane]) for a in apps], lane_old, zero, offset)
            assert tuple(int(x[lane]) for x in rec) == exp_rec
            assert [int(x[lane]) for x in new] == exp_new


def test_tie_keeps_first_index():
    rec = cnode.accumulate([np.array([5]), np.array([-3]), np.array([3]), np.array([9])])
    assert (int(rec.min1[0]), int(rec.min2[0]), int(rec.idx[0]), int(rec.signs[0])) == (3, 3, 1, 0b0010)


def test_record_packing_round_trip():
    rec = cnode.C2vRecord(np.array([7]), np.array([200]), np.array([18]), np.array([0x5A5A5]))
    word = cnode.pack_record(rec)
    back = cnode.unpack_record(word)
    assert tuple(int(x[0]) for x in back) == (7, 200, 18, 0x5A5A5)
