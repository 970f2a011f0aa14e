"""The factorization order of the inverse engine."""

import os
import sys

for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402
import pytest  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
import copies_study  # noqa: E402
from gsic_model import floatref, numerics as nm  # noqa: E402
from gsic_model.constellation import TABLES  # noqa: E402

# Draws of make copies-study that, factored in layer order at the floor of
# 16, lose a confident decision of a free layer or clamp a pivot far below
# its exact value in the op given (found by a scan of the families' 1,000
# and 500 draws)
HARD_BOTH = (29, 54, 111, 210, 251, 280, 282, 328, 387, 391, 420, 441, 521, 559, 761, 778, 806, 864, 882,
             999)
HARD = [(index, op) for index in HARD_BOTH for op in ("SIC", "MMSE")] + [(429, "SIC"), (830, "SIC")]
CLOSE = (3, 48, 222, 299, 393, 491)

# Draws of the DR-29 test whose SOFT order differs from the MMSE op's
REORDERED = (227, 443, 1111)


def cplx(a):
    return a[..., 0].astype(float) + 1j * a[..., 1].astype(float)


def far_clamped(tr):
    """Positions whose pivot sits at sigma2' while its exact value on the
    same stored A is above FAR_ABOVE sigma2'."""
    exact = floatref.ldl(cplx(tr["A"]))[1]
    floor = tr["sigma2p"]
    return np.flatnonzero((tr["d"] == floor) & (exact > copies_study.FAR_ABOVE * floor)).tolist()


def check_copies(family, index, op):
    """Every confident double-precision decision of the free layers is kept,
    and no pivot clamps far below its exact value."""
    draw = copies_study.family_draw(family, index)
    h, y, sigma2 = draw["h"], draw["y"], draw["sigma2"]
    layers = h.shape[1]
    free = [layer for layer in range(layers) if layer not in draw["tied"]]
    qam = [0] * layers
    ref = floatref.mmse_sic(cplx(h) / 32768.0, cplx(y) / 32768.0, sigma2 * 2.0 ** -30, op, qam)
    ref_llr = ref["llr"].reshape(copies_study.RES, layers, 2)[:, free]
    llr, tr = nm.detect_prb(h, y, sigma2, op, qam, trace=True)
    sign = np.sign(np.asarray(llr, dtype=np.int64)).reshape(copies_study.RES, layers, 2)[:, free]
    confident = np.abs(ref_llr) >= copies_study.CONFIDENT
    assert confident.any()
    assert not np.any(confident & (sign != np.sign(ref_llr))), f"{family} {index} {op}"
    assert not far_clamped(tr), f"{family} {index} {op}"


@pytest.mark.parametrize("index, op", HARD)
def test_hard_copies_keep_free_layers(index, op):
    check_copies("hard", index, op)


@pytest.mark.parametrize("index", CLOSE)
def test_close_copies_keep_free_layers(index):
    check_copies("close", index, "SIC")


def test_order_rule():
    """Descending stored diagonal, the lower layer first on a tie, and
    lanes at or above the job's layers in their own place."""
    g = np.zeros((5, 5, 2), dtype=np.int64)
    g[np.arange(5), np.arange(5), 0] = [300, 900, 300, 65536, 0]
    assert list(nm.factor_order(g)) == [3, 1, 0, 2, 4]
    assert list(nm.factor_order(g, 3)) == [1, 0, 2, 3, 4]
    assert list(nm.factor_order(g, 8)) == [3, 1, 0, 2, 4, 5, 6, 7]
    assert list(nm.factor_order(np.zeros((16, 16, 2), dtype=np.int64))) == list(range(16))


def test_layer_order_is_the_engine_of_old():
    """order None and the identity factor the same matrix, and an order
    gives Q and s in layer order, the trace by position."""
    rng = np.random.default_rng(52)
    h, _, sigma2, _ = accuracy.draw_prb(rng, 64, 6, 1, 5.0, n_re=1)
    _, _, gfull, sigma2p = nm.normalize_gram(nm.gram(accuracy.to_codes(h)), accuracy.sigma2_code(sigma2))
    plain, identity, ordered = {}, {}, {}
    q, s = nm.ldl_inverse(gfull, sigma2p, plain)
    assert all(np.array_equal(x, y) for x, y in zip((q, s), nm.ldl_inverse(gfull, sigma2p, identity, None,
                                                                          np.arange(6))))
    order = nm.factor_order(gfull)
    assert list(order) != list(range(6))
    nm.ldl_inverse(gfull, sigma2p, ordered, None, order)
    assert list(ordered["rank"][order]) == list(range(6))
    assert np.array_equal(ordered["A"][..., 0], plain["A"][..., 0][np.ix_(order, order)])
    assert np.array_equal(ordered["A"][..., 1], plain["A"][..., 1][np.ix_(order, order)])
    assert list(ordered["A"][np.arange(6), np.arange(6), 0]) == sorted(plain["A"][np.arange(6), np.arange(6), 0],
                                                                      reverse=True)


