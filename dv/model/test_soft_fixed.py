"""Bit-accurate SOFT pass of the numerics model against the specification and the double model."""

import math
import os
import re
import sys

for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402
import pytest  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import accuracy  # noqa: E402
from gsic_model import floatref, numerics as nm, priors  # noqa: E402
from gsic_model.constellation import QAM16, QAM64, QAM256, QPSK, TABLES  # noqa: E402
from test_numerics import random_prb  # noqa: E402

REPO = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
NUMERICS_DOC = os.path.join(REPO, "doc", "numerics.rst")

MODULATIONS = sorted(TABLES)
LEVEL_MAX = {QPSK: 1, QAM16: 3, QAM64: 7, QAM256: 15}


def offsets(qam):
    return np.cumsum([0] + [TABLES[q].qm for q in qam])


def cplx(a, frac=0):
    return (a[..., 0].astype(float) + 1j * a[..., 1].astype(float)) * 2.0 ** -frac


def soft_inputs(seed, ant, layers, qam, snr_db, n_re, information, prior_exp=0):
    """A PRB quantized for the bit-accurate model, the same inputs in double
    precision, and prior codes at a-priori information `information`."""
    h, y, sigma2, qam, bits = random_prb(seed, ant=ant, layers=layers, qam=qam, snr_db=snr_db, n_re=n_re)
    hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
    rng = np.random.default_rng([seed, 7])
    codes = priors.quantize(priors.gaussian_priors(bits, information, rng), -prior_exp)
    same = {"h": cplx(hq) / 32768.0, "y": cplx(yq) / 32768.0, "sigma2": code * 2.0 ** -30}
    return hq, yq, code, qam, bits, codes, same


def run_soft(hq, yq, code, qam, codes, prior_exp=0):
    return nm.detect_prb(hq, yq, code, "SOFT", qam, trace=True, priors=codes, prior_exp=prior_exp)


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
    """Over every code of mu, as the specification claims."""
    worst = 0.0
    for mu in range(1, nm.MU_ONE + 1):
        rm, n_mu, _ = nm.recip(mu)
        isnr = nm.inverse_sinr({"zero": False, "recip_mu": (rm, n_mu)})
        exact = 2.0 ** 11 * (nm.MU_ONE - mu) / mu
        if exact < 2 ** nm.ISNR_W - 1:
            worst = max(worst, abs(isnr - exact))
        else:
            assert isnr == 2 ** nm.ISNR_W - 1
    assert worst <= 3.0
    assert nm.inverse_sinr({"zero": True, "recip_mu": nm.recip(1000)[:2]}) == 0


def test_d_of_one_gives_lsinr_back():
    rd, nd, flag = nm.recip(nm.D_ONE)
    assert (rd, nd, flag) == ((1 << 17) - 1, 17, False)
    lsinr = np.arange(1 << 16, dtype=np.int64)
    assert np.array_equal(nm.rnd_arr(lsinr * rd, nd), lsinr)


def test_soft_formats_match_the_specification():
    chapter = doc_text().split("Second pass with soft-symbol cancellation (op SOFT)\n---")[1]
    table = chapter.split("Formats\n~~~~~~~")[1].split("Besides rnd")[0]
    widths = dict((name, int(value)) for name, value in re.findall(r"([A-Z][A-Z_]+) = (\d+)", table))
    assert set(widths) == {"PRIOR_W", "TANH_IDX_W", "TANH_W", "XBAR_W", "V_W", "WGT_W", "WGT_EXP_W", "D_W",
                           "D_MIN", "K_W", "ISNR_W", "EST_WIDE_W"}
    assert widths["WGT_EXP_W"] == 3 and nm.WGT_EXP_MAX == 7
    assert widths["D_MIN"] == nm.D_MIN == 8192
    for name, value in widths.items():
        if name not in ("WGT_EXP_W", "D_MIN"):
            assert getattr(nm, name) == value, name
    assert nm.D_ONE == 1 << (nm.D_W - 1) and nm.V_ONE == 1 << (nm.V_W - 1)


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
        y = 0.3 * (rng.standard_normal((32, ant)) + 1j * rng.standard_normal((32, ant)))
        code = int(2 ** rng.uniform(0, 31))
        codes = rng.integers(-128, 128, (32, offsets(qam)[-1]))
        codes[::3] = np.where(codes[::3] < 0, -128, 127)
        _, tr = run_soft(accuracy.to_codes(h), accuracy.to_codes(y), code, qam, codes, number % 8 - 4)
        assert tr["K"].max() < 1 << nm.K_W
        assert np.abs(tr["x6"]).max() < 1 << (nm.XBAR_W - 1)
        assert tr["v"].min() >= 0 and tr["v"].max() <= nm.V_ONE
        assert np.abs(tr["ztilde"]).max() < 1 << (nm.Z_W - 1)
        assert tr["ISNR"].min() >= 0 and tr["ISNR"].max() < 1 << nm.ISNR_W
        assert np.abs(tr["corr"]).max() < 1 << 16
        assert np.abs(tr["est_wide_stage"]).max() < 1 << (nm.EST_WIDE_W - 1)
        assert tr["wm"].max() < 1 << nm.WGT_W and tr["we"].max() <= nm.WGT_EXP_MAX
        for row in tr["weight_rows"]:
            if "A" not in row:
                continue
            nonzero = row["S"] > 0
            assert 1 << 16 <= row["Y"] < 1 << 18 and 128 <= row["r8"] <= 255
            assert np.all(row["S"][nonzero] >= 1 << 14) and np.all(row["S"] <= 130050)
            assert np.all((row["s"][nonzero] >= 7) & (row["s"][nonzero] <= 9))
            assert np.all((row["S8"][nonzero] >= 128) & (row["S8"][nonzero] <= 255))
        for group in tr["groups"]:
            assert group["Vsum"].max() <= 2048 and group["u"].min() >= 0 and group["u"].max() <= nm.V_ONE
            assert group["Sum"].min() >= 0 and group["Sum"].max() < 1 << 26
            assert group["D"].min() >= nm.D_MIN and group["D"].max() < 1 << nm.D_W
            assert group["SSINR"].max() <= nm.SINR_MAX


