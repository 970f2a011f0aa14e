"""Self-checks of the bit-accurate model and the double-precision reference."""

import os
import sys

for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
from gsic_model import floatref, numerics as nm  # noqa: E402
from gsic_model.constellation import TABLES  # noqa: E402
from test_txn import localparams  # noqa: E402


def rayleigh(rng, ant, layers, amp=0.25):
    return amp * np.sqrt(0.5) * (rng.standard_normal((ant, layers))
                                 + 1j * rng.standard_normal((ant, layers)))


def random_prb(seed, ant=64, layers=8, qam=None, snr_db=10.0, n_re=32):
    rng = np.random.default_rng(seed)
    qam = list(rng.integers(0, 4, layers)) if qam is None else qam
    h = rayleigh(rng, ant, layers, 0.25 / np.sqrt(layers))
    bits = [rng.integers(0, 2, (n_re, TABLES[q].qm)) for q in qam]
    x = np.stack([TABLES[qam[l]].modulate(bits[l]) for l in range(layers)], 1)
    sigma2 = np.mean(np.abs(h) ** 2) / 10 ** (snr_db / 10)
    y = x @ h.T + np.sqrt(sigma2 / 2) * (rng.standard_normal((n_re, ant))
                                         + 1j * rng.standard_normal((n_re, ant)))
    return h, y, sigma2, qam, np.concatenate(bits, axis=1)


def run_fixed(h, y, sigma2, qam, op="SIC"):
    return nm.detect_prb(accuracy.to_codes(h), accuracy.to_codes(y),
                         accuracy.sigma2_code(sigma2), op, qam, trace=True)


def cplx(a):
    return a[..., 0].astype(float) + 1j * a[..., 1].astype(float)


# Primitives

def test_rounding_and_saturation():
    assert nm.rnd(3, 1) == 2 and nm.rnd(-3, 1) == -1 and nm.rnd(-5, 1) == -2
    assert nm.rnd(5, 0) == 5 and nm.rnd(5, -2) == 20
    x = np.array([-5, -3, 3, 5, 7], dtype=np.int64)
    assert list(nm.rnd_arr(x, 1)) == [nm.rnd(v, 1) for v in x]
    assert list(nm.rnd_arr(x, np.array([2, 0, -1, 1, 3]))) == [-1, -3, 6, 3, 1]
    assert nm.sat(1 << 20, 18) == (1 << 17) - 1 and nm.sat(-(1 << 20), 18) == -(1 << 17) + 1
    assert list(nm.bitlen_arr(np.array([0, 1, 255, 256]))) == [0, 1, 8, 9]


def test_recip_every_mantissa():
    seeds = [1008, 978, 950, 923, 898, 874, 851, 830, 809, 790, 771, 753, 736, 720, 705,
             690, 676, 662, 649, 636, 624, 612, 601, 590, 580, 570, 560, 551, 542, 533,
             524, 516]
    assert nm.RECIP_SEED == seeds
    worst = 0.0
    for x in range(1 << 17, 1 << 18, 7):
        r, n, flag = nm.recip(x)
        assert n == 18 and not flag and (1 << 16) <= r < (1 << 17)
        worst = max(worst, abs(r - 2.0 ** 34 / x))
    assert worst <= 1.0
    # small inputs share the mantissa path
    for x in (1, 2, 3, 5, 100, 65535):
        r, n, _ = nm.recip(x)
        assert abs(r / 2.0 ** (16 + n) - 1.0 / x) <= 2.0 ** -16 / x
    assert nm.recip(0) == (nm.recip(1)[0], 1, True)


# Double-precision reference against numpy.linalg

def test_float_reference_against_linalg():
    h, y, sigma2, qam, _ = random_prb(11, layers=6)
    ref = floatref.mmse_sic(h, y, sigma2, "SIC", qam)
    a = h.conj().T @ h + sigma2 * np.eye(6)
    assert np.allclose(ref["P"], np.linalg.inv(a))
    lower, d = floatref.ldl(a)
    assert np.allclose(lower @ np.diag(d) @ lower.conj().T, a)
    # each downdate equals the inverse of the matrix without the detected layers
    detected = []
    for st in ref["stages"][:-1]:
        detected.append(st["layer"])
        rest = [l for l in range(6) if l not in detected]
        sub = np.linalg.inv(a[np.ix_(rest, rest)])
        assert np.allclose(st["P_after"][np.ix_(rest, rest)], sub)
    # stage 0 filter is the unbiased MMSE estimate on the grid
    st = ref["stages"][0]
    k = st["layer"]
    x = (np.linalg.inv(a) @ (h.conj().T @ y.T))[k] / st["mu"] * np.sqrt(TABLES[qam[k]].norm)
    assert np.allclose(ref["est"][:, k], x)
    # ordering: smallest diagonal of the current inverse
    seen = []
    for st in ref["stages"]:
        rest = [l for l in range(6) if l not in seen]
        diag = [st["P_before"][l, l].real for l in rest]
        assert st["layer"] == rest[int(np.argmin(diag))]
        seen.append(st["layer"])


