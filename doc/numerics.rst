Grenaa-SIC numerics
===================

The detector computes in integers from the samples to the LLR bytes. Each
PRB gets a block exponent so that its Gram matrix, matched filters and noise
variance fill their stored words, the inverse engine builds
P = (G + sigma2 I)\ :sup:`-1` with one exponent per layer, and the stages
then work on the odd-integer grid of each layer's constellation. This
document gives every word length, rounding and clamp, so that the RTL and
the Python model (``dv/model/gsic_model/numerics.py``) produce the same
bits. Where the two disagree, this document decides.

Formats between units
---------------------

We size every word as in the reference document, *Implementation of Wavelet
Transforms in Hardware* (diploma thesis, National Technical University of
Athens, 2007, in Greek), chapter 3, sections *Non-integer numbers: scaling
and word length* and *Scaling and word length in multipliers*. The largest
magnitude a value can reach sets the weight of its top bit, and the
fraction bits it keeps set the rest of the word. Where the range of a value
depends on the channel, an exponent per PRB (G' and z'), per column (L),
per row (W) or per layer (P) takes the place of a fixed scaling. Each stage
is then checked against a floating-point model by mean absolute error, as
in the reference's section *Simulation and extraction of results*, and
section Measured accuracy below gives the figures.

The table is the contract between units. The names are the localparams of
``rtl/gsic_defs.vh``. A format (n, p) has n bits of which p are fraction
bits, so a code c stands for the value c / 2\ :sup:`p`. Note that the
reference writes (n, p) with p as the weight of the top bit instead.
Complex words keep the real part in the low half.

.. list-table::
   :header-rows: 1
   :widths: 26 22 12 40

   * - Quantity
     - Width (localparam)
     - Format
     - Notes
   * - Raw G and z (array accumulator)
     - ACC_W = 40, signed
     - (40, 30)
     - Exact sums of Q1.15 products.
   * - Block exponent k
     - EXP_W = 6, signed
     - integer
     - -15 to 22.
   * - Stored Gram G' (Gram store)
     - GRAM_W = 18, signed
     - (18, 16)
     - Upper triangle with diagonal.
   * - Shifted sigma2' (gram_sigma2)
     - GRAM_W, unsigned value
     - (18, 16)
     - 1 to 65536.
   * - Matched filter z' (z staging)
     - Z_W = 18, signed
     - (18, 14)
     - Normalized like G'.
   * - Trailing matrix A, pivots d
     - COEF_W = 18, signed
     - (18, 16)
     - Inside gsic_ldl.
   * - L (strict lower triangle)
     - COEF_W, signed
     - mantissa x 2\ :sup:`-xl`
     - One exponent xl per column.
   * - W = L\ :sup:`-1`
     - COEF_W, signed
     - (18, 15) x 2\ :sup:`ew`
     - W_FRAC = 15, one exponent ew >= 0 per row (WEXP_W = 4).
   * - Scaled rows V of W D\ :sup:`-1`
     - COEF_W, signed
     - (18, 14) x 2\ :sup:`ew+2-n`
     - V_FRAC = 14, exponents of the row and of the pivot's reciprocal.
   * - Working inverse Q (P working matrix)
     - COEF_W, signed
     - (18, 16) x 2\ :sup:`sa+sb`
     - P_FRAC = 16, one exponent s per layer (PEXP_W = 5, signed).
   * - Reciprocal mantissa
     - 17 bits unsigned
     - (17, 16)
     - 2\ :sup:`16` to 2\ :sup:`17` - 1, with exponent n (1 to 24).
   * - E and mu
     - MU_W = 18, unsigned
     - (18, 17)
     - 0 to 2\ :sup:`17`.
   * - Filter row mantissas F (S upper triangle)
     - COEF_W, signed
     - per-stage shift
     - est_shift, EST_SHIFT_W = 6 bits, 0 to 63.
   * - Gram columns GC (S strict lower triangle, SIC)
     - COEF_W, signed
     - (18, 17)
     - GCOL_FRAC = 17.
   * - Estimate on the odd-integer grid
     - EST_W = 12, signed
     - (12, 5)
     - EST_FRAC = 5, range +-63.97.
   * - LLR SINR (stage scalar, est_sinr)
     - SINR_W = 16, unsigned
     - (16, 5)
     - SINR_FRAC = 5, 0 to 2047.97.
   * - LLR scale c
     - LLR_SCALE_W = 18, unsigned
     - (18, 8)
     - Inside gsic_llr.
   * - LLR byte
     - LLR_W = 8, signed
     - (8, 2)
     - Saturated to +-127, one LSB is 0.25 (natural log units).

Conventions
-----------