def test_ztilde_adds_sigma2_times_the_unit_energy_symbol():
    """ztilde' - z' is sigma2' xbar with xbar = x6 2^-f6 / sqrt(N), in z' units,
    within the add's rounding and that of K_m and ISQRT_N (DR-12)."""
    largest = 0.0
    for seed, snr_db in enumerate((-5.0, 5.0, 20.0)):
        mix = [QAM256, QAM64, QAM16, QPSK, QPSK, QAM16, QAM64, QAM256]
        hq, yq, code, qam, _, codes, _ = soft_inputs(350 + seed, 16, 8, mix, snr_db, 48, 0.9)
        _, tr = run_soft(hq, yq, code, qam, codes)
        for layer, modulation in enumerate(qam):
            frac = nm.X6_FRAC[modulation]
            unit = cplx(tr["x6"][:, layer], frac) / np.sqrt(TABLES[modulation].norm)
            exact = tr["sigma2p"] * 2.0 ** -16 * unit * 2.0 ** 14
            added = cplx(tr["ztilde"][:, layer]) - cplx(tr["z"][:, layer])
            allowed = 0.5 + 0.5 * np.abs(tr["x6"][:, layer]).max() * 2.0 ** -(frac + 6) + 1e-4 * np.abs(exact)
            for part in (np.real, np.imag):
                assert np.all(np.abs(part(added) - part(exact)) <= allowed)
            largest = max(largest, np.abs(exact).max())
    assert largest > 100


def test_correction_is_the_grid_symbol_over_sinr1():
    """corr = x6 2^-f6 E / mu on the estimate grid, with ISNR within 3 LSB."""
    for seed, snr_db in enumerate((0.0, 6.0, 15.0)):
        mix = [QAM256, QAM64, QAM16, QPSK, QAM64, QAM16]
        hq, yq, code, modulations, _, codes, _ = soft_inputs(360 + seed, 16, 6, mix, snr_db, 48, 1.0)
        _, tr = run_soft(hq, yq, code, modulations, codes)
        for t, st in enumerate(tr["stages"]):
            grid = cplx(tr["x6"][:, t], nm.X6_FRAC[modulations[t]])
            exact = grid * st["E"] / st["mu"] * 32
            allowed = 0.5 + 3 * 2.0 ** -11 * np.abs(grid) * 32 + 1e-9
            for part in (np.real, np.imag):
                assert np.all(np.abs(part(cplx(tr["corr"][:, t])) - part(exact)) <= allowed)


def test_correction_comes_before_the_saturation():
    """A weak 256-QAM layer (SINR1 near 0.25) with confident, right priors:
    before the correction its filter output holds about 4 x 15 on top of the
    symbol and passes the 12-bit range, and the estimate still follows the
    double model."""
    rng = np.random.default_rng(370)
    layers, ant = 4, 16
    h = 0.05 * (rng.standard_normal((ant, layers)) + 1j * rng.standard_normal((ant, layers)))
    h[:, 0] *= 0.033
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
    _, tr = run_soft(hq, yq, code, qam, codes)
    mu, e = tr["stages"][0]["mu"], tr["stages"][0]["E"]
    assert 2.0 < e / mu < 8.0
    wide = tr["est_wide_stage"][:, 0, 0]
    passed = wide > (1 << (nm.EST_W - 1)) - 1
    assert passed.sum() > 10
    soft_error, mmse_error, bound = estimate_errors(hq, yq, code, qam, codes, tr)
    inside = passed & (np.abs(tr["est"][:, 0, 0]) < (1 << (nm.EST_W - 1)) - 1)
    assert inside.sum() > 5
    excess = np.abs(soft_error.real) - np.abs(mmse_error.real) - bound
    assert excess[inside, 0].max() <= 1e-9
    assert bound[inside, 0].max() < 4.0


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


def scalar_weight_row(sigma2p, q_row, pexp, k, stage):
    """wm and we of row k, with q_row the complex codes Q[k][j]."""
    layers = len(q_row)
    if stage["zero"] or stage["E"] == 0 or layers == 1:
        return [0] * layers, [0] * layers
    rm, n_m = stage["recip_mu"]
    r_e, n_e, _ = stage["recip_E"]
    m = min(n_m, n_e)
    y = rnd(rm, n_m - m) + rnd(r_e, n_e - m)
    h_r = bitlen(y)
    r8 = min(255, rnd(y, h_r - 8))
    wm, we = [0] * layers, [0] * layers
    for j in range(layers):
        if j == k:
            continue
        shift = 15 - pexp[k] - pexp[j]
        re, im = [max(-131071, min(131071, rnd(sigma2p * int(part), shift))) for part in q_row[j]]
        g = bitlen(max(abs(re), abs(im))) - 8
        s = min(255, rnd(abs(re), g)) ** 2 + min(255, rnd(abs(im), g)) ** 2
        s_j = bitlen(s) - 8
        t = min(255, rnd(s, s_j)) * r8
        c = m + 33 - h_r - 2 * g - s_j
        we[j] = max(0, min(7, c + 8 - bitlen(t)))
        wm[j] = min(255, rnd(t, c - we[j]))
    return wm, we