# Integer path invariants

def test_array_and_exponent():
    h, y, sigma2, qam, _ = random_prb(12, layers=5)
    hq, yq = accuracy.to_codes(h), accuracy.to_codes(y)
    code = accuracy.sigma2_code(sigma2)
    _, tr = nm.detect_prb(hq, yq, code, "SIC", qam, trace=True)
    hc = hq[..., 0].astype(object) + 1j * hq[..., 1].astype(object)
    g_exact = np.array([[sum((hc[a, i].conjugate() * hc[a, j]) for a in range(64))
                         for j in range(5)] for i in range(5)])
    assert np.all(cplx(tr["G_raw"]) == g_exact.astype(complex))
    m = max(int(tr["G_raw"][i, i, 0]) for i in range(5)) + code
    assert tr["m"] == m and tr["k"] == m.bit_length() - 16
    assert (1 << 15) <= nm.rnd(m, tr["k"]) <= (1 << 16)
    g = cplx(tr["G"])
    assert np.all(g == g.conj().T)
    assert tr["sigma2p"] == max(16, nm.rnd(code, tr["k"]))


def test_sigma2_floor():
    """sigma2' = max(SIGMA2_MIN, rnd(sigma2, k)) with SIGMA2_MIN = 16 in the
    model and in rtl/gsic_defs.vh, on both sides of the floor and in every
    op. The floor leaves k alone, and op SOFT with all-zero priors loads
    every layer with sigma2' on either side of it."""
    assert nm.SIGMA2_MIN == localparams()["SIGMA2_MIN"] == 16
    h, y, _, qam, _ = random_prb(12, layers=5)
    hq, yq = accuracy.to_codes(h), accuracy.to_codes(y)
    seen = set()
    for code in (1, 1 << 14, 1 << 17, (1 << 17) + (1 << 16), 1 << 18, 1 << 20, 1 << 24):
        for op in ("SIC", "MMSE", "SOFT"):
            soft = dict(priors=np.zeros((12, sum(TABLES[q].qm for q in qam)), dtype=np.int64)) if op == "SOFT" else {}
            _, tr = nm.detect_prb(hq, yq[:12], code, op, qam, trace=True, **soft)
            m = max(int(tr["G_raw"][i, i, 0]) for i in range(5)) + code
            assert tr["k"] == m.bit_length() - 16
            shifted = nm.rnd(code, tr["k"])
            assert tr["sigma2p"] == max(16, shifted) and tr["floor_binds"] == (shifted < 16)
            order = tr["order"]
            assert np.all(tr["A"][range(5), range(5), 0] == tr["G"][order, order, 0] + tr["sigma2p"])
            seen.add((shifted < 16, shifted == 16))
    assert seen == {(True, False), (False, True), (False, False)}


def test_sic_and_mmse_keep_their_loads(monkeypatch):
    """SIC and MMSE load every layer with sigma2' on both sides of the
    floor, and their bytes and traces are those of the loads max(sigma2',
    rnd(lam_i, k)) without the SOFT rule where the floor binds."""
    rng = np.random.default_rng(140)
    runs = []
    for number in range(12):
        layers = (3, 8, 16)[number % 3]
        h, y, _, qam, _ = random_prb(140 + number, layers=layers, n_re=12)
        hq, yq = accuracy.to_codes(h), accuracy.to_codes(y)
        for code in (int(rng.integers(1, 1 << 14)), int(rng.integers(1 << 18, 1 << 24))):
            for op in ("SIC", "MMSE"):
                llr, tr = nm.detect_prb(hq, yq, code, op, qam, trace=True)
                assert np.all(tr["lamp"] == tr["sigma2p"])
                runs.append(((hq, yq, code, op, qam), llr, tr))
    assert {tr["floor_binds"] for _, _, tr in runs} == {True, False}

    def loads(lam, k, sigma2p, ib=None, binds=False):
        return np.maximum(sigma2p, nm.rnd_arr(np.asarray(lam, dtype=np.int64), k))

    monkeypatch.setattr(nm, "normalize_loads", loads)
    for args, llr, tr in runs:
        plain_llr, plain = nm.detect_prb(*args, trace=True)
        assert np.array_equal(llr, plain_llr)
        for name in ("k", "sigma2p", "lamp", "A", "d", "L", "W", "P", "S", "est"):
            assert np.array_equal(tr[name], plain[name]), name


