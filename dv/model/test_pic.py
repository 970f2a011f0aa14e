"""Release 1.2's double-precision SOFT pass, the matched-filter bound and the code-block priors."""

import os
import sys

for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402
import pytest  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gsic_model import floatref, priors  # noqa: E402
from gsic_model.constellation import QAM16, QAM64, QPSK, TABLES  # noqa: E402
from test_numerics import random_prb  # noqa: E402

MODULATIONS = sorted(TABLES)


def offsets(qam):
    return np.cumsum([0] + [TABLES[q].qm for q in qam])


def loaded_prb(seed, layers=6, nsym=3, snr_db=4, qam=None):
    """A PRB with few antennas per layer, where the load changes the filter a lot."""
    return random_prb(seed, ant=8, layers=layers, qam=qam, snr_db=snr_db, n_re=12 * nsym)


# Sample REs of the PRB estimate

@pytest.mark.parametrize("nsym,symbols", [(1, [0]), (2, [0, 1]), (3, [0, 1, 2]), (5, [0, 1, 2, 3]),
                                          (12, [0, 3, 6, 9]), (14, [0, 3, 7, 10])])
def test_sample_runs(nsym, symbols):
    res = floatref.sample_res(nsym)
    runs = len(symbols)
    assert len(res) == 12
    assert list(res // 12) == [s for s in symbols for _ in range(12 // runs)]
    assert sorted(res % 12) == list(range(12))


# All-zero priors

@pytest.mark.parametrize("seed,ant,layers,nsym", [(1, 64, 16, 12), (2, 16, 16, 12), (3, 32, 5, 5),
                                                  (4, 16, 1, 14), (5, 64, 8, 1), (6, 64, 4, 3)])
def test_zero_priors_give_the_mmse_op(seed, ant, layers, nsym):
    h, y, sigma2, qam, _ = random_prb(seed, ant=ant, layers=layers, snr_db=8, n_re=12 * nsym)
    if layers > 2:
        h[:, 2] = 0
    ref = floatref.mmse_sic(h, y, sigma2, "MMSE", qam)
    out = floatref.pic_pass(h, y, sigma2, qam, np.zeros((12 * nsym, offsets(qam)[-1])), v_min=2.0 ** -8)
    assert np.all(out["vbar"] == 1.0) and np.all(out["loads"] == sigma2)
    assert np.array_equal(out["Q"], ref["P"])
    assert np.all(out["D_raw"] == 1.0)
    assert np.all(out["sinr"] == ref["lsinr"][None, :])
    assert np.abs(out["est"] - ref["est"]).max() <= 1e-9 * np.abs(ref["est"]).max()
    assert np.abs(out["llr"] - ref["llr"]).max() <= 1e-9 * np.abs(ref["llr"]).max()
    if layers > 2:
        assert np.all(out["llr"][:, offsets(qam)[2]:offsets(qam)[3]] == 0)


# The pass against MMSE-PIC written in the antenna domain

def antenna_pic(h, y, sigma2, xbar, vbar, vbar_group, k):
    """Unbiased MMSE-PIC of layer k with the filter (H Vbar H^H + sigma2 I)^-1 h_k,
    its SINR for the variances vbar and the SINR for vbar_group."""
    ant = h.shape[0]
    others = [j for j in range(h.shape[1]) if j != k]
    hk = h[:, k]
    spread = h[:, others] @ np.diag(vbar[others]) @ h[:, others].conj().T
    f = np.linalg.solve(spread + np.outer(hk, hk.conj()) + sigma2 * np.eye(ant), hk)
    gain = f.conj() @ hk
    cleaned = y - xbar[:, others] @ h[:, others].T
    est = cleaned @ f.conj() / gain

    def sinr(variance):
        cover = h[:, others] @ np.diag(variance[others]) @ h[:, others].conj().T + sigma2 * np.eye(ant)
        return abs(gain) ** 2 / (f.conj() @ cover @ f).real

    return est, sinr(vbar), [sinr(group) for group in vbar_group]


@pytest.mark.parametrize("seed", range(4))
def test_pass_is_mmse_pic(seed):
    layers, nsym = 6, 3
    h, y, sigma2, qam, bits = loaded_prb(seed, layers, nsym)
    rng = np.random.default_rng(seed)
    quality = rng.choice([0.0, 0.4, 0.9, 1.0], (nsym, layers))
    llr = priors.shaped_priors(bits, [TABLES[q].qm for q in qam], quality, rng)
    out = floatref.pic_pass(h, y, sigma2, qam, llr, v_min=2.0 ** -6)
    v = out["v"]
    assert np.any(out["vbar"] < 1.0)
    sample = np.concatenate([v[0:4], v[16:20], v[32:36]])
    assert np.allclose(out["vbar"], np.clip(sample.mean(axis=0), 2.0 ** -6, 1.0), rtol=1e-15, atol=0)
    groups = np.stack([v[:16].mean(axis=0), v[16:32].mean(axis=0), v[32:].mean(axis=0)])
    assert np.allclose(out["vbar_group"], groups, rtol=1e-15, atol=0)
    for k in range(layers):
        est, sinr, group_sinr = antenna_pic(h, y, sigma2, out["xbar"], out["vbar"], out["vbar_group"], k)
        grid = est * np.sqrt(TABLES[qam[k]].norm)
        assert np.abs(out["est"][:, k] - grid).max() < 1e-9 * np.abs(grid).max()
        assert abs(out["sinr_prb"][k] / sinr - 1.0) < 1e-9
        exact = np.array(group_sinr) / out["sinr_prb"][k]
        d = np.maximum(1.0 / exact, floatref.SOFT_D_FLOOR)
        assert np.allclose(out["D"][:, k], d, rtol=1e-9, atol=0)


def test_clamps_of_vbar_and_d():
    h, y, sigma2, qam, bits = loaded_prb(11, layers=4, nsym=3)
    perfect = priors.gaussian_priors(bits, 1.0, None)
    for v_min in (2.0 ** -3, 2.0 ** -7):
        out = floatref.pic_pass(h, y, sigma2, qam, perfect, v_min=v_min)
        assert np.all(out["vbar"] == v_min) and np.allclose(out["loads"], sigma2 / v_min, rtol=1e-15)
    # Perfect priors on the sample REs and none elsewhere push D above one.
    llr = np.zeros(bits.shape)
    llr[floatref.sample_res(3)] = perfect[floatref.sample_res(3)]
    out = floatref.pic_pass(h, y, sigma2, qam, llr, v_min=2.0 ** -5)
    assert np.all(out["vbar"] == 2.0 ** -5)
    # groups 0 and 1 hold 4 sample REs each, group 2 only sample REs
    assert np.all(out["D_raw"][:2] > 1.0) and np.all(out["D_raw"][2] < 1.0)
    # and a floor that sits above the raw D clamps it
    out = floatref.pic_pass(h, y, sigma2, qam, perfect, v_min=2.0 ** -5, d_floor=2.0)
    assert np.all(out["D"] == 2.0) and np.all(out["D_raw"] < 2.0)


# Extrinsic output

@pytest.mark.parametrize("qam", MODULATIONS)
def test_layer_ignores_its_own_priors(qam):
    layers, nsym = 6, 2
    modulations = [qam] * 4 + [QPSK, QAM64]
    h, y, sigma2, modulations, bits = loaded_prb(20 + qam, layers, nsym, qam=modulations)
    edges = offsets(modulations)
    rng = np.random.default_rng(qam)
    base = priors.gaussian_priors(bits, 0.7, rng)
    first = floatref.pic_pass(h, y, sigma2, modulations, base, v_min=2.0 ** -6)
    for k in range(layers):
        part = slice(edges[k], edges[k + 1])
        for own in (np.zeros_like(base[:, part]), 30.0 * (1.0 - 2.0 * bits[:, part]),
                    -5.0 * (1.0 - 2.0 * bits[:, part])):
            changed = base.copy()
            changed[:, part] = own
            second = floatref.pic_pass(h, y, sigma2, modulations, changed, v_min=2.0 ** -6)
            # the filter did change
            assert second["vbar"][k] != first["vbar"][k]
            assert abs(second["mu"][k] - first["mu"][k]) > 1e-6
            scale = np.abs(first["est"][:, k]).max()
            assert np.abs(second["est"][:, k] - first["est"][:, k]).max() < 1e-9 * scale
            assert np.allclose(second["sinr"][:, k], first["sinr"][:, k], rtol=1e-9, atol=0)
            assert np.abs(second["llr"][:, part] - first["llr"][:, part]).max() < 1e-9 * np.abs(
                first["llr"][:, part]).max()
            others = np.delete(np.abs(second["llr"] - first["llr"]), np.arange(edges[k], edges[k + 1]), axis=1)
            assert others.max() > 0.1


# Matched-filter bound

def test_matched_filter_bound_single_layer():
    h = np.array([[1.0], [1j], [0.0], [2.0]])
    y = np.array([[1.0, 2.0, 5.0, -1.0], [0.5j, 0.0, 1.0, 1.0j]])
    bits = np.array([[0, 1], [1, 1]])
    out = floatref.matched_filter_bound(h, y, 0.5, [QPSK], bits)
    # h^H y / |h|^2 with |h|^2 = 6
    unit = np.array([(1.0 - 2j - 2.0) / 6.0, (0.5j + 2j) / 6.0])
    assert np.allclose(out["est"][:, 0], np.sqrt(2.0) * unit, rtol=1e-15, atol=1e-15)
    assert out["sinr"][0] == 12.0
    # QPSK max-log: 2 sqrt(2) SINR on each part of the unit-energy estimate
    expected = 2.0 * np.sqrt(2.0) * 12.0 * np.stack([unit.real, unit.imag], 1)
    assert np.allclose(out["llr"], expected, rtol=1e-13, atol=1e-13)


def test_matched_filter_bound_removes_the_other_layers():
    rng = np.random.default_rng(5)
    h = rng.standard_normal((8, 3)) + 1j * rng.standard_normal((8, 3))
    h[:, 2] = 0.0
    qam = [QAM16, QPSK, QPSK]
    bits = rng.integers(0, 2, (24, 8))
    x = np.stack([TABLES[q].modulate(bits[:, edge:edge + TABLES[q].qm])
                  for q, edge in zip(qam, offsets(qam))], 1)
    noise = 0.1 * (rng.standard_normal((24, 8)) + 1j * rng.standard_normal((24, 8)))
    out = floatref.matched_filter_bound(h, x @ h.T + noise, 0.02, qam, bits)
    for k in range(2):
        alone = h[:, k] * x[:, k, None] + noise
        unit = alone @ h[:, k].conj() / np.sum(np.abs(h[:, k]) ** 2)
        assert np.allclose(out["est"][:, k], np.sqrt(TABLES[qam[k]].norm) * unit, rtol=1e-12, atol=1e-12)
        assert np.isclose(out["sinr"][k], np.sum(np.abs(h[:, k]) ** 2) / 0.02, rtol=1e-15)
    assert np.all(out["est"][:, 2] == 0) and out["sinr"][2] == 0
    assert np.all(out["llr"][:, 6:] == 0)
    # clean channel, so every decision is right
    assert np.all((out["llr"][:, :6] < 0) == bits[:, :6])


# Code-block priors

def test_code_blocks_split_whole_symbols_shorter_first():
    assert [list(b) for b in priors.code_blocks(12, 4)] == [[0, 1, 2], [3, 4, 5], [6, 7, 8], [9, 10, 11]]
    assert [len(b) for b in priors.code_blocks(14, 4)] == [3, 3, 4, 4]
    assert [len(b) for b in priors.code_blocks(5, 4)] == [1, 1, 1, 2]
    assert [list(b) for b in priors.code_blocks(3, 3)] == [[0], [1], [2]]


@pytest.mark.parametrize("nsym", range(4, 15))
def test_every_code_block_of_four_holds_a_sample_run(nsym):
    sampled = floatref.sample_res(nsym) // 12
    assert [np.sum(np.isin(sampled, list(block))) for block in priors.code_blocks(nsym, 4)] == [3] * 4


@pytest.mark.parametrize("shape,block,symbols", [("quarter", 0, [0, 1, 2]), ("quarter", 2, [6, 7, 8]),
                                                 ("three quarters", 0, list(range(3, 12))),
                                                 ("three quarters", 3, list(range(9)))])
def test_code_block_shapes(shape, block, symbols):
    layers = 3
    qm = [2, 4, 6]
    bits = np.random.default_rng(block).integers(0, 2, (144, sum(qm)))
    quality = priors.code_block_shape(shape, block, 12, layers)
    assert quality.shape == (12, layers)
    codes = priors.quantize(priors.shaped_priors(bits, qm, quality))
    symbol = np.arange(144) // 12
    perfect = np.isin(symbol, symbols)
    assert np.array_equal(codes[perfect], priors.LLR_LIMIT * (1 - 2 * bits[perfect]))
    assert np.all(codes[~perfect] == 0)
    xbar, v = floatref.layer_moments(priors.dequantize(codes), [QPSK, QAM16, QAM64])
    assert np.allclose(floatref.prb_variance(v, 2.0 ** -8), 0.75 if shape == "quarter" else 0.25, atol=1e-9)


def test_shaped_priors_per_layer_and_partial_information():
    qm = [4, 4]
    rng = np.random.default_rng(9)
    bits = rng.integers(0, 2, (60, 8))
    quality = priors.code_block_quality(5, 2, [[0, 4], [2]], blocks=5)
    assert quality.tolist() == [[1, 0], [0, 0], [0, 1], [0, 0], [1, 0]]
    codes = priors.quantize(priors.shaped_priors(bits, qm, quality))
    for symbol in range(5):
        rows = slice(12 * symbol, 12 * symbol + 12)
        for layer in range(2):
            part = codes[rows, 4 * layer:4 * layer + 4]
            expect = quality[symbol, layer] * priors.LLR_LIMIT * (1 - 2 * bits[rows, 4 * layer:4 * layer + 4])
            assert np.array_equal(part, expect)
    # per-symbol information, other than 0 and 1
    mixed = np.array([[0.0], [0.5], [0.9], [1.0], [0.5]])
    llr = priors.shaped_priors(bits, qm, mixed, rng)
    assert np.all(llr[:12] == 0) and np.all(np.isinf(llr[36:48]))
    signed = llr * (1 - 2 * bits)
    assert 0 < np.abs(signed[12:24]).mean() < np.abs(signed[24:36]).mean() < np.inf
    with pytest.raises(ValueError):
        priors.shaped_priors(bits, qm, mixed)