def scalar_group(v_rows, wm, we, lsinr):
    layers = len(lsinr)
    vsum = [sum(row[j] for row in v_rows) + 128 * (16 - len(v_rows)) for j in range(layers)]
    u = [128 - rnd(value, 4) for value in vsum]
    out = []
    for k in range(layers):
        total = sum(wm[k][j] * u[j] * 2 ** (7 - we[k][j]) for j in range(layers) if j != k)
        assert total < 1 << 26
        d = max(8192, 65536 - rnd(total, 6))
        rd, n_d, _ = nm.recip(d)
        out.append((d, min(65535, rnd(int(lsinr[k]) * rd, n_d))))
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


def test_weights_groups_and_estimates_bit_exact_against_the_scalar_form():
    """Weights, D and SSINR per group, ztilde, the correction and the estimate."""
    for seed, (ant, layers, snr_db, n_re, information) in enumerate(
            ((16, 8, 10.0, 60, 0.5), (64, 16, 0.0, 44, 0.9), (16, 16, 25.0, 36, 1.0), (32, 3, 5.0, 20, 0.7))):
        hq, yq, code, qam, _, codes, _ = soft_inputs(390 + seed, ant, layers, None, snr_db, n_re, information,
                                                     prior_exp=seed - 2)
        _, tr = run_soft(hq, yq, code, qam, codes, seed - 2)
        pexp = [int(s) for s in tr["pexp"]]
        for st in tr["stages"]:
            k = st["layer"]
            rm, n_m = st["recip_mu"] if st["recip_mu"] else (0, 0)
            isnr = 0 if st["zero"] else max(0, min((1 << 18) - 1, rnd(rm, n_m - 12) - 2048))
            assert tr["ISNR"][k] == isnr
            wm, we = scalar_weight_row(tr["sigma2p"], [tuple(tr["P"][k, j]) for j in range(layers)], pexp, k, st)
            assert list(tr["wm"][k]) == wm and list(tr["we"][k]) == we, k
        for group in tr["groups"]:
            first, count = group["first"], group["count"]
            rows = [list(tr["v"][r]) for r in range(first, first + count)]
            wanted = scalar_group(rows, tr["wm"].tolist(), tr["we"].tolist(), list(tr["scalars"]["sinr"]))
            assert [(int(d), int(s)) for d, s in zip(group["D"], group["SSINR"])] == wanted
        consts = [rnd(tr["sigma2p"] * isq, 12) for isq in (46341, 20724, 10112, 5026)]
        assert list(tr["K"]) == consts
        for r in range(0, n_re, 5):
            for j in range(layers):
                f6 = nm.X6_FRAC[qam[j]]
                for part in (0, 1):
                    add = rnd(int(tr["x6"][r, j, part]) * consts[qam[j]], f6 + 6)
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


# All-zero priors give the MMSE op (DR-16)

