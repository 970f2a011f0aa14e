"""Bit-accurate SOFT pass of the numerics model against the specification and a double-precision MMSE-PIC."""

import math
import os
import re
import sys
from fractions import Fraction

for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402
import pytest  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
from gsic_model import floatref, numerics as nm, priors  # noqa: E402
from gsic_model.constellation import QAM16, QAM64, QAM256, QPSK, TABLES  # noqa: E402
from test_numerics import random_prb  # noqa: E402
from test_txn import localparams  # noqa: E402

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
NUMERICS_DOC = os.path.join(REPO, "doc", "numerics.rst")

MODULATIONS = sorted(TABLES)
LEVEL_MAX = {QPSK: 1, QAM16: 3, QAM64: 7, QAM256: 15}
EST_LIMIT = (1 << (nm.EST_W - 1)) - 1


def offsets(qam):
    return np.cumsum([0] + [TABLES[q].qm for q in qam])


def cplx(a, frac=0):
    return (a[..., 0].astype(float) + 1j * a[..., 1].astype(float)) * 2.0 ** -frac


def soft_inputs(seed, ant, layers, qam, snr_db, n_re, information, prior_exp=0):
    """A PRB quantized for the bit-accurate model and prior codes at a-priori
    information `information`."""
    h, y, sigma2, qam, bits = random_prb(seed, ant=ant, layers=layers, qam=qam, snr_db=snr_db, n_re=n_re)
    hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    rng = np.random.default_rng([seed, 7])
    codes = priors.quantize(priors.gaussian_priors(bits, information, rng), -prior_exp)
    return hq, yq, code, qam, bits, codes


def run_soft(hq, yq, code, qam, codes, prior_exp=0, count=None):
    """SOFT on the whole PRB's priors, detecting the first `count` REs (all by default)."""
    yq = yq if count is None else yq[:count]
    return nm.detect_prb(hq, yq, code, "SOFT", qam, trace=True, priors=codes, prior_exp=prior_exp)


def pic_double(hq, yq, code, qam, tr, grid=False, noise=None):
    """MMSE-PIC in double precision on the model's own integer inputs, its soft
    symbols x6 and v and its estimate vc: lambda_j = sigma2 1536 / vc_j,
    Q = (G + diag(lambda))^-1, xhat_k = [(Q ztilde)_k - (1 - mu_k) xbar_k] / mu_k
    with mu_k = 1 - lambda_k q_kk, SINR_k = mu_k / (sigma2 q_kk),
    w_kj = |lambda_j q_kj|^2 / (sigma2 q_kk mu_k) and per group of the call
    D_k = 1 - sum over j != k of w_kj (vbar_j - vbar^g_j). X is on the grid
    in units of its LSB (2^-5). grid adds the grid value of xbar to z instead
    of the unit-energy one (the fault of design review DR-12). Where the
    sigma2' floor binds, the fixed pass detects the PRB at the noise variance
    SIGMA2_MIN 2^k in the units of the descriptor's sigma2, with loads of
    that variance over vbar_j, and this model takes that sigma2 in place of
    the descriptor's, so that both run the same algorithm. noise, where
    given, is the sigma2 code to run at instead."""
    h = cplx(np.asarray(hq)) / 32768.0
    y = cplx(np.asarray(yq)[:tr["v"].shape[0]]) / 32768.0
    if noise is None:
        noise = nm.SIGMA2_MIN * 2.0 ** tr["k"] if tr["floor_binds"] else code
    sigma2 = noise * 2.0 ** -30
    layers = len(qam)
    vbar = tr["vc"] / float(nm.VC_ONE)
    lam = sigma2 / vbar
    q = np.linalg.inv(h.conj().T @ h + np.diag(lam))
    root = np.sqrt([TABLES[c].norm for c in qam])
    xbar = np.stack([cplx(tr["x6"][:, j], nm.X6_FRAC[qam[j]]) for j in range(layers)], 1) / root
    zt = y @ h.conj() + xbar * lam * (root if grid else 1.0)
    diag = np.real(np.diag(q))
    mu = 1.0 - lam * diag
    xhat = (zt @ q.T - (1.0 - mu) * xbar) / mu
    w = np.abs(q * lam[None, :]) ** 2 / (sigma2 * diag * mu)[:, None]
    np.fill_diagonal(w, 0.0)
    v = tr["v"] / float(nm.V_ONE)
    d = np.array([1.0 - w @ (vbar - v[start:start + nm.SOFT_GROUP].mean(axis=0))
                  for start in range(0, v.shape[0], nm.SOFT_GROUP)])
    return {"X": 32.0 * xhat * root, "SINR": mu / (sigma2 * diag), "w": w, "D": d, "mu": mu}


def gain(stage):
    """Sum of |F| over the row in estimate LSBs per z' LSB, both parts."""
    return np.abs(stage["F"]).sum() * 2.0 ** -stage["est_shift"]


def estimate_bound(tr, ref):
    """|X - X*| per RE and layer allowed against the double model on the same
    inputs: the roundings of X0 and of the correction (one LSB), half an LSB
    of z' and of the add in every filter tap (the row's gain) and the
    engine's filter row. The engine's P carries about 2.6e-4 relative error
    (numerics, Measured accuracy), and we allow four times that on the
    filter's output X0, which holds the correction on top of X*."""
    row = np.array([gain(st) for st in tr["stages"]])
    wide = np.abs(cplx(tr["est_wide_stage"]))
    return 1.0 + row[None, :] + 2.0 ** -10 * np.maximum(np.abs(ref["X"]), wide)


def unpinned(tr):
    return (np.abs(tr["est"]) < EST_LIMIT).all(axis=2)


def code_block_priors(bits, nsym, good_symbols, rng, information=0.5):
    """Priors shaped by symbol: perfect on the symbols in good_symbols, none on
    the others, and a-priori information `information` on symbol 1 where it
    is not among them."""
    codes = np.zeros(bits.shape, dtype=np.int64)
    symbol = np.arange(bits.shape[0]) // 12
    perfect = 127 * (1 - 2 * bits)
    for t in range(nsym):
        rows = symbol == t
        if t in good_symbols:
            codes[rows] = perfect[rows]
        elif t == 1:
            codes[rows] = priors.quantize(priors.gaussian_priors(bits[rows], information, rng))
    return codes


# Tables and constants against the printed specification

def doc_text():
    with open(NUMERICS_DOC) as handle:
        return handle.read()


def test_tanh_table_matches_the_printed_table():
    match = re.search(r"TANH\[i\] = floor\(128 tanh\(i / 32\) \+ 1/2\),\s+i = 0 \.\. 127:\n((?:[ \d]+\n)+)", doc_text())
    assert match, "the TANH table is missing from the numerics specification"
    printed = [int(word) for word in match.group(1).split()]
    formula = [math.floor(128.0 * math.tanh(i / 32.0) + 0.5) for i in range(128)]
    assert len(printed) == 128
    assert printed == formula == nm.TANH
    # the specification's claims: no entry within 0.003 of a rounding tie, 128 from entry 100 on
    ties = [abs((128.0 * math.tanh(i / 32.0) + 0.5) % 1.0 - 0.5) for i in range(128)]
    assert 0.5 - max(ties) > 0.003 and int(np.argmax(ties)) == 45
    assert nm.TANH.index(128) == 100 and all(value == 128 for value in nm.TANH[100:])


def test_committed_tanh_rtl_is_the_generator_output():
    import gen_tanh_table

    with open(os.path.join(REPO, "rtl", "gsic_soft_tanh.v")) as handle:
        committed = handle.read()
    assert committed == gen_tanh_table.render(), "rtl/gsic_soft_tanh.v is stale, run dv/model/gen_tanh_table.py"


def test_inverse_norm_constants_match_the_printed_digits():
    rows = re.findall(r"\* - INV_N_(\w+)(?: \(x 2\\ :sup:`-16`\))?\n\s+- (\d+)\n\s+- ([-+ 2^\d]+)\n", doc_text())
    assert [name for name, _, _ in rows] == ["QPSK", "16QAM", "64QAM", "256QAM"]
    for code, (_, value, digits) in enumerate(rows):
        total = sum(int(sign + "1") * 2 ** int(power)
                    for sign, power in re.findall(r"([-+]?)\s*2\^(\d+)", "+" + digits.replace(" ", "")))
        assert int(value) == total == nm.INV_N[code] == round(65536 / TABLES[code].norm)


def test_isnr_within_three_lsb_of_e_over_mu():
    """Over every code of mu, as the specification claims: within 3 LSBs of
    2^11 E / mu below E / mu = 128, and within 2^-16 of itself above."""
    worst = 0.0
    worst_relative = 0.0
    for mu in range(1, nm.MU_ONE + 1):
        rm, n_mu, _ = nm.recip(mu)
        isnr = nm.inverse_sinr({"zero": False, "recip_mu": (rm, n_mu)})
        exact = 2.0 ** 11 * (nm.MU_ONE - mu) / mu
        if exact < 2 ** 18:
            worst = max(worst, abs(isnr - exact))
        elif exact < 2 ** nm.ISNR_W - 1:
            worst_relative = max(worst_relative, abs(isnr - exact) / exact)
        else:
            assert isnr == 2 ** nm.ISNR_W - 1
    assert worst <= 3.0
    assert worst_relative <= 2.0 ** -16
    assert nm.inverse_sinr({"zero": True, "recip_mu": nm.recip(1000)[:2]}) == 0


def test_d_of_one_gives_lsinr_back():
    rd, nd, flag = nm.recip(nm.D_ONE)
    assert (rd, nd, flag) == ((1 << 17) - 1, 13, False)
    lsinr = np.arange(1 << 16, dtype=np.int64)
    assert np.array_equal(nm.rnd_arr(lsinr * rd, nd + 4), lsinr)


# The shared definitions of the pass that rtl/gsic_defs.vh already holds, and
# the widths of the weights and D that release 1.2 changes there
SHARED_NOW = {"EST_BUF_BEATS": 4, "EST_OFFSET_W": 7, "EST_RUNS_MAX": 4, "VBAR_SETS": 2, "VBAR_SUM_W": 11,
              "VC_ONE": 1536, "VC_MIN": 24, "IB_W": 17, "IB_FRAC": 10, "LAM_W": 39, "SIGMA2_MANT_W": 16,
              "DEV_W": 16, "TN_W": 13, "TN_FRAC": 16, "WGT_OFF": 6, "D_FRAC": 12, "K_W": 20, "WGT_W": 8,
              "V_W": 8, "XBAR_W": 6, "ISNR_W": 24, "EST_WIDE_W": 22}
SHARED_EDITS = {"WGT_EXP_W": 4, "WSUM_W": 35, "D_W": 18, "D_MIN": 512, "D_MAX": (1 << 18) - 1}