Every quantity is an integer. Three operations are used everywhere:

* ``rnd(x, s)`` rounds half up. For s > 0 it is
  floor((x + 2\ :sup:`s-1`) / 2\ :sup:`s`), which in hardware is an add of
  2\ :sup:`s-1` followed by an arithmetic shift right by s. For s = 0 it is
  x, and for s < 0 it is the exact product x * 2\ :sup:`-s`.
* ``sat(x, n)`` clamps symmetrically to
  [-(2\ :sup:`n-1` - 1), 2\ :sup:`n-1` - 1], and ``satu(x, lo, hi)``
  clamps to [lo, hi].
* ``bitlen(x)`` is the number of bits of a nonnegative x (bitlen(0) = 0,
  bitlen(1) = 1, bitlen(255) = 8).

On complex values, rnd and sat act on the real and imaginary parts
separately, and a product of two complex codes is the exact integer
product (a + jb)(c + jd) = (ac - bd) + j(ad + bc), however the multipliers
form it. Sums are exact. A value is rounded and saturated only where it is
stored or handed to the next step, as written below. Wherever a real
diagonal entry is stored, its imaginary part is zero. The complex
conjugate of a code is written conj().

Inputs
------

Samples y and channel entries h are Q1.15 complex codes (-32768 to 32767
in each part). The descriptor's sigma2 is a 32-bit unsigned code with an LSB
of 2\ :sup:`-30`, the squared units of a Q1.15 sample and the units of the
raw Gram. Layer l of a PRB uses the modulation code qam[l] (0 QPSK,
1 16-QAM, 2 64-QAM, 3 256-QAM). N is the constellation's normalization and
sqrt(M) the number of levels per axis.

.. list-table::
   :header-rows: 1

   * - Code
     - Modulation
     - Qm
     - N
     - Levels per axis
   * - 0
     - QPSK
     - 2
     - 2
     - +-1
   * - 1
     - 16-QAM
     - 4
     - 10
     - +-1, +-3
   * - 2
     - 64-QAM
     - 6
     - 42
     - +-1 to +-7
   * - 3
     - 256-QAM
     - 8
     - 170
     - +-1 to +-15

Array and block exponent
------------------------

The array forms the raw Gram matrix and matched filters exactly::

    G[i][j] = sum over a of conj(h[a][i]) * h[a][j]     i <= j
    z[j]    = sum over a of conj(h[a][j]) * y[a]

Each sum fits 40 bits (at most 64 * 2 * 2^30 = 2^37 in magnitude), and the
Gauss three-multiplier form gives the same integers. Antennas beyond ant
contribute zero.

The block exponent of a PRB comes from its diagonal and sigma2, never from
G alone (design review DR-8)::

    m  = max over i of G[i][i] + sigma2        (m >= 1 because sigma2 > 0)
    k  = bitlen(m) - 16                         (-15 <= k <= 22)

The array can compute k as soon as the diagonal has left the adder tree.
Then rnd(m, k) lies in [2^15, 2^16], so the largest diagonal of
G + sigma2 I lands between 0.5 and 1.0. The stored values are::

    G'[i][j] = sat(rnd(G[i][j], k), 18)          Gram store, i <= j
    sigma2'  = max(1, rnd(sigma2, k))             gram_sigma2
    z'[j]    = sat(rnd(z[j], k + 2), 18)          z staging, 14 fraction bits

The entry G'[i][j] with i > j, where needed, is conj(G'[j][i]). The
shifted sigma2' is at least one LSB, so the matrix the engine inverts is
always positive definite in exact arithmetic.

Example: 64 antennas, every entry 8192 + 0j (0.25) and sigma2 = 2^26
(0.0625). Then G[i][i] = 64 * 2^26 = 2^32, m = 2^32 + 2^26, bitlen(m) = 33,
k = 17, G'[i][i] = 32768 (0.5), sigma2' = 512 and a sample y = 8192 on
every antenna gives z' = rnd(2^32, 19) = 8192 (0.5 in (18, 14)).

Reciprocal (gsic_recip)
-----------------------