@pytest.mark.parametrize("nsym", [1, 5, 14])
def test_zero_priors_give_the_mmse_bytes(nsym):
    n_re = 12 * nsym
    for seed, (ant, layers) in enumerate(((64, 4), (64, 16), (16, 16), (32, 1), (16, 7))):
        h, y, sigma2, qam, _ = random_prb(40 + seed, ant=ant, layers=layers, snr_db=8, n_re=n_re)
        if layers > 4:
            h[:, 3] = 0
        hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        mmse, ref = nm.detect_prb(hq, yq, code, "MMSE", qam, trace=True)
        zero = np.zeros((n_re, offsets(qam)[-1]), dtype=np.int64)
        for prior_exp in (nm.PRIOR_EXP_MIN, 0, nm.PRIOR_EXP_MAX):
            llr, tr = run_soft(hq, yq, code, qam, zero, prior_exp)
            assert np.array_equal(llr, mmse), (nsym, seed, prior_exp)
            assert np.all(tr["v"] == nm.V_ONE) and np.all(tr["x6"] == 0)
            assert np.array_equal(tr["ztilde"], tr["z"]) and np.array_equal(tr["est"], ref["est"])
            assert len(tr["groups"]) == -(-n_re // nm.SOFT_GROUP)
            assert all(np.all(group["D"] == nm.D_ONE) for group in tr["groups"])
            assert np.array_equal(tr["SSINR"], np.broadcast_to(ref["scalars"]["sinr"], (n_re, layers)))


# Weights, group means and the LLR scale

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


def exact_weights(st, row):
    """w_kj formed exactly from the engine's A_j, mu and E, in the order of row["A"]."""
    a = row["A"].astype(float) * 2.0 ** -17
    mu, e = st["mu"] * 2.0 ** -17, st["E"] * 2.0 ** -17
    return (a[:, 0] ** 2 + a[:, 1] ** 2) * (1.0 / mu + 1.0 / e)


# Every weight of at least 2^-8 within 2.2 % of itself, a smaller one
# within 2.2 % plus 2^-16 (numerics, section Weights)
WEIGHT_RELATIVE = 0.022
WEIGHT_ABSOLUTE = 2.0 ** -16


def test_weights_within_their_own_bound():
    """Each weight is rounded relative to itself, never to the row's largest,
    so small weights keep their relative precision."""
    rng = np.random.default_rng(320)
    rows = 0
    worst = 0.0
    small = []
    for hq, code, qam in channel_set(rng, 240):
        layers = len(qam)
        zero = np.zeros((1, layers * TABLES[qam[0]].qm), dtype=np.int64)
        _, tr = run_soft(hq, np.zeros((1, hq.shape[0], 2), dtype=np.int64), code, qam, zero)
        weight = tr["wm"] * 2.0 ** -(8 + tr["we"])
        assert tr["wm"].max() <= 255 and tr["we"].max() <= nm.WGT_EXP_MAX
        for st, row in zip(tr["stages"], tr["weight_rows"]):
            k = st["layer"]
            if st["zero"] or st["E"] == 0 or "A" not in row:
                assert np.all(tr["wm"][k] == 0) and np.all(tr["we"][k] == 0)
                continue
            others = [j for j in range(layers) if j != k]
            exact = exact_weights(st, row)
            error = np.abs(weight[k, others] - exact)
            clamped = tr["we"][k, others] == nm.WGT_EXP_MAX
            assert np.all(exact[~clamped] >= 2.0 ** -8 * (1 - WEIGHT_RELATIVE))
            assert np.all(error <= WEIGHT_RELATIVE * exact + WEIGHT_ABSOLUTE * clamped), (k, exact)
            large = exact >= 2.0 ** -8
            if np.any(large):
                worst = max(worst, (error[large] / exact[large]).max())
            small.extend(exact[large & (exact < 0.05 * exact.max())])
            assert tr["wm"][k, k] == 0 and tr["we"][k, k] == 0
            rows += 1
    assert rows > 1000
    # rows that mix large and small weights are in the set
    assert len(small) > 20
    assert 0.01 < worst <= WEIGHT_RELATIVE, worst


def test_group_scales_follow_the_weights_and_slot_means():
    """D against 1 - sum w (1 - vbar) with the model's own weights and v,
    missing slots at v = 1, and SSINR against LSINR / D."""
    checked = 0
    for seed, n_re in enumerate((12, 60, 144, 168, 7)):
        hq, yq, code, qam, _, codes, _ = soft_inputs(330 + seed, 16, 8, None, 12.0, n_re, 0.3 + 0.15 * seed)
        _, tr = run_soft(hq, yq, code, qam, codes)
        weight = tr["wm"] * 2.0 ** -(8 + tr["we"])
        lsinr = tr["scalars"]["sinr"]
        for group in tr["groups"]:
            first, count = group["first"], group["count"]
            slots = np.full((nm.SOFT_GROUP, 8), 1.0)
            slots[:count] = tr["v"][first:first + count] / 128.0
            exact = 1.0 - weight @ (1.0 - slots.mean(axis=0))
            allowed = weight.sum(axis=1) * 0.5 / 128 + 2.0 ** -17
            d = group["D"] / 65536.0
            assert np.all(np.abs(d - np.maximum(exact, nm.D_MIN / 65536.0)) <= allowed + 1e-12)
            assert np.all(group["D"] >= nm.D_MIN) and np.all(group["D"] <= nm.D_ONE)
            # never a smaller scale than the MMSE op's, and zero where the stage is
            assert np.all(group["SSINR"] >= lsinr) and np.all(group["SSINR"][lsinr == 0] == 0)
            wanted = np.minimum(lsinr / d, nm.SINR_MAX)
            assert np.all(np.abs(group["SSINR"] - wanted) <= 0.5 + wanted * 2.0 ** -16)
            assert np.array_equal(tr["SSINR"][first:first + count], np.tile(group["SSINR"], (count, 1)))
            checked += 1
    assert checked > 20


# D on ill-conditioned rows (DR-19)

def d_bound(exact):
    """|D - D exact| allowed against the D formed exactly from the engine's
    A_j. The engine's own rounding of A_j is already in that D, so its part
    of the specification's bound is zero here."""
    return WEIGHT_RELATIVE * (1.0 - exact) + 15 * WEIGHT_ABSOLUTE


def dominant_prb(seed, ant, spread, snr_db):
    """16 layers with layer 1 a copy of layer 0 plus `spread` of its own, so
    rows 0 and 1 each have one dominant weight, and perfect priors."""
    rng = np.random.default_rng(seed)
    h = (rng.standard_normal((ant, 16)) + 1j * rng.standard_normal((ant, 16))) * np.sqrt(0.5)
    h[:, 1] = h[:, 0] + spread * (rng.standard_normal(ant) + 1j * rng.standard_normal(ant)) * np.sqrt(0.5)
    h *= 0.9 * accuracy.Y_RMS / 4
    sigma2 = np.mean(np.abs(h) ** 2) * 10 ** (-snr_db / 10)
    bits = rng.integers(0, 2, (nm.SOFT_GROUP, 16 * 4))
    x = np.stack([TABLES[QAM16].modulate(bits[:, 4 * l:4 * l + 4]) for l in range(16)], 1)
    y = x @ h.T + np.sqrt(sigma2 / 2) * (rng.standard_normal((nm.SOFT_GROUP, ant))
                                         + 1j * rng.standard_normal((nm.SOFT_GROUP, ant)))
    codes = 127 * (1 - 2 * bits)
    return run_soft(accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2), [QAM16] * 16, codes)