def test_soft_constants_of_the_model():
    model = {"EST_RUNS_MAX": nm.EST_RUNS_MAX, "VC_MIN": nm.VC_MIN, "VC_ONE": nm.VC_ONE, "IB_W": nm.IB_W,
             "IB_FRAC": nm.IB_FRAC, "LAM_W": nm.LAM_W, "SIGMA2_MANT_W": nm.SIGMA2_MANT_W,
             "VBAR_SUM_W": nm.VBAR_SUM_W, "DEV_W": nm.DEV_W, "TN_W": nm.TN_W, "TN_FRAC": nm.TN_FRAC,
             "WGT_OFF": nm.WGT_OFF, "D_FRAC": nm.D_FRAC, "K_W": nm.K_W, "WGT_W": nm.WGT_W, "V_W": nm.V_W,
             "XBAR_W": nm.XBAR_W, "ISNR_W": nm.ISNR_W, "EST_WIDE_W": nm.EST_WIDE_W, "WGT_EXP_W": nm.WGT_EXP_W,
             "WSUM_W": nm.WSUM_W, "D_W": nm.D_W, "D_MIN": nm.D_MIN, "D_MAX": nm.D_MAX}
    wanted = dict(SHARED_NOW, **SHARED_EDITS)
    del wanted["EST_BUF_BEATS"], wanted["EST_OFFSET_W"], wanted["VBAR_SETS"]
    assert model == wanted
    assert nm.VC_ONE == nm.SAMPLE_RES * nm.V_ONE and nm.IB_ONE == 1 << nm.IB_FRAC
    assert nm.D_ONE == 1 << nm.D_FRAC and nm.WGT_EXP_MAX == (1 << nm.WGT_EXP_W) - 1
    assert nm.WGT_ENTRY_W == 12 and nm.SOFT_GROUP == 16


def test_soft_constants_match_the_shared_definitions():
    shared = localparams()
    assert {name: shared.get(name) for name in SHARED_NOW} == SHARED_NOW


def test_soft_widths_edited_in_the_shared_definitions():
    """Fails until rtl/gsic_defs.vh carries the release 1.2 widths of the weights and D."""
    shared = localparams()
    assert {name: shared.get(name) for name in SHARED_EDITS} == SHARED_EDITS


def test_group_scale_table_is_its_formula():
    printed = [5461, 2731, 1820, 1365, 1092, 910, 780, 683, 607, 546, 496, 455, 420, 390, 364, 341]
    formula = [math.floor(Fraction(1 << 16, 12 * n) + Fraction(1, 2)) for n in range(1, 17)]
    assert nm.TN == formula == printed
    assert max(nm.TN).bit_length() == nm.TN_W
    # no entry sits on a rounding tie
    assert all(Fraction(1 << 16, 12 * n) % 1 != Fraction(1, 2) for n in range(1, 17))


# Sample runs and the estimator

SAMPLE_EXAMPLES = {1: [range(0, 12)], 2: [range(0, 6), range(18, 24)],
                   3: [range(0, 4), range(16, 20), range(32, 36)],
                   12: [range(0, 3), range(39, 42), range(78, 81), range(117, 120)],
                   14: [range(0, 3), range(39, 42), range(90, 93), range(129, 132)]}


def test_sample_runs_of_the_examples():
    for nsym, runs in SAMPLE_EXAMPLES.items():
        assert [range(first, first + count) for first, count in nm.sample_runs(nsym)] == runs
        assert list(nm.sample_res(nsym)) == [re for run in runs for re in run]


