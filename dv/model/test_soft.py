"""Soft-symbol moments of the double-precision model and the consistent-Gaussian prior generator."""

import os
import sys

for _var in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_var, "1")

import numpy as np  # noqa: E402
import pytest  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from gsic_model import floatref, priors  # noqa: E402
from gsic_model.constellation import TABLES  # noqa: E402

MODULATIONS = sorted(TABLES)


def brute_moments(llr, qam):
    """Mean and residual variance by summing over every point of the constellation."""
    table = TABLES[qam]
    with np.errstate(over="ignore"):
        zero = 1.0 / (1.0 + np.exp(-llr))
    prob = np.ones((llr.shape[0], len(table.symbols)))
    for b in range(table.qm):
        chosen = np.where(table.bits[None, :, b] == 0, zero[:, b, None], 1.0 - zero[:, b, None])
        prob *= chosen
    mean = prob @ table.symbols
    power = prob @ np.abs(table.symbols) ** 2
    return mean, power - np.abs(mean) ** 2


# Soft symbols

@pytest.mark.parametrize("qam", MODULATIONS)
def test_symbol_moments_match_constellation_average(qam):
    rng = np.random.default_rng(100 + qam)
    qm = TABLES[qam].qm
    llr = 4.0 * rng.standard_normal((400, qm))
    llr[:50] = 0.0
    llr[50:100] = np.where(rng.random((50, qm)) < 0.5, np.inf, -np.inf)
    llr[100:150, ::2] = 0.0
    xbar, v = floatref.symbol_moments(llr, qam)
    mean, variance = brute_moments(llr, qam)
    assert np.abs(xbar - mean).max() < 1e-12
    assert np.abs(v - variance).max() < 1e-12
    assert np.all(xbar[:50] == 0) and np.allclose(v[:50], 1.0, atol=1e-15)
    sure = (llr[50:100] < 0).astype(int)
    assert np.abs(xbar[50:100] - TABLES[qam].modulate(sure)).max() < 1e-12
    assert np.abs(v[50:100]).max() < 1e-12


# Prior generator

def test_j_function_endpoints_and_fitted_form():
    sigma = np.linspace(0.0, 12.0, 241)
    j = priors.j_function(sigma)
    assert j[0] == 0.0 and abs(priors.j_function(priors.SIGMA_MAX) - 1.0) < 1e-15
    assert np.all(np.diff(j) > 0)
    # fitted form of Brannstrom, Rasmussen and Grant (2005)
    fitted = (1.0 - 2.0 ** (-0.3073 * sigma ** (2 * 0.8935))) ** 1.1064
    assert np.abs(j - fitted).max() < 1e-3


def test_j_inverse_round_trip():
    for information in np.linspace(0.01, 0.99, 50):
        assert abs(priors.j_function(priors.j_inverse(information)) - information) < 1e-10
    assert priors.j_inverse(0.0) == 0.0 and priors.j_inverse(1.0) == np.inf


@pytest.mark.parametrize("information", [0.1, 0.5, 0.9])
def test_generator_reaches_requested_information(information):
    rng = np.random.default_rng(int(information * 10))
    bits = rng.integers(0, 2, 200000)
    llr = priors.gaussian_priors(bits, information, rng)
    assert abs(priors.measured_information(llr, bits) - information) < 0.005
    assert abs(priors.histogram_information(llr, bits) - information) < 0.01
    sigma = priors.j_inverse(information)
    signed = llr * (1 - 2 * bits)
    assert abs(signed.mean() / (sigma * sigma / 2.0) - 1.0) < 0.02
    assert abs(signed.std() / sigma - 1.0) < 0.02
    for scale in (-2, 0, 1):
        codes = priors.quantize(llr, scale)
        assert codes.min() >= -priors.LLR_LIMIT and codes.max() <= priors.LLR_LIMIT
        inside = np.abs(llr * priors.code_weight(scale)) < priors.LLR_LIMIT
        error = priors.dequantize(codes[inside], scale) - llr[inside]
        assert np.abs(error).max() <= 0.5 / priors.code_weight(scale)


def test_generator_extremes():
    bits = np.random.default_rng(3).integers(0, 2, (64, 6))
    rng = np.random.default_rng(4)
    assert np.all(priors.gaussian_priors(bits, 0.0, rng) == 0.0)
    assert np.all(priors.quantize(priors.gaussian_priors(bits, 0.0, rng)) == 0)
    codes = priors.quantize(priors.gaussian_priors(bits, 1.0, rng), 3)
    assert np.all(codes == priors.LLR_LIMIT * (1 - 2 * bits))


def test_quantize_rounds_half_up_and_saturates():
    llr = np.array([0.125, -0.125, 0.375, -0.375, 31.75, 31.875, -31.875, -1e9, np.inf])
    assert list(priors.quantize(llr)) == [1, 0, 2, -1, 127, 127, -127, -127, 127]
    assert list(priors.quantize(np.array([1.0, 1.0]), 1)) == [8, 8]
    assert list(priors.quantize(np.array([1.0]), -2)) == [1]
    assert list(priors.quantize(np.array([1.0]), 3, weight=lambda scale: 2.0 ** -scale)) == [0]
    assert priors.dequantize(np.array([-127]), -1)[0] == -63.5
