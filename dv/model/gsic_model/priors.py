"""Priors standing in for the decoder's output LLRs: consistent-Gaussian and shaped as code blocks."""

import functools

import numpy as np

from .numerics import LLR_W

LLR_FRACTION = 2
LLR_LIMIT = (1 << (LLR_W - 1)) - 1

# Past this sigma J(sigma) is 1 in double precision.
SIGMA_MAX = 80.0

_NODES, _WEIGHTS = np.polynomial.hermite.hermgauss(200)


def j_function(sigma):
    """Mutual information between a bit and a consistent Gaussian LLR of std sigma.

    L given bit 0 is N(sigma^2 / 2, sigma^2), so J = 1 - E[log2(1 + exp(-L))].
    """
    sigma = np.asarray(sigma, dtype=float)
    llr = sigma[..., None] ** 2 / 2.0 + np.sqrt(2.0) * sigma[..., None] * _NODES
    loss = np.logaddexp(0.0, -llr) / np.log(2.0)
    return 1.0 - loss @ _WEIGHTS / np.sqrt(np.pi)


@functools.lru_cache(maxsize=None)
def j_inverse(information):
    """sigma with J(sigma) = information, by bisection; 0 at 0 and inf at 1."""
    if information <= 0.0:
        return 0.0
    if information >= 1.0:
        return np.inf
    low, high = 0.0, SIGMA_MAX
    for _ in range(60):
        middle = 0.5 * (low + high)
        if j_function(middle) < information:
            low = middle
        else:
            high = middle
    return 0.5 * (low + high)


def gaussian_priors(bits, information, rng):
    """Natural-unit LLRs of the 0/1 array bits at a-priori information in [0, 1].

    L = mu (1 - 2 b) + sigma n with mu = sigma^2 / 2 and sigma = J^-1(information).
    Information 1 gives infinite LLRs of the right sign.
    """
    signs = 1.0 - 2.0 * np.asarray(bits, dtype=float)
    sigma = j_inverse(information)
    if sigma == 0.0:
        return np.zeros_like(signs)
    if np.isinf(sigma):
        return np.inf * signs
    return sigma * sigma / 2.0 * signs + sigma * rng.standard_normal(signs.shape)


SUBCARRIERS = 12


def code_blocks(nsym, blocks):
    """The data symbols of a slot cut into blocks code blocks of whole
    symbols, as a list of symbol ranges. NR maps a layer's coded bits
    frequency-first over the whole allocation, so a code block fills whole
    symbols in every PRB. The blocks are as equal as possible with the
    shorter ones first, as NR's rate matching sizes them (TS 38.212,
    5.4.2.1)."""
    assert 1 <= blocks <= nsym
    edges = np.cumsum([0] + [nsym // blocks + (b >= blocks - nsym % blocks) for b in range(blocks)])
    return [range(edges[b], edges[b + 1]) for b in range(blocks)]


def code_block_quality(nsym, layers, decoded, blocks=4):
    """A-priori information [nsym, layers]: 1 on the symbols of the decoded
    code blocks and 0 on the rest. decoded is a collection of block indices
    shared by every layer, or a list of one such collection per layer."""
    decoded = list(decoded)
    if all(isinstance(block, (int, np.integer)) for block in decoded):
        decoded = [decoded] * layers
    assert len(decoded) == layers
    quality = np.zeros((nsym, layers))
    spans = code_blocks(nsym, blocks)
    for layer, chosen in enumerate(decoded):
        for block in chosen:
            quality[list(spans[block]), layer] = 1.0
    return quality


# The two shapes of the accuracy targets, with four code blocks: one block
# decoded (a quarter of the symbols perfect), or every block but one.
CODE_BLOCK_SHAPES = ("quarter", "three quarters")


def code_block_shape(shape, block, nsym, layers, blocks=4):
    """quality [nsym, layers] of a named shape. block is the one block that
    decoded ("quarter") or the one that failed ("three quarters")."""
    if shape == "quarter":
        decoded = [block]
    elif shape == "three quarters":
        decoded = [b for b in range(blocks) if b != block]
    else:
        raise ValueError(f"unknown code-block shape {shape!r}")
    return code_block_quality(nsym, layers, decoded, blocks)


def shaped_priors(bits, qm, quality, rng=None):
    """Natural-unit LLRs of one PRB's bits [12 nsym, sum Qm] in RE order
    (RE = symbol * 12 + subcarrier) with an a-priori information per data
    symbol and layer, quality [nsym, layers] (or anything that broadcasts
    to it). Information 1 gives infinite LLRs of the right sign, which
    quantize() turns into +-127, and 0 gives zeros. Other values draw
    consistent-Gaussian LLRs from rng. qm lists the bits of each layer."""
    bits = np.asarray(bits)
    count = bits.shape[0]
    assert count % SUBCARRIERS == 0 and bits.shape[1] == sum(qm)
    nsym = count // SUBCARRIERS
    quality = np.broadcast_to(np.asarray(quality, dtype=float), (nsym, len(qm)))
    offsets = np.cumsum([0] + list(qm))
    llr = np.zeros(bits.shape)
    for symbol in range(nsym):
        rows = slice(symbol * SUBCARRIERS, (symbol + 1) * SUBCARRIERS)
        for layer in range(len(qm)):
            part = (rows, slice(offsets[layer], offsets[layer + 1]))
            information = quality[symbol, layer]
            if 0.0 < information < 1.0 and rng is None:
                raise ValueError("partial information needs rng")
            llr[part] = gaussian_priors(bits[part], information, rng)
    return llr


def code_weight(scale):
    """Codes per natural-log unit: 4 as in the LLR byte, times 2^scale."""
    return 2.0 ** (LLR_FRACTION + scale)


def quantize(llr, scale=0, weight=code_weight):
    """LLR codes, rounded half up and saturated to +-127 like the LLR byte."""
    value = np.asarray(llr, dtype=float) * weight(scale)
    value = np.clip(value, -LLR_LIMIT - 1.0, LLR_LIMIT + 1.0)
    return np.clip(np.floor(value + 0.5), -LLR_LIMIT, LLR_LIMIT).astype(np.int64)


def dequantize(codes, scale=0, weight=code_weight):
    return np.asarray(codes, dtype=float) / weight(scale)


def measured_information(llr, bits):
    """Sample mean of 1 - log2(1 + exp(-L (1 - 2 b))), valid for consistent LLRs."""
    signed = np.asarray(llr, dtype=float) * (1.0 - 2.0 * np.asarray(bits, dtype=float))
    return 1.0 - np.mean(np.logaddexp(0.0, -signed)) / np.log(2.0)


def histogram_information(llr, bits, bins=200):
    """Mutual information between bit and LLR from the two conditional histograms."""
    llr = np.asarray(llr, dtype=float).ravel()
    bits = np.asarray(bits).ravel()
    edges = np.linspace(llr.min(), llr.max(), bins + 1)
    zero = np.histogram(llr[bits == 0], edges)[0] / max(np.sum(bits == 0), 1)
    one = np.histogram(llr[bits == 1], edges)[0] / max(np.sum(bits == 1), 1)
    total = 0.0
    for side in (zero, one):
        used = side > 0
        total += 0.5 * np.sum(side[used] * np.log2(2.0 * side[used] / (zero[used] + one[used])))
    return total