@pytest.mark.parametrize("nsym", range(1, 15))
def test_sample_runs_cover_every_subcarrier_once(nsym):
    runs = nm.sample_runs(nsym)
    count = min(nsym, 4)
    assert len(runs) == count and all(length == 12 // count for _, length in runs)
    res = nm.sample_res(nsym)
    symbols = res // 12
    assert sorted(res % 12) == list(range(12))
    assert len(set(symbols)) == count and symbols.max() < nsym
    assert all(symbols[i * 12 // count] == i * nsym // count for i in range(count))


@pytest.mark.parametrize("nsym", [1, 2, 3, 5, 12, 14])
def test_estimate_takes_exactly_the_sample_runs(nsym):
    """Perfect priors on the sample REs alone give vc = VC_MIN, and the
    opposite pattern gives vc = 1536 and the MMSE op's loads."""
    hq, yq, code, qam, bits, _ = soft_inputs(80 + nsym, 16, 4, [QAM16] * 4, 10.0, 12 * nsym, 0.5)
    sample = np.zeros(12 * nsym, dtype=bool)
    sample[nm.sample_res(nsym)] = True
    perfect = 127 * (1 - 2 * bits)
    codes = np.where(sample[:, None], perfect, 0)
    _, tr = run_soft(hq, yq, code, qam, codes)
    assert np.array_equal(tr["sample_res"], np.flatnonzero(sample))
    assert np.all(tr["vsum"] == 0) and np.all(tr["vc"] == nm.VC_MIN) and np.all(tr["IB"] == IB_MAX)
    _, tr = run_soft(hq, yq, code, qam, np.where(sample[:, None], 0, perfect))
    assert np.all(tr["vsum"] == nm.VC_ONE) and np.all(tr["IB"] == nm.IB_ONE) and np.all(tr["lam"] == code)
    _, mmse = nm.detect_prb(hq, yq, code, "MMSE", qam, trace=True)
    assert np.array_equal(tr["P"], mmse["P"]) and tr["k"] == mmse["k"]


def test_ib_is_1024_and_lam_is_sigma2_at_vc_1536():
    r, n, _ = nm.recip(nm.VC_ONE)
    assert n == 11 and abs(r - Fraction(1 << 27, 1536)) <= 1
    assert nm.rnd(3 * r, n - 3) == nm.IB_ONE
    for length in range(1, 33):
        for sigma2 in {(1 << (length - 1)), (1 << length) - 1, (3 << length) // 4 + 1}:
            full = np.full((nm.SAMPLE_RES, 3), nm.V_ONE, dtype=np.int64)
            estimate = nm.estimate_loads(full, sigma2)
            assert np.all(estimate["vc"] == nm.VC_ONE) and np.all(estimate["IB"] == nm.IB_ONE)
            assert np.all(estimate["lam"] == sigma2), sigma2


# IB at vc = VC_MIN = 24: 1024 * 1536 / 24 = 65536, rounded one above
IB_MAX = 65537


def test_ib_and_lam_over_every_vc():
    """IB within one LSB of 1024 1536 / vc for every vc, and lam within the
    truncation of sigma2 to 16 bits and the rounding of the product of
    sigma2 IB / 1024, at sigma2 of 1 to 32 bits."""
    vc = np.arange(nm.VC_MIN, nm.VC_ONE + 1, dtype=np.int64)
    single = np.zeros((nm.SAMPLE_RES, len(vc)), dtype=np.int64)
    single[0] = vc
    exact = 1024.0 * 1536.0 / vc
    for sigma2 in [1, 5, 40000, 65535, 65536, 65537, 1 << 20, (1 << 26) + 12345, (1 << 32) - 1]:
        estimate = nm.estimate_loads(single, sigma2)
        assert np.array_equal(estimate["vc"], vc)
        ib = estimate["IB"]
        assert np.abs(ib - exact).max() <= 1.0 and ib.min() == nm.IB_ONE and ib.max() == IB_MAX
        assert ib.max() < 1 << nm.IB_W
        shift = max(0, sigma2.bit_length() - 16)
        lam = estimate["lam"]
        allowed = 2.0 ** shift * (ib - 1024) / 1024.0 + 0.5
        assert np.all(np.abs(lam - sigma2 * ib / 1024.0) <= allowed)
        assert lam.min() >= sigma2 and lam.max() < 1 << nm.LAM_W
    # the largest load, at vc = VC_MIN and the largest sigma2, the example of the specification
    assert nm.layer_loads([IB_MAX], (1 << 32) - 1)[0] == 274877972415 > 1 << (nm.LAM_W - 1)


def test_loads_set_the_exponent_and_the_engine_diagonal():
    """m = max G[i][i] + lam_i, lambda'_i = max(sigma2', rnd(lam_i, k)), or
    max(sigma2', rnd(IB_i, 6)) where rnd(sigma2, k) is below SIGMA2_MIN, the
    engine's diagonal G' + lambda' and K_j from lambda'_j."""
    rng = np.random.default_rng(90)
    floored = 0
    for number in range(12):
        layers = (1, 4, 16)[number % 3]
        qam = [int(q) for q in rng.integers(0, 4, layers)]
        hq, yq, code, qam, bits, codes = soft_inputs(90 + number, (16, 64)[number % 2], layers, qam,
                                                     (-5.0, 10.0, 30.0)[number % 3], 48, 1.0)
        codes[rng.random(codes.shape[0]) < 0.5] = 0
        _, tr = run_soft(hq, yq, code, qam, codes)
        diag = tr["G_raw"][np.arange(layers), np.arange(layers), 0]
        m = int(max(diag + tr["lam"]))
        assert (tr["m"], tr["k"]) == (m, m.bit_length() - 16)
        k = tr["k"]
        binds = nm.rnd(code, k) < 16
        floored += binds
        assert tr["sigma2p"] == max(16, nm.rnd(code, k)) and tr["floor_binds"] == binds
        if binds:
            assert list(tr["lamp"]) == [max(16, nm.rnd(int(ib), 6)) for ib in tr["IB"]]
        else:
            assert list(tr["lamp"]) == [max(tr["sigma2p"], nm.rnd(int(lam), k)) for lam in tr["lam"]]
        order = tr["order"]
        assert np.array_equal(tr["A"][np.arange(layers), np.arange(layers), 0], tr["G"][order, order, 0] + tr["lamp"][order])
        assert list(tr["K"]) == [nm.rnd(int(tr["lamp"][j]) * nm.ISQRT_N[qam[j]], 12) for j in range(layers)]
        assert tr["lamp"].max() <= 1 << 16 and -15 <= k <= 23
    assert 0 < floored < 12


# Soft symbols

def soft_symbol_bounds(qam, prior_exp):
    """Worst error of x6 (grid units) and of v (unit energy) against the exact
    moments, from the word lengths: each table entry within 0.5 LSB of
    128 tanh (2.5 where the index is rounded, prior_exp -3 and -4), each pm
    product adding 0.5 LSB to the errors of its operands, the roundings to x6
    and x8, INV_N and v."""
    es = 0.5 if prior_exp >= -2 else 2.5
    p1 = 0.5 + 2 * es
    p2 = 0.5 + p1 + es
    p3 = 0.5 + p2 + es
    q1 = q2 = 0.5 + 2 * es
    q3 = 0.5 + q1 + es
    am = {QPSK: es, QAM16: 2 * es + p1, QAM64: 4 * es + 2 * p1 + p2,
          QAM256: 8 * es + 4 * p1 + 2 * p2 + p3}[qam] / 128
    a2 = {QPSK: 0.0, QAM16: 4 * es, QAM64: 20 * es + 8 * q1,
          QAM256: 84 * es + 32 * q1 + 8 * q2 + 16 * q3}[qam] / 128
    x6 = am + 0.5 * 2.0 ** -nm.X6_FRAC[qam]
    x8 = am + 0.5 * 2.0 ** -nm.X8_FRAC[qam]
    top = LEVEL_MAX[qam]
    norm = TABLES[qam].norm
    v = (2 * (a2 + 2 * top * x8 + x8 ** 2) / norm
         + abs(nm.INV_N[qam] / 65536 - 1 / norm) * 2 * top ** 2 + 0.5 / 128)
    return x6, v


def random_codes(rng, count, qm):
    codes = rng.integers(-128, 128, (count, qm))
    codes[: count // 10] = rng.integers(-3, 4, (count // 10, qm))
    codes[count // 10: count // 5] = np.where(rng.random((count // 10, qm)) < 0.5, 127, -127)
    return codes


def exact_axis(es, qam):
    """Mean and second moment of one axis in double precision, from bit means in [-1, 1]."""
    bits = [es[:, i] for i in range(es.shape[1])]
    if qam == QPSK:
        return bits[0], np.ones_like(bits[0])
    if qam == QAM16:
        return bits[0] * (2 - bits[1]), 5 - 4 * bits[1]
    if qam == QAM64:
        return (bits[0] * (4 - bits[1] * (2 - bits[2])),
                21 - 16 * bits[1] - 4 * bits[2] + 8 * bits[1] * bits[2])
    return (bits[0] * (8 - bits[1] * (4 - bits[2] * (2 - bits[3]))),
            85 - 64 * bits[1] - 16 * bits[2] - 4 * bits[3] + 32 * bits[1] * bits[2]
            + 8 * bits[2] * bits[3] - 16 * bits[1] * bits[2] * bits[3])


@pytest.mark.parametrize("qam", MODULATIONS)
def test_axis_moments_round_only_in_the_products(qam):
    """am and a2 against the same nested forms in double precision on the table's bit means."""
    rng = np.random.default_rng(300 + qam)
    es = rng.integers(-128, 129, (50000, TABLES[qam].qm // 2))
    am, a2 = nm.axis_moments(es, qam)
    mean, square = exact_axis(es / 128.0, qam)
    am_bound = {QPSK: 0.0, QAM16: 0.5, QAM64: 2 * 0.5 + 1.0, QAM256: 4 * 0.5 + 2 * 1.0 + 1.5}[qam]
    a2_bound = {QPSK: 0.0, QAM16: 0.0, QAM64: 8 * 0.5, QAM256: 32 * 0.5 + 8 * 0.5 + 16 * 1.0}[qam]
    assert np.abs(am - 128 * mean).max() <= am_bound
    assert np.abs(a2 - 128 * square).max() <= a2_bound
    assert np.abs(am).max() <= 128 * LEVEL_MAX[qam] and 0 <= a2.min() and a2.max() < 1 << 15


@pytest.mark.parametrize("qam", MODULATIONS)
@pytest.mark.parametrize("prior_exp", range(nm.PRIOR_EXP_MIN, nm.PRIOR_EXP_MAX + 1))
def test_soft_symbols_against_exact_moments(qam, prior_exp):
    rng = np.random.default_rng([qam, prior_exp + 4])
    codes = random_codes(rng, 4000, TABLES[qam].qm)
    x6, v, _ = nm.soft_symbols(codes, qam, prior_exp)
    xbar, exact_v = floatref.symbol_moments(codes * 2.0 ** prior_exp / 4.0, qam)
    grid = xbar * np.sqrt(TABLES[qam].norm)
    x6_bound, v_bound = soft_symbol_bounds(qam, prior_exp)
    scale = 2.0 ** -nm.X6_FRAC[qam]
    assert np.abs(x6[:, 0] * scale - grid.real).max() <= x6_bound
    assert np.abs(x6[:, 1] * scale - grid.imag).max() <= x6_bound
    assert np.abs(v / 128.0 - np.minimum(exact_v, 1.0)).max() <= v_bound
    assert np.abs(x6).max() < 1 << (nm.XBAR_W - 1) and v.min() >= 0 and v.max() <= nm.V_ONE


@pytest.mark.parametrize("qam", MODULATIONS)
def test_zero_and_perfect_priors_are_exact(qam):
    table = TABLES[qam]
    x6, v, _ = nm.soft_symbols(np.zeros((4, table.qm), dtype=np.int64), qam, 0)
    assert np.all(x6 == 0) and np.all(v == nm.V_ONE)
    codes = 127 * (1 - 2 * table.bits)
    for prior_exp in range(-2, nm.PRIOR_EXP_MAX + 1):
        x6, v, _ = nm.soft_symbols(codes, qam, prior_exp)
        scale = 1 << nm.X6_FRAC[qam]
        assert np.array_equal(x6[:, 0], table.grid_i * scale)
        assert np.array_equal(x6[:, 1], table.grid_q * scale)
        assert np.all(v == 0)


@pytest.mark.parametrize("qam", MODULATIONS)
def test_sign_bits_negate_the_soft_symbol(qam):
    rng = np.random.default_rng(310 + qam)
    codes = rng.integers(-127, 128, (3000, TABLES[qam].qm))
    flipped = codes.copy()
    flipped[:, :2] = -flipped[:, :2]
    for prior_exp in (-4, 0, 2):
        x6, v, _ = nm.soft_symbols(codes, qam, prior_exp)
        x6_flipped, v_flipped, _ = nm.soft_symbols(flipped, qam, prior_exp)
        assert np.array_equal(x6_flipped, -x6) and np.array_equal(v_flipped, v)


# Scalar re-implementations from the specification's text, bit for bit


def rnd(x, s):
    return (x + (1 << (s - 1))) >> s if s > 0 else x << -s


def rndm(x, s):
    return -rnd(-x, s) if x < 0 else rnd(x, s)


def scalar_soft_symbol(codes, qam, e):
    table = [math.floor(128.0 * math.tanh(i / 32.0) + 0.5) for i in range(128)]

    def mean(c):
        value = table[min(127, rnd(abs(c), -(e + 2)))]
        return -value if c < 0 else value

    def pm(a, b):
        return rndm(a * b, 7)

    def axis(bits):
        es = [mean(c) for c in bits]
        if qam == QPSK:
            return es[0], 128
        p1 = pm(es[0], es[1])
        if qam == QAM16:
            return 2 * es[0] - p1, 640 - 4 * es[1]
        p2, q1 = pm(p1, es[2]), pm(es[1], es[2])
        if qam == QAM64:
            return 4 * es[0] - 2 * p1 + p2, 2688 - 16 * es[1] - 4 * es[2] + 8 * q1
        p3, q2 = pm(p2, es[3]), pm(es[2], es[3])
        q3 = pm(q1, es[3])
        return (8 * es[0] - 4 * p1 + 2 * p2 - p3,
                10880 - 64 * es[1] - 16 * es[2] - 4 * es[3] + 32 * q1 + 8 * q2 - 16 * q3)

    f6, f8 = {QPSK: (4, 6), QAM16: (3, 5), QAM64: (2, 4), QAM256: (1, 3)}[qam]
    inv_n = {QPSK: 32768, QAM16: 6554, QAM64: 1560, QAM256: 386}[qam]
    am_i, a2_i = axis(codes[0::2])
    am_q, a2_q = axis(codes[1::2])
    x6 = (rndm(am_i, 7 - f6), rndm(am_q, 7 - f6))
    x8 = (rndm(am_i, 7 - f8), rndm(am_q, 7 - f8))
    f2 = max(7, 2 * f8)
    vs = (a2_i + a2_q) * 2 ** (f2 - 7) - (x8[0] ** 2 + x8[1] ** 2) * 2 ** (f2 - 2 * f8)
    return x6, min(128, max(0, rnd(vs * inv_n, f2 + 9)))


def bitlen(x):
    return int(x).bit_length()


def scalar_estimate(v_rows, sigma2):
    """vsum, vc, IB and lam per layer from the v of the 12 sample REs."""
    out = []
    for j in range(len(v_rows[0])):
        vsum = sum(row[j] for row in v_rows)
        vc = max(24, vsum)
        r, n, _ = nm.recip(vc)
        ib = rnd(3 * r, n - 3)
        se = max(0, bitlen(sigma2) - 16)
        out.append((vsum, vc, ib, sigma2 + rnd((sigma2 >> se) * (ib - 1024), 10 - se)))
    return out


def scalar_stage(qc, s_k, lamp_k, sigma2p, ib_k):
    """E, mu, Es and the SINR of a SOFT stage."""
    e = max(0, min(1 << 17, rnd(lamp_k * qc, 15 - 2 * s_k)))
    es = max(0, min(1 << 17, rnd(sigma2p * qc, 15 - 2 * s_k)))
    rs, n_s, _ = nm.recip(es)
    return e, (1 << 17) - e, es, max(0, min(65535, rnd(rs, n_s - 6) - rnd(ib_k, 5)))


def scalar_weight_row(sigma2p, q_row, pexp, k, stage, ib):
    """wm and we of row k, with q_row the complex codes Q[k][j] and ib the IB of every layer."""
    layers = len(q_row)
    if stage["zero"] or stage["E"] == 0 or stage["Es"] == 0 or layers == 1:
        return [0] * layers, [0] * layers
    rm, n_m = stage["recip_mu"]
    rs, n_s, _ = nm.recip(stage["Es"])
    rm8, rs8 = min(255, rnd(rm, 9)), min(255, rnd(rs, 9))
    hr = bitlen(rm8 * rs8)
    r8 = min(255, rnd(rm8 * rs8, hr - 8))
    wm, we = [0] * layers, [0] * layers
    for j in range(layers):
        if j == k:
            continue
        shift = 15 - pexp[k] - pexp[j]
        re, im = [max(-131071, min(131071, rnd(sigma2p * int(part), shift))) for part in q_row[j]]
        g = bitlen(max(abs(re), abs(im))) - 8
        s = min(255, rnd(abs(re), g)) ** 2 + min(255, rnd(abs(im), g)) ** 2
        s_j = bitlen(s) - 8
        s8 = min(255, rnd(s, s_j))
        eb = bitlen(ib[j]) - 8
        ib8 = min(255, rnd(ib[j], eb))
        cq = bitlen(ib8 * ib8) - 8
        c8 = min(255, rnd(ib8 * ib8, cq))
        p_j = bitlen(s8 * c8) - 8
        t = min(255, rnd(s8 * c8, p_j)) * r8
        c = 40 + n_m + n_s - p_j - s_j - 2 * g - cq - 2 * eb - hr
        we[j] = max(0, min(15, c + 8 - bitlen(t)))
        wm[j] = min(255, rnd(t, c - we[j]))
    return wm, we


def scalar_group(v_rows, vc, wm, we, lsinr):
    """(dev, d, Sum, D, SSINR) per layer of a group holding the REs v_rows."""
    layers = len(lsinr)
    n = len(v_rows)
    tn = math.floor(Fraction(1 << 16, 12 * n) + Fraction(1, 2))
    dev = [n * vc[j] - 12 * sum(row[j] for row in v_rows) for j in range(layers)]
    d = [max(-255, min(255, rndm(value * tn, 16))) for value in dev]
    out = []
    for k in range(layers):
        total = sum((1 if d[j] > 0 else -1) * wm[k][j] * abs(d[j]) * 2 ** (15 - we[k][j])
                    for j in range(layers) if j != k and d[j])
        assert abs(total) < 1 << 34
        scale = max(512, min((1 << 18) - 1, 4096 - rnd(total, 12)))
        rd, n_d, _ = nm.recip(scale)
        out.append((dev[k], d[k], total, scale, min(65535, rnd(int(lsinr[k]) * rd, n_d + 4))))
    return out


@pytest.mark.parametrize("qam", MODULATIONS)
def test_soft_symbols_bit_exact_against_the_scalar_form(qam):
    rng = np.random.default_rng(380 + qam)
    codes = random_codes(rng, 1500, TABLES[qam].qm)
    for e in range(nm.PRIOR_EXP_MIN, nm.PRIOR_EXP_MAX + 1):
        x6, v, _ = nm.soft_symbols(codes, qam, e)
        for index in range(0, len(codes), 7):
            wanted = scalar_soft_symbol([int(c) for c in codes[index]], qam, e)
            assert (tuple(int(p) for p in x6[index]), int(v[index])) == wanted, (index, e)


SCALAR_CASES = ((16, 8, 10.0, 60, 0.5, 60), (64, 16, 0.0, 48, 0.9, 44), (16, 16, 25.0, 36, 1.0, 36),
                (32, 3, 5.0, 24, 0.7, 20), (64, 4, 15.0, 168, 0.95, 168), (16, 1, 5.0, 12, 0.8, 7))


def test_estimator_weights_groups_and_estimates_bit_exact_against_the_scalar_form():
    """The estimate and loads, the stage scalars, the weights, dev, d, Sum, D
    and SSINR per group, K, ztilde, the correction and the estimate."""
    for seed, (ant, layers, snr_db, n_re, information, count) in enumerate(SCALAR_CASES):
        hq, yq, code, qam, bits, codes = soft_inputs(390 + seed, ant, layers, None, snr_db, n_re, information,
                                                     prior_exp=seed - 2)
        codes[np.arange(n_re) // 12 == 1] //= 8
        _, tr = run_soft(hq, yq, code, qam, codes, seed - 2, count)
        full = nm.soft_priors(codes, qam, seed - 2)[1]
        picks = nm.sample_res(n_re // 12)
        estimate = scalar_estimate([list(full[r]) for r in picks], code)
        assert [tuple(int(x) for x in row) for row in zip(tr["vsum"], tr["vc"], tr["IB"], tr["lam"])] == estimate
        pexp = [int(s) for s in tr["pexp"]]
        for st in tr["stages"]:
            k = st["layer"]
            wanted = scalar_stage(st["Qc"], pexp[k], int(tr["lamp"][k]), tr["sigma2p"], int(tr["IB"][k]))
            assert (st["E"], st["mu"], st["Es"], st["SINR"]) == wanted
            rm, n_m = st["recip_mu"] if st["recip_mu"] else (0, 0)
            isnr = 0 if st["zero"] else max(0, min((1 << 18) - 1, rnd(rm, n_m - 12) - 2048))
            assert tr["ISNR"][k] == isnr
            wm, we = scalar_weight_row(tr["sigma2p"], [tuple(tr["P"][k, j]) for j in range(layers)], pexp, k,
                                       st, [int(x) for x in tr["IB"]])
            assert list(tr["wm"][k]) == wm and list(tr["we"][k]) == we, k
        assert sum(group["count"] for group in tr["groups"]) == count
        for group in tr["groups"]:
            first, held = group["first"], group["count"]
            rows = [list(tr["v"][r]) for r in range(first, first + held)]
            wanted = scalar_group(rows, [int(x) for x in tr["vc"]], tr["wm"].tolist(), tr["we"].tolist(),
                                  list(tr["scalars"]["sinr"]))
            got = list(zip(group["dev"], group["d"], group["Sum"], group["D"], group["SSINR"]))
            assert [tuple(int(x) for x in row) for row in got] == wanted
        factors = [rnd(int(tr["lamp"][j]) * nm.ISQRT_N[qam[j]], 12) for j in range(layers)]
        assert list(tr["K"]) == factors
        for r in range(0, count, 5):
            for j in range(layers):
                f6 = nm.X6_FRAC[qam[j]]
                for part in (0, 1):
                    add = rnd(int(tr["x6"][r, j, part]) * factors[j], f6 + 6)
                    wanted = max(-131071, min(131071, int(tr["z"][r, j, part]) + add))
                    assert tr["ztilde"][r, j, part] == wanted
            for t, st in enumerate(tr["stages"]):
                f_row = [complex(int(a), int(b)) for a, b in st["F"]]
                acc = sum(f_row[j] * complex(int(tr["ztilde"][r, j, 0]), int(tr["ztilde"][r, j, 1]))
                          for j in range(layers))
                for part, value in ((0, int(acc.real)), (1, int(acc.imag))):
                    wide = max(-131071, min(131071, rnd(value, st["est_shift"])))
                    corr = rnd(int(tr["x6"][r, t, part]) * int(tr["ISNR"][t]), nm.X6_FRAC[qam[t]] + 6)
                    assert tr["est"][r, t, part] == max(-2047, min(2047, wide - corr))


def test_every_stored_value_fits_its_word():
    """Extreme priors (every code, every prior_exp) on channels from noise-only
    to nearly singular, and sigma2 from 1 LSB up."""
    rng = np.random.default_rng(340)
    for number in range(24):
        ant, layers = (16, 64)[number % 2], (1, 4, 16)[number % 3]
        qam = [int(q) for q in rng.integers(0, 4, layers)]
        h = 0.2 * (rng.standard_normal((ant, layers)) + 1j * rng.standard_normal((ant, layers))) / np.sqrt(layers)
        if number % 4 == 1 and layers > 1:
            h[:, 1] = h[:, 0]
        nsym = (1, 3, 14)[number % 3]
        y = 0.3 * (rng.standard_normal((12 * nsym, ant)) + 1j * rng.standard_normal((12 * nsym, ant)))
        code = int(2 ** rng.uniform(0, 32))
        codes = rng.integers(-128, 128, (12 * nsym, offsets(qam)[-1]))
        codes[::3] = np.where(codes[::3] < 0, -128, 127)
        if number % 5 == 2:
            codes[:] = np.where(codes < 0, -128, 127)
        _, tr = run_soft(accuracy.to_codes(h), accuracy.to_codes(y), code, qam, codes, number % 8 - 4)
        assert tr["vsum"].max() < 1 << nm.VBAR_SUM_W and tr["vc"].min() >= nm.VC_MIN
        assert tr["IB"].max() < 1 << nm.IB_W and tr["lam"].max() < 1 << nm.LAM_W
        assert -15 <= tr["k"] <= 23 and tr["lamp"].max() <= 1 << 16
        assert tr["A"][..., 0].max() <= (1 << 16) + 1
        assert tr["K"].max() < 1 << nm.K_W
        assert np.abs(tr["x6"]).max() < 1 << (nm.XBAR_W - 1)
        assert tr["v"].min() >= 0 and tr["v"].max() <= nm.V_ONE
        assert np.abs(tr["ztilde"]).max() < 1 << (nm.Z_W - 1)
        assert tr["ISNR"].min() >= 0 and tr["ISNR"].max() < 1 << nm.ISNR_W
        assert np.abs(tr["corr"]).max() < 1 << 16
        assert np.abs(tr["est_wide_stage"]).max() < 1 << (nm.EST_WIDE_W - 1)
        assert tr["wm"].max() < 1 << nm.WGT_W and tr["we"].max() <= nm.WGT_EXP_MAX
        for st in tr["stages"]:
            assert 0 <= st["Es"] <= st["E"] <= nm.MU_ONE and 0 <= st["SINR"] <= nm.SINR_MAX
        columns = tr["weight_columns"]
        assert np.all((columns["eb"] >= 3) & (columns["eb"] <= 9))
        assert np.all((columns["ib8"] >= 128) & (columns["ib8"] <= 255))
        assert np.all((columns["C8"] >= 128) & (columns["C8"] <= 255))
        for row in tr["weight_rows"]:
            if "A" not in row:
                continue
            nonzero = row["S"] > 0
            assert 128 <= row["rm8"] <= 255 and 128 <= row["rs8"] <= 255 and 128 <= row["r8"] <= 255
            assert np.all((row["S8"][nonzero] >= 128) & (row["S8"][nonzero] <= 255))
            assert np.all((row["P8"][nonzero] >= 128) & (row["P8"][nonzero] <= 255))
        for group in tr["groups"]:
            assert np.abs(group["dev"]).max() < 1 << (nm.DEV_W - 1)
            assert np.abs(group["d"]).max() <= nm.V_ONE
            assert np.abs(group["Sum"]).max() < 1 << (nm.WSUM_W - 1)
            assert group["D"].min() >= nm.D_MIN and group["D"].max() <= nm.D_MAX
            assert group["SSINR"].max() <= nm.SINR_MAX


def test_ztilde_adds_the_load_times_the_unit_energy_symbol():
    """ztilde' - z' is lambda''_j xbar_j with xbar = x6 2^-f6 / sqrt(N), in z'
    units, within the add's rounding and that of K_j and ISQRT_N (DR-12)."""
    largest = 0.0
    loads = set()
    for seed, snr_db in enumerate((-5.0, 5.0, 20.0)):
        mix = [QAM256, QAM64, QAM16, QPSK, QPSK, QAM16, QAM64, QAM256]
        hq, yq, code, qam, _, codes = soft_inputs(350 + seed, 16, 8, mix, snr_db, 48, 0.9)
        codes[:, :8] = 0
        _, tr = run_soft(hq, yq, code, qam, codes)
        loads |= set(int(load) for load in tr["lamp"])
        for layer, modulation in enumerate(qam):
            frac = nm.X6_FRAC[modulation]
            unit = cplx(tr["x6"][:, layer], frac) / np.sqrt(TABLES[modulation].norm)
            exact = tr["lamp"][layer] * 2.0 ** -16 * unit * 2.0 ** 14
            added = cplx(tr["ztilde"][:, layer]) - cplx(tr["z"][:, layer])
            allowed = 0.5 + 0.5 * np.abs(tr["x6"][:, layer]).max() * 2.0 ** -(frac + 6) + 1e-4 * np.abs(exact)
            for part in (np.real, np.imag):
                assert np.all(np.abs(part(added) - part(exact)) <= allowed)
            largest = max(largest, np.abs(exact).max())
    assert largest > 100 and len(loads) > 6


def test_correction_is_the_grid_symbol_times_e_over_mu():
    """corr = x6 2^-f6 E / mu on the estimate grid, with E = lambda'_k Qc and ISNR within 3 LSB."""
    for seed, snr_db in enumerate((0.0, 6.0, 15.0)):
        mix = [QAM256, QAM64, QAM16, QPSK, QAM64, QAM16]
        hq, yq, code, modulations, _, codes = soft_inputs(360 + seed, 16, 6, mix, snr_db, 48, 1.0)
        codes[:24] = 0
        _, tr = run_soft(hq, yq, code, modulations, codes)
        for t, st in enumerate(tr["stages"]):
            grid = cplx(tr["x6"][:, t], nm.X6_FRAC[modulations[t]])
            exact = grid * st["E"] / st["mu"] * 32
            allowed = 0.5 + 3 * 2.0 ** -11 * np.abs(grid) * 32 + 1e-9
            for part in (np.real, np.imag):
                assert np.all(np.abs(part(cplx(tr["corr"][:, t])) - part(exact)) <= allowed)


def weak_layer_prb(scale):
    """4 layers of 256-QAM at 16 antennas, layer 0 weaker by `scale`, every
    prior perfect and layer 0 always on the corner level 15 + 15j."""
    rng = np.random.default_rng(370)
    layers, ant = 4, 16
    h = 0.05 * (rng.standard_normal((ant, layers)) + 1j * rng.standard_normal((ant, layers)))
    h[:, 0] *= scale
    bits = rng.integers(0, 2, (96, 8 * layers))
    bits[:, 0] = 0
    bits[:, 2:8:2] = 1
    table = TABLES[QAM256]
    x = np.stack([table.modulate(bits[:, 8 * l:8 * l + 8]) for l in range(layers)], 1)
    sigma2 = np.mean(np.abs(h[:, 1:]) ** 2) * ant / 400.0
    y = x @ h.T + np.sqrt(sigma2 / 2) * (rng.standard_normal((96, ant)) + 1j * rng.standard_normal((96, ant)))
    hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    codes = priors.quantize(priors.gaussian_priors(bits, 1.0, rng))
    qam = [QAM256] * layers
    llr, tr = run_soft(hq, yq, code, qam, codes)
    return llr, tr, pic_double(hq, yq, code, qam, tr)


def test_correction_comes_before_the_saturation():
    """A weak 256-QAM layer (SINR near 2.4) with confident, right priors:
    before the correction its filter output holds E / mu (about 26) times
    the corner level on top of the symbol and passes the 12-bit range, and
    the estimate still follows the double model."""
    _, tr, ref = weak_layer_prb(0.1)
    mu, e = tr["stages"][0]["mu"], tr["stages"][0]["E"]
    assert 4.0 < e / mu < 100.0
    wide = tr["est_wide_stage"][:, 0, 0]
    passed = wide > EST_LIMIT
    assert passed.sum() > 10
    inside = passed & (np.abs(tr["est"][:, 0, 0]) < EST_LIMIT)
    assert inside.sum() > 5
    error = np.abs(tr["est"][:, 0, 0] - ref["X"][:, 0].real)
    assert np.all(error[inside] <= estimate_bound(tr, ref)[inside, 0])


def test_a_weak_layer_with_confident_priors_stays_extrinsic():
    """The same layer three times weaker, SINR about 0.27. With its load at
    sigma2 / v_min, E / mu is 64 / SINR, about 240, beyond the 128 that an
    18-bit ISNR holds, where the correction would remove only part of the
    layer's own soft symbol and every estimate would sit at full scale on
    the side of its prior while LSINR is not zero. ISNR in (24, 11) holds it,
    and the estimates must follow the double model within their bound
    wherever the stage's LLR scale is not zero."""
    llr, tr, ref = weak_layer_prb(0.033)
    stage = tr["stages"][0]
    assert stage["E"] / stage["mu"] > 128 and tr["ISNR"][0] < (1 << nm.ISNR_W) - 1
    assert tr["scalars"]["sinr"][0] > 0
    error = np.abs(cplx(tr["est"][:, 0]) - ref["X"][:, 0])
    assert np.all(error <= np.sqrt(2) * estimate_bound(tr, ref)[:, 0])


# All-zero priors give the MMSE op (DR-16)

@pytest.mark.parametrize("nsym", [1, 3, 5, 12, 14])
@pytest.mark.parametrize("layers", [1, 4, 16])
def test_zero_priors_give_the_mmse_bytes(nsym, layers):
    n_re = 12 * nsym
    for seed, ant in enumerate((64, 16)):
        if layers > ant:
            continue
        h, y, sigma2, qam, _ = random_prb(40 + 3 * nsym + seed, ant=ant, layers=layers, snr_db=8, n_re=n_re)
        if layers > 3:
            h[:, 3] = 0
        hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        mmse, ref = nm.detect_prb(hq, yq, code, "MMSE", qam, trace=True)
        zero = np.zeros((n_re, offsets(qam)[-1]), dtype=np.int64)
        for prior_exp in (nm.PRIOR_EXP_MIN, 0, nm.PRIOR_EXP_MAX):
            llr, tr = run_soft(hq, yq, code, qam, zero, prior_exp)
            assert np.array_equal(llr, mmse), (nsym, seed, prior_exp)
            assert np.all(tr["v"] == nm.V_ONE) and np.all(tr["x6"] == 0)
            assert np.all(tr["vc"] == nm.VC_ONE) and np.all(tr["IB"] == nm.IB_ONE) and np.all(tr["lam"] == code)
            assert np.all(tr["lamp"] == ref["sigma2p"]) and tr["k"] == ref["k"]
            assert np.array_equal(tr["P"], ref["P"]) and np.array_equal(tr["S"], ref["S"])
            assert np.array_equal(tr["ztilde"], tr["z"]) and np.array_equal(tr["est"], ref["est"])
            assert len(tr["groups"]) == -(-n_re // nm.SOFT_GROUP)
            for group in tr["groups"]:
                assert np.all(group["dev"] == 0) and np.all(group["Sum"] == 0) and np.all(group["D"] == nm.D_ONE)
            assert np.array_equal(tr["SSINR"], np.broadcast_to(ref["scalars"]["sinr"], (n_re, layers)))


def test_zero_priors_in_a_prb_cut_mid_group_give_the_mmse_bytes():
    hq, yq, code, qam, _, _ = soft_inputs(60, 64, 8, None, 6.0, 60, 0.5)
    zero = np.zeros((60, offsets(qam)[-1]), dtype=np.int64)
    for count in (1, 9, 16, 25, 59):
        llr, tr = run_soft(hq, yq, code, qam, zero, 0, count)
        mmse, _ = nm.detect_prb(hq, yq[:count], code, "MMSE", qam)
        assert np.array_equal(llr, mmse) and tr["groups"][-1]["count"] == (count - 1) % 16 + 1


# The group's LLR scale against the PRB's estimate

@pytest.mark.parametrize("nsym", [1, 3, 5, 12, 14])
def test_d_is_one_where_a_group_has_the_prbs_own_variances(nsym):
    """Priors the same on every RE (each layer its own), and at nsym 1 priors
    that differ per subcarrier, where the one sample run is the whole
    symbol: every dev and d is zero and D = 4096 exactly. No estimate here
    is clamped at VC_MIN, where the group's own mean lies below v_min."""
    for seed, (ant, layers) in enumerate(((64, 16), (16, 8), (32, 4))):
        hq, yq, code, qam, bits, codes = soft_inputs(70 + 5 * nsym + seed, ant, layers, None, 5.0, 12 * nsym, 0.6)
        codes = np.clip(codes, -12, 12)
        if nsym == 1:
            codes[:6] = 127 * (1 - 2 * bits[:6])
        else:
            codes = np.tile(codes[:1], (12 * nsym, 1))
        _, tr = run_soft(hq, yq, code, qam, codes)
        assert tr["vsum"].min() >= nm.VC_MIN and tr["vc"].min() < nm.VC_ONE
        for group in tr["groups"]:
            assert np.all(group["dev"] == 0) and np.all(group["d"] == 0)
            assert np.all(group["D"] == nm.D_ONE)
            assert np.array_equal(group["SSINR"], tr["scalars"]["sinr"])
        assert tr["wm"].max() > 0


# Every weight within its roundings of itself: the parts of A to 8 bits
# (0.95 %), and S8, ib8 twice, C8, P8, rm8, rs8, r8 and wm each to 8 bits
# (2^-8), with the reciprocals of mu and Es within 2^-16. A weight whose
# exponent is clamped at 15 errs by 2^-18 instead of its own 2^-8.
WEIGHT_RELATIVE = (1 + 0.0095) * (1 + 2.0 ** -8) ** 9 * (1 + 2.0 ** -16) ** 2 - 1
WEIGHT_ABSOLUTE = 2.0 ** -18


def exact_weights(st, row, ib, k):
    """w_kj formed in double precision from the engine's own values: A_j, the
    IB_j of the estimate, Es and mu, for j != k in ascending order."""
    a = row["A"].astype(float) * 2.0 ** -17
    others = [j for j in range(len(ib)) if j != k]
    column = (np.asarray(ib, dtype=float)[others] / 1024.0) ** 2
    return (a[:, 0] ** 2 + a[:, 1] ** 2) * column / (st["mu"] * 2.0 ** -17 * st["Es"] * 2.0 ** -17)


def model_weights(tr, k):
    others = [j for j in range(len(tr["IB"])) if j != k]
    return (tr["wm"][k, others] * 2.0 ** (nm.WGT_OFF - 8 - tr["we"][k, others]),
            tr["we"][k, others] == nm.WGT_EXP_MAX)


def channel_set(rng, count):
    """Rayleigh and strongly correlated channels at SNRs from -10 to 40 dB."""
    for number in range(count):
        ant = (16, 32, 64)[number % 3]
        layers = (2, 3, 4, 8, 16)[number % 5]
        h = (rng.standard_normal((ant, layers)) + 1j * rng.standard_normal((ant, layers))) * 0.09 / np.sqrt(layers)
        if number % 4 == 0:
            common = rng.standard_normal(ant) + 1j * rng.standard_normal(ant)
            h = 0.2 * h + 0.08 / np.sqrt(layers) * common[:, None] * rng.uniform(0.5, 1.0, layers)[None, :]
        sigma2 = np.mean(np.abs(h) ** 2) * 10 ** (-rng.uniform(-10, 40) / 10)
        yield accuracy.to_codes(h), accuracy.sigma2_code(sigma2), [number % 4] * layers


def variance_priors(rng, layers, qam):
    """One RE of priors per sample RE whose v spread from 0 to 1 over the layers."""
    table = TABLES[qam]
    bits = rng.integers(0, 2, (12, layers * table.qm))
    strength = rng.choice([0.0, 0.3, 0.6, 0.9, 1.0], layers)
    codes = np.zeros(bits.shape, dtype=np.int64)
    for j in range(layers):
        part = slice(j * table.qm, (j + 1) * table.qm)
        codes[:, part] = priors.quantize(priors.gaussian_priors(bits[:, part], strength[j], rng))
    return codes


def test_weights_within_their_own_bound():
    """Each weight is rounded relative to itself, never to the row's largest,
    so small weights keep their relative precision, with column factors
    from v_min to 1, on PRBs on both sides of the sigma2' floor."""
    rng = np.random.default_rng(320)
    rows = floored = 0
    worst = 0.0
    small = []
    for hq, code, qam in channel_set(rng, 240):
        layers = len(qam)
        codes = variance_priors(rng, layers, qam[0])
        _, tr = run_soft(hq, np.zeros((1, hq.shape[0], 2), dtype=np.int64), code, qam, codes, 0, 1)
        assert tr["wm"].max() <= 255 and tr["we"].max() <= nm.WGT_EXP_MAX
        for st, row in zip(tr["stages"], tr["weight_rows"]):
            k = st["layer"]
            if st["zero"] or st["E"] == 0 or st["Es"] == 0 or "A" not in row:
                assert np.all(tr["wm"][k] == 0) and np.all(tr["we"][k] == 0)
                continue
            exact = exact_weights(st, row, tr["IB"], k)
            weight, clamped = model_weights(tr, k)
            error = np.abs(weight - exact)
            assert np.all(error <= WEIGHT_RELATIVE * exact + WEIGHT_ABSOLUTE * clamped), (k, exact)
            large = ~clamped & (exact > 0)
            if np.any(large):
                worst = max(worst, (error[large] / exact[large]).max())
            small.extend(exact[large & (exact < 0.05 * exact.max())])
            assert tr["wm"][k, k] == 0 and tr["we"][k, k] == 0
            rows += 1
            floored += bool(tr["floor_binds"])
    assert rows > 1000 and floored > 500
    # rows that mix large and small weights are in the set
    assert len(small) > 20
    assert 0.01 < worst <= WEIGHT_RELATIVE, worst


def d_bound(tr, group, k, exact_w):
    """|D - D exact| allowed for layer k of a group, where D exact is formed in
    double precision from the engine's own weights (exact_weights) and the
    exact deviation dev / (12 n): each weight's own bound times |d|, the
    rounding of d (half an LSB and the error of TN[n]) times the weight, and
    the rounding of Sum to D's LSB."""
    others = [j for j in range(len(tr["IB"])) if j != k]
    n = group["count"]
    _, clamped = model_weights(tr, k)
    d = np.abs(group["d"][others]) / 128.0
    tn_error = abs(nm.TN[n - 1] - Fraction(1 << 16, 12 * n)) / (1 << 16)
    d_error = (0.5 + np.abs(group["dev"][others]) * float(tn_error)) / 128.0
    w_error = WEIGHT_RELATIVE * exact_w + WEIGHT_ABSOLUTE * clamped
    return float(np.sum(w_error * d + (exact_w + w_error) * d_error)) + 2.0 ** -13


def d_exact(tr, group, k, exact_w):
    others = [j for j in range(len(tr["IB"])) if j != k]
    d = group["dev"][others] / (12.0 * group["count"] * 128.0)
    return 1.0 - float(np.sum(exact_w * d))


def check_d(tr):
    """D of every group and layer within d_bound of D exact (clamped to D's
    range). Returns the largest error and the largest error over its bound."""
    largest = ratio = 0.0
    for st, row in zip(tr["stages"], tr["weight_rows"]):
        k = st["layer"]
        if "A" not in row:
            continue
        exact_w = exact_weights(st, row, tr["IB"], k)
        for group in tr["groups"]:
            exact = min(max(d_exact(tr, group, k, exact_w), nm.D_MIN / 4096.0), nm.D_MAX / 4096.0)
            error = abs(group["D"][k] / 4096.0 - exact)
            bound = d_bound(tr, group, k, exact_w)
            assert error <= bound, (k, group["first"], group["D"][k] / 4096.0, exact)
            largest, ratio = max(largest, error), max(ratio, error / bound)
    return largest, ratio


@pytest.mark.parametrize("nsym", [3, 5, 12, 14])
def test_d_above_and_below_one_when_priors_differ_between_symbols(nsym):
    """Code blocks of whole symbols, some perfect and the rest with no
    information: a group on perfect symbols is better than the PRB's
    estimate (D < 1, a larger scale) and one on the others worse (D > 1),
    as in double precision, and D is within its bound there."""
    above = below = 0
    rng = np.random.default_rng(800 + nsym)
    for seed, (ant, layers, qam) in enumerate(((16, 16, QAM16), (16, 8, QAM64), (32, 16, QPSK))):
        hq, yq, code, modulations, bits, _ = soft_inputs(810 + nsym + seed, ant, layers, [qam] * layers, 5.0,
                                                         12 * nsym, 0.5)
        good = set(range(0, nsym, 2)) if seed % 2 == 0 else set(range(nsym // 2))
        codes = code_block_priors(bits, nsym, good, rng)
        _, tr = run_soft(hq, yq, code, modulations, codes)
        ref = pic_double(hq, yq, code, modulations, tr)
        check_d(tr)
        lsinr = tr["scalars"]["sinr"]
        for index, group in enumerate(tr["groups"]):
            for k in range(layers):
                if lsinr[k] == 0 or abs(ref["D"][index, k] - 1.0) < 0.01:
                    continue
                wider = group["D"][k] > nm.D_ONE
                assert wider == (ref["D"][index, k] > 1.0), (index, k)
                assert (group["SSINR"][k] <= lsinr[k]) if wider else (group["SSINR"][k] >= lsinr[k])
                above += wider
                below += not wider
    assert above > 20 and below > 20


def dominant_prb(seed, ant, spread, snr_db, strength=1.0):
    """16 layers with layer 1 a copy of layer 0 plus `spread` of its own, so
    rows 0 and 1 each have one dominant weight, priors of the sample REs at
    a-priori information `strength` and perfect priors everywhere else."""
    rng = np.random.default_rng(seed)
    h = (rng.standard_normal((ant, 16)) + 1j * rng.standard_normal((ant, 16))) * np.sqrt(0.5)
    h[:, 1] = h[:, 0] + spread * (rng.standard_normal(ant) + 1j * rng.standard_normal(ant)) * np.sqrt(0.5)
    h *= 0.9 * accuracy.Y_RMS / 4
    sigma2 = np.mean(np.abs(h) ** 2) * 10 ** (-snr_db / 10)
    n_re = 48
    bits = rng.integers(0, 2, (n_re, 16 * 4))
    x = np.stack([TABLES[QAM16].modulate(bits[:, 4 * l:4 * l + 4]) for l in range(16)], 1)
    y = x @ h.T + np.sqrt(sigma2 / 2) * (rng.standard_normal((n_re, ant)) + 1j * rng.standard_normal((n_re, ant)))
    codes = 127 * (1 - 2 * bits)
    sample = nm.sample_res(4)
    codes[sample] = priors.quantize(priors.gaussian_priors(bits[sample], strength, rng))
    hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    return (hq, yq, code) + run_soft(hq, yq, code, [QAM16] * 16, codes)


def test_soft_d_bound():
    """Ill-conditioned 16-layer PRBs with one dominant weight, priors of the
    sample REs from none to perfect and perfect priors elsewhere: D of the
    bit-accurate model lies within d_bound of the D formed in double
    precision from the engine's own A_j, IB_j, Es and mu, and with the
    D_MIN clamp the scale stays at most 8 times the stage's."""
    dominant = 0
    largest = ratio = 0.0
    for number in range(24):
        ant, spread, snr_db = ((16, 0.1, 0.0), (16, 0.1, 5.0), (16, 0.2, 0.0), (16, 0.2, 5.0), (32, 0.1, 0.0),
                               (16, 0.1, 10.0))[number % 6]
        hq, yq, code, _, tr = dominant_prb(700 + number, ant, spread, snr_db, (0.0, 0.6, 0.9, 1.0)[number % 4])
        error, over = check_d(tr)
        largest, ratio = max(largest, error), max(ratio, over)
        for st, row in zip(tr["stages"], tr["weight_rows"]):
            k = st["layer"]
            assert "A" in row
            weights = exact_weights(st, row, tr["IB"], k)
            if weights.max() > 0.5 * weights.sum() and np.count_nonzero(weights) == 15:
                dominant += 1
        for group in tr["groups"]:
            lsinr = tr["scalars"]["sinr"]
            assert np.all(group["SSINR"] <= np.minimum(nm.SINR_MAX, 8 * lsinr + 1))
    assert dominant >= 20
    assert ratio > 0.1
    print(f"largest |D - D exact| {largest:.5f}, largest error over its bound {ratio:.3f}")


def row_relative_weights(a, stage):
    """wm and the row exponent of the specification's first version, every
    weight rounded to 8 bits of the row's largest."""
    top = nm.bitlen(int(np.abs(a).max()))
    g = top - 8
    s = np.minimum(255, nm.rnd_arr(np.abs(a[:, 0]), g)) ** 2 + np.minimum(255, nm.rnd_arr(np.abs(a[:, 1]), g)) ** 2
    h_s = nm.bitlen(int(s.max()))
    rm, n_m = stage["recip_mu"]
    r_e, n_e, _ = stage["recip_E"]
    rr = min(255, nm.rnd(rm, 9)) * min(255, nm.rnd(r_e, 9))
    h_r = nm.bitlen(rr)
    t = np.minimum(255, nm.rnd_arr(s, h_s - 8)) * min(255, nm.rnd(rr, h_r - 8))
    c = n_m + n_e + 22 - h_s - 2 * g - h_r
    we = nm.satu(c + 8 - nm.bitlen(int(t.max())), 0, 7)
    return np.minimum(255, nm.rnd_arr(t, c - we)), we


# The row of design review DR-19: E = 36460, mu = 94612, A_j of layers 1 to 15
DR19_E = 36460
DR19_A = [(-34905, 34429), (-1945, 1938), (1944, -1923), (-4226, -2462), (310, -1260), (-4234, -2448),
          (3607, 1185), (-9068, -9845), (-4206, 2942), (5232, 5752), (-4222, 2931), (4926, 9339),
          (3710, -5500), (3703, -5478), (5459, 3689)]


def test_the_dr19_row_stays_within_the_d_bound():
    """sigma2' = 2^15, every load sigma2' (vbar = 1) and exponents 0 make A_j
    the codes Q[0][j] themselves and Es = E. Rounded to the row's largest
    weight the row gives the review's 8-bit weights and a D 31 % too large.
    Its own-exponent weights, for a group whose priors are perfect, stay
    within the bound and at about a quarter of that error (0.0098 against
    0.039)."""
    mu = nm.MU_ONE - DR19_E
    rm, n_m, _ = nm.recip(mu)
    stage = {"layer": 0, "zero": False, "E": DR19_E, "Es": DR19_E, "mu": mu, "recip_mu": (rm, n_m),
             "recip_E": nm.recip(DR19_E), "recip_Es": nm.recip(DR19_E)}
    q = np.zeros((16, 16, 2), dtype=np.int64)
    q[0, 1:] = DR19_A
    flagged = [{"layer": t, "zero": True, "E": 0} for t in range(1, 16)]
    ib = np.full(16, nm.IB_ONE, dtype=np.int64)
    wm, we, rows, _ = nm.soft_weights(q, np.zeros(16, dtype=np.int64), 1 << 15, [stage] + flagged, ib)
    assert rows[0]["A"].tolist() == [list(a) for a in DR19_A]
    weights = exact_weights(stage, rows[0], ib, 0)
    exact = 1.0 - weights.sum()
    assert abs(exact - 0.1252) < 5e-5 and abs(weights[0] - 0.69) < 0.01
    assert np.all(weights[1:] < 0.06)

    old_wm, old_we = row_relative_weights(np.array(DR19_A, dtype=np.int64), stage)
    assert (old_wm.tolist(), old_we) == ([176, 1, 1, 2, 0, 2, 1, 12, 1, 4, 1, 7, 2, 2, 2], 0)
    old_d = 1.0 - old_wm.sum() / 256.0
    assert abs(old_d - 0.1641) < 5e-4

    vc = np.full(16, nm.VC_ONE, dtype=np.int64)
    _, groups = nm.group_scales(np.zeros((16, 16), dtype=np.int64), wm, we, np.full(16, 100), vc)
    tr = {"IB": ib, "wm": wm, "we": we}
    assert np.all(groups[0]["d"] == nm.V_ONE)
    error = abs(groups[0]["D"][0] / 4096.0 - exact)
    assert error <= d_bound(tr, groups[0], 0, weights)
    assert error < abs(old_d - exact) / 3


# The pass against the double-precision MMSE-PIC on the same inputs

TRACK_CASES = [(64, 16, QAM16, -1.0), (64, 8, QAM64, 4.0), (16, 8, QAM256, 22.0), (32, 16, QPSK, 2.0),
               (16, 16, QAM16, 12.0)]


@pytest.mark.parametrize("ant,layers,qam,snr_db", TRACK_CASES)
def test_estimates_track_the_double_pass(ant, layers, qam, snr_db):
    """Per RE, the estimate is within estimate_bound of the double model on
    the model's own inputs, soft symbols and estimate, at priors from
    information 0.5 to perfect and shaped by symbol."""
    rng = np.random.default_rng(440 + qam)
    for number, information in enumerate((0.5, 0.9, 1.0, None)):
        hq, yq, code, modulations, bits, codes = soft_inputs(
            400 + 10 * qam + number, ant, layers, [qam] * layers, snr_db, 144, information or 0.5)
        if information is None:
            codes = code_block_priors(bits, 12, {0, 1, 2, 6, 7, 8}, rng)
        _, tr = run_soft(hq, yq, code, modulations, codes)
        ref = pic_double(hq, yq, code, modulations, tr)
        kept = unpinned(tr)
        assert kept.mean() > 0.99
        bound = estimate_bound(tr, ref)
        for part in (np.real, np.imag):
            error = np.abs(part(cplx(tr["est"])) - part(ref["X"]))
            assert np.all(error[kept] <= bound[kept]), (information, (error - bound)[kept].max())
        # the bound is a fraction of a level spacing (64), so it says something
        assert bound[kept].max() < 16


@pytest.mark.parametrize("ant,layers,qam,snr_db", TRACK_CASES)
def test_hard_decisions_agree_with_the_double_pass(ant, layers, qam, snr_db):
    """At least 99.5 % of the bit decisions agree with those of the double
    estimate, and every disagreement lies within the estimate bound of a
    decision boundary of its bit."""
    agree = total = 0
    table = TABLES[qam]
    for number, information in enumerate((0.5, 0.9, 1.0)):
        hq, yq, code, modulations, _, codes = soft_inputs(
            450 + 10 * qam + number, ant, layers, [qam] * layers, snr_db, 144, information)
        llr, tr = run_soft(hq, yq, code, modulations, codes)
        ref = pic_double(hq, yq, code, modulations, tr)
        bound = estimate_bound(tr, ref)
        double = np.concatenate([nm.bit_metrics(np.stack([np.round(ref["X"][:, j].real),
                                                          np.round(ref["X"][:, j].imag)], -1).astype(np.int64),
                                                qam) for j in range(layers)], axis=1)
        live = np.repeat(tr["SSINR"] > 0, table.qm, axis=1)
        fixed_sign = llr < 0
        double_sign = double < 0
        agree += int(np.sum((fixed_sign == double_sign) | ~live))
        total += llr.size
        for re_index, column in zip(*np.nonzero((fixed_sign != double_sign) & live)):
            layer, bit = divmod(int(column), table.qm)
            axis = ref["X"][re_index, layer].real if bit % 2 == 0 else ref["X"][re_index, layer].imag
            zero, one = table.level_sets[bit]
            edges = 32 * (zero[:, None] + one[None, :])[np.abs(zero[:, None] - one[None, :]) == 2] / 2.0
            nearest = np.abs(axis - edges).min()
            assert nearest <= bound[re_index, layer] + 0.5 or llr[re_index, column] == 0, (re_index, column)
    assert agree / total >= 0.995


def floored_ratio_error(tr):
    """|lambda'_i / sigma2' - IB_i / 1024| per layer."""
    return np.abs(tr["lamp"] / float(tr["sigma2p"]) - tr["IB"] / 1024.0)


def test_floored_loads_keep_their_ratio_to_sigma2():
    """Where the floor binds, lambda'_i / sigma2' = max(16, rnd(IB_i, 6)) /
    16 is within 1/32 of IB_i / 1024, the ratio that the SINR and the
    weights take for it, for the IB of every vsum the estimator can see and
    on every PRB of channel_set whose rnd(sigma2, k) is below SIGMA2_MIN."""
    vsum = np.arange(nm.VC_ONE + 1)
    samples = vsum[None, :] // 12 + (np.arange(12)[:, None] < vsum[None, :] % 12)
    ib = nm.estimate_loads(samples, 1)["IB"]
    assert ib.min() == nm.IB_ONE and ib.max() == IB_MAX
    loads = nm.normalize_loads(None, 0, nm.SIGMA2_MIN, ib, True)
    assert np.abs(loads / float(nm.SIGMA2_MIN) - ib / 1024.0).max() <= 1.0 / 32

    rng = np.random.default_rng(330)
    floored = 0
    for hq, code, qam in channel_set(rng, 120):
        codes = variance_priors(rng, len(qam), qam[0])
        _, tr = run_soft(hq, np.zeros((1, hq.shape[0], 2), dtype=np.int64), code, qam, codes, 0, 1)
        if nm.rnd(code, tr["k"]) < nm.SIGMA2_MIN:
            floored += 1
            assert tr["sigma2p"] == nm.SIGMA2_MIN and floored_ratio_error(tr).max() <= 1.0 / 32
    assert floored > 40


def test_soft_sinr_where_the_sigma2_floor_binds():
    """64 x 8 QPSK with the layers spread over 20 dB, the strongest at 20 dB
    per antenna, so that rnd(sigma2, k) is below SIGMA2_MIN, and perfect
    priors. SINR = 1/Es - IB_k / 1024 takes IB_k / 1024 for lambda'_k /
    sigma2', which the loads that follow the floor keep within 1/32. So
    every stage's SINR is mu / Es within that, the roundings of E and Es
    and the reciprocal, and no layer whose SINR in the double pass is above
    4 gets an LLR SINR of zero."""
    rng = np.random.default_rng(560)
    layers = 8
    gains = 10.0 ** (-np.linspace(0.0, 20.0, layers) / 20.0)
    table = TABLES[QPSK]
    bound = floored = 0
    for _ in range(4):
        h = (rng.standard_normal((64, layers)) + 1j * rng.standard_normal((64, layers))) * gains
        h *= accuracy.Y_RMS / np.sqrt(2 * layers)
        bits = rng.integers(0, 2, (48, 2 * layers))
        x = np.stack([table.modulate(bits[:, 2 * j:2 * j + 2]) for j in range(layers)], 1)
        sigma2 = np.mean(np.abs(h[:, 0]) ** 2) / 100.0
        noise = rng.standard_normal((48, 64)) + 1j * rng.standard_normal((48, 64))
        y = x @ h.T + np.sqrt(sigma2 / 2.0) * noise
        hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        _, tr = run_soft(hq, yq, code, [QPSK] * layers, 127 * (1 - 2 * bits))
        floored += nm.rnd(code, tr["k"]) < 16
        assert floored_ratio_error(tr).max() <= 1.0 / 32
        for st in tr["stages"]:
            if st["SINR"] == nm.SINR_MAX:
                continue
            ratio = tr["lamp"][st["layer"]] / float(tr["sigma2p"])
            allowed = 1.0 / 32 + 1.0 / 64 + (0.5 * (1.0 + ratio) + 2.0) / st["Es"]
            assert abs(st["SINR"] / 32.0 - st["mu"] / st["Es"]) <= allowed, st["layer"]
        double = pic_double(hq, yq, code, [QPSK] * layers, tr)
        strong = double["SINR"] > 4.0
        bound += int(np.sum(strong))
        assert np.all(tr["scalars"]["sinr"][strong] > 0), (tr["scalars"]["sinr"], double["SINR"])
    assert floored == 4 and bound >= 24


# Perfect priors (DR-12)

@pytest.mark.parametrize("qam", MODULATIONS)
def test_perfect_priors_remove_the_interference(qam):
    """16 x 16 at an SNR where the MMSE op leaves interference: the pass's
    squared error against the transmitted levels is a fraction of the MMSE
    op's, and the ratio of the two is the double models' within 5 %."""
    snr = {QPSK: 0.0, QAM16: 10.0, QAM64: 15.0, QAM256: 15.0}[qam]
    rng = np.random.default_rng(500 + qam)
    error = {"soft": 0.0, "mmse": 0.0, "soft double": 0.0, "mmse double": 0.0}
    table = TABLES[qam]
    modulations = [qam] * 16
    for _ in range(4):
        h, y, sigma2, bits = accuracy.draw_prb(rng, 16, 16, qam, snr)
        hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        codes = priors.quantize(priors.gaussian_priors(bits, 1.0, rng))
        _, tr = run_soft(hq, yq, code, modulations, codes)
        _, mmse = nm.detect_prb(hq, yq, code, "MMSE", modulations, trace=True)
        first = floatref.mmse_sic(cplx(hq) / 32768.0, cplx(yq) / 32768.0, code * 2.0 ** -30, "MMSE", modulations)
        ref = pic_double(hq, yq, code, modulations, tr)
        sent = np.stack([table.modulate(bits[:, l * table.qm:(l + 1) * table.qm]) for l in range(16)], 1)
        sent *= np.sqrt(table.norm)
        for name, est in (("soft", cplx(tr["est"], 5)), ("mmse", cplx(mmse["est"], 5)),
                          ("soft double", ref["X"] / 32.0), ("mmse double", first["est"])):
            error[name] += np.sum(np.abs(est - sent) ** 2)
    ratio = error["soft"] / error["mmse"]
    assert ratio < 0.5, error
    assert abs(ratio / (error["soft double"] / error["mmse double"]) - 1.0) < 0.05, error


# Corner cases

def test_identical_channels_with_perfect_priors_clamp_d():
    """Layers 0 and 1 share a channel. Perfect priors leave D far below 1/8,
    so both sit at D_MIN, SSINR is LSINR times 8 (saturated at most), no
    estimate is pinned and the decisions are right."""
    rng = np.random.default_rng(520)
    h = 0.08 * (rng.standard_normal((64, 4)) + 1j * rng.standard_normal((64, 4)))
    h[:, 1] = h[:, 0]
    bits = rng.integers(0, 2, (144, 8))
    x = np.stack([TABLES[QPSK].modulate(bits[:, 2 * l:2 * l + 2]) for l in range(4)], 1)
    sigma2 = 1e-3 * np.mean(np.abs(h) ** 2) * 64
    y = x @ h.T + np.sqrt(sigma2 / 2) * (rng.standard_normal((144, 64)) + 1j * rng.standard_normal((144, 64)))
    hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    codes = priors.quantize(priors.gaussian_priors(bits, 1.0, rng))
    llr, tr = run_soft(hq, yq, code, [QPSK] * 4, codes)
    ref = pic_double(hq, yq, code, [QPSK] * 4, tr)
    assert np.all(ref["D"][:, :2] < 1.0 / 8)
    rd, nd, _ = nm.recip(nm.D_MIN)
    lsinr = tr["scalars"]["sinr"]
    for group in tr["groups"]:
        assert np.all(group["D"][:2] == nm.D_MIN)
        assert np.all(group["SSINR"][:2] == np.minimum(nm.SINR_MAX, nm.rnd_arr(lsinr[:2] * rd, nd + 4)))
        assert np.all(group["D"][2:] > nm.D_MIN)
    assert np.all(lsinr[:2] > 0)
    assert np.all(np.abs(tr["est"]) < EST_LIMIT)
    assert np.mean((llr[:, :4] < 0) == bits[:, :4]) > 0.99


@pytest.mark.parametrize("ant,layers", [(64, 1), (64, 16), (16, 16)])
def test_all_zero_channel_gives_zero_llrs(ant, layers):
    rng = np.random.default_rng(550 + layers)
    qam = [int(q) for q in rng.integers(0, 4, layers)]
    bits = rng.integers(0, 2, (48, offsets(qam)[-1]))
    y = accuracy.to_codes(0.1 * (rng.standard_normal((48, ant)) + 1j * rng.standard_normal((48, ant))))
    for information in (0.5, 1.0):
        codes = priors.quantize(priors.gaussian_priors(bits, information, rng))
        llr, tr = run_soft(np.zeros((ant, layers, 2), dtype=np.int64), y, 1 << 20, qam, codes)
        assert np.all(llr == 0)
        assert np.all(tr["SSINR"] == 0)


def test_one_layer_differs_from_the_mmse_op_only_by_rounding():
    """With no other layer there is no weight, D is 1 and SSINR is LSINR. The
    load of the one layer changes its exponents but not its estimate or
    SINR in exact arithmetic, so both stay within their roundings of the
    double model, and the LLR bytes are the demapping of the estimate with
    the stage's SINR. All-zero priors give the MMSE op's bytes."""
    changed = 0
    for seed, qam in enumerate(MODULATIONS):
        hq, yq, code, modulations, _, codes = soft_inputs(540 + seed, 32, 1, [qam], 10.0, 60, 1.0)
        llr, tr = run_soft(hq, yq, code, modulations, codes)
        mmse, ref = nm.detect_prb(hq, yq, code, "MMSE", modulations, trace=True)
        zero_llr, _ = run_soft(hq, yq, code, modulations, np.zeros_like(codes))
        assert np.array_equal(zero_llr, mmse)
        assert tr["IB"][0] == IB_MAX and tr["k"] >= ref["k"]
        assert np.all(tr["wm"] == 0) and np.all(tr["we"] == 0)
        assert all(np.all(group["D"] == nm.D_ONE) for group in tr["groups"])
        assert np.all(tr["SSINR"] == tr["scalars"]["sinr"][0])
        double = pic_double(hq, yq, code, modulations, tr)
        error = np.abs(cplx(tr["est"][:, 0]) - double["X"][:, 0])
        assert np.all(error <= np.sqrt(2) * estimate_bound(tr, double)[:, 0])
        assert abs(tr["scalars"]["sinr"][0] - 32.0 * double["SINR"][0]) <= lsinr_bound(tr, 0)
        assert np.array_equal(llr, nm.demap(tr["est"], tr["scalars"]["sinr"], modulations)[0])
        changed += int(np.count_nonzero(llr != mmse))
    assert changed > 0


# Extrinsic output: the own priors of a layer, from all zero to perfect

EXTRINSIC_SNR_DB = {QPSK: -14.0, QAM16: -3.0, QAM64: 0.0, QAM256: 4.0}


def lsinr_bound(tr, k):
    """|LSINR_k - 32 SINR*_k| in codes: the roundings of RS and of IB, and the
    relative errors of Es (its own rounding, half an LSB of sigma2' and the
    engine's 2^-10 as in estimate_bound) on 1/Es = SINR + IB / 1024."""
    stage = tr["stages"][k]
    reciprocal = stage["SINR"] / 32.0 + tr["IB"][k] / 1024.0
    return 1.0 + 32.0 * reciprocal * (2.0 ** -10 + 0.5 / tr["sigma2p"] + 0.5 / max(stage["Es"], 1))


def scale_change(zero, other, k):
    """Per RE, how far the change of SSINR_k between two runs that differ only
    in layer k's priors lies beyond the roundings: LSINR_k by the two runs'
    lsinr_bound, and D_k by the weights' own error (twice, and the engine's
    2^-10 on each) times the row's sum of w |d| and by the rounding of Sum.
    The d_j of the other layers are the same in both runs."""
    allowed = []
    for low, high in zip(zero["groups"], other["groups"]):
        weight = other["wm"][k] * 2.0 ** (nm.WGT_OFF - 8 - other["we"][k])
        spread = float(np.sum(weight * np.abs(high["d"]))) / 128.0
        change_d = 2.0 * (WEIGHT_RELATIVE + 2.0 ** -10) * spread + 2.0 ** -12
        scale_d = min(low["D"][k], high["D"][k]) / 4096.0
        top = max(low["SSINR"][k], high["SSINR"][k])
        limit = 1.0 + (lsinr_bound(zero, k) + lsinr_bound(other, k) + top * change_d) / scale_d
        allowed.append(np.full(low["count"], limit))
    return np.abs(other["SSINR"][:, k].astype(float) - zero["SSINR"][:, k]) - np.concatenate(allowed)


def own_prior_swing(qam, seed, grid_value=False):
    """16 x 16 PRBs at low SNR, the other layers' priors at I_A 0.5. For each
    tested layer k, its own priors zero, perfect and reversed: the change of
    the double model's X_k, SINR_k and w_kj, and for the bit-accurate model
    the change of X_k against the rounding bound (the two runs' estimate
    bounds), the DR-12 leak (sqrt(N) - 1) x_k E_k / mu_k in LSB and the
    change of SSINR_k beyond its roundings (scale_change). grid_value adds the grid value of xbar to z in both
    models (the fault of DR-12)."""
    rng = np.random.default_rng([seed, qam])
    qm = TABLES[qam].qm
    root = np.sqrt(TABLES[qam].norm)
    modulations = [qam] * 16
    double, swing, bound, leak, scale = [], [], [], [], []
    for _ in range(3):
        h, y, sigma2, bits = accuracy.draw_prb(rng, 16, 16, qam, EXTRINSIC_SNR_DB[qam])
        hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        base = priors.quantize(priors.gaussian_priors(bits, 0.5, rng))
        for k in range(0, 16, 3):
            part = slice(k * qm, (k + 1) * qm)
            runs = []
            for own in (0, 127 * (1 - 2 * bits[:, part]), -base[:, part]):
                codes = base.copy()
                codes[:, part] = own
                _, tr = run_soft(hq, yq, code, modulations, codes)
                runs.append((tr, pic_double(hq, yq, code, modulations, tr, grid=grid_value)))
            zero, zero_ref = runs[0]
            for other, other_ref in runs[1:]:
                others = [j for j in range(16) if j != k]
                double.append(max(np.abs(other_ref["X"][:, k] - zero_ref["X"][:, k]).max()
                                  / np.abs(zero_ref["X"][:, k]).max(),
                                  abs(other_ref["SINR"][k] / zero_ref["SINR"][k] - 1.0),
                                  np.abs(other_ref["w"][k, others] - zero_ref["w"][k, others]).max()
                                  / zero_ref["w"][k, others].max()))
                level = np.maximum(np.abs(other["x6"][:, k]), np.abs(zero["x6"][:, k])) * 2.0 ** -nm.X6_FRAC[qam]
                kept = unpinned(zero)[:, k] & unpinned(other)[:, k]
                st = other["stages"][k]
                swing.append(np.abs(other["est"][:, k] - zero["est"][:, k]).max(axis=1)[kept])
                bound.append((estimate_bound(zero, zero_ref) + estimate_bound(other, other_ref))[kept, k])
                leak.append(32 * (root - 1) * level.max(axis=1)[kept] * st["E"] / max(st["mu"], 1))
                scale.append(scale_change(zero, other, k))
    return (np.array(double), np.concatenate(swing), np.concatenate(bound), np.concatenate(leak),
            np.concatenate(scale))


@pytest.mark.parametrize("qam", MODULATIONS)
def test_soft_extrinsic(qam):
    """The double model's X_k, SINR_k and weights w_kj do not change beyond
    floating-point rounding when only layer k's priors change, although its
    load and filter normalization do. The bit-accurate X_k moves by no more
    than the rounding bound, and by less than a quarter of the DR-12 leak on
    every draw where that leak is at least one grid unit. SSINR_k moves only
    by the roundings of the stage's SINR and of D."""
    double, swing, bound, leak, scale = own_prior_swing(qam, 640)
    assert double.max() < 1e-9
    assert np.all(swing <= bound)
    draws = leak >= 32
    assert draws.sum() >= 200
    assert np.all(swing[draws] < leak[draws] / 4)
    assert scale.max() <= 0.0


@pytest.mark.parametrize("qam", MODULATIONS)
def test_soft_extrinsic_sees_the_grid_value_in_z(qam, monkeypatch):
    """The same draws with the fault of DR-12 in both models fail both checks.
    In the bit-accurate model K_j = lambda'_j adds the grid value of x6."""
    monkeypatch.setattr(nm, "ztilde_factors",
                        lambda lamp, qam: np.asarray(lamp, dtype=np.int64) << 4)
    double, swing, _, leak, _ = own_prior_swing(qam, 640, grid_value=True)
    assert double.min() > 1e-3
    draws = leak >= 32
    assert np.mean(swing[draws] >= leak[draws] / 4) > 0.99