def test_block_exponent_example():
    h = np.zeros((64, 1, 2), dtype=np.int64)
    h[:, 0, 0] = 8192
    y = np.zeros((1, 64, 2), dtype=np.int64)
    y[0, :, 0] = 8192
    _, tr = nm.detect_prb(h, y, 1 << 26, "SIC", [0], trace=True)
    assert tr["k"] == 17 and tr["G"][0, 0, 0] == 32768 and tr["sigma2p"] == 512
    assert tr["z"][0, 0, 0] == 8192


def test_inverse_engine_invariants():
    for seed in range(20, 26):
        layers = 1 + seed % 16 if seed != 25 else 16
        h, y, sigma2, qam, _ = random_prb(seed, layers=layers, snr_db=5 + seed)
        _, tr = run_fixed(h, y, sigma2, qam)
        # A, d, L and W by position in the factorization order, P by layer
        factored = cplx(tr["A"])
        factored = np.triu(factored) + np.triu(factored, 1).conj().T
        a = factored[np.ix_(tr["rank"], tr["rank"])]
        assert np.all(tr["d"] >= tr["sigma2p"])
        lower = np.eye(layers) + cplx(tr["L"]) * 2.0 ** -tr["lexp"][None, :].astype(float)
        inverse = cplx(tr["W"]) * 2.0 ** (tr["wexp"][:, None].astype(float) - 15)
        assert np.abs(lower @ inverse - np.eye(layers)).max() < 2 ** -11
        lf, df = floatref.ldl(factored / 2 ** 16)
        assert np.abs(lower - lf).max() < 2 ** -12 and np.abs(tr["d"] / 2 ** 16 - df).max() < 2 ** -13
        pexp = tr["pexp"].astype(float)
        p = cplx(tr["P"]) * 2.0 ** (pexp[:, None] + pexp[None, :] - 16)
        exact = np.linalg.inv(a / 2 ** 16)
        assert np.abs(p - exact).max() / np.abs(exact).max() < 1e-3
        q = cplx(tr["P"])
        assert np.all(q == q.conj().T)
        diag = np.diag(q).real
        assert np.all(diag >= 0.24 * 2 ** 16) and np.all(diag < 2 ** 16)


def test_correlated_channels_do_not_saturate():
    rng = np.random.default_rng(44)
    limit = (1 << 17) - 1
    for eps in (0.1, 0.03, 0.01):
        h = rayleigh(rng, 64, 4, 0.1)
        h[:, 1] = h[:, 0] + eps * h[:, 2]
        _, tr = run_fixed(h, np.zeros((2, 64), complex), 1e-4, [0] * 4)
        for name in ("L", "W", "V", "P"):
            assert np.abs(tr[name]).max() < limit, (eps, name)
        assert tr["wexp"].max() > 0
        a = cplx(tr["A"])
        a = (np.triu(a) + np.triu(a, 1).conj().T)[np.ix_(tr["rank"], tr["rank"])]
        pexp = tr["pexp"].astype(float)
        p = cplx(tr["P"]) * 2.0 ** (pexp[:, None] + pexp[None, :] - 16)
        exact = np.linalg.inv(a / 2 ** 16)
        error = np.abs(p - exact).max() / np.abs(exact).max()
        # at a condition number near 1e4, half an LSB on each entry of A
        # already moves the exact inverse by a few percent
        moves = []
        for _ in range(16):
            e = (rng.random((4, 4)) - 0.5) + 1j * (rng.random((4, 4)) - 0.5)
            e = (e + e.conj().T) / 2 * 2.0 ** -16
            moves.append(np.abs(np.linalg.inv(a / 2 ** 16 + e) - exact).max()
                         / np.abs(exact).max())
        assert error < 4 * np.median(moves), (eps, error, np.median(moves))


def test_order_picks_smallest_diagonal():
    for seed in range(30, 36):
        h, y, sigma2, qam, _ = random_prb(seed, layers=10, snr_db=8)
        _, tr = run_fixed(h, y, sigma2, qam)
        pexp = tr["pexp"]
        for st in tr["stages"]:
            q = st["P_before"]
            keys = [(max(int(q[a, a, 0]), 0) << (2 * int(pexp[a]) + 2), a)
                    for a in st["remaining"]]
            assert st["layer"] == min(keys)[1]