def test_soft_d_bound():
    """Perfect priors give u = 1 for every layer, so D exact = 1 - sum of the
    row's exact weights, and the model's D must lie within the bound of it,
    or of D_MIN where that is larger."""
    dominant = 0
    worst = 0.0
    for number in range(24):
        ant, spread, snr_db = ((16, 0.1, 0.0), (16, 0.1, 5.0), (16, 0.2, 0.0), (16, 0.2, 5.0), (32, 0.1, 0.0),
                               (16, 0.1, 10.0))[number % 6]
        _, tr = dominant_prb(700 + number, ant, spread, snr_db)
        (group,) = tr["groups"]
        assert np.all(tr["v"] == 0) and np.all(group["u"] == nm.V_ONE)
        for st, row in zip(tr["stages"], tr["weight_rows"]):
            k = st["layer"]
            assert "A" in row
            weights = exact_weights(st, row)
            exact = 1.0 - weights.sum()
            d = group["D"][k] / 65536.0
            error = abs(d - max(exact, nm.D_MIN / 65536.0))
            assert error <= d_bound(exact), (number, k, d, exact)
            worst = max(worst, error / d_bound(exact))
            if weights.max() > 0.5 and np.count_nonzero(weights) == 15 and exact < 0.4:
                assert st["mu"] * st["E"] * 2.0 ** -34 >= 2.0 ** -10
                dominant += 1
    assert dominant >= 20
    assert worst > 0.2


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
    """sigma2' = 2^15 and exponents 0 make A_j the codes Q[0][j] themselves.
    Rounded to the row's largest weight the row gives the review's 8-bit
    weights and a D 31 % too large, and its own-exponent weights stay within
    the bound."""
    mu = nm.MU_ONE - DR19_E
    rm, n_m, _ = nm.recip(mu)
    stage = {"layer": 0, "zero": False, "E": DR19_E, "mu": mu, "recip_mu": (rm, n_m),
             "recip_E": nm.recip(DR19_E)}
    q = np.zeros((16, 16, 2), dtype=np.int64)
    q[0, 1:] = DR19_A
    flagged = [{"layer": t, "zero": True, "E": 0} for t in range(1, 16)]
    wm, we, rows = nm.soft_weights(q, np.zeros(16, dtype=np.int64), 1 << 15, [stage] + flagged)
    assert rows[0]["A"].tolist() == [list(a) for a in DR19_A]
    weights = exact_weights(stage, rows[0])
    exact = 1.0 - weights.sum()
    assert abs(exact - 0.1252) < 5e-5 and abs(weights[0] - 0.69) < 0.01
    assert np.all(weights[1:] < 0.06)

    old_wm, old_we = row_relative_weights(np.array(DR19_A, dtype=np.int64), stage)
    assert (old_wm.tolist(), old_we) == ([176, 1, 1, 2, 0, 2, 1, 12, 1, 4, 1, 7, 2, 2, 2], 0)
    old_d = 1.0 - old_wm.sum() / 256.0
    assert abs(old_d - 0.1641) < 5e-4 and abs(old_d - exact) > d_bound(exact)

    _, groups = nm.group_scales(np.zeros((16, 16), dtype=np.int64), wm, we, np.full(16, 100))
    d = groups[0]["D"][0] / 65536.0
    assert abs(d - exact) <= d_bound(exact) and abs(d - 0.1252) < 0.021


# The pass against the double-precision model on the same inputs

def filter_coefficients(tr, qam):
    """g[k][j]: grid estimate of k per grid value of x6_j through the add and the
    filter, F_kj K_m 2^-(est_shift + 11), complex."""
    layers = len(qam)
    g = np.zeros((layers, layers), dtype=complex)
    for k, st in enumerate(tr["stages"]):
        for j in range(layers):
            g[k, j] = cplx(st["F"][j]) * tr["K"][qam[j]] * 2.0 ** -(st["est_shift"] + 11)
    return g


def soft_term_bound(tr, qam, ref):
    """Per RE and layer, the error that the pass adds to the MMSE op's estimate
    error, from its word lengths:
      3/64 for the rounding of X0, of the MMSE estimate it is compared with,
      and of the correction;
      the rounding of each add (0.5 LSB of z' plus 0.5 LSB of K_m times x6)
      carried through the filter row;
      the own-layer residual of the add against the correction, whose ISNR is
      within 3 LSB of E/mu;
      the error of each other layer's x6 against its exact soft symbol, and
      the error of the cross coefficient, against the double model's."""
    layers = len(qam)
    g = filter_coefficients(tr, qam)
    mu = np.array([st["mu"] for st in tr["stages"]]) * 2.0 ** -17
    p = ref["P"]
    sigma2 = ref["sigma2"]
    root = np.sqrt([TABLES[q].norm for q in qam])
    exact = np.zeros_like(g)
    live = mu > 0
    exact[live] = (root[live] / mu[live])[:, None] * sigma2 * p[live] / root[None, :]
    x6 = np.stack([cplx(tr["x6"][:, j], nm.X6_FRAC[qam[j]]) for j in range(layers)], 1)
    xbar = ref["xbar"] * root[None, :]
    bound = np.full((x6.shape[0], layers), 3.0 / 64)
    for k, st in enumerate(tr["stages"]):
        shift = 2.0 ** -(st["est_shift"] + 5)
        row = np.abs(st["F"][:, 0]) + np.abs(st["F"][:, 1])
        rounding = [0.5 + 0.5 * np.abs(tr["x6"][:, j]).max(axis=1) * 2.0 ** -(nm.X6_FRAC[qam[j]] + 6)
                    for j in range(layers)]
        bound[:, k] += shift * sum(row[j] * rounding[j] for j in range(layers))
        own = abs(g[k, k] - tr["ISNR"][k] * 2.0 ** -11) + 3 * 2.0 ** -11
        bound[:, k] += own * np.abs(x6[:, k])
        for j in range(layers):
            if j != k:
                bound[:, k] += abs(exact[k, j]) * np.abs(x6[:, j] - xbar[:, j])
                bound[:, k] += abs(g[k, j] - exact[k, j]) * np.abs(x6[:, j])
    return bound


