"""Double-precision MMSE-SIC, the reference for the error bounds."""

import numpy as np

from .constellation import TABLES


def _max_log(x, sinr, qam):
    """Max-log LLRs (natural units) [n, Qm] from grid estimates x (complex [n])."""
    table = TABLES[qam]
    scale = 4.0 * sinr / table.norm
    out = np.zeros((x.shape[0], table.qm))
    for b in range(table.qm):
        axis = x.real if b % 2 == 0 else x.imag
        zero, one = table.level_sets[b]
        d0 = ((axis[:, None] - zero[None, :]) ** 2).min(axis=1)
        d1 = ((axis[:, None] - one[None, :]) ** 2).min(axis=1)
        out[:, b] = scale * (d1 - d0) / 4.0
    return out


def _slice(x, qam):
    top = TABLES[qam].levels - 1
    def axis(v):
        return np.clip(2.0 * np.floor(v / 2.0) + 1.0, -top, top)
    return axis(x.real) + 1j * axis(x.imag)


def mmse_sic(h, y, sigma2, op, qam, order=None, decisions=None, words=None):
    """Ordered MMSE-SIC in double precision.

    h: complex [ant, layers], y: complex [n_re, ant], sigma2: noise variance
    in the same units. op 'SIC' or 'MMSE'. order forces the detection order
    (a list of layers by stage), and decisions (complex [n_re, layers] by
    stage, on the grid) forces the values cancelled, so that stage values
    can be compared with another model that took those choices. words, a
    pair (G [layers, layers], z [n_re, layers]) in the units of sigma2,
    takes the place of h^H h and y h*, for example the stored G' and z'.

    Returns a dict: G, z, P (inverse), stages (per stage: layer, P_before,
    p_kk, mu, sinr, lsinr, filter (sqrt(N)/mu times row k of P, layer
    order), gcol (G column of the layer over sqrt(N)), P_after), order,
    est [n, L] and dec [n, L] in layer order on the grid, lsinr [L] by
    layer, llr [n, sum Qm] in natural units.
    """
    g, z = (h.conj().T @ h, y @ h.conj()) if words is None else words
    layers = g.shape[0]
    sic = op == "SIC"
    p = np.linalg.inv(g + sigma2 * np.eye(layers))
    out = {"G": g, "z": z, "P": p.copy()}
    remaining = list(range(layers))
    cap = np.full(layers, np.inf)
    zc = z.copy()
    est = np.zeros((z.shape[0], layers), dtype=complex)
    dec = np.zeros_like(est)
    lsinr = np.zeros(layers)
    stages = []
    perm = []
    for t in range(layers):
        if order is not None:
            k = order[t]
        elif sic:
            diag = np.array([p[a, a].real for a in remaining])
            k = remaining[int(np.argmin(diag))]
        else:
            k = t
        perm.append(k)
        code = qam[k]
        norm = TABLES[code].norm
        pkk = p[k, k].real
        mu = max(1.0 - sigma2 * pkk, 0.0)
        sinr = mu / (sigma2 * pkk) if pkk > 0 else np.inf
        zero = mu <= 0.0
        ls = 0.0 if zero else min(sinr, cap[k])
        lsinr[k] = ls
        cols = remaining if sic else list(range(layers))
        row = np.zeros(layers, dtype=complex)
        if not zero:
            row[cols] = np.sqrt(norm) / mu * p[k, cols]
        st = {"layer": k, "P_before": p.copy(), "p_kk": pkk, "mu": mu,
              "sinr": sinr, "lsinr": ls, "filter": row,
              "gcol": g[:, k] / np.sqrt(norm)}
        x = zc @ row
        est[:, k] = x
        if decisions is not None:
            d = decisions[:, t]
        elif zero:
            d = np.zeros_like(x)
        else:
            d = _slice(x, code)
        dec[:, k] = d
        if sic:
            others = [a for a in remaining if a != k]
            zc[:, others] -= np.outer(d, g[others, k]) / np.sqrt(norm)
            col = p[:, k].copy()
            before = np.array([p[a, a].real for a in others])
            p = p - np.outer(col, col.conj()) / pkk
            for idx, a in enumerate(others):
                if 2.0 * p[a, a].real < before[idx]:
                    cap[a] = min(cap[a], ls)
            st["P_after"] = p.copy()
            remaining.remove(k)
        stages.append(st)
    llr = np.concatenate([_max_log(est[:, l], lsinr[l], qam[l]) for l in range(layers)],
                         axis=1)
    out.update({"stages": stages, "order": perm, "est": est, "dec": dec,
                "lsinr": lsinr, "llr": llr})
    return out


