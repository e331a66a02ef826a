import numpy as np

from dlp_model import frontend


def scalar_recover(llrs, base, bg, z, kp, ncb, rv, qm, e):
    """Straight loop over the emission order, used to check the vectorised model."""
    n = (66 if bg == 1 else 50) * z
    ncb = ncb or n
    k = (22 if bg == 1 else 10) * z
    fill = range(kp - 2 * z, k - 2 * z)
    start = frontend.k0(bg, z, ncb, rv)
    pos = []
    j = 0
    while len(pos) < e:
        p = (start + j) % ncb
        if p not in fill:
            pos.append(p)
        j += 1
    rows = e // qm
    f = [max(-127, x - 256 if x > 127 else x) for x in llrs]
    soft = [0] * ncb if base is None else [max(-127, x) for x in base]
    for j0 in range(0, rows, 64):
        for i in range(qm):
            for jj in range(j0, min(j0 + 64, rows)):
                idx = i * rows + jj
                p = pos[idx]
                soft[p] = max(-127, min(127, soft[p] + f[i + jj * qm]))
    return soft


def test_k0_table():
    assert frontend.k0(1, 384, 0, 0) == 0
    assert frontend.k0(1, 384, 0, 1) == 17 * 384
    assert frontend.k0(2, 96, 4800, 2) == (25 * 4800 // 4800) * 96
    assert frontend.k0(2, 96, 3000, 3) == (43 * 3000 // 4800) * 96


def test_recover_matches_loop():
    rng = np.random.default_rng(3)
    cases = [
        (2, 96, 920, 4800, 2, 4, 2400, False),
        (2, 8, 64, 200, 3, 2, 1000, True),
        (1, 4, 80, 180, 1, 6, 1200, True),
        (2, 2, 18, 0, 3, 1, 333, False),
        (1, 16, 352, 700, 0, 8, 4000, True),
    ]
    for bg, z, kp, ncb, rv, qm, e, combine in cases:
        llrs = rng.integers(-128, 128, size=e)
        ncb_r = ncb or (66 if bg == 1 else 50) * z
        base = rng.integers(-128, 128, size=ncb_r) if combine else None
        got = frontend.recover(llrs, base, bg, z, kp, ncb, rv, qm, e)
        exp = scalar_recover(list(llrs), None if base is None else list(base), bg, z, kp, ncb, rv, qm, e)
        assert list(got) == exp


def test_finalize_and_writeback():
    bg, z, kp, ncb = 2, 8, 64, 300
    soft = np.arange(ncb) % 200 - 100
    values, mask = frontend.finalize_entries(soft, bg, z, kp, ncb)
    assert values.size == 50 * z and mask.sum() == 10 * z - kp
    assert np.all(values[ncb:] == 0)
    app = frontend.app_load(values, mask, bg, z)
    assert app.shape == (52, z) and np.all(app[:2] == 0)
    flat = app.reshape(-1)
    assert np.all(flat[2 * z + kp - 2 * z:2 * z + 8 * z] == 511)
    stored = frontend.harq_writeback(soft, bg, z, kp, ncb)
    assert len(stored) == ncb and stored[kp - 2 * z] == 127 and stored[0] == (-100) & 0xFF