def test_permuted_layers_permute_q_and_s():
    """Permuting the layers of a PRB permutes Q, s and the LLR bytes exactly
    where no two stored diagonals tie and the Gram store rounds no entry
    that the permutation moves across the diagonal from exactly half an
    LSB, because the order follows the values of G'. These draws are at
    block exponents where that rounding is rare, and the test skips only
    ties. In layer order no PRB of these does."""
    rng = np.random.default_rng([4041, 7])
    held = 0
    for _ in range(24):
        h, y, sigma2, _ = accuracy.draw_prb(rng, 64, 8, 1, 10.0, n_re=12)
        hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        perm = rng.permutation(8)
        llr, first = nm.detect_prb(hq, yq, code, "SIC", [1] * 8, trace=True)
        diagonal = first["G"][np.arange(8), np.arange(8), 0]
        if len(set(diagonal.tolist())) < 8:
            continue
        again, second = nm.detect_prb(hq[:, perm], yq, code, "SIC", [1] * 8, trace=True)
        assert np.array_equal(first["P"][np.ix_(perm, perm)], second["P"])
        assert np.array_equal(first["pexp"][perm], second["pexp"])
        assert np.array_equal(llr.reshape(12, 8, 4)[:, perm], again.reshape(12, 8, 4))
        held += 1
    assert held >= 20


@pytest.mark.parametrize("layers, snr_db", [(4, 10.0), (8, 0.0), (16, 20.0), (16, 40.0)])
def test_soft_with_zero_priors_is_mmse(layers, snr_db):
    """SOFT with all-zero priors has the MMSE op's exponent, so its order,
    inverse and bytes, at orders that are not the identity."""
    rng = np.random.default_rng([61, layers])
    for qam_code in (0, 3):
        h, y, sigma2, _ = accuracy.draw_prb(rng, 64, layers, qam_code, snr_db, n_re=24)
        hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        qam = [qam_code] * layers
        zero = np.zeros((24, layers * TABLES[qam_code].qm), dtype=np.int64)
        mmse, m = nm.detect_prb(hq, yq, code, "MMSE", qam, trace=True)
        soft, s = nm.detect_prb(hq, yq, code, "SOFT", qam, trace=True, priors=zero)
        assert list(m["order"]) != list(range(layers))
        assert list(s["order"]) == list(m["order"])
        assert np.array_equal(s["P"], m["P"]) and np.array_equal(s["pexp"], m["pexp"])
        assert np.array_equal(soft, mmse)


def soft_and_mmse(n):
    rng = np.random.default_rng([29, n])
    layers = int(rng.integers(2, 9))
    h, y, sigma2, bits = accuracy.draw_prb(rng, 64, layers, 0, float(rng.uniform(-12, 0)), n_re=12)
    hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    codes = (127 * (1 - 2 * bits.reshape(12, -1))).astype(np.int64)
    codes[:, rng.random(codes.shape[1]) < 0.5] = 0
    _, s = nm.detect_prb(hq, yq, code, "SOFT", [0] * layers, trace=True, priors=codes)
    _, m = nm.detect_prb(hq, yq, code, "MMSE", [0] * layers, trace=True)
    return s, m


def test_soft_order_moves_only_with_the_exponent():
    """Design review DR-29: the SOFT order may differ from the MMSE op's on
    the same PRB only where the loads raise the block exponent, and then
    only between layers whose stored diagonals tie after the shift. Noisy
    PRBs with perfect priors on about half the bits."""
    kinds = set()
    for n in tuple(range(40)) + REORDERED:
        s, m = soft_and_mmse(n)
        same = list(s["order"]) == list(m["order"])
        kinds.add((s["k"] == m["k"], same))
        if s["k"] == m["k"]:
            assert same and np.array_equal(s["G"], m["G"])
            continue
        diagonal = s["G"][..., 0].diagonal()
        rank = {layer: t for t, layer in enumerate(m["order"])}
        for t, a in enumerate(s["order"]):
            for b in s["order"][t + 1:]:
                if rank[a] > rank[b]:
                    assert diagonal[a] == diagonal[b] and a < b
    assert kinds == {(True, True), (False, True), (False, False)}
