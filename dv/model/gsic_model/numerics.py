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

RECIP_SEED = [(131072 + (65 + 2 * i)) // (2 * (65 + 2 * i)) for i in range(32)]


# Integer primitives

def rnd(x, s):
    """Round half up by s bits (s <= 0 is an exact left shift), scalar."""
    x = int(x)
    s = int(s)
    if s > 0:
        return (x + (1 << (s - 1))) >> s
    return x << (-s)


def rnd_arr(x, s):
    """rnd() on int64 arrays, s a scalar or an array broadcast against x."""
    x = np.asarray(x, dtype=np.int64)
    s = np.broadcast_to(np.asarray(s, dtype=np.int64), x.shape)
    pos = np.maximum(s, 1)
    right = (x + (np.int64(1) << (pos - 1))) >> pos
    left = x << np.maximum(-s, 0)
    return np.where(s > 0, right, left)


def sat(x, n):
    limit = (1 << (n - 1)) - 1
    if isinstance(x, np.ndarray):
        return np.clip(x, -limit, limit)
    return max(-limit, min(limit, int(x)))


def satu(x, lo, hi):
    if isinstance(x, np.ndarray):
        return np.clip(x, lo, hi)
    return max(lo, min(hi, int(x)))


def bitlen(x):
    return int(x).bit_length()


def bitlen_arr(x):
    x = np.asarray(x, dtype=np.int64)
    out = np.zeros(x.shape, dtype=np.int64)
    v = x.copy()
    while np.any(v):
        nz = v != 0
        out[nz] += 1
        v = v >> 1
    return out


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


# Array and block exponent

def gram_and_z(h, y):
    """Raw G (upper triangle used) and z, exact in int64."""
    hr = h[..., 0].astype(np.int64)
    hi = h[..., 1].astype(np.int64)
    yr = y[..., 0].astype(np.int64)
    yi = y[..., 1].astype(np.int64)
    # conj(h_i) h_j = (hr_i hr_j + hi_i hi_j) + j (hr_i hi_j - hi_i hr_j)
    g_re = hr.T @ hr + hi.T @ hi
    g_im = hr.T @ hi - hi.T @ hr
    # conj(h_j) y = (hr yr + hi yi) + j (hr yi - hi yr)
    z_re = yr @ hr + yi @ hi
    z_im = yi @ hr - yr @ hi
    return np.stack([g_re, g_im], -1), np.stack([z_re, z_im], -1)


def normalize(g_raw, z_raw, sigma2_code):
    layers = g_raw.shape[0]
    diag_max = max(int(g_raw[i, i, 0]) for i in range(layers))
    m = diag_max + int(sigma2_code)
    k = bitlen(m) - 16
    gp = sat(rnd_arr(g_raw, k), GRAM_W)
    # Hermitian expansion of the stored upper triangle
    gfull = gp.copy()
    for i in range(layers):
        gfull[i, i, 1] = 0
        for j in range(i):
            gfull[i, j, 0] = gp[j, i, 0]
            gfull[i, j, 1] = -gp[j, i, 1]
    sigma2p = max(1, rnd(sigma2_code, k))
    zp = sat(rnd_arr(z_raw, k + 2), Z_W)
    return m, k, gfull, sigma2p, zp


# Inverse engine

def ldl_inverse(gfull, sigma2p, trace):
    layers = gfull.shape[0]
    a = gfull.copy()
    for i in range(layers):
        a[i, i, 0] += sigma2p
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
        # trailing update of the upper triangle
        for i in range(j + 1, layers):
            pr, pi = cmul(lm[i, j, 0], lm[i, j, 1], a[j, i:, 0], a[j, i:, 1])
            a[i, i:, 0] = sat(a[i, i:, 0] - rnd_arr(pr, xl[j]), COEF_W)
            a[i, i:, 1] = sat(a[i, i:, 1] - rnd_arr(pi, xl[j]), COEF_W)
            a[i, i, 1] = 0
    trace["d"] = d
    trace["recip_d"] = (rd, nd, rd_sat)
    trace["L"] = lm
    trace["lexp"] = xl

    # W = L^-1 by rows, value Wm * 2^(ew - 15), terms on a 2^-19 grid
    w = np.zeros_like(a)
    ew = np.zeros(layers, dtype=np.int64)
    peak = 0
    for i in range(layers):
        acc_r = np.zeros(layers, dtype=np.int64)
        acc_i = np.zeros(layers, dtype=np.int64)
        for m in range(i):
            pr, pi = cmul(lm[i, m, 0], lm[i, m, 1], w[m, :, 0], w[m, :, 1])
            shift = xl[m] - ew[m] - W_GUARD_SHIFT
            acc_r += rnd_arr(pr, shift)
            acc_i += rnd_arr(pi, shift)
        acc_r[i] = -(1 << W_GRID)
        acc_r[i + 1:] = 0
        acc_i[i:] = 0
        top = int(max(np.abs(acc_r).max(), np.abs(acc_i).max()))
        peak = max(peak, top)
        ew[i] = max(0, bitlen(top) - W_GRID - 2)
        w[i, :, 0] = sat(rnd_arr(-acc_r, W_GRID - 15 + ew[i]), COEF_W)
        w[i, :, 1] = sat(rnd_arr(-acc_i, W_GRID - 15 + ew[i]), COEF_W)
    trace["W"] = w
    trace["wexp"] = ew
    trace["W_acc_peak_bits"] = bitlen(peak) + 1

    v = np.zeros_like(w)
    for k in range(layers):
        v[k, :k + 1, :] = sat(rnd_arr(w[k, :k + 1, :] * rd[k], 17), COEF_W)
    trace["V"] = v

    # diagonal pass and layer exponents
    t = np.zeros(layers, dtype=np.int64)
    for k in range(layers):
        dr = w[k, :, 0] * v[k, :, 0] + w[k, :, 1] * v[k, :, 1]
        t += rnd_arr(dr, nd[k] - 2 * ew[k])
    pexp = np.array([(bitlen(t[i]) - 12) // 2 for i in range(layers)], dtype=np.int64)
    trace["T"] = t
    trace["pexp"] = pexp

    # rank-one accumulation with guard bits
    acc_r = np.zeros((layers, layers), dtype=np.int64)
    acc_i = np.zeros((layers, layers), dtype=np.int64)
    exp_sum = pexp[:, None] + pexp[None, :]
    peak = 0
    for k in range(layers):
        wr = w[k, :, 0][:, None]
        wi = -w[k, :, 1][:, None]
        vr = v[k, :, 0][None, :]
        vi = v[k, :, 1][None, :]
        pr, pi = cmul(wr, wi, vr, vi)
        shift = nd[k] - 2 * ew[k] + exp_sum - 3 - P_GUARD
        acc_r += rnd_arr(pr, shift)
        acc_i += rnd_arr(pi, shift)
        peak = max(peak, int(np.abs(acc_r).max()), int(np.abs(acc_i).max()))
    q = np.zeros_like(a)
    q[..., 0] = sat(rnd_arr(acc_r, P_GUARD), COEF_W)
    q[..., 1] = sat(rnd_arr(acc_i, P_GUARD), COEF_W)
    # only the upper triangle is accumulated, the lower one is its mirror
    for i in range(layers):
        q[i, i, 1] = 0
        for j in range(i):
            q[i, j, 0] = q[j, i, 0]
            q[i, j, 1] = -q[j, i, 1]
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
    info["Erow"] = erow
    est_shift = 37 + nm - erow - int(pexp[k])
    if est_shift < 0:
        return f, 0, True, info
    shift = erow - 17 - pexp[cols]
    f[cols, 0] = sat(rnd_arr(xr, shift), COEF_W)
    f[cols, 1] = sat(rnd_arr(xi, shift), COEF_W)
    return f, min(est_shift, EST_SHIFT_MAX), False, info


def order_stages(q, pexp, sigma2p, qam, sic, trace):
    layers = q.shape[0]
    q = q.copy()
    remaining = list(range(layers))
    cap = [CAP_NONE] * layers
    stages = []
    for t in range(layers):
        if sic:
            k = remaining[0]
            best = max(int(q[k, k, 0]), 0) << (2 * int(pexp[k]) + 2)
            for a in remaining[1:]:
                key = max(int(q[a, a, 0]), 0) << (2 * int(pexp[a]) + 2)
                if key < best:
                    k, best = a, key
            cols = list(remaining)
        else:
            k = t
            cols = list(range(layers))
        st = {"stage": t, "layer": k, "remaining": list(remaining),
              "P_before": q.copy()}

        qc = max(int(q[k, k, 0]), 0)
        e = satu(rnd(sigma2p * qc, 15 - 2 * int(pexp[k])), 0, MU_ONE)
        mu = MU_ONE - e
        re_, ne, e_sat = recip(e)
        sinr = satu(rnd(re_, ne - 6) - 32, 0, SINR_MAX)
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


def sic_detect(s, scalars, zp, sic, trace):
    """Run every RE through the stages. Returns estimates [n_re, L, 2] in layer order."""
    layers = s.shape[0]
    perm = scalars["layer"]
    z = zp[:, perm, :].copy()
    n_re = z.shape[0]
    est_stage = np.zeros((n_re, layers, 2), dtype=np.int64)
    dec_stage = np.zeros((n_re, layers, 2), dtype=np.int64)
    z_trace = [] if trace is not None else None
    for t in range(layers):
        lo = t if sic else 0
        pr, pi = cmul(s[t, lo:, 0][None, :], s[t, lo:, 1][None, :], z[:, lo:, 0], z[:, lo:, 1])
        acc_r = pr.sum(axis=1)
        acc_i = pi.sum(axis=1)
        sh = int(scalars["est_shift"][t])
        x_r = sat(rnd_arr(acc_r, sh), EST_W)
        x_i = sat(rnd_arr(acc_i, sh), EST_W)
        est_stage[:, t, 0] = x_r
        est_stage[:, t, 1] = x_i
        if scalars["zero"][t]:
            d_r = np.zeros(n_re, dtype=np.int64)
            d_i = np.zeros(n_re, dtype=np.int64)
        else:
            d_r = slice_levels(x_r, int(scalars["qam"][t]))
            d_i = slice_levels(x_i, int(scalars["qam"][t]))
        dec_stage[:, t, 0] = d_r
        dec_stage[:, t, 1] = d_i
        if sic and t + 1 < layers:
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
    return est


# Demapper

def llr_scale(lsinr, qam):
    return satu(rnd(int(lsinr) * LLR_K[qam], 13), 0, SCALE_MAX)


def bit_metrics(x, qam):
    """Max-log metrics [n, Qm] in 2^-5 grid units for estimates x [n, 2]."""
    table = TABLES[qam]
    out = np.zeros((x.shape[0], table.qm), dtype=np.int64)
    for b in range(table.qm):
        xa = x[:, b % 2][:, None]
        zero, one = table.level_sets[b]
        d0 = (xa - 32 * zero[None, :]) ** 2
        d1 = (xa - 32 * one[None, :]) ** 2
        diff = d1.min(axis=1) - d0.min(axis=1)
        assert np.all(diff % 128 == 0)
        out[:, b] = diff // 128
    return out


def demap(est, lsinr_by_layer, qam):
    """LLR bytes [n_re, sum Qm]: layers ascending, bits b0 first."""
    cols = []
    scales = []
    for layer, code in enumerate(qam):
        c = llr_scale(lsinr_by_layer[layer], code)
        scales.append(c)
        metric = bit_metrics(est[:, layer, :], code)
        cols.append(sat(rnd_arr(c * metric, 11), LLR_W))
    return np.concatenate(cols, axis=1).astype(np.int8), scales


# Per-PRB entry point

def detect_prb(h, y, sigma2_code, op, qam, trace=False):
    """Detect the REs of one PRB bit-exactly.

    h: int array [ant, layers, 2], Q1.15 (I, Q) channel matrix of the PRB.
    y: int array [n_re, ant, 2], Q1.15 samples of the REs to detect.
    sigma2_code: descriptor sigma2 (unsigned, LSB 2^-30), nonzero.
    op: 'SIC' or 'MMSE'.
    qam: modulation code per layer (0 QPSK, 1 16-QAM, 2 64-QAM, 3 256-QAM).
    trace: when true, the second return value holds every intermediate.

    Returns (llr, tr). llr is int8 [n_re, sum of Qm]: per RE, layers in
    ascending order, bits b0 first, positive when bit 0 is more likely.
    tr is a dict (empty unless trace) with these fields; complex values are
    int64 arrays with a last axis (re, im), matrices indexed [row, column]
    in layer order unless noted:

      G_raw [L, L, 2]     raw Gram, exact (upper triangle is what the array makes)
      z_raw [n, L, 2]     raw matched filters, exact
      m, k                largest diagonal plus sigma2, block exponent
      G [L, L, 2]         stored Gram G' (upper triangle as stored, lower conj)
      sigma2p             shifted sigma2 (gram_sigma2)
      z [n, L, 2]         stored z' in layer order (the array writes z'[pi(j)])
      A [L, L, 2]         G' + sigma2' I before the factorization
      d [L]               clamped pivots
      recip_d             (R [L], n [L], saturated [L]) for every pivot
      L [L, L, 2]         mantissas Lm of the strict lower triangle of L
      lexp [L]            column exponents xl (L[i][j] = Lm * 2^-xl[j])
      W [L, L, 2]         mantissas Wm of L^-1, diagonal included
      wexp [L]            row exponents ew (W[i][c] = Wm * 2^(ew[i] - 15))
      W_acc_peak_bits     signed width that held every W accumulator
      V [L, L, 2]         scaled rows of W D^-1, (18, 14) x 2^(ew + 2 - nD)
      T [L], pexp [L]     diagonal pass and the layer exponents s
      P [L, L, 2]         working inverse Q after the inversion
      P_acc_peak_bits     signed width that held every partial sum of Q
      stages [L]          one dict per stage t:
          stage, layer (pi(t)), remaining (layers before selection),
          P_before, Qc, E, mu, recip_E (R, n, sat), SINR, cap (cap of the
          layer on entry), LSINR, zero, F [L, 2] (parked row in layer
          order), est_shift, recip_mu (R, n) or None, gm, Erow;
          SIC only: recip_p (R, n, sat), C [L, 2], cut (layers whose
          diagonal fell below half), P_after
      S [L, L, 2]         coefficient set in permuted coordinates
      S_rows [16, 16, 2]  the same rows as written to the set, zero past L
      scalars             dict of per-stage arrays: layer, qam, sinr (LSINR),
                          zero, est_shift
      est_stage [n, L, 2] estimate of stage t (reorder buffer input)
      dec_stage [n, L, 2] decision of stage t (0 when flagged)
      z_stage             list over t of the permuted z [n, L, 2] after stage t
      est [n, L, 2]       estimates in layer order
      llr_scale [L]       c code per layer
      llr                 the returned LLR array
    """
    h = np.asarray(h, dtype=np.int64)
    y = np.asarray(y, dtype=np.int64)
    layers = h.shape[1]
    qam = [int(q) for q in qam]
    assert len(qam) == layers and 1 <= layers <= MAX_LAYERS and h.shape[0] <= 64
    assert op in ("SIC", "MMSE") and int(sigma2_code) > 0
    sic = op == "SIC"
    tr = {}

    g_raw, z_raw = gram_and_z(h, y)
    m, k, gfull, sigma2p, zp = normalize(g_raw, z_raw, sigma2_code)
    tr.update({"G_raw": g_raw, "z_raw": z_raw, "m": m, "k": k, "G": gfull,
               "sigma2p": sigma2p, "z": zp})

    q, pexp = ldl_inverse(gfull, sigma2p, tr)
    stages = order_stages(q, pexp, sigma2p, qam, sic, tr)
    s, scalars = place(stages, gfull, qam, sic)
    tr["S"] = s
    rows = np.zeros((MAX_LAYERS, MAX_LAYERS, 2), dtype=np.int64)
    rows[:layers, :layers] = s
    tr["S_rows"] = rows
    tr["scalars"] = scalars

    est = sic_detect(s, scalars, zp, sic, tr if trace else None)
    lsinr_by_layer = np.zeros(layers, dtype=np.int64)
    lsinr_by_layer[scalars["layer"]] = scalars["sinr"]
    llr, scales = demap(est, lsinr_by_layer, qam)
    tr["llr_scale"] = np.array(scales, dtype=np.int64)
    tr["llr"] = llr
    return llr, (tr if trace else {})