def ldl(a):
    """LDL^H of a Hermitian matrix, unit lower L and real pivots d."""
    n = a.shape[0]
    a = a.astype(complex).copy()
    lower = np.eye(n, dtype=complex)
    d = np.zeros(n)
    for j in range(n):
        d[j] = a[j, j].real
        lower[j + 1:, j] = a[j + 1:, j] / d[j]
        a[j + 1:, j + 1:] -= np.outer(lower[j + 1:, j], a[j, j + 1:])
    return lower, d


# Second pass with soft-symbol cancellation (op SOFT)

SOFT_GROUP = 16

# Lower clamp of D, D_MIN of the numerics specification
SOFT_D_FLOOR = 2.0 ** -3


def symbol_moments(llr, qam):
    """Mean and residual variance of a unit-energy symbol from its bit LLRs.

    llr [n, Qm] in natural units, positive for bit 0, bits b0 first, taken
    as independent. Returns xbar (complex [n]) and v = E|x|^2 - |xbar|^2
    ([n]).
    """
    table = TABLES[qam]
    signs = np.tanh(np.asarray(llr, dtype=float) / 2.0)
    per_axis = table.qm // 2

    def axis(start):
        # Each axis level is s_a0 (c1 - s_a1 (c2 - ... (2 - s_last))).
        bits = signs[:, start::2]
        mean = np.ones(signs.shape[0])
        square = np.ones(signs.shape[0])
        for i in range(per_axis - 1, 0, -1):
            c = 2.0 ** (per_axis - i)
            mean, square = (c - bits[:, i] * mean,
                            c * c - 2.0 * c * bits[:, i] * mean + square)
        return bits[:, 0] * mean, square

    mean_i, square_i = axis(0)
    mean_q, square_q = axis(1)
    xbar = (mean_i + 1j * mean_q) / np.sqrt(table.norm)
    v = (square_i + square_q - mean_i ** 2 - mean_q ** 2) / table.norm
    return xbar, np.maximum(v, 0.0)


# Second pass of release 1.2: the filter loaded from the priors' variances
# (MMSE parallel interference cancellation)

SUBCARRIERS = 12
SAMPLE_RUNS = 4

# Lower clamp of the PRB's variance estimate vbar
PIC_V_MIN = 2.0 ** -6


