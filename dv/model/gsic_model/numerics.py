"""Bit-accurate per-PRB detection, as specified in the numerics chapter."""

import numpy as np

from .constellation import TABLES

# Formats between units (rtl/gsic_defs.vh)
MAX_LAYERS = 16
GRAM_W = 18
Z_W = 18
COEF_W = 18
EST_W = 12
SINR_W = 16
LLR_W = 8
P_GUARD = 4
W_GRID = 19
W_GUARD_SHIFT = 4
EST_SHIFT_MAX = 63
MU_ONE = 1 << 17
SINR_MAX = (1 << SINR_W) - 1
SCALE_MAX = (1 << 18) - 1
CAP_NONE = SINR_MAX

SQRT_N = {0: 5793, 1: 12953, 2: 26545, 3: 53405}
ISQRT_N = {0: 46341, 1: 20724, 2: 10112, 3: 5026}
LLR_K = {0: 131072, 1: 26214, 2: 6242, 3: 1542}

# Floor of sigma2' in LSBs of the block exponent, in every op
SIGMA2_MIN = 16

# Bounds of the inverse engine. ENG_ACC_W is the signed lane accumulator.
WEXP_MAX = 15
PEXP_MIN, PEXP_MAX = 0, 25
T_CAP = (1 << 63) - 1
P_TERM_W = 64
ENG_ACC_W = 68
SCALE_SHIFT_MIN = -17

RE_PER_SYMBOL = 12