gsic_recip takes an unsigned code x and returns a mantissa R and an exponent
n such that 1/x is R / 2\ :sup:`16+n`. It normalizes x to an 18-bit
mantissa M in [2\ :sup:`17`, 2\ :sup:`18`), which stands for m = M / 2\
:sup:`18` in [0.5, 1), seeds 1/m from a table of 32 entries indexed by the
five bits below the leading one, and runs two Newton-Raphson iterations
y <- y (2 - m y)::

    sat_flag = (x == 0);  if x == 0 then x = 1
    n  = bitlen(x)
    M  = x << (18 - n)            if n <= 18
       = x >> (n - 18)            if n > 18   (truncation)
    i  = (M >> 12) & 31
    Y0 = SEED[i]                              (10 bits, 9 fraction bits)
    T1 = rnd(2^28 - M * Y0, 11)               (17 bits, 16 fraction bits)
    Y1 = rnd(Y0 * T1, 8)                      (18 bits, 17 fraction bits)
    T2 = rnd(2^36 - M * Y1, 18)               (18 bits, 17 fraction bits)
    Y2 = rnd(Y1 * T2, 18)                     (16 fraction bits)
    R  = satu(Y2, 2^16, 2^17 - 1)

    SEED[i] = floor(65536 / (65 + 2 i) + 1/2), i = 0 .. 31:
      1008  978  950  923  898  874  851  830
       809  790  771  753  736  720  705  690
       676  662  649  636  624  612  601  590
       580  570  560  551  542  533  524  516

The seed is 2 / (m_lo + m_hi) for its interval, so its relative error is at
most 1/65. The four products are the four multipliers of the unit
(18 x 10, 10 x 17, 18 x 18 and 18 x 18, all unsigned). Over every 18-bit
input R is within 1.0 LSB of 2\ :sup:`34` / M. A zero input returns the
result for x = 1 (the largest value any input produces) and asserts the
saturation flag. Every input in this chapter has at most 18 bits, so the
truncating branch is never taken. The consumers turn R and n into their own
formats and decide what a saturation means, as written at each use.

Inverse engine (gsic_ldl)
-------------------------

The engine factors A = G' + sigma2' I (18, 16) as L D L\ :sup:`H`, inverts
L by forward substitution and accumulates P = W\ :sup:`H` D\ :sup:`-1` W
with W = L\ :sup:`-1`. All of it happens on the upper triangle of A and on
whole rows, so every row operation is one scalar times one row of at most
16 entries. L is the number of layers.