def sample_res(nsym):
    """The 12 sample REs of a PRB with nsym data symbols, in RE order
    (RE = symbol * 12 + subcarrier)."""
    runs = min(nsym, SAMPLE_RUNS)
    length = SUBCARRIERS // runs
    return np.concatenate([(i * nsym // runs) * SUBCARRIERS + i * length + np.arange(length)
                           for i in range(runs)])


def prb_variance(v, v_min=PIC_V_MIN):
    """vbar [L] of a PRB from the per-RE variances v [12 nsym, L], clamped to [v_min, 1]."""
    count = v.shape[0]
    assert count % SUBCARRIERS == 0
    return np.clip(v[sample_res(count // SUBCARRIERS)].mean(axis=0), v_min, 1.0)


def pic_filter(g, z, sigma2, loads, xbar, v, vbar, qam, group=SOFT_GROUP, d_floor=SOFT_D_FLOOR):
    """The PRB's filter for the diagonal load loads [L] and the estimates,
    SINRs and LLRs of its REs.

    g [L, L] and z [n, L] are the Gram matrix and matched filters, sigma2
    the noise variance in their units, xbar and v [n, L] the soft symbols
    and variances, vbar [L] the estimate behind the loads. The pass uses
    loads = sigma2 / vbar; the fixed-point study passes rounded values.
    """
    layers = g.shape[0]
    count = z.shape[0]
    q = np.linalg.inv(g + np.diag(loads))
    qkk = q.diagonal().real
    mu = np.maximum(1.0 - loads * qkk, 0.0)
    live = mu > 0.0
    sinr = np.zeros(layers)
    sinr[live] = mu[live] / (sigma2 * qkk[live])

    # Estimates
    ztilde = z + xbar * loads[None, :]
    xhat = np.zeros((count, layers), dtype=complex)
    xhat[:, live] = ((ztilde @ q.T)[:, live] - (1.0 - mu[live]) * xbar[:, live]) / mu[live]
    root = np.sqrt([TABLES[code].norm for code in qam])
    est = xhat * root[None, :]

    # Interference weights
    w = np.zeros((layers, layers))
    w[live] = (np.abs(q[live]) ** 2 * loads[None, :] ** 2
               / (sigma2 * qkk[live] * mu[live])[:, None])
    np.fill_diagonal(w, 0.0)

    # Per-group LLR scale, the mean over the REs each group holds
    groups = -(-count // group)
    vbar_group = np.zeros((groups, layers))
    for index in range(groups):
        vbar_group[index] = v[index * group:(index + 1) * group].mean(axis=0)
    d_raw = 1.0 - (vbar[None, :] - vbar_group) @ w.T
    d = np.maximum(d_raw, d_floor)
    group_sinr = np.repeat(sinr[None, :] / d, group, axis=0)[:count]

    llr = np.concatenate([_max_log(est[:, l], group_sinr[:, l], qam[l]) for l in range(layers)],
                         axis=1)
    return {"Q": q, "loads": loads, "mu": mu, "sinr_prb": sinr, "w": w, "xhat": xhat,
            "est": est, "vbar_group": vbar_group, "D_raw": d_raw, "D": d,
            "sinr": group_sinr, "llr": llr}


def layer_moments(priors, qam, v_max=1.0):
    """xbar and v [n, L] from natural-unit prior LLRs [n, sum Qm], v clamped to v_max."""
    offsets = np.cumsum([0] + [TABLES[code].qm for code in qam])
    assert priors.shape[1] == offsets[-1]
    xbar = np.zeros((priors.shape[0], len(qam)), dtype=complex)
    v = np.zeros((priors.shape[0], len(qam)))
    for l, code in enumerate(qam):
        xbar[:, l], v[:, l] = symbol_moments(priors[:, offsets[l]:offsets[l + 1]], code)
    return xbar, np.minimum(v, v_max)


def pic_pass(h, y, sigma2, qam, priors, v_min=PIC_V_MIN, d_floor=SOFT_D_FLOOR,
             group=SOFT_GROUP, v_max=1.0):
    """Release 1.2's second pass in double precision.

    h, y, sigma2 and qam as for mmse_sic, y holding the 12 nsym REs of one
    PRB in RE order (symbol-major). priors [n, sum Qm] are natural-unit LLRs
    in the order of the LLR stream. Per layer vbar is the mean of v over the
    sample REs, clamped to [v_min, 1], and loads the diagonal with
    sigma2 / vbar. The REs form groups of group slots, the last one
    possibly short, and D is clamped below at d_floor.

    Returns the dict of pic_filter with g, z, xbar, v [n, L] and vbar [L].
    """
    assert y.shape[0] % SUBCARRIERS == 0
    xbar, v = layer_moments(priors, qam, v_max)
    vbar = prb_variance(v, v_min)
    g = h.conj().T @ h
    z = y @ h.conj()
    out = pic_filter(g, z, sigma2, sigma2 / vbar, xbar, v, vbar, qam, group, d_floor)
    out.update({"G": g, "z": z, "xbar": xbar, "v": v, "vbar": vbar})
    return out


def matched_filter_bound(h, y, sigma2, qam, bits):
    """Each layer alone: every other layer removed exactly from y with the
    transmitted bits [n, sum Qm], then the filter h_k^H.

    Returns est [n, L] on the grid, sinr [L] = |h_k|^2 / sigma2 and llr
    [n, sum Qm], max-log in natural units.
    """
    layers = h.shape[1]
    offsets = np.cumsum([0] + [TABLES[code].qm for code in qam])
    x = np.stack([TABLES[code].modulate(bits[:, offsets[l]:offsets[l + 1]])
                  for l, code in enumerate(qam)], 1)
    energy = np.sum(np.abs(h) ** 2, axis=0)
    live = energy > 0.0
    residual = y - x @ h.T
    est = np.zeros((y.shape[0], layers), dtype=complex)
    est[:, live] = (residual @ h.conj()[:, live]) / energy[live] + x[:, live]
    est *= np.sqrt([TABLES[code].norm for code in qam])[None, :]
    sinr = energy / sigma2
    llr = np.concatenate([_max_log(est[:, l], sinr[l], qam[l]) for l in range(layers)], axis=1)
    return {"est": est, "sinr": sinr, "llr": llr}