TRACK_CASES = [(64, 16, QAM16, -1.0), (64, 8, QAM64, 4.0), (16, 8, QAM256, 22.0), (32, 16, QPSK, 2.0),
               (16, 16, QAM16, 12.0)]


def estimate_errors(hq, yq, code, qam, codes, tr):
    """Estimate errors (grid units) of the pass and of the MMSE op against the
    double model on the same inputs, and the bound on their difference."""
    _, mmse = nm.detect_prb(hq, yq, code, "MMSE", qam, trace=True)
    same = {"h": cplx(hq) / 32768.0, "y": cplx(yq) / 32768.0, "sigma2": code * 2.0 ** -30}
    first = floatref.mmse_sic(same["h"], same["y"], same["sigma2"], "MMSE", qam)
    ref = floatref.soft_pass(same["h"], same["y"], same["sigma2"], qam, priors.dequantize(codes),
                             first=first)
    ref["sigma2"] = same["sigma2"]
    return (cplx(tr["est"], 5) - ref["est"], cplx(mmse["est"], 5) - first["est"],
            soft_term_bound(tr, qam, ref))


@pytest.mark.parametrize("ant,layers,qam,snr_db", TRACK_CASES)
def test_estimates_track_the_double_soft_pass(ant, layers, qam, snr_db):
    """Per RE, the pass's estimate error against the double model exceeds the
    MMSE op's error on the same RE by at most the bound of its own word lengths."""
    worst_extra = 0.0
    for number, information in enumerate((0.5, 0.9, 1.0)):
        hq, yq, code, modulations, _, codes, same = soft_inputs(
            400 + 10 * qam + number, ant, layers, [qam] * layers, snr_db, 144, information)
        _, tr = run_soft(hq, yq, code, modulations, codes)
        soft_error, mmse_error, bound = estimate_errors(hq, yq, code, modulations, codes, tr)
        unpinned = (np.abs(tr["est"]) < (1 << (nm.EST_W - 1)) - 1).all(axis=2)
        for part in (np.real, np.imag):
            excess = np.abs(part(soft_error)) - np.abs(part(mmse_error)) - bound
            assert excess[unpinned].max() <= 1e-9, (information, excess.max())
            worst_extra = max(worst_extra, (np.abs(part(soft_error)) - np.abs(part(mmse_error)))[unpinned].max())
        # the bound is a fraction of a level spacing, so it says something
        assert bound[unpinned].max() < 0.5
        assert unpinned.mean() > 0.99
    assert worst_extra > 0.0


@pytest.mark.parametrize("ant,layers,qam,snr_db", TRACK_CASES)
def test_hard_decisions_agree_with_the_double_soft_pass(ant, layers, qam, snr_db):
    """At least 99.5 % of the signs agree, and every disagreement lies within
    the estimate bound of a decision boundary of its bit."""
    agree = total = 0
    for number, information in enumerate((0.5, 0.9, 1.0)):
        hq, yq, code, modulations, _, codes, same = soft_inputs(
            450 + 10 * qam + number, ant, layers, [qam] * layers, snr_db, 144, information)
        llr, tr = run_soft(hq, yq, code, modulations, codes)
        ref = floatref.soft_pass(same["h"], same["y"], same["sigma2"], modulations,
                                 priors.dequantize(codes))
        _, mmse = nm.detect_prb(hq, yq, code, "MMSE", modulations, trace=True)
        first = floatref.mmse_sic(same["h"], same["y"], same["sigma2"], "MMSE", modulations)
        ref["sigma2"] = same["sigma2"]
        bound = soft_term_bound(tr, modulations, ref)
        bound += np.maximum(np.abs(np.real(cplx(mmse["est"], 5) - first["est"])),
                            np.abs(np.imag(cplx(mmse["est"], 5) - first["est"])))
        fixed_sign = llr < 0
        float_sign = ref["llr"] < 0
        agree += int(np.sum(fixed_sign == float_sign))
        total += llr.size
        qm = TABLES[qam].qm
        for re_index, column in zip(*np.nonzero(fixed_sign != float_sign)):
            layer, bit = divmod(int(column), qm)
            axis = ref["est"][re_index, layer].real if bit % 2 == 0 else ref["est"][re_index, layer].imag
            zero, one = TABLES[qam].level_sets[bit]
            edges = (zero[:, None] + one[None, :])[np.abs(zero[:, None] - one[None, :]) == 2] / 2.0
            nearest = np.abs(axis - edges).min()
            assert nearest <= bound[re_index, layer] or llr[re_index, column] == 0, (re_index, column)
    assert agree / total >= 0.995