Factorization, for j = 0 .. L-1, right-looking::

    A[i][c] = G'[i][c] for i < c,   A[i][i] = G'[i][i] + sigma2'
    d[j]     = max(Re A[j][j], sigma2')                       (pivot clamp)
    (RD[j], nD[j]) = recip(d[j])
    X[i]     = conj(A[j][i]) * RD[j]                          i > j, exact
    sl[j]    = max(0, bitlen(max over i of max(|Re X[i]|, |Im X[i]|)) - 17)
    Lm[i][j] = sat(rnd(X[i], sl[j]), 18)
    xl[j]    = 16 + nD[j] - sl[j]
    A[i][c]  = sat(A[i][c] - rnd(Lm[i][j] * A[j][c], xl[j]), 18)
                                                   j < i <= c <= L-1

Column j of L is Lm[i][j] * 2\ :sup:`-xl[j]`, a block of mantissas
normalized to the column's largest entry. The update of A[i][i] keeps the
real part only. The pivot is clamped to at least sigma2'. In exact
arithmetic every pivot is at least sigma2', so the clamp only acts on
rounding, or on identical channels, where the exact pivot is only about
2 sigma2'.

The entries of L and of its inverse grow as 1/eps for two channels that
differ by eps times a third one, up to sqrt(1/sigma2') = 2\ :sup:`8` in
value. Two users whose channels are 99.5 % correlated already give entries
near 10, and a fixed format that keeps Rayleigh channels precise would
saturate there. L therefore carries a column exponent and W a row exponent.

Inversion, row by row. The terms of row i are rounded onto a grid of
2\ :sup:`-19`, summed exactly, and the row is then normalized to its
largest entry with the exponent ew[i] (never below zero)::

    acc[c] = sum over m = c .. i-1 of rnd(Lm[i][m] * Wm[m][c], xl[m] - ew[m] - 4)
                                                            c < i
    acc[i] = -2^19
    top    = max over c <= i of max(|Re acc[c]|, |Im acc[c]|)
    ew[i]  = max(0, bitlen(top) - 21)
    Wm[i][c] = sat(rnd(-acc[c], 4 + ew[i]), 18)             c <= i

Row i of W = L\ :sup:`-1` is Wm[i][c] * 2\ :sup:`ew[i] - 15`, so a row
with ew[i] = 0 has the plain (18, 15) format and the unit diagonal
2\ :sup:`15`. The scaled rows carry 1/d[k] with the exponent of its
reciprocal::

    V[k][b] = sat(rnd(Wm[k][b] * RD[k], 17), 18)     b <= k
    (the value of W[k][b] / d[k] is V[k][b] * 2^(ew[k] + 2 - nD[k]))

P can span sixteen binary orders between layers (a zero channel next to a
strong one gives P[0][0] near 1/sigma2' and P[1][1] near 1), so the working
inverse Q keeps one exponent s[a] per layer and stores
P[a][b] = Q[a][b] * 2\ :sup:`s[a] + s[b] - 16`. Because P is positive
definite, ``abs(P[a][b]) <= sqrt(P[a][a] P[b][b])``, so every entry of Q
is at most one in magnitude once the diagonals are normalized. The
exponents come from a diagonal pass. Then each entry of the upper triangle
is accumulated with four guard bits and rounded once, and the lower
triangle is its mirror::

    T[a] = sum over k = a .. L-1 of
               rnd(Re(conj(Wm[k][a]) * V[k][a]), nD[k] - 2 ew[k])
    s[a] = floor((bitlen(T[a]) - 12) / 2)               (-1 <= s[a] <= 9)

    sh[k][a][b] = nD[k] - 2 ew[k] + s[a] + s[b] - 3
    Q[a][b] = sat(rnd(sum over k = b .. L-1 of
                      rnd(conj(Wm[k][a]) * V[k][b], sh[k][a][b] - 4), 4), 18)
                                                            a <= b
    Q[b][a] = conj(Q[a][b])

T[a] approximates P[a][a] in units of 2\ :sup:`-13`, and the exponent puts
Q[a][a] in [0.25, 1.0). The diagonal Q[a][a] keeps its real part. Row a of
the accumulation takes one row operation per k, with scalar conj(Wm[k][a]),
row V[k] and a shift per lane. The inner rounding makes the sum independent
of the order of k. By the bound above its partial sums stay near
2\ :sup:`21`. They never exceeded 21 bits (signed) in the accuracy,
corner-case and correlated-channel runs, and the W accumulation needed at
most 26 bits there. No make target reports these two widths, which the
model's trace holds as ``P_acc_peak_bits`` and ``W_acc_peak_bits``, except
that ``make unit-engine`` prints the widest P accumulation of its own
cases (21 bits). Lane accumulators of 24 and 28 bits leave margin. Every
product in the engine is at most 18 x 18 bits.

The upper triangle of A and the strict lower triangle of L share one 16 x 16
working matrix, and so do the upper triangle of Q and W. Once the last row
of Q is written, W is no longer needed and the mirror pass fills the lower
triangle, so the downdates can read whole rows.

Ordering and stages (gsic_order)
--------------------------------

The stages run t = 0 .. L-1 on the remaining set, which starts with every
layer, and the caps cap[a] all start at 2\ :sup:`16` - 1. In MMSE mode the
order is the identity (pi(t) = t) and nothing is downdated, so every layer
remains at every stage, no cap changes and every filter row covers all L
layers.

**Selection.** In SIC mode stage t detects the remaining layer k with the
smallest diagonal of P, compared exactly as the integer
max(Q[a][a], 0) * 2\ :sup:`2 s[a] + 2` (a 37-bit compare). On a tie the
lowest layer index wins. pi(t) = k.

**Stage scalars.** With Qc = max(Q[k][k], 0)::

    E      = satu(rnd(sigma2' * Qc, 15 - 2 s[k]), 0, 2^17)   (18, 17)
    mu     = 2^17 - E                                          (18, 17)
    (RE, nE) = recip(E)
    SINR   = satu(rnd(RE, nE - 6) - 32, 0, 2^16 - 1)          (16, 5)

E is sigma2' p_kk (with p_kk = Qc * 2\ :sup:`2 s[k] - 16`), mu = 1 - E is
the bias and SINR = 1/E - 1 is the post-detection SINR. When E is zero the
reciprocal saturates and the SINR code is simply the largest one. That is
not a failure and it does not set the zero flag.

**Filter row.** The row of stage t is sqrt(N)/mu times row k of P, where N
belongs to layer k. It is formed on the remaining layers b and stored as
18-bit mantissas with one shift for the stage::

    (RM, nM) = recip(mu)
    gm       = rnd(RM * SQRT_N, 16)                  SQRT_N from the table below
    X[b]     = gm * Q[k][b]                          exact, remaining b
    e[b]     = bitlen(max(|Re X[b]|, |Im X[b]|)) + s[b]    for X[b] != 0
    Erow     = max over those b of e[b]
    F[b]     = sat(rnd(X[b], Erow - 17 - s[b]), 18)
    est_shift = 37 + nM - Erow - s[k]

The zero flag of the stage is set when mu is zero or 1/mu overflows, which
is when est_shift comes out negative (the scaled row exceeds the range of
the estimate). A flagged stage, or one whose X[b] are all zero, stores
F = 0 and est_shift = 0. Otherwise est_shift is clamped to at most 63
(every shift of 40 or more already gives a zero estimate from the 40-bit
filter sum). A stage whose reciprocal of p_kk or of E saturated keeps its
largest SINR code and is not flagged, so the strongest layers are never
erased.

**LLR SINR.** The SINR that goes to gsic_llr is::

    LSINR[t] = 0                      if the stage is flagged
             = min(SINR, cap[k])      otherwise

**Downdate (SIC only).** With (RQ, nQ) = recip(Qc), every remaining row
a != k is updated with the rank-one term, again using row k only::

    C[a]     = sat(rnd(conj(Q[k][a]) * RQ, 17), 18)
    Q[a][b]  = sat(Q[a][b] - rnd(C[a] * Q[k][b], nQ - 1), 18)
                                         remaining a, b, both != k

The diagonal keeps its real part. Layer k then leaves the remaining set.
The layer exponents s do not change, because in the scaled coordinates the
downdate has exactly the form Q - q q\ :sup:`H` / q_kk.

**SINR cap.** A downdate that cuts a remaining layer's diagonal by more
than half means that the layer's later SINR relies on cancelling layer k
nearly perfectly. Two users with the same channel are the extreme case. The
second one's SINR after the downdate is huge, although a quarter of its
bits are wrong because the first layer's decisions are poor. So after the
downdate, for every remaining a::

    if 2 * Q[a][a](after) < Q[a][a](before):  cap[a] = min(cap[a], LSINR[t])

The cap only touches the LLR scale. The order, the filter rows and the
decisions are those of plain MMSE-SIC.

**Gram columns (SIC only).** Column t of the strict lower triangle of S
holds the Gram column of stage t scaled by 1/sqrt(N) of layer pi(t)
(design review DR-4), with 17 fraction bits::

    GC[j][t] = sat(rnd(G'[pi(j)][pi(t)] * ISQRT_N, 15), 18)      j > t

**Constants.** sqrt(N) and 1/sqrt(N) (and 4/N in gsic_llr) are fixed
integers, built as CSD shift-add multipliers from the digits below, after
the reference document's chapter 3, sections *Canonical signed digit
representation (csd)* and *Fixed binary-tree multipliers*. The reference's
trees truncate to a fixed word length at every adder, which it found to
cost about two LSBs per product (section *Commentary on the errors*). Ours
keep the full width and round once where the product is stored, so the
product is exact and any adder arrangement gives the same bits.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Constant
     - Code
     - CSD digits
   * - SQRT_N_QPSK (x 2\ :sup:`-12`)
     - 5793
     - 2^13 - 2^11 - 2^9 + 2^7 + 2^5 + 2^0
   * - SQRT_N_16QAM
     - 12953
     - 2^14 - 2^12 + 2^9 + 2^7 + 2^5 - 2^3 + 2^0
   * - SQRT_N_64QAM
     - 26545
     - 2^15 - 2^13 + 2^11 - 2^6 - 2^4 + 2^0
   * - SQRT_N_256QAM
     - 53405
     - 2^16 - 2^14 + 2^12 + 2^7 + 2^5 - 2^2 + 2^0
   * - ISQRT_N_QPSK (x 2\ :sup:`-16`)
     - 46341
     - 2^16 - 2^14 - 2^12 + 2^10 + 2^8 + 2^2 + 2^0
   * - ISQRT_N_16QAM
     - 20724
     - 2^14 + 2^12 + 2^8 - 2^4 + 2^2
   * - ISQRT_N_64QAM
     - 10112
     - 2^13 + 2^11 - 2^7
   * - ISQRT_N_256QAM
     - 5026
     - 2^12 + 2^10 - 2^7 + 2^5 + 2^1
   * - LLR_K_QPSK (4/N x 2\ :sup:`16`)
     - 131072
     - 2^17
   * - LLR_K_16QAM
     - 26214
     - 2^15 - 2^13 + 2^11 - 2^9 + 2^7 - 2^5 + 2^3 - 2^1
   * - LLR_K_64QAM
     - 6242
     - 2^13 - 2^11 + 2^7 - 2^5 + 2^1
   * - LLR_K_256QAM
     - 1542
     - 2^11 - 2^9 + 2^3 - 2^1

Coefficient set layout
----------------------

gsic_order parks each stage's row in layer order and the placement pass
then writes the set in permuted coordinates (design reviews DR-2 and DR-3).
Row t of S, position j:

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Position
     - SIC
     - MMSE
   * - j >= t
     - F of stage t for layer pi(j)
     - F of stage t for layer j
   * - j < t
     - GC[t][j], the Gram column of stage j
     - F of stage t for layer j
   * - j >= L or t >= L
     - 0
     - 0

The stage scalars of row t are pi(t), qam[pi(t)], LSINR[t], the zero flag
and est_shift[t]. They travel with the set from gsic_order through gsic_buf
to gsic_sic.

Detection (gsic_sic)
--------------------

The z vector of an RE arrives permuted, Z[j] = z'[pi(j)]. Stage t filters,
slices and (in SIC) cancels::

    acc   = sum over j of S[t][j] * Z[j]        j = t .. L-1 (SIC), 0 .. L-1 (MMSE)
    X[t]  = sat(rnd(acc, est_shift[t]), 12)     estimate, (12, 5)
    D[t]  = slice(X[t], qam) per part, or 0 if the stage is flagged
    Z[j]  = sat(Z[j] - rnd(S[j][t] * D[t], 3), 18)      j > t, SIC only

    slice(x) = satu(2 * floor(x / 64) + 1, -(sqrt(M) - 1), sqrt(M) - 1)

The filter sum is exact and fits 40 bits. The slicer maps an estimate that
lies exactly on a boundary to the level above it (x = 0 gives +1). The
decision is an odd integer, so S[j][t] * D[t] needs only shifts and adds.
X[t] goes to the reorder buffer at layer pi(t).

Example: a QPSK stage with F = (65536, 0) at its own position, est_shift =
25 and Z = (16384, -8192) there gives X = (rnd(2^30, 25), rnd(-2^29, 25)) =
(32, -16), that is +1.0 and -0.5 on the grid, and the decision (+1, -1).

Demapping (gsic_llr)
--------------------

The LLR of a bit is c times a max-log metric of the estimate, with
c = 4 SINR / N. For one axis with estimate x (5 fraction bits) and bit b of
that axis, let s0 and s1 be the levels closest to x among those whose bit b
is 0 and 1. Then::

    c_code = satu(rnd(LSINR * LLR_K, 13), 0, 2^18 - 1)       (18, 8)
    metric = ((s0 - s1) / 2) * x - 32 * ((s0 - s1) / 2) * ((s0 + s1) / 2)
    LLR    = sat(rnd(c_code * metric, 11), 8)                 (8, 2)

The metric is the exact max-log difference ((x - s1)\ :sup:`2` -
(x - s0)\ :sup:`2`) / 4 in grid units and does not depend on which of two
equally close levels is taken. It is piecewise linear with small integer
slopes and integer offsets, so the unit forms c_code times each part of the
estimate with its two general multipliers and builds every bit from shifts
and adds of those two products and of c_code. A flagged stage has LSINR = 0
and gives zero LLRs. Positive LLRs mean that bit 0 is more likely.

The bits of a symbol follow 3GPP order, b0 first. The in-phase axis carries
b0, b2, b4, b6 and the quadrature axis b1, b3, b5, b7. The levels are those
of the NR modulation mapper (3GPP, NR Physical channels and modulation,
section 5.1 Modulation mapper) on the
odd-integer grid, for example 16-QAM I = (1 - 2 b0)(2 - (1 - 2 b2)), so
b0 = 0 gives a positive level and b2 = 0 an inner one.

Example: QPSK, LSINR = 32 (SINR 1.0), x = 32 (+1.0). Then c_code =
rnd(32 * 131072, 13) = 512 (2.0), metric = 32 and LLR = rnd(16384, 11) = 8,
which is 2.0 natural-log units.

Special cases
-------------

Identical channels. Two layers with the same channel leave the Gram matrix
singular, and only sigma2' keeps A invertible. The second pivot is clamped
to at least sigma2', both P diagonals are near 1/(2 sigma2'), and the first
detected layer gets an SINR near one (0 dB), as it should. The downdate
then cuts the second layer's diagonal far below half, so its LLR SINR is
capped at the first one's and both layers leave LLRs near zero (about 2
natural-log units for QPSK). This holds down to sigma2' of one LSB, where
the second pivot is two LSBs. If a stage of such a pair is ever flagged, its
LLR SINR of zero becomes the cap of the other layer, and both give zero
LLRs. The other layers of the PRB keep their own exponents and are not
affected. Note that exactly equal P diagonals in exact arithmetic need not
tie in fixed point for a singular matrix, because the factorization treats
the layers in index order.

Zero channel. A layer whose channel is all zero has G' = 0 in its row and
column, so its diagonal of A is sigma2', its P diagonal is 1/sigma2', it is
detected last and its E rounds to one. Its mu is zero or a few LSBs, its
SINR code and LLRs are zero, and its estimate is zero because z' is zero.
Its own exponent keeps it from costing the other layers any precision. At
layers = 1, and at 16 layers with every channel zero, the exponent comes
from sigma2 alone and every layer gives zero LLRs.

Ties. Equal keys pick the lowest layer index, for example every stage of an
all-zero channel, or equal-power channels on disjoint antennas.

Saturation. No stored value wraps. Every store saturates symmetrically as
written, and the clamps on sigma2', the pivots, E and the SINR keep every
shift inside its range. The only reciprocal input that can be zero is E,
when a downdated diagonal rounds to zero in its layer's exponent (two
identical layers beside a third, top-level case ident_l3_recip_sat), and
the SINR rule above covers it.

Storage
-------

The widths above set the size of the stores that scale with them. The table
is the storage budget at these widths, worked out and not measured. It
counts one bit per stored bit and every store, flops included, with the H
banks, the y landing FIFO, the LLR write buffer and the descriptors at
their fixed sizes.

.. list-table::
   :header-rows: 1
   :widths: 52 48

   * - Store
     - Bits
   * - H banks, 2 x 16 x 64 x 32
     - 65,536
   * - y landing FIFO, 24 beats
     - 24,576
   * - Coefficient sets, 2 x (256 x 36 + 16 x 27 scalar bits)
     - 19,296
   * - z staging, 2 groups x 16 REs x 16 positions x 36
     - 18,432
   * - Reorder buffer, 2 x 16 REs x 16 layers x 24
     - 12,288
   * - Gram store, 136 x 36
     - 4,896
   * - Working matrix (A and L, then Q and W), 256 x 36
     - 9,216
   * - Per-layer scalar bank, 2 x 16 x 16 (LLR SINR)
     - 512
   * - LLR write buffer and descriptors
     - 5,120
   * - Total
     - 159,872

The stage scalars count 4 bits of layer, 16 of LLR SINR, 1 zero flag and 6
of est_shift. The modulation of each stage follows from the layer and the
job's configuration. The RAM target counts only the arrays behind RAM
wrappers, and the implementation document, section Synthesis, gives what
Yosys counts in the RTL.

Reference model
---------------

``dv/model/gsic_model/numerics.py`` implements this chapter with exact
integers. Its entry point ``detect_prb(h, y, sigma2_code, op, qam, trace)``
takes the Q1.15 channel matrix and samples of one PRB and returns the LLR
bytes in memory order, and with ``trace`` set every intermediate value
named here (raw and stored G and z, k, sigma2', A, d, L, W, V, T, s, Q,
every stage's scalars, filter row, downdate and cap, the coefficient set as
stored, every estimate and decision). Its docstring lists the fields.
``floatref.py`` is the separate double-precision MMSE-SIC with the same
ordering, cap and flag rules, used only for the error bounds.
``test_numerics.py`` checks the model against numpy.linalg, against
scalar re-implementations of the detection loop and the demapper, and on
the corner cases.

Measured accuracy
-----------------

``make accuracy`` runs ``dv/model/accuracy.py`` on fixed seeds and fails
when a target is missed or a figure cannot be formed. Each PRB has its own
i.i.d. Rayleigh channel with entries CN(0, g\ :sup:`2` / ant), where
g = 0.125 sqrt(ant / L) puts the receive amplitude at 0.125 of full scale
(18 dB of headroom), and 144 REs (12 subcarriers by 12 data symbols) of
random bits mapped by the py3gpp modulator. The SNR is the per-antenna
receive SNR of one layer. H and y are quantized to Q1.15 with saturation
for the bit-accurate model, while the double-precision MMSE-SIC sees the
unquantized values, so the gap includes the input quantization. Hard
decisions are the signs of the LLRs. The SNR at BER 10\ :sup:`-2` is
interpolated linearly in log BER between the sweep points (1 dB apart,
442,368 bits per point and model), and the agreement is measured at the SNR
where the double-precision model reaches 10\ :sup:`-3`. The run takes about
1.5 minutes on one core.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - 64x16 16-QAM SIC
     - 64x8 64-QAM SIC
     - Target
   * - SNR at BER 10\ :sup:`-2`, bit-accurate
     - -3.362 dB
     - 2.118 dB
     -
   * - SNR at BER 10\ :sup:`-2`, double precision
     - -3.370 dB
     - 2.119 dB
     -
   * - Gap
     - +0.008 dB
     - -0.001 dB
     - at most 0.3 dB
   * - SNR of double-precision BER 10\ :sup:`-3`
     - -0.823 dB
     - 4.882 dB
     -
   * - Hard-decision agreement there
     - 99.984 % of 1,179,648 bits
     - 99.985 % of 884,736 bits
     - at least 99.5 %

The same run measures the stage errors at the agreement SNR over 8 PRBs
per case. The double-precision values start from the same quantized inputs
and follow the bit-accurate model's order and decisions, so the table shows
word-length error and no decision flips. Errors are mean absolute values in
units of each value's own LSB, and the relative figure is the summed error
over the summed magnitude of the double-precision values.

.. list-table::
   :header-rows: 1
   :widths: 20 24 14 14 14 14

   * - Value
     - LSB
     - 64x16 MAE
     - relative
     - 64x8 MAE
     - relative
   * - G'
     - 2\ :sup:`-16`
     - 0.240
     - 5.9e-5
     - 0.218
     - 4.0e-5
   * - z'
     - 2\ :sup:`-14`
     - 0.249
     - 4.5e-5
     - 0.252
     - 4.9e-5
   * - sigma2'
     - 2\ :sup:`-16`
     - 0.228
     - 3.7e-4
     - 0.359
     - 2.2e-3
   * - L
     - 2\ :sup:`-xl[j]`
     - 10.267
     - 2.6e-4
     - 9.201
     - 2.1e-4
   * - W
     - 2\ :sup:`ew[i]-15`
     - 0.771
     - 3.1e-4
     - 0.514
     - 2.3e-4
   * - D
     - 2\ :sup:`-16`
     - 0.765
     - 2.6e-5
     - 0.615
     - 1.9e-5
   * - Reciprocal of d
     - mantissa LSB
     - 0.323
     - 3.6e-6
     - 0.322
     - 3.6e-6
   * - P (as Q)
     - 2\ :sup:`s[a]+s[b]-16`
     - 1.960
     - 2.6e-4
     - 1.032
     - 1.3e-4
   * - P after stages 0-3
     - same
     - 1.952
     - 2.5e-4
     - 1.143
     - 1.1e-4
   * - P after stages 4-7
     - same
     - 1.976
     - 2.2e-4
     - 1.475 (4-6)
     - 7.8e-5
   * - P after stages 8-11
     - same
     - 1.919
     - 1.7e-4
     -
     -
   * - P after stages 12-14
     - same
     - 1.923
     - 9.5e-5
     -
     -
   * - Filter row
     - 2\ :sup:`9-est_shift`
     - 5.757
     - 2.1e-4
     - 3.472
     - 1.0e-4
   * - Gram column
     - 2\ :sup:`-17`
     - 0.447
     - 1.9e-4
     - 0.395
     - 3.7e-4
   * - Estimate
     - 2\ :sup:`-5`
     - 0.249
     - 3.9e-3
     - 0.253
     - 2.0e-3
   * - SINR
     - 2\ :sup:`-5`
     - 0.599
     - 4.0e-4
     - 12.999
     - 2.2e-3
   * - LLR
     - 1 code (0.25)
     - 0.454
     - 5.2e-3
     - 0.356
     - 3.8e-3

L shows about ten LSBs because its column mantissa is finer than the
trailing matrix it is computed from, whose own LSB is 2\ :sup:`-16`.

The SINR error at 64x8 follows the rounding of sigma2', which is only
about 166 LSBs there, so both carry the same relative error of 2.2e-3. It
moves the LLR scale by about 0.2 % and leaves the decisions alone.

V, E and mu, and the LLR scale c have no row of their own. Their errors
show in P, in the filter row and SINR, and in the LLR. Note that
``make accuracy`` prints the stage errors but fails on none of them. It
fails only on the BER gap, the agreement and the corner cases below, so a
word-length change that raises a stage error while keeping those figures
would pass.

The same run checks the corner cases on fixed seeds. An affected layer must
average at most 16 LSBs (4 natural-log units) of LLR magnitude, every other
layer must agree with the double-precision decisions on at least 99.5 % of
its bits, and no estimate may sit at full scale.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Case
     - Affected mean abs LLR
     - Others agree
     - Result
   * - Identical QPSK pair, sigma2 0.01 of the per-antenna channel power
     - 9.00
     - (none)
     - pass
   * - Identical QPSK pair, sigma2 1e-5
     - 11.89
     - (none)
     - pass
   * - Identical QPSK pair among 8 Rayleigh layers
     - 9.99
     - 100 %
     - pass
   * - Identical 16-QAM pair, sigma2 1e-3
     - 3.61
     - (none)
     - pass
   * - One zero layer beside three good ones, sigma2 0.001
     - 0.00
     - 100 %
     - pass
   * - One zero layer among 16, sigma2 0.01
     - 0.00
     - 100 %
     - pass
   * - All-zero channel, layers = 1
     - 0.00
     - (none)
     - pass
   * - All-zero channel, layers = 16
     - 0.00
     - (none)
     - pass

The good layers beside a zero layer keep the largest SINR code, and their
LLRs leave at +-127 with the right signs.