RECIP_SEED = [(131072 + (65 + 2 * i)) // (2 * (65 + 2 * i)) for i in range(32)]

# Second pass with soft-symbol cancellation (op SOFT)
PRIOR_W = 8
PRIOR_EXP_MIN, PRIOR_EXP_MAX = -4, 3
TANH_IDX_W = 7
TANH_W = 8
TANH_FRAC = 7
XBAR_W = 6
V_W = 8
V_ONE = 1 << 7
SOFT_GROUP = 16
K_W = 20
ISNR_W = 24
ISNR_FRAC = 11
EST_WIDE_W = 22

# The estimate of the loads (release 1.2). VC_MIN is 1536 v_min, with a
# v_min of 1/64.
SAMPLE_RES = 12
EST_RUNS_MAX = 4
VBAR_SUM_W = 11
VC_ONE = SAMPLE_RES * V_ONE
VC_MIN = 24
IB_W = 17
IB_FRAC = 10
IB_ONE = 1 << IB_FRAC
LAM_W = 39
SIGMA2_MANT_W = 16

# Weights and the group's LLR scale (release 1.2)
WGT_W = 8
WGT_EXP_W = 4
WGT_EXP_MAX = (1 << WGT_EXP_W) - 1
WGT_OFF = 6
WGT_ENTRY_W = WGT_W + WGT_EXP_W
WSUM_W = 35
D_W = 18
D_FRAC = 12
D_ONE = 1 << D_FRAC
D_MIN = 512
D_MAX = (1 << D_W) - 1
DEV_W = 16
DEV_D_W = 9
TN_W = 13
TN_FRAC = 16
TN = [((1 << TN_FRAC) + 6 * n) // (12 * n) for n in range(1, SOFT_GROUP + 1)]

TANH = [int(np.floor(128.0 * np.tanh(i / 32.0) + 0.5)) for i in range(1 << TANH_IDX_W)]
X6_FRAC = {0: 4, 1: 3, 2: 2, 3: 1}
X8_FRAC = {0: 6, 1: 5, 2: 4, 3: 3}
INV_N = {0: 32768, 1: 6554, 2: 1560, 3: 386}


# Integer primitives

def rnd(x, s):
    """Round half up by s bits (s <= 0 is an exact left shift), scalar."""
    x = int(x)
    s = int(s)
    if s > 0:
        return (x + (1 << (s - 1))) >> s
    return x << (-s)


# An int64 value of up to this many magnitude bits can take a rounding add
# or a sum of a few terms without overflow.
INT64_SAFE_BITS = 62


def int64_safe(x, extra=0):
    """True when every value of x, grown by `extra` bits, fits INT64_SAFE_BITS."""
    if x.dtype == object:
        return False
    return x.size == 0 or bitlen(np.abs(x).max()) + extra <= INT64_SAFE_BITS


def rnd_arr(x, s):
    """rnd() on integer arrays, s a scalar or an array broadcast against x.

    Shifts built from the layer exponents can leave the int64 range, so such
    an array is rounded in Python integers and comes back with dtype object.
    """
    x = np.asarray(x)
    if x.dtype != object:
        x = x.astype(np.int64, copy=False)
    shifts = np.asarray(s, dtype=np.int64)
    if shifts.size and not (int64_safe(x, max(0, -int(shifts.min()))) and shifts.max() < INT64_SAFE_BITS):
        exact = np.frompyfunc(rnd, 2, 1)(x.astype(object), shifts.astype(object))
        return np.asarray(exact, dtype=object)
    if np.ndim(s) == 0:
        s = np.int64(s)
        if s > 0:
            return np.asarray((x + (np.int64(1) << (s - 1))) >> s)
        return np.asarray(x << -s)
    s = np.broadcast_to(shifts, x.shape)
    pos = np.maximum(s, 1)
    right = (x + (np.int64(1) << (pos - 1))) >> pos
    left = x << np.maximum(-s, 0)
    return np.where(s > 0, right, left)


def exact_sum(x, axis, cumulative=False):
    """Sum (or running sum) along an axis, in Python integers when int64 could overflow."""
    x = np.asarray(x)
    if x.dtype != object and not int64_safe(x, bitlen(x.shape[axis])):
        x = x.astype(object)
    return np.cumsum(x, axis=axis) if cumulative else x.sum(axis=axis)


def sat(x, n):
    limit = (1 << (n - 1)) - 1
    if isinstance(x, np.ndarray):
        clamped = np.minimum(np.maximum(x, -limit), limit)
        return clamped.astype(np.int64) if clamped.dtype == object else clamped
    return max(-limit, min(limit, int(x)))


def satu(x, lo, hi):
    if isinstance(x, np.ndarray):
        return np.minimum(np.maximum(x, lo), hi)
    return max(lo, min(hi, int(x)))


def bitlen(x):
    return int(x).bit_length()


def in_range(name, values, lo, hi):
    """Fail when a value leaves the range that the numerics give it."""
    values = np.asarray(values)
    if values.size:
        low, high = int(values.min()), int(values.max())
        assert lo <= low and high <= hi, f"{name} spans [{low}, {high}], outside [{lo}, {hi}]"


def fits(name, values, width):
    """Fail when a value does not fit a signed word of `width` bits."""
    in_range(name, values, -(1 << (width - 1)), (1 << (width - 1)) - 1)


POWERS = np.int64(1) << np.arange(63, dtype=np.int64)


def bitlen_arr(x):
    """bitlen() of non-negative int64 values, as the count of powers of two
    at or below each."""
    x = np.asarray(x, dtype=np.int64)
    assert not np.any(x < 0)
    return np.asarray(np.count_nonzero(x[..., None] >= POWERS, axis=-1), dtype=np.int64)


def cmul(ar, ai, br, bi):
    return ar * br - ai * bi, ar * bi + ai * br


def recip(x):
    """gsic_recip: 1/x ~ R / 2^(16 + n). Returns (R, n, saturated)."""
    x = int(x)
    saturated = x == 0
    if saturated:
        x = 1
    n = x.bit_length()
    mant = x << (18 - n) if n <= 18 else x >> (n - 18)
    y0 = RECIP_SEED[(mant >> 12) & 31]
    t1 = rnd((1 << 28) - mant * y0, 11)
    y1 = rnd(y0 * t1, 8)
    t2 = rnd((1 << 36) - mant * y1, 18)
    y2 = rnd(y1 * t2, 18)
    return satu(y2, 1 << 16, (1 << 17) - 1), n, saturated


def recip_arr(x):
    """recip() of every value of an int64 array, in arrays."""
    x = np.asarray(x, dtype=np.int64)
    saturated = x == 0
    x = np.where(saturated, 1, x)
    n = bitlen_arr(x)
    mant = np.where(n <= 18, x << np.maximum(18 - n, 0), x >> np.maximum(n - 18, 0))
    y0 = np.asarray(RECIP_SEED, dtype=np.int64)[(mant >> 12) & 31]
    t1 = rnd_arr((1 << 28) - mant * y0, 11)
    y1 = rnd_arr(y0 * t1, 8)
    t2 = rnd_arr((1 << 36) - mant * y1, 18)
    y2 = rnd_arr(y1 * t2, 18)
    return satu(y2, 1 << 16, (1 << 17) - 1), n, saturated


# Array and block exponent

def gram_and_z(h, y):
    """Raw G (upper triangle used) and z, exact in int64."""
    return gram(h), matched_filter(h, y)


def gram(h):
    hr = h[..., 0].astype(np.int64)
    hi = h[..., 1].astype(np.int64)
    # conj(h_i) h_j = (hr_i hr_j + hi_i hi_j) + j (hr_i hi_j - hi_i hr_j)
    g_re = hr.T @ hr + hi.T @ hi
    g_im = hr.T @ hi - hi.T @ hr
    return np.stack([g_re, g_im], -1)


def matched_filter(h, y):
    hr = h[..., 0].astype(np.int64)
    hi = h[..., 1].astype(np.int64)
    yr = y[..., 0].astype(np.int64)
    yi = y[..., 1].astype(np.int64)
    # conj(h_j) y = (hr yr + hi yi) + j (hr yi - hi yr)
    z_re = yr @ hr + yi @ hi
    z_im = yi @ hr - yr @ hi
    return np.stack([z_re, z_im], -1)


def normalize(g_raw, z_raw, sigma2_code, lam=None):
    m, k, gfull, sigma2p = normalize_gram(g_raw, sigma2_code, lam)
    return m, k, gfull, sigma2p, normalize_z(z_raw, k)


def normalize_z(z_raw, k):
    return sat(rnd_arr(z_raw, k + 2), Z_W)


def normalize_gram(g_raw, sigma2_code, lam=None):
    """Block exponent from the largest G[i][i] + lam_i (lam_i = sigma2 unless
    SOFT gives the raw loads), the stored Gram and sigma2'."""
    layers = g_raw.shape[0]
    if lam is None:
        lam = [int(sigma2_code)] * layers
    m = max(int(g_raw[i, i, 0]) + int(lam[i]) for i in range(layers))
    k = bitlen(m) - 16
    gp = sat(rnd_arr(g_raw, k), GRAM_W)
    # Hermitian expansion of the stored upper triangle
    gfull = gp.copy()
    for i in range(layers):
        gfull[i, i, 1] = 0
        for j in range(i):
            gfull[i, j, 0] = gp[j, i, 0]
            gfull[i, j, 1] = -gp[j, i, 1]
    sigma2p = max(SIGMA2_MIN, rnd(sigma2_code, k))
    return m, k, gfull, sigma2p


def floor_binds(sigma2_code, k):
    """True where the floor raises sigma2', rnd(sigma2, k) < SIGMA2_MIN."""
    return rnd(sigma2_code, k) < SIGMA2_MIN


def normalize_loads(lam, k, sigma2p, ib=None, binds=False):
    """lambda'_i, the engine's diagonal load per layer: max(sigma2',
    rnd(lam_i, k)), or in op SOFT where the floor binds max(sigma2',
    rnd(SIGMA2_MIN IB_i, 10)), the load of the floored noise. With
    SIGMA2_MIN = 16 that is rnd(IB_i, 6)."""
    if binds:
        return np.maximum(sigma2p, rnd_arr(SIGMA2_MIN * np.asarray(ib, dtype=np.int64), IB_FRAC))
    return np.maximum(sigma2p, rnd_arr(np.asarray(lam, dtype=np.int64), k))


# Inverse engine

def factor_order(gfull, layers=None):
    """The factorization order: order[t] is the layer at position t, by
    descending stored diagonal G'[i][i], the lower layer first on a tie.
    layers, where given, is the job's layer count: only lanes below it are
    ranked, and every other lane up to max(layers, len(gfull)) keeps its own
    index (factor_order(gfull, MAX_LAYERS) is the 16-lane gram_order)."""
    size = gfull.shape[0]
    ranked = size if layers is None else min(size, int(layers))
    order = np.arange(size if layers is None else max(size, int(layers)), dtype=np.int64)
    diagonal = [int(gfull[i, i, 0]) for i in range(ranked)]
    order[:ranked] = sorted(range(ranked), key=lambda i: (-diagonal[i], i))
    return order


def ldl_inverse(gfull, sigma2p, trace, lamp=None, order=None):
    """The engine on A = G' + diag(lambda'), lambda' = sigma2' unless SOFT
    gives its loads, factored in the given order (the layer order where
    None). Q and s come back in layer order. The trace holds A, d, L, W, V
    and T by position in the order, and P and s by layer."""
    layers = gfull.shape[0]
    if lamp is None:
        lamp = np.full(layers, sigma2p, dtype=np.int64)
    order = np.arange(layers, dtype=np.int64) if order is None else np.asarray(order, dtype=np.int64)
    assert sorted(order.tolist()) == list(range(layers)), "order is not a permutation of the layers"
    rank = np.argsort(order)
    trace["order"] = order
    trace["rank"] = rank

    # A_f = A[order][:, order]: gfull holds the conjugate below the diagonal
    a = gfull[np.ix_(order, order)].copy()
    for t in range(layers):
        a[t, t, 0] += int(lamp[order[t]])
    trace["A"] = a.copy()

    lm = np.zeros_like(a)
    d = np.zeros(layers, dtype=np.int64)
    rd = np.zeros(layers, dtype=np.int64)
    nd = np.zeros(layers, dtype=np.int64)
    rd_sat = np.zeros(layers, dtype=bool)
    xl = np.zeros(layers, dtype=np.int64)
    for j in range(layers):
        d[j] = max(int(a[j, j, 0]), sigma2p)
        r, n, s = recip(d[j])
        rd[j], nd[j], rd_sat[j] = r, n, s
        if j + 1 == layers:
            break
        # column j of L from row j, normalized: value Lm * 2^-xL
        xr = a[j, j + 1:, 0] * r
        xi = -a[j, j + 1:, 1] * r
        top = int(max(np.abs(xr).max(), np.abs(xi).max()))
        shift = max(0, bitlen(top) - 17)
        xl[j] = 16 + n - shift
        lm[j + 1:, j, 0] = sat(rnd_arr(xr, shift), COEF_W)
        lm[j + 1:, j, 1] = sat(rnd_arr(xi, shift), COEF_W)
        # trailing update of the upper triangle, every row at once
        pr, pi = cmul(lm[j + 1:, j, 0][:, None], lm[j + 1:, j, 1][:, None],
                      a[j, j + 1:, 0][None, :], a[j, j + 1:, 1][None, :])
        trail = a[j + 1:, j + 1:]
        upper = np.triu(np.ones(pr.shape, dtype=bool))
        trail[..., 0] = np.where(upper, sat(trail[..., 0] - rnd_arr(pr, xl[j]), COEF_W), trail[..., 0])
        trail[..., 1] = np.where(upper, sat(trail[..., 1] - rnd_arr(pi, xl[j]), COEF_W), trail[..., 1])
        diagonal = np.arange(j + 1, layers)
        a[diagonal, diagonal, 1] = 0
    in_range("nD", nd, 1, 17)
    in_range("xl", xl, 0, 33)
    trace["d"] = d
    trace["recip_d"] = (rd, nd, rd_sat)
    trace["L"] = lm
    trace["lexp"] = xl

    # W = L^-1 by rows, value Wm * 2^(ew - 15), terms on a 2^-19 grid
    w = np.zeros_like(a)
    ew = np.zeros(layers, dtype=np.int64)
    peak = 0
    for i in range(layers):
        pr, pi = cmul(lm[i, :i, 0][:, None], lm[i, :i, 1][:, None], w[:i, :, 0], w[:i, :, 1])
        shift = (xl[:i] - ew[:i] - W_GUARD_SHIFT)[:, None]
        acc_r = exact_sum(rnd_arr(pr, shift), 0)
        acc_i = exact_sum(rnd_arr(pi, shift), 0)
        acc_r[i] = -(1 << W_GRID)
        acc_r[i + 1:] = 0
        acc_i[i:] = 0
        top = int(max(np.abs(acc_r).max(), np.abs(acc_i).max()))
        in_range(f"W sum of row {i}", [top], 0, (1 << 58) - 1)
        peak = max(peak, top)
        ew[i] = min(WEXP_MAX, max(0, bitlen(top) - W_GRID - 2))
        w[i, :, 0] = sat(rnd_arr(-acc_r, W_GRID - 15 + ew[i]), COEF_W)
        w[i, :, 1] = sat(rnd_arr(-acc_i, W_GRID - 15 + ew[i]), COEF_W)
    trace["W"] = w
    trace["wexp"] = ew
    trace["W_acc_peak_bits"] = bitlen(peak) + 1

    lower = np.tril(np.ones((layers, layers), dtype=bool))[..., None]
    v = np.where(lower, sat(rnd_arr(w * rd[:, None, None], 17), COEF_W), 0)
    trace["V"] = v

    # diagonal pass and layer exponents. The terms are never negative, so
    # the capped sum is exact below T_CAP.
    dr = w[..., 0] * v[..., 0] + w[..., 1] * v[..., 1]
    t_shift = nd - 2 * ew
    in_range("T shift", t_shift, -29, 17)
    t_terms = rnd_arr(dr, t_shift[:, None])
    in_range("T term", t_terms, 0, (1 << 64) - 1)
    t_sum = exact_sum(t_terms, 0)
    # sixteen terms below 2^64 need all 68 bits unsigned
    in_range("T sum", t_sum, 0, (1 << ENG_ACC_W) - 1)
    t = np.array([min(T_CAP, int(x)) for x in t_sum], dtype=np.int64)
    pexp = np.array([(bitlen(x) - 12) // 2 for x in t], dtype=np.int64)
    in_range("s", pexp, PEXP_MIN, PEXP_MAX)
    trace["T_sum"] = t_sum
    trace["T"] = t

    # rank-one accumulation with guard bits, all k at once and summed in
    # order of k, so that the peak is that of every partial sum
    exp_sum = pexp[:, None] + pexp[None, :]
    wr = w[:, :, 0][:, :, None]
    wi = -w[:, :, 1][:, :, None]
    vr = v[:, :, 0][:, None, :]
    vi = v[:, :, 1][:, None, :]
    pr, pi = cmul(wr, wi, vr, vi)
    sh = t_shift[:, None, None] + exp_sum[None] - 3
    in_range("sh", sh, -32, 64)
    shift = sh - P_GUARD
    partial_r = exact_sum(sat(rnd_arr(pr, shift), P_TERM_W), 0, cumulative=True)
    partial_i = exact_sum(sat(rnd_arr(pi, shift), P_TERM_W), 0, cumulative=True)
    acc_r = partial_r[-1]
    acc_i = partial_i[-1]
    peak = max(0, int(np.abs(partial_r).max()), int(np.abs(partial_i).max()))
    fits("Q sum", [peak], ENG_ACC_W)
    q = np.zeros_like(a)
    q[..., 0] = sat(rnd_arr(acc_r, P_GUARD), COEF_W)
    q[..., 1] = sat(rnd_arr(acc_i, P_GUARD), COEF_W)
    # only the upper triangle is accumulated, the lower one is its mirror
    for i in range(layers):
        q[i, i, 1] = 0
        for j in range(i):
            q[i, j, 0] = q[j, i, 0]
            q[i, j, 1] = -q[j, i, 1]

    # back to layer order, Q[a][b] = Q_f[rank a][rank b] and s[a] = s_f[rank a]
    q = q[np.ix_(rank, rank)]
    pexp = pexp[rank]
    trace["pexp"] = pexp
    trace["P"] = q.copy()
    trace["P_acc_peak_bits"] = bitlen(peak) + 1
    return q, pexp


# Ordering and stages

def _filter_row(q, pexp, k, cols, mu, qam_k, layers):
    """Scaled filter row of layer k. Returns (F [layers, 2], est_shift, flag, info)."""
    f = np.zeros((layers, 2), dtype=np.int64)
    info = {"recip_mu": None, "gm": None, "Erow": None}
    if mu == 0:
        return f, 0, True, info
    rm, nm, _ = recip(mu)
    gm = rnd(rm * SQRT_N[qam_k], 16)
    info["recip_mu"] = (rm, nm)
    info["gm"] = gm
    cols = np.asarray(cols)
    xr = gm * q[k, cols, 0]
    xi = gm * q[k, cols, 1]
    mag = np.maximum(np.abs(xr), np.abs(xi))
    nz = mag != 0
    if not np.any(nz):
        return f, 0, False, info
    e = bitlen_arr(mag) + pexp[cols]
    erow = int(e[nz].max())
    in_range("e", e[nz], 1, 59)
    info["Erow"] = erow
    est_shift = 37 + nm - erow - int(pexp[k])
    in_range("est_shift", est_shift, -46, 54)
    if est_shift < 0:
        return f, 0, True, info
    shift = erow - 17 - pexp[cols]
    in_range("F shift", shift[nz], -16, 42)
    f[cols, 0] = sat(rnd_arr(xr, shift), COEF_W)
    f[cols, 1] = sat(rnd_arr(xi, shift), COEF_W)
    return f, min(est_shift, EST_SHIFT_MAX), False, info


def order_key(q, pexp, a):
    """max(Q[a][a], 0) 2^(2 s[a] + 2), the exact selection key of layer a."""
    key = max(int(q[a, a, 0]), 0) << (2 * int(pexp[a]) + 2)
    in_range("order key", [key], 0, (1 << 69) - 1)
    return key


def scale_shift(shift):
    """The shift of E, Es and A_j, clamped at SCALE_SHIFT_MIN."""
    return np.maximum(SCALE_SHIFT_MIN, shift)


def order_stages(q, pexp, sigma2p, qam, sic, trace, lamp=None, ib=None):
    """Stages of SIC or MMSE. SOFT passes its loads lambda' (for E) and IB
    (for its SINR), and each stage then also carries Es and its reciprocal."""
    layers = q.shape[0]
    if lamp is None:
        lamp = np.full(layers, sigma2p, dtype=np.int64)
    q = q.copy()
    remaining = list(range(layers))
    cap = [CAP_NONE] * layers
    stages = []
    for t in range(layers):
        if sic:
            # keys up to 69 bits, compared in Python integers
            k = remaining[0]
            best = order_key(q, pexp, k)
            for a in remaining[1:]:
                key = order_key(q, pexp, a)
                if key < best:
                    k, best = a, key
            cols = list(remaining)
        else:
            k = t
            cols = list(range(layers))
        st = {"stage": t, "layer": k, "remaining": list(remaining),
              "P_before": q.copy()}

        qc = max(int(q[k, k, 0]), 0)
        e_shift = int(scale_shift(15 - 2 * int(pexp[k])))
        e = satu(rnd(int(lamp[k]) * qc, e_shift), 0, MU_ONE)
        mu = MU_ONE - e
        re_, ne, e_sat = recip(e)
        if ib is None:
            sinr = satu(rnd(re_, ne - 6) - 32, 0, SINR_MAX)
        else:
            # SINR = 1/Es - lambda_k / sigma2, with Es = sigma2 q_kk
            es = satu(rnd(sigma2p * qc, e_shift), 0, MU_ONE)
            rs, ns, es_sat = recip(es)
            sinr = satu(rnd(rs, ns - 6) - rnd(int(ib[k]), IB_FRAC - 5), 0, SINR_MAX)
            st.update({"Es": es, "recip_Es": (rs, ns, es_sat)})
        f, est_shift, flag, info = _filter_row(q, pexp, k, cols, mu, qam[k], layers)
        lsinr = 0 if flag else min(sinr, cap[k])
        st.update({"Qc": qc, "E": e, "mu": mu, "recip_E": (re_, ne, e_sat),
                   "SINR": sinr, "cap": cap[k], "LSINR": lsinr, "zero": flag,
                   "F": f, "est_shift": est_shift, **info})

        if sic:
            rq, nq, q_sat = recip(qc)
            others = [a for a in remaining if a != k]
            st["recip_p"] = (rq, nq, q_sat)
            c = np.zeros((layers, 2), dtype=np.int64)
            cut = []
            if others:
                o = np.asarray(others)
                c[o, 0] = sat(rnd_arr(q[k, o, 0] * rq, 17), COEF_W)
                c[o, 1] = sat(rnd_arr(-q[k, o, 1] * rq, 17), COEF_W)
                before = q[o, o, 0].copy()
                pr, pi = cmul(c[o, 0][:, None], c[o, 1][:, None],
                              q[k, o, 0][None, :], q[k, o, 1][None, :])
                sub = np.ix_(o, o)
                q[..., 0][sub] = sat(q[..., 0][sub] - rnd_arr(pr, nq - 1), COEF_W)
                q[..., 1][sub] = sat(q[..., 1][sub] - rnd_arr(pi, nq - 1), COEF_W)
                q[o, o, 1] = 0
                after = q[o, o, 0]
                for idx, a in enumerate(others):
                    if 2 * int(after[idx]) < int(before[idx]):
                        cut.append(a)
                        cap[a] = min(cap[a], lsinr)
            st["C"] = c
            st["cut"] = cut
            st["P_after"] = q.copy()
            remaining.remove(k)
        stages.append(st)
    trace["stages"] = stages
    return stages


def place(stages, gfull, qam, sic):
    """Coefficient set S [L, L, 2] in permuted coordinates and the stage scalars."""
    layers = len(stages)
    perm = [st["layer"] for st in stages]
    s = np.zeros((layers, layers, 2), dtype=np.int64)
    for t, st in enumerate(stages):
        for j in range(layers):
            if j >= t or not sic:
                s[t, j] = st["F"][perm[j]]
            else:
                g = gfull[perm[t], perm[j]]
                isq = ISQRT_N[qam[perm[j]]]
                s[t, j, 0] = sat(rnd(int(g[0]) * isq, 15), COEF_W)
                s[t, j, 1] = sat(rnd(int(g[1]) * isq, 15), COEF_W)
    scalars = {
        "layer": np.array(perm, dtype=np.int64),
        "qam": np.array([qam[p] for p in perm], dtype=np.int64),
        "sinr": np.array([st["LSINR"] for st in stages], dtype=np.int64),
        "zero": np.array([st["zero"] for st in stages], dtype=bool),
        "est_shift": np.array([st["est_shift"] for st in stages], dtype=np.int64),
    }
    return s, scalars


# Detection loop

def slice_levels(x, qam):
    top = TABLES[qam].levels - 1
    return np.clip(2 * (x >> 6) + 1, -top, top)


def sic_detect(s, scalars, zp, sic, trace, corr=None):
    """Run every RE through the stages. Returns estimates [n_re, L, 2] in layer order.

    corr [n_re, L, 2] in stage order is the SOFT correction, taken from the
    18-bit estimate before the 12-bit saturation.
    """
    layers = s.shape[0]
    perm = scalars["layer"]
    z = zp[:, perm, :].copy()
    n_re = z.shape[0]
    est_stage = np.zeros((n_re, layers, 2), dtype=np.int64)
    dec_stage = np.zeros((n_re, layers, 2), dtype=np.int64)
    wide_stage = np.zeros((n_re, layers, 2), dtype=np.int64)
    z_trace = [] if trace is not None else None
    if not sic:
        est_stage, dec_stage, wide_stage = mmse_stages(s, scalars, z, corr)
        if z_trace is not None:
            z_trace = [z.copy() for _ in range(layers)]
    else:
        for t in range(layers):
            pr, pi = cmul(s[t, t:, 0][None, :], s[t, t:, 1][None, :], z[:, t:, 0], z[:, t:, 1])
            acc_r = pr.sum(axis=1)
            acc_i = pi.sum(axis=1)
            sh = int(scalars["est_shift"][t])
            x_r = sat(rnd_arr(acc_r, sh), EST_W)
            x_i = sat(rnd_arr(acc_i, sh), EST_W)
            if corr is None:
                est_stage[:, t, 0] = x_r
                est_stage[:, t, 1] = x_i
            else:
                # The slicer keeps the uncorrected 12-bit estimate, as gsic_sic does.
                # No decision of an MMSE stage reaches an output.
                wide_r = sat(rnd_arr(acc_r, sh), EST_WIDE_W)
                wide_i = sat(rnd_arr(acc_i, sh), EST_WIDE_W)
                wide_stage[:, t, 0] = wide_r
                wide_stage[:, t, 1] = wide_i
                est_stage[:, t, 0] = sat(wide_r - corr[:, t, 0], EST_W)
                est_stage[:, t, 1] = sat(wide_i - corr[:, t, 1], EST_W)
            if scalars["zero"][t]:
                d_r = np.zeros(n_re, dtype=np.int64)
                d_i = np.zeros(n_re, dtype=np.int64)
            else:
                d_r = slice_levels(x_r, int(scalars["qam"][t]))
                d_i = slice_levels(x_i, int(scalars["qam"][t]))
            dec_stage[:, t, 0] = d_r
            dec_stage[:, t, 1] = d_i
            if t + 1 < layers:
                g_r = s[t + 1:, t, 0][None, :]
                g_i = s[t + 1:, t, 1][None, :]
                cr, ci = cmul(g_r, g_i, d_r[:, None], d_i[:, None])
                z[:, t + 1:, 0] = sat(z[:, t + 1:, 0] - rnd_arr(cr, 3), Z_W)
                z[:, t + 1:, 1] = sat(z[:, t + 1:, 1] - rnd_arr(ci, 3), Z_W)
            if z_trace is not None:
                z_trace.append(z.copy())
    est = np.zeros_like(est_stage)
    est[:, perm, :] = est_stage
    if trace is not None:
        trace["est_stage"] = est_stage
        trace["dec_stage"] = dec_stage
        trace["z_stage"] = z_trace
        trace["est"] = est
        if corr is not None:
            trace["est_wide_stage"] = wide_stage
    return est


def mmse_stages(s, scalars, z, corr):
    """sic_detect's stages without cancellation, where z stays as it is, so
    every stage runs at once. Returns est_stage, dec_stage and wide_stage."""
    pr, pi = cmul(s[None, :, :, 0], s[None, :, :, 1], z[:, None, :, 0], z[:, None, :, 1])
    acc_r = pr.sum(axis=2)
    acc_i = pi.sum(axis=2)
    shift = scalars["est_shift"][None, :]
    x_r = sat(rnd_arr(acc_r, shift), EST_W)
    x_i = sat(rnd_arr(acc_i, shift), EST_W)
    wide_stage = np.zeros(x_r.shape + (2,), dtype=np.int64)
    if corr is None:
        est_stage = np.stack([x_r, x_i], -1)
    else:
        wide_stage[..., 0] = sat(rnd_arr(acc_r, shift), EST_WIDE_W)
        wide_stage[..., 1] = sat(rnd_arr(acc_i, shift), EST_WIDE_W)
        est_stage = sat(wide_stage - corr, EST_W)
    top = np.array([TABLES[int(code)].levels - 1 for code in scalars["qam"]], dtype=np.int64)
    live = ~np.asarray(scalars["zero"], dtype=bool)
    dec_stage = np.stack([np.where(live, np.clip(2 * (x >> 6) + 1, -top, top), 0) for x in (x_r, x_i)], -1)
    return est_stage, dec_stage, wide_stage


# Demapper

def llr_scale(lsinr, qam):
    return satu(rnd(int(lsinr) * LLR_K[qam], 13), 0, SCALE_MAX)


def llr_scale_arr(lsinr, qam):
    return satu(rnd_arr(np.asarray(lsinr, dtype=np.int64) * LLR_K[qam], 13), 0, SCALE_MAX)


def bit_metrics(x, qam):
    """Max-log metrics [..., Qm] in 2^-5 grid units for estimates x [..., 2]."""
    table = TABLES[qam]
    zero = np.stack([levels[0] for levels in table.level_sets])
    one = np.stack([levels[1] for levels in table.level_sets])
    xa = x[..., np.arange(table.qm) % 2][..., None]
    d0 = ((xa - 32 * zero) ** 2).min(axis=-1)
    d1 = ((xa - 32 * one) ** 2).min(axis=-1)
    diff = d1 - d0
    assert np.all(diff % 128 == 0)
    return diff // 128


def demap(est, lsinr_by_layer, qam):
    """LLR bytes [n_re, sum Qm]: layers ascending, bits b0 first.

    lsinr_by_layer is [L], or [n_re, L] when the SINR changes per RE (SOFT).
    The scales come back in the same shape.
    """
    per_re = np.ndim(lsinr_by_layer) == 2
    scales = []
    for layer, code in enumerate(qam):
        if per_re:
            scales.append(llr_scale_arr(lsinr_by_layer[:, layer], code)[:, None])
        else:
            scales.append(llr_scale(lsinr_by_layer[layer], code))

    # The layers of one modulation at once
    cols = [None] * len(qam)
    for code in sorted(set(qam)):
        layers = [layer for layer, each in enumerate(qam) if each == code]
        if per_re:
            c = np.stack([scales[layer] for layer in layers], 1)
        else:
            c = np.array([scales[layer] for layer in layers], dtype=np.int64)[None, :, None]
        llr = sat(rnd_arr(c * bit_metrics(est[:, layers, :], code), 11), LLR_W)
        for index, layer in enumerate(layers):
            cols[layer] = llr[:, index]
    if per_re:
        scales = np.concatenate(scales, axis=1)
    return np.concatenate(cols, axis=1).astype(np.int8), scales


# Second pass with soft-symbol cancellation (op SOFT)

def rndm_arr(x, s):
    """Round the magnitude half up, keep the sign."""
    x = np.asarray(x, dtype=np.int64)
    return np.sign(x) * rnd_arr(np.abs(x), s)


def pm(a, b):
    """Product of two (9, 7) values, rounded on the magnitude."""
    return rndm_arr(np.asarray(a, dtype=np.int64) * b, 7)


def bit_means(codes, prior_exp):
    """E[s_b] in (9, 7) through the tanh table, for prior codes at prior_exp."""
    codes = np.asarray(codes, dtype=np.int64)
    index = np.minimum((1 << TANH_IDX_W) - 1, rnd_arr(np.abs(codes), -(int(prior_exp) + 2)))
    return np.sign(codes) * np.asarray(TANH, dtype=np.int64)[index]


def axis_moments(es, qam):
    """Mean am (12, 7) and second moment a2 (15, 7) of one axis, from the bit
    means es [n, Qm/2] of its bits in order (b0, b2, .. or b1, b3, ..)."""
    e0 = es[:, 0]
    if qam == 0:
        return e0, np.full_like(e0, 128)
    e2 = es[:, 1]
    p1 = pm(e0, e2)
    if qam == 1:
        return 2 * e0 - p1, 640 - 4 * e2
    e4 = es[:, 2]
    p2 = pm(p1, e4)
    q1 = pm(e2, e4)
    if qam == 2:
        return 4 * e0 - 2 * p1 + p2, 2688 - 16 * e2 - 4 * e4 + 8 * q1
    e6 = es[:, 3]
    p3 = pm(p2, e6)
    q2 = pm(e4, e6)
    q3 = pm(q1, e6)
    return (8 * e0 - 4 * p1 + 2 * p2 - p3,
            10880 - 64 * e2 - 16 * e4 - 4 * e6 + 32 * q1 + 8 * q2 - 16 * q3)


def soft_symbols(codes, qam, prior_exp):
    """gsic_soft for one layer: x6 [n, 2] (grid, f6 fraction bits) and v [n] (8, 7)
    from the prior codes [n, Qm] of the layer, bits b0 first."""
    es = bit_means(codes, prior_exp)
    am_i, a2_i = axis_moments(es[:, 0::2], qam)
    am_q, a2_q = axis_moments(es[:, 1::2], qam)
    f6, f8 = X6_FRAC[qam], X8_FRAC[qam]
    x6 = np.stack([rndm_arr(am_i, 7 - f6), rndm_arr(am_q, 7 - f6)], -1)
    x8_i = rndm_arr(am_i, 7 - f8)
    x8_q = rndm_arr(am_q, 7 - f8)
    frac = max(7, 2 * f8)
    vs = ((a2_i + a2_q) << (frac - 7)) - ((x8_i * x8_i + x8_q * x8_q) << (frac - 2 * f8))
    v = satu(rnd_arr(vs * INV_N[qam], frac + 9), 0, V_ONE)
    parts = {"es": es, "am": np.stack([am_i, am_q], -1), "a2": np.stack([a2_i, a2_q], -1),
             "x8": np.stack([x8_i, x8_q], -1), "vs": vs}
    return x6, v, parts


def sample_runs(nsym):
    """The estimate's sample runs of a PRB: (first RE, RE count) of min(nsym, 4)
    runs of 12 / n_s REs, run i from symbol floor(i nsym / n_s) at subcarrier
    i 12 / n_s."""
    count = min(nsym, EST_RUNS_MAX)
    length = SAMPLE_RES // count
    return [(RE_PER_SYMBOL * (i * nsym // count) + i * length, length) for i in range(count)]


def sample_res(nsym):
    """PRB-relative indices of the 12 sample REs, in run order."""
    return np.concatenate([np.arange(first, first + length) for first, length in sample_runs(nsym)])


def layer_loads(ib, sigma2_code):
    """lam_j = sigma2 + sigma2 (IB_j - 1024) / 1024, with sigma2 cut to a
    16-bit mantissa for the product. Exactly sigma2 where IB_j is 1024."""
    sigma2_code = int(sigma2_code)
    shift = max(0, bitlen(sigma2_code) - SIGMA2_MANT_W)
    mantissa = sigma2_code >> shift
    return sigma2_code + rnd_arr(mantissa * (np.asarray(ib, dtype=np.int64) - IB_ONE), IB_FRAC - shift)


def estimate_loads(v_sample, sigma2_code):
    """gsic_soft's estimator on v [12, L] of the sample REs: the sums, the
    clamped estimate vc, IB = 1/vbar in (17, 10) and the loads lam."""
    vsum = np.asarray(v_sample, dtype=np.int64).sum(axis=0)
    vc = np.maximum(VC_MIN, vsum)
    r, n, _ = recip_arr(vc)
    ib = rnd_arr(3 * r, n - 3)
    return {"vsum": vsum, "vc": vc, "recip_vc": (r, n), "IB": ib, "lam": layer_loads(ib, sigma2_code)}


def soft_constants(sigma2p):
    """K per modulation code at one load for every layer (lambda'_j = sigma2')."""
    return np.array([rnd(sigma2p * ISQRT_N[m], 12) for m in range(4)], dtype=np.int64)


def ztilde_factors(lamp, qam):
    """K_j = lambda'_j / sqrt(N_j), 20 fraction bits, per layer."""
    return np.array([rnd(int(load) * ISQRT_N[code], 12) for load, code in zip(lamp, qam)], dtype=np.int64)


def ztilde(zp, x6, qam, factors):
    """The array's add of lambda''_j xbar_j to every z' entry, per part, with
    factors K_j per layer."""
    assert len(factors) == len(qam)
    out = np.zeros_like(zp)
    for layer, code in enumerate(qam):
        add = rnd_arr(x6[:, layer, :] * int(factors[layer]), X6_FRAC[code] + 6)
        out[:, layer, :] = sat(zp[:, layer, :] + add, Z_W)
    return out


def inverse_sinr(stage):
    """ISNR of a stage, (1 - mu) / mu in (18, 11), from the reciprocal of mu."""
    if stage["zero"]:
        return 0
    rm, nm = stage["recip_mu"]
    return satu(rnd(rm, nm - 12) - (1 << ISNR_FRAC), 0, (1 << ISNR_W) - 1)


def to8(x, shift):
    """rnd() to 8 bits, clamped at 255."""
    return np.minimum(255, rnd_arr(x, shift))


def weight_columns(ib):
    """Column factor (1/vbar_j)^2 = C8_j 2^(cq_j + 2 eb_j - 20) per layer."""
    ib = np.asarray(ib, dtype=np.int64)
    eb = bitlen_arr(ib) - 8
    ib8 = to8(ib, eb)
    cq_full = ib8 * ib8
    cq = bitlen_arr(cq_full) - 8
    return {"eb": eb, "ib8": ib8, "Cq": cq_full, "cq": cq, "C8": to8(cq_full, cq)}


def soft_weights(q, pexp, sigma2p, stages, ib=None):
    """gsic_order's weight rows: mantissas wm [L, L] (8 bits) and exponents
    we [L, L] (4 bits), w_kj = wm 2^(WGT_OFF - 8 - we). ib is IB_j per layer
    (1024, vbar = 1, where not given). Returns (wm, we, rows, columns) with
    rows the trace per stage and columns the column factors."""
    layers = q.shape[0]
    ib = np.full(layers, IB_ONE, dtype=np.int64) if ib is None else np.asarray(ib, dtype=np.int64)
    columns = weight_columns(ib)
    wm = np.zeros((layers, layers), dtype=np.int64)
    we = np.zeros((layers, layers), dtype=np.int64)
    rows = [{"layer": st["layer"]} for st in stages]
    live = [index for index, st in enumerate(stages)
            if not (st["zero"] or st["E"] == 0 or st.get("Es", st["E"]) == 0 or layers == 1)]
    if not live:
        return wm, we, rows, columns

    # Row factor 1/(Es mu) from the two reciprocals, each cut to 8 bits
    scale = []
    for index in live:
        rm, n_mu = stages[index]["recip_mu"]
        rs, n_s, _ = stages[index].get("recip_Es", stages[index]["recip_E"])
        rm8, rs8 = min(255, rnd(rm, 9)), min(255, rnd(rs, 9))
        product = rm8 * rs8
        h_r = bitlen(product)
        scale.append((rm8, rs8, product, h_r, min(255, rnd(product, h_r - 8)), n_mu, n_s))
    h_r = np.array([row[3] for row in scale], dtype=np.int64)[:, None]
    r8 = np.array([row[4] for row in scale], dtype=np.int64)[:, None]
    n_sum = np.array([row[5] + row[6] for row in scale], dtype=np.int64)[:, None]

    # Each weight with its own exponent, every live row at once
    k = np.array([stages[index]["layer"] for index in live], dtype=np.int64)[:, None]
    others = np.array([[j for j in range(layers) if j != layer] for layer in k[:, 0]], dtype=np.int64)
    shift = scale_shift(15 - pexp[k] - pexp[others])
    a_re = sat(rnd_arr(sigma2p * q[k, others, 0], shift), COEF_W)
    a_im = sat(rnd_arr(sigma2p * q[k, others, 1], shift), COEF_W)
    g = bitlen_arr(np.maximum(np.abs(a_re), np.abs(a_im))) - 8
    s = to8(np.abs(a_re), g) ** 2 + to8(np.abs(a_im), g) ** 2
    s_shift = bitlen_arr(s) - 8
    s8 = to8(s, s_shift)
    p = s8 * columns["C8"][others]
    p_shift = bitlen_arr(p) - 8
    p8 = to8(p, p_shift)
    t = p8 * r8
    c = (40 + n_sum - p_shift - s_shift - 2 * g - columns["cq"][others] - 2 * columns["eb"][others] - h_r)
    exponent = satu(c + 8 - bitlen_arr(t), 0, WGT_EXP_MAX)
    # A zero A_j takes the same steps, with g, s and p of -8, to wm = 0
    wm[k, others] = to8(t, c - exponent)
    we[k, others] = exponent
    for at, index in enumerate(live):
        rm8, rs8, product, h_r_row, r8_row, _, _ = scale[at]
        rows[index].update({"A": np.stack([a_re[at], a_im[at]], -1), "rm8": rm8, "rs8": rs8, "Yp": product,
                            "hr": h_r_row, "r8": r8_row, "g": g[at], "S": s[at], "s": s_shift[at],
                            "S8": s8[at], "P": p[at], "p": p_shift[at], "P8": p8[at], "T": t[at], "c": c[at]})
    return wm, we, rows, columns


def group_scales(v, wm, we, lsinr, vc):
    """SSINR [n, L] from v [n, L] by groups of 16 REs, against the PRB's
    estimate vc [L], with the weights and LSINR [L]. A short group (the last
    of a PRB, or one closed by a read cut) averages over the REs it holds.
    Returns (ssinr, groups) with the trace of each group."""
    count, layers = v.shape
    first = np.arange(0, count, SOFT_GROUP)
    held = np.minimum(SOFT_GROUP, count - first)
    vsum = np.add.reduceat(np.asarray(v, dtype=np.int64), first, axis=0)
    dev = held[:, None] * np.asarray(vc, dtype=np.int64)[None, :] - SAMPLE_RES * vsum
    table = np.asarray(TN, dtype=np.int64)[held - 1]
    d = sat(rndm_arr(dev * table[:, None], TN_FRAC), DEV_D_W)
    terms = (wm[None, :, :] * np.abs(d)[:, None, :]) << (15 - we)[None, :, :]
    total = (np.sign(d)[:, None, :] * terms).sum(axis=2)
    scale_d = satu(D_ONE - rnd_arr(total, 24 - D_FRAC), D_MIN, D_MAX)
    rd, nd, _ = recip_arr(scale_d)
    scale = np.minimum(SINR_MAX, rnd_arr(np.asarray(lsinr, dtype=np.int64)[None, :] * rd, nd + 4))
    ssinr = np.repeat(scale, held, axis=0)
    groups = [{"first": int(start), "count": int(n), "Vsum": vsum[index], "dev": dev[index], "d": d[index],
               "Sum": total[index], "D": scale_d[index], "recip_D": list(zip(rd[index].tolist(), nd[index].tolist())),
               "SSINR": scale[index]} for index, (start, n) in enumerate(zip(first, held))]
    return ssinr, groups


def soft_priors(priors, qam, prior_exp):
    """x6 [n, L, 2], v [n, L] and the moments of every layer, from prior codes
    [n, sum of Qm]."""
    edges = np.cumsum([0] + [TABLES[code].qm for code in qam])
    x6 = np.zeros((priors.shape[0], len(qam), 2), dtype=np.int64)
    v = np.zeros((priors.shape[0], len(qam)), dtype=np.int64)
    moments = []
    for layer, code in enumerate(qam):
        x6[:, layer], v[:, layer], parts = soft_symbols(priors[:, edges[layer]:edges[layer + 1]], code, prior_exp)
        moments.append(parts)
    return x6, v, moments


def soft_pass(zp, front, x6, v, tr, trace):
    """The SOFT additions on a set built from the loads. Returns estimates
    [n, L, 2] and SSINR [n, L], both in layer order. The order is the
    identity, so stage t is layer t."""
    qam, stages, scalars = front["qam"], front["stages"], front["scalars"]
    factors = ztilde_factors(front["lamp"], qam)
    zt = ztilde(zp, x6, qam, factors)
    wm, we, rows, columns = soft_weights(front["q"], front["pexp"], front["sigma2p"], stages, front["ib"])
    isnr = np.array([inverse_sinr(st) for st in stages], dtype=np.int64)
    # The add of a layer's own soft symbol and its correction round apart, so
    # its estimate still moves by a step or two with its own priors.
    corr = np.zeros_like(x6)
    for t, code in enumerate(qam):
        corr[:, t] = rnd_arr(x6[:, t] * isnr[t], X6_FRAC[code] + 6)
    est = sic_detect(front["s"], scalars, zt, False, tr if trace else None, corr=corr)
    ssinr, groups = group_scales(v, wm, we, scalars["sinr"], front["estimate"]["vc"])
    tr.update({"K": factors, "ztilde": zt, "wm": wm, "we": we, "weight_rows": rows,
               "weight_columns": columns, "ISNR": isnr, "corr": corr, "groups": groups, "SSINR": ssinr})
    return est, ssinr


# Per-PRB entry point

def prepare_prb(h, sigma2_code, op, qam, estimate=None, g_raw=None):
    """The steps of detect_prb that come before the REs, from the Gram matrix
    to the coefficient set. SIC and MMSE depend on the channel alone. SOFT
    also takes the estimate of the loads (estimate_loads(), all-zero priors
    where None). g_raw, the raw Gram of the same h, saves forming it again."""
    h = np.asarray(h, dtype=np.int64)
    layers = h.shape[1]
    qam = [int(q) for q in qam]
    assert len(qam) == layers and 1 <= layers <= MAX_LAYERS and h.shape[0] <= 64
    assert op in ("SIC", "MMSE", "SOFT") and int(sigma2_code) > 0
    sic = op == "SIC"
    soft = op == "SOFT"
    assert soft or estimate is None
    if soft and estimate is None:
        estimate = estimate_loads(np.full((SAMPLE_RES, layers), V_ONE, dtype=np.int64), sigma2_code)
    lam = estimate["lam"] if soft else np.full(layers, int(sigma2_code), dtype=np.int64)
    tr = dict(estimate) if soft else {}

    if g_raw is None:
        g_raw = gram(h)
    m, k, gfull, sigma2p = normalize_gram(g_raw, sigma2_code, lam)
    ib = estimate["IB"] if soft else None
    binds = floor_binds(sigma2_code, k)
    lamp = normalize_loads(lam, k, sigma2p, ib, soft and binds)
    # G'[i][i] is at most 2^16, and a floored load in SOFT at most SIGMA2_MIN / v_min
    diagonal = gfull[np.arange(layers), np.arange(layers), 0] + lamp
    above = SIGMA2_MIN * (VC_ONE // VC_MIN if soft else 1) if binds else 1
    in_range("diagonal of A", diagonal, sigma2p, (1 << 16) + above)
    tr.update({"G_raw": g_raw, "m": m, "k": k, "G": gfull, "sigma2p": sigma2p, "floor_binds": binds,
               "lam": lam, "lamp": lamp})

    q, pexp = ldl_inverse(gfull, sigma2p, tr, lamp, factor_order(gfull))
    stages = order_stages(q, pexp, sigma2p, qam, sic, tr, lamp, ib)
    s, scalars = place(stages, gfull, qam, sic)
    tr["S"] = s
    rows = np.zeros((MAX_LAYERS, MAX_LAYERS, 2), dtype=np.int64)
    rows[:layers, :layers] = s
    tr["S_rows"] = rows
    tr["scalars"] = scalars
    return {"h": h, "sigma2_code": int(sigma2_code), "sic": sic, "soft": soft, "qam": qam, "k": k,
            "sigma2p": sigma2p, "lamp": lamp, "ib": ib, "estimate": estimate, "q": q, "pexp": pexp,
            "stages": stages, "s": s, "scalars": scalars, "trace": tr}


def same_estimate(one, other):
    return all(np.array_equal(one[name], other[name]) for name in ("vc", "IB", "lam"))


def detect_prb(h, y, sigma2_code, op, qam, trace=False, priors=None, prior_exp=0, front=None):
    """Detect the REs of one PRB bit-exactly.

    h: int array [ant, layers, 2], Q1.15 (I, Q) channel matrix of the PRB.
    y: int array [n_re, ant, 2], Q1.15 samples of the REs to detect, from the
    PRB's first RE. A short call is a PRB cut by a read error.
    sigma2_code: descriptor sigma2 (unsigned, LSB 2^-30), nonzero.
    op: 'SIC', 'MMSE' or 'SOFT'.
    qam: modulation code per layer (0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM).
    trace: when true, the second return value holds every intermediate.
    priors: SOFT only, int array [12 nsym, sum of Qm] of prior codes (-128
    to 127) of the whole PRB in the order of the LLR stream. The PRB's nsym
    is its length over 12. The first n_re rows are the main prior stream of
    the REs detected, and the sample runs (sample_res(nsym)) are the estimate
    read. The REs of the call form the groups of 16 from its first RE.
    prior_exp: SOFT only, the descriptor's prior_exp (-4 to 3).
    front: prepare_prb() of the same h, sigma2_code and qam, or None. SIC
    takes a SIC front. MMSE and SOFT take either of theirs, and SOFT builds
    its own from the front's raw Gram where its loads differ.

    Returns (llr, tr). llr is int8 [n_re, sum of Qm]: per RE, layers in
    ascending order, bits b0 first, positive when bit 0 is more likely.
    tr is a dict (empty unless trace) with these fields; complex values are
    int64 arrays with a last axis (re, im), matrices indexed [row, column]
    in layer order unless noted:

      G_raw [L, L, 2]     raw Gram, exact (upper triangle is what the array makes)
      z_raw [n, L, 2]     raw matched filters, exact
      lam [L]             raw load per layer (sigma2 in SIC and MMSE)
      m, k                largest G[i][i] + lam_i, block exponent
      G [L, L, 2]         stored Gram G' (upper triangle as stored, lower conj)
      sigma2p             shifted sigma2 (gram_sigma2), at least SIGMA2_MIN
      floor_binds         rnd(sigma2, k) < SIGMA2_MIN, so sigma2' is the floor
      lamp [L]            lambda'_i, the engine's load per layer (gram_load,
                          sigma2' in every lane in SIC and MMSE, from IB
                          where the floor binds in SOFT)
      z [n, L, 2]         stored z' in layer order (the array writes z'[pi(j)])
      order [L]           factorization order, order[t] the layer at position t
      rank [L]            position of each layer, the inverse of order
      A [L, L, 2]         A_f = (G' + diag(lambda'))[order][:, order] before
                          the factorization, by position
      d [L]               clamped pivots, by position
      recip_d             (R [L], n [L], saturated [L]) for every pivot
      L [L, L, 2]         mantissas Lm of the strict lower triangle of L, by
                          position
      lexp [L]            column exponents xl (L[i][j] = Lm * 2^-xl[j])
      W [L, L, 2]         mantissas Wm of L^-1, diagonal included, by position
      wexp [L]            row exponents ew (W[i][c] = Wm * 2^(ew[i] - 15))
      W_acc_peak_bits     signed width that held every W accumulator
      V [L, L, 2]         scaled rows of W D^-1, (18, 14) x 2^(ew + 2 - nD),
                          by position
      T_sum [L]           diagonal pass before the cap (dtype object past
                          int64), by position
      T [L]               diagonal pass, capped at T_CAP, by position
      pexp [L]            layer exponents s, by layer
      P [L, L, 2]         working inverse Q after the inversion, by layer
      P_acc_peak_bits     signed width that held every partial sum of Q
      stages [L]          one dict per stage t:
          stage, layer (pi(t)), remaining (layers before selection),
          P_before, Qc, E (lambda'_k Qc), mu, recip_E (R, n, sat), SINR,
          cap (cap of the layer on entry), LSINR, zero, F [L, 2] (parked
          row in layer order), est_shift, recip_mu (R, n) or None, gm,
          Erow; SOFT only: Es (sigma2' Qc), recip_Es (R, n, sat); SIC only:
          recip_p (R, n, sat), C [L, 2], cut (layers whose diagonal fell
          below half), P_after
      S [L, L, 2]         coefficient set in permuted coordinates
      S_rows [16, 16, 2]  the same rows as written to the set, zero past L
      scalars             dict of per-stage arrays: layer, qam, sinr (LSINR),
                          zero, est_shift
      est_stage [n, L, 2] estimate of stage t (reorder buffer input)
      dec_stage [n, L, 2] decision of stage t (0 when flagged)
      z_stage             list over t of the permuted z [n, L, 2] after stage t
      est [n, L, 2]       estimates in layer order
      llr_scale [L]       c code per layer ([n, L] in SOFT)
      llr                 the returned LLR array

    SOFT adds, in layer order (stage t is layer t):

      sample_res [12]     PRB-relative REs of the sample runs, in run order
      v_sample [12, L]    v of the sample REs, as the estimator forms it
      vsum [L]            sum of v over the sample REs
      vc [L]              max(VC_MIN, vsum), the estimate (1536 = 1)
      recip_vc            (R [L], n [L]) of vc
      IB [L]              1/vbar in (17, 10)
      x6 [n, L, 2]        stored soft symbol, grid value with f6 fraction bits
      v [n, L]            residual variance (8, 7)
      moments [L]         per layer es [n, Qm], am [n, 2], a2 [n, 2], x8 [n, 2], vs [n]
      K [L]               K_j of the PRB per layer
      ztilde [n, L, 2]    ztilde' as written into the z fill group
      wm [L, L], we [L, L] weight mantissas and exponents
      weight_columns      per layer eb, ib8, Cq, cq, C8 [L]
      weight_rows [L]     per stage: layer, and where formed rm8, rs8, Yp, hr,
                          r8 and per other layer A, g, S, s, S8, P, p, P8, T, c
      ISNR [L]            (1 - mu) / mu per stage (18, 11)
      corr [n, L, 2]      correction per stage (n, 5)
      est_wide_stage      X0 [n, L, 2] per stage, before the correction
      groups              per group: first, count, Vsum [L], dev [L], d [L],
                          Sum [L], D [L], recip_D, SSINR [L]
      SSINR [n, L]        LLR SINR of the pass per RE and layer
    """
    if front is not None:
        assert op in ("SIC", "MMSE", "SOFT") and front["sic"] == (op == "SIC")
        assert front["sigma2_code"] == int(sigma2_code) and front["qam"] == [int(code) for code in qam]
        assert np.array_equal(front["h"], np.asarray(h, dtype=np.int64))
    y = np.asarray(y, dtype=np.int64)
    count = y.shape[0]
    qam = [int(code) for code in qam]

    soft = {}
    if op == "SOFT":
        priors = np.asarray(priors, dtype=np.int64)
        per_prb = priors.shape[0]
        assert priors.ndim == 2 and priors.shape[1] == sum(TABLES[code].qm for code in qam)
        assert per_prb % RE_PER_SYMBOL == 0 and 1 <= per_prb // RE_PER_SYMBOL <= 14 and count <= per_prb
        assert PRIOR_EXP_MIN <= prior_exp <= PRIOR_EXP_MAX
        x6, v, moments = soft_priors(priors, qam, prior_exp)
        picks = sample_res(per_prb // RE_PER_SYMBOL)
        estimate = estimate_loads(v[picks], sigma2_code)
        if front is None or not front["soft"] or not same_estimate(front["estimate"], estimate):
            front = prepare_prb(h, sigma2_code, op, qam, estimate,
                                None if front is None else front["trace"]["G_raw"])
        soft = {"sample_res": picks, "v_sample": v[picks], "x6": x6[:count], "v": v[:count],
                "moments": [{name: part[:count] for name, part in parts.items()} for parts in moments]}
    elif front is None:
        front = prepare_prb(h, sigma2_code, op, qam)
    elif front["soft"]:
        assert op == "MMSE" and np.all(front["estimate"]["IB"] == IB_ONE)

    h = front["h"]
    layers = len(qam)
    z_raw = matched_filter(h, y)
    zp = normalize_z(z_raw, front["k"])
    tr = dict(front["trace"], z_raw=z_raw, z=zp, **soft)

    if op == "SOFT":
        est, lsinr_by_layer = soft_pass(zp, front, soft["x6"], soft["v"], tr, trace)
    else:
        scalars = front["scalars"]
        est = sic_detect(front["s"], scalars, zp, front["sic"], tr if trace else None)
        lsinr_by_layer = np.zeros(layers, dtype=np.int64)
        lsinr_by_layer[scalars["layer"]] = scalars["sinr"]
    llr, scales = demap(est, lsinr_by_layer, qam)
    tr["llr_scale"] = np.array(scales, dtype=np.int64)
    tr["llr"] = llr
    return llr, (tr if trace else {})