# Perfect priors (DR-12)

@pytest.mark.parametrize("qam", MODULATIONS)
def test_perfect_priors_remove_the_interference(qam):
    """16 x 16 at an SNR where the MMSE op leaves interference: the pass's
    squared error against the transmitted levels is below the MMSE op's, and
    the ratio of the two is the double model's within 5 %."""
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
        first = floatref.mmse_sic(h, y, sigma2, "MMSE", modulations)
        ref = floatref.soft_pass(h, y, sigma2, modulations, priors.dequantize(codes), first=first)
        sent = np.stack([table.modulate(bits[:, l * table.qm:(l + 1) * table.qm]) for l in range(16)], 1)
        sent *= np.sqrt(table.norm)
        for name, est in (("soft", cplx(tr["est"], 5)), ("mmse", cplx(mmse["est"], 5)),
                          ("soft double", ref["est"]), ("mmse double", first["est"])):
            error[name] += np.sum(np.abs(est - sent) ** 2)
    ratio = error["soft"] / error["mmse"]
    assert ratio < 1.0, error
    assert abs(ratio / (error["soft double"] / error["mmse double"]) - 1.0) < 0.05, error


# Corner cases

def test_identical_channels_with_perfect_priors_clamp_d():
    """Layers 0 and 1 share a channel. Perfect priors leave D far below 1/8,
    so both sit at D_MIN, SSINR is LSINR times 8 (saturated at most), no
    estimate is pinned and the extrinsic decisions are right."""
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
    ref = floatref.soft_pass(cplx(hq) / 32768.0, cplx(yq) / 32768.0, code * 2.0 ** -30, [QPSK] * 4,
                             priors.dequantize(codes))
    assert np.all(ref["D_raw"][:, :2] < 1.0 / 8)
    d_min = 8192
    rd, nd, _ = nm.recip(d_min)
    lsinr = tr["scalars"]["sinr"]
    for group in tr["groups"]:
        assert np.all(group["D"][:2] == d_min)
        assert np.all(group["SSINR"][:2] == np.minimum(nm.SINR_MAX, nm.rnd_arr(lsinr[:2] * rd, nd)))
        assert np.all(group["D"][2:] > d_min)
    assert np.all(lsinr[:2] > 0)
    assert np.all(np.abs(tr["est"]) < (1 << (nm.EST_W - 1)) - 1)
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


def own_prior_leak(tr, other, layer, qam):
    """Bound on the change of a layer's estimate (LSB) when only its own priors
    change: two roundings of the estimate and the correction, the add's
    rounding through F_kk, and the residual of F_kk K_m against ISNR."""
    st = tr["stages"][layer]
    f_kk = int(st["F"][layer, 0])
    shift = st["est_shift"]
    frac = nm.X6_FRAC[qam]
    residual = abs(f_kk * tr["K"][qam] * 2.0 ** -shift - tr["ISNR"][layer])
    change = np.abs(other["x6"][:, layer] - tr["x6"][:, layer])
    return 2.0 + abs(f_kk) * 2.0 ** -shift + change * residual * 2.0 ** -(frac + 6)


def test_own_priors_move_the_estimate_only_by_rounding():
    """The LLRs of a layer are extrinsic in exact arithmetic. Here the add of
    the layer's own soft symbol and its correction round apart, so reversing
    its priors moves its estimate by at most the bound, never by the soft
    symbol itself, and leaves its LLR scale as it is."""
    # The specification puts the move at one step of the (12, 5) grid. The
    # add's half step of z' reaches the estimate through F_kk 2^-est_shift,
    # which can be near 2, so we bound it from the word lengths instead.
    moved = 0
    for seed in range(12):
        layers = 4 + seed % 5
        qam = [seed % 4] * layers
        hq, yq, code, modulations, _, codes, _ = soft_inputs(
            600 + seed, (16, 64)[seed % 2], layers, qam, (0.0, 5.0, 10.0, 20.0)[seed % 4], 48, 0.7)
        _, tr = run_soft(hq, yq, code, modulations, codes)
        edges = offsets(modulations)
        for layer in range(layers):
            reversed_codes = codes.copy()
            reversed_codes[:, edges[layer]:edges[layer + 1]] *= -1
            _, other = run_soft(hq, yq, code, modulations, reversed_codes)
            change = np.abs(other["est"][:, layer] - tr["est"][:, layer])
            assert np.all(change <= own_prior_leak(tr, other, layer, qam[layer]) + 1e-9)
            assert np.array_equal(other["SSINR"][:, layer], tr["SSINR"][:, layer])
            moved += int(np.count_nonzero(change))
            # the other layers do see it
            rest = [j for j in range(layers) if j != layer]
            assert np.abs(other["est"][:, rest] - tr["est"][:, rest]).max() > 0
    assert moved > 0