def test_ties_and_identity_order():
    # equal-power channels on disjoint antennas: every diagonal ties exactly
    h = np.zeros((64, 8), complex)
    for l in range(8):
        h[8 * l:8 * l + 8, l] = 0.1 + 0.05j
    _, tr = run_fixed(h, np.zeros((4, 64), complex), 1e-3, [0] * 8)
    assert list(tr["scalars"]["layer"]) == list(range(8))
    _, tr = run_fixed(np.zeros((64, 16), complex), np.zeros((4, 64), complex), 1e-3, [1] * 16)
    assert list(tr["scalars"]["layer"]) == list(range(16))
    h, y, sigma2, qam, _ = random_prb(41, layers=7)
    _, tr = run_fixed(h, y, sigma2, qam, op="MMSE")
    assert list(tr["scalars"]["layer"]) == list(range(7))
    for t, st in enumerate(tr["stages"]):
        assert np.all(tr["S"][t] == st["F"])


def test_coefficient_layout_sic():
    h, y, sigma2, qam, _ = random_prb(42, layers=9, snr_db=12)
    _, tr = run_fixed(h, y, sigma2, qam)
    perm = list(tr["scalars"]["layer"])
    g = tr["G"]
    for t, st in enumerate(tr["stages"]):
        for j in range(9):
            if j >= t:
                assert np.all(tr["S"][t, j] == st["F"][perm[j]])
            else:
                isq = nm.ISQRT_N[qam[perm[j]]]
                want = [nm.sat(nm.rnd(int(v) * isq, 15), 18) for v in g[perm[t], perm[j]]]
                assert list(tr["S"][t, j]) == want
        # detected layers carry no filter weight
        done = [s["layer"] for s in tr["stages"][:t]]
        assert np.all(st["F"][done] == 0)


