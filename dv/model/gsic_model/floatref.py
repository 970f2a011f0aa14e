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


def mmse_sic(h, y, sigma2, op, qam, order=None, decisions=None):
    """Ordered MMSE-SIC in double precision.

    h: complex [ant, layers], y: complex [n_re, ant], sigma2: noise variance
    in the same units. op 'SIC' or 'MMSE'. order forces the detection order
    (a list of layers by stage), and decisions (complex [n_re, layers] by
    stage, on the grid) forces the values cancelled, so that stage values
    can be compared with another model that took those choices.

    Returns a dict: G, z, P (inverse), stages (per stage: layer, P_before,
    p_kk, mu, sinr, lsinr, filter (sqrt(N)/mu times row k of P, layer
    order), gcol (G column of the layer over sqrt(N)), P_after), order,
    est [n, L] and dec [n, L] in layer order on the grid, lsinr [L] by
    layer, llr [n, sum Qm] in natural units.
    """
    layers = h.shape[1]
    sic = op == "SIC"
    g = h.conj().T @ h
    z = y @ h.conj()
    p = np.linalg.inv(g + sigma2 * np.eye(layers))
    out = {"G": g, "z": z, "P": p.copy()}
    remaining = list(range(layers))
    cap = np.full(layers, np.inf)
    zc = z.copy()
    est = np.zeros((y.shape[0], layers), dtype=complex)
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