def test_one_layer_differs_from_the_mmse_op_in_the_last_bits():
    """With no other layer there is no weight, D is 1 and SSINR is LSINR. The
    estimate moves from the MMSE op's only by the rounding of the layer's own
    soft symbol, within the bound above, and the LLR bytes are the MMSE op's
    demapping of that estimate. All-zero priors give the MMSE op's bytes."""
    moved = changed = 0
    for seed, qam in enumerate(MODULATIONS):
        hq, yq, code, modulations, _, codes, _ = soft_inputs(540 + seed, 32, 1, [qam], 10.0, 60, 1.0)
        llr, tr = run_soft(hq, yq, code, modulations, codes)
        mmse, ref = nm.detect_prb(hq, yq, code, "MMSE", modulations, trace=True)
        zero_llr, zero = run_soft(hq, yq, code, modulations, np.zeros_like(codes))
        assert np.array_equal(zero_llr, mmse)
        assert np.all(tr["wm"] == 0) and np.all(tr["we"] == 0)
        assert all(np.all(group["D"] == nm.D_ONE) for group in tr["groups"])
        assert np.all(tr["SSINR"] == ref["scalars"]["sinr"][0])
        change = np.abs(tr["est"][:, 0] - ref["est"][:, 0])
        assert np.all(change <= own_prior_leak(zero, tr, 0, qam) + 1e-9)
        assert np.array_equal(llr, nm.demap(tr["est"], ref["scalars"]["sinr"], modulations)[0])
        moved += int(np.count_nonzero(change))
        changed += int(np.count_nonzero(llr != mmse))
    assert moved > 0 and changed > 0


# Extrinsic output: the own priors of a layer, from all zero to perfect

EXTRINSIC_SNR_DB = {QPSK: -14.0, QAM16: -3.0, QAM64: 0.0, QAM256: 4.0}


def own_prior_swing(qam, seed, grid_value=False):
    """16 x 16 PRBs at low SNR, the other layers' priors at I_A 0.5. For each
    tested layer k: the change of the double model's LLRs of layer k, and for
    the bit-accurate model the change of X_k, the DR-12 leak (sqrt(N) - 1)
    x_k / SINR1_k in LSB and the SSINR change, per RE and part. grid_value
    adds the grid value of xbar to z in the double model (the fault of DR-12)."""
    rng = np.random.default_rng([seed, qam])
    qm = TABLES[qam].qm
    root = np.sqrt(TABLES[qam].norm)
    modulations = [qam] * 16
    gain = dict(ztilde_gain=[root] * 16) if grid_value else {}
    double, swing, leak, scale = [], [], [], []
    for _ in range(3):
        h, y, sigma2, bits = accuracy.draw_prb(rng, 16, 16, qam, EXTRINSIC_SNR_DB[qam])
        hq, yq, code = accuracy.to_codes(h), accuracy.to_codes(y), accuracy.sigma2_code(sigma2)
        base = priors.quantize(priors.gaussian_priors(bits, 0.5, rng))
        first = floatref.mmse_sic(h, y, sigma2, "MMSE", modulations)
        for k in range(0, 16, 3):
            part = slice(k * qm, (k + 1) * qm)
            runs = []
            for own in (0, 127 * (1 - 2 * bits[:, part])):
                codes = base.copy()
                codes[:, part] = own
                ref = floatref.soft_pass(h, y, sigma2, modulations, priors.dequantize(codes), first=first, **gain)
                _, tr = run_soft(hq, yq, code, modulations, codes)
                runs.append((ref["llr"][:, part], tr))
            (zero_llr, zero), (perfect_llr, perfect) = runs
            double.append(np.abs(perfect_llr - zero_llr).max() / np.abs(zero_llr).max())
            st = perfect["stages"][k]
            level = np.abs(perfect["x6"][:, k]) * 2.0 ** -nm.X6_FRAC[qam]
            pinned = (np.abs(zero["est"][:, k]) >= 2047) | (np.abs(perfect["est"][:, k]) >= 2047)
            kept = ~pinned & (st["mu"] > 0)
            swing.append(np.abs(perfect["est"][:, k] - zero["est"][:, k])[kept])
            leak.append(32 * (root - 1) * level[kept] * st["E"] / max(st["mu"], 1))
            scale.append(np.abs(perfect["SSINR"][:, k] - zero["SSINR"][:, k]).max())
    return np.array(double), np.concatenate(swing), np.concatenate(leak), max(scale)


@pytest.mark.parametrize("qam", MODULATIONS)
def test_soft_extrinsic(qam):
    """The double model's LLRs of layer k do not change beyond floating-point
    rounding, and the bit-accurate X_k changes by less than a quarter of the
    DR-12 leak on every draw where that leak is at least one grid unit. D_k
    leaves out layer k, so its SSINR does not change at all."""
    double, swing, leak, scale = own_prior_swing(qam, 640)
    assert double.max() < 1e-9
    draws = leak >= 32
    assert draws.sum() >= 200
    assert np.all(swing[draws] < leak[draws] / 4)
    assert scale == 0


@pytest.mark.parametrize("qam", MODULATIONS)
def test_soft_extrinsic_sees_the_grid_value_in_z(qam, monkeypatch):
    """The same draws with the fault of DR-12 in both models fail both checks.
    In the bit-accurate model K_m = sigma2' adds the grid value of x6."""
    monkeypatch.setattr(nm, "soft_constants", lambda sigma2p: np.full(4, sigma2p << 4, dtype=np.int64))
    double, swing, leak, _ = own_prior_swing(qam, 640, grid_value=True)
    assert double.min() > 1e-3
    draws = leak >= 32
    assert np.mean(swing[draws] >= leak[draws] / 4) > 0.99