def scalar_detect(s, scalars, zp, sic):
    """Independent per-RE loop over the stored set, one value at a time."""
    layers = s.shape[0]
    perm = [int(v) for v in scalars["layer"]]
    out = np.zeros((zp.shape[0], layers, 2), dtype=np.int64)
    for r in range(zp.shape[0]):
        z = [[int(zp[r, perm[j], 0]), int(zp[r, perm[j], 1])] for j in range(layers)]
        for t in range(layers):
            acc_r = acc_i = 0
            for j in range(t if sic else 0, layers):
                fr, fi = int(s[t, j, 0]), int(s[t, j, 1])
                acc_r += fr * z[j][0] - fi * z[j][1]
                acc_i += fr * z[j][1] + fi * z[j][0]
            sh = int(scalars["est_shift"][t])
            x = [nm.sat(nm.rnd(acc_r, sh), 12), nm.sat(nm.rnd(acc_i, sh), 12)]
            out[r, perm[t]] = x
            top = TABLES[int(scalars["qam"][t])].levels - 1
            if scalars["zero"][t]:
                d = [0, 0]
            else:
                d = [max(-top, min(top, 2 * (v // 64) + 1)) for v in x]
            if sic:
                for j in range(t + 1, layers):
                    gr, gi = int(s[j, t, 0]), int(s[j, t, 1])
                    z[j][0] = nm.sat(z[j][0] - nm.rnd(gr * d[0] - gi * d[1], 3), 18)
                    z[j][1] = nm.sat(z[j][1] - nm.rnd(gr * d[1] + gi * d[0], 3), 18)
    return out


def scalar_llr(x, lsinr, qam):
    """Slope and offset form of the max-log metric, per bit."""
    c = nm.satu(nm.rnd(lsinr * nm.LLR_K[qam], 13), 0, (1 << 18) - 1)
    out = []
    for b in range(TABLES[qam].qm):
        v = int(x[b % 2])
        zero, one = TABLES[qam].level_sets[b]
        s0 = int(min(zero, key=lambda s: abs(v - 32 * int(s))))
        s1 = int(min(one, key=lambda s: abs(v - 32 * int(s))))
        slope, offset = (s0 - s1) // 2, (s0 + s1) // 2
        metric = slope * (c * v) - 32 * slope * offset * c
        out.append(nm.sat(nm.rnd(metric, 11), 8))
    return out


def test_detection_and_demapper_against_scalar_loops():
    for seed, op in ((50, "SIC"), (51, "MMSE"), (52, "SIC")):
        h, y, sigma2, qam, _ = random_prb(seed, layers=6, snr_db=14, n_re=6)
        llr, tr = run_fixed(h, y, sigma2, qam, op=op)
        est = scalar_detect(tr["S"], tr["scalars"], tr["z"], op == "SIC")
        assert np.all(est == tr["est"])
        lsinr = np.zeros(6, dtype=np.int64)
        lsinr[tr["scalars"]["layer"]] = tr["scalars"]["sinr"]
        for r in range(6):
            row = []
            for l in range(6):
                row += scalar_llr(est[r, l], int(lsinr[l]), qam[l])
            assert list(llr[r]) == row


def test_doc_examples():
    assert nm.llr_scale(32, 0) == 512
    assert list(nm.demap(np.array([[[32, 32]]]), [32], [0])[0][0]) == [8, 8]
    assert nm.rnd(65536 * 16384, 25) == 32 and nm.rnd(65536 * -8192, 25) == -16
    assert list(nm.slice_levels(np.array([32, -16, 0, -1]), 0)) == [1, -1, 1, -1]
    assert list(nm.slice_levels(np.array([64 * 7, -64 * 9, 63]), 1)) == [3, -3, 1]


def test_llr_signs_high_snr():
    for code in range(4):
        h, y, sigma2, qam, bits = random_prb(60 + code, layers=4, qam=[code] * 4, snr_db=40)
        llr, _ = run_fixed(h, y, sigma2, qam)
        assert llr.shape == bits.shape
        assert np.all((llr < 0) == (bits == 1))
        assert np.all(np.abs(llr.astype(int)) <= 127)


def test_fixed_tracks_float():
    agree = total = 0
    for seed in range(70, 76):
        h, y, sigma2, qam, _ = random_prb(seed, layers=8, qam=[1] * 8, snr_db=2, n_re=144)
        llr, _ = run_fixed(h, y, sigma2, qam)
        ref = floatref.mmse_sic(h, y, sigma2, "SIC", qam)
        agree += np.sum((llr < 0) == (ref["llr"] < 0))
        total += llr.size
    assert agree / total >= 0.995


def test_corner_cases():
    for case in accuracy.corner_cases():
        ok, near, agree, pinned, _ = accuracy.run_corner(*case)
        assert ok, (case[0], near, agree, pinned)


def test_saturation_flag_keeps_strong_layers():
    # an all-zero layer beside good ones: only that layer is flagged
    rng = np.random.default_rng(80)
    h = rayleigh(rng, 64, 4)
    h[:, 1] = 0
    _, tr = run_fixed(h, np.zeros((2, 64), complex), 0.001 * 0.25 ** 2, [0, 1, 2, 3])
    by_layer = dict(zip(tr["scalars"]["layer"], zip(tr["scalars"]["zero"], tr["scalars"]["sinr"])))
    assert by_layer[1][1] == 0
    for layer in (0, 2, 3):
        assert not by_layer[layer][0] and by_layer[layer][1] > 1000


def test_rounding_past_int64():
    x = np.array([3, -(1 << 40), 5, -5], dtype=np.int64)
    left = nm.rnd_arr(x, -40)
    assert left.dtype == object and list(left) == [v << 40 for v in (3, -(1 << 40), 5, -5)]
    assert list(nm.rnd_arr(x, 70)) == [nm.rnd(int(v), 70) for v in x] == [0, 0, 0, 0]
    shifts = np.array([-30, 64, 1, -2])
    assert list(nm.rnd_arr(x, shifts)) == [nm.rnd(int(v), int(e)) for v, e in zip(x, shifts)]
    big = np.array([1 << 61, 1 << 61], dtype=np.int64)
    assert nm.exact_sum(big, 0) == 1 << 62 and nm.exact_sum(big, 0, cumulative=True)[-1] == 1 << 62
    assert list(nm.sat(left, 18)) == [(1 << 17) - 1, -(1 << 17) + 1] * 2


def test_deterministic():
    h, y, sigma2, qam, _ = random_prb(90)
    a, _ = run_fixed(h, y, sigma2, qam)
    b, _ = run_fixed(h, y, sigma2, qam)
    assert np.array_equal(a, b)


if __name__ == "__main__":
    failed = 0
    tests = [(name, fn) for name, fn in sorted(globals().items()) if name.startswith("test_")]
    for name, fn in tests:
        try:
            fn()
            print(f"ok   {name}")
        except Exception as exc:  # noqa: BLE001
            failed += 1
            print(f"FAIL {name}: {exc!r}")
    print(f"{len(tests) - failed}/{len(tests)} passed")
    print("FAIL" if failed else "PASS")
    sys.exit(1 if failed else 0)
