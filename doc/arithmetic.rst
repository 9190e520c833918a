Keatite-MUD arithmetic
======================

This note gives every number format and every rounding step of the datapath, exactly enough for a bit-true model to reproduce each output byte. The algorithm is MMSE detection as in "Implicit vs. Explicit Approximate Matrix Inversion for Wideband Massive MU-MIMO Data Detection" (the FADE paper), sec. 2.3 and 3.1, with the max-log LLR of its eq. (2).

Notation
--------

All quantities are integers unless a value is named. For an integer x and a shift s:

- ``rnd(x, s)`` is ``floor((x + 2^(s-1)) / 2^s)`` for s > 0 (round half up, also for negative x) and ``x * 2^(-s)`` for s <= 0.
- ``sat(x, n)`` clamps x to ``[-(2^(n-1) - 1), 2^(n-1) - 1]``. Note the symmetric range.
- ``usat(x, n)`` clamps x to ``[0, 2^n - 1]``.
- ``fold(x)`` is x for x >= 0 and ``-x - 1`` for x < 0.
- ``nbits(x)`` for x >= 0 is the number of bits of x (``floor(log2 x) + 1``, and 0 for x = 0).
- A complex operation applies to I and Q separately unless it is a product. A complex product is exact: ``(a + jb)(c + jd) = (ac - bd) + j(ad + bc)``, and ``conj`` negates Q.

Ingress
-------

For each subcarrier the ingress computes two block-floating-point exponents, one over every H value of the subcarrier (all U layers, all B antennas, I and Q) and one over every sample (12 symbols, B antennas, I and Q):

``m = OR of fold(v) over the set``, ``e = 0 if m = 0, else 15 - nbits(m)``

so e is 0 to 14, and ``H' = H 2^eH`` and ``y' = y 2^ey`` stay within 16 bits.

At the same time the ingress flags:

- ``clip_channel`` when any H value of the subcarrier (layers 0 to U-1) is -32768 or +32767,
- ``clip_sample[t]`` when any sample of symbol t is -32768 or +32767,
- ``zero_column[l]`` when every H value of layer l (I and Q, all antennas) is zero.

Gram array
----------

The array forms, exactly in 40-bit signed accumulators, for i <= j < U and t < 12:

``G_ij = sum over b of conj(H'_bi) H'_bj``, ``M_it = sum over b of conj(H'_bi) y'_bt``

The noise term aligned to the subcarrier is ``nq = usat(rnd(n0m, -(n0e + 2 eH)), 38)`` with n0m and n0e the mantissa and exponent of ``NOISE``. Then ``A_ii = G_ii + nq`` and ``A_ij = G_ij`` for i < j. Note that nq is 0 when the noise is below half an LSB^2 after alignment.

Layer scaling
~~~~~~~~~~~~~

Each layer i that is not a zero column gets ``p_i = nbits(A_ii) - 1`` and ``e_i = floor(p_i / 2) + 1``, so that ``A_ii 2^(-2 e_i)`` lies in [1/4, 1). A'_ij is an 18-bit complex value in Q1.17:

``A'_ij = sat(rnd(A_ij, e_i + e_j - 17), 18)`` for i <= j

The noise term of each layer in A' units keeps its own exponent, because at high SNR it is far below the LSB of A'. With ``s = nbits(nq) - 17``:

``n'_i = min(rnd(nq, s), 2^17 - 1)`` and ``ne_i = s - 2 e_i``, so that its value is ``n'_i 2^(ne_i)``

When nq = 0, ``n'_i = 0`` and ``ne_i = 0``.

A zero-column layer l gets ``e_l = 0``, ``A'_ll = 2^16``, ``A'_lj = A'_jl = 0`` for every j other than l, ``n'_l = 2^16``, ``ne_l = -17`` and ``M_lt = 0``. The value of A' is E A E with ``E = diag(2^(-e_i))``.

Matched filter scaling
~~~~~~~~~~~~~~~~~~~~~~

The 12 U matched-filter values share one exponent F per subcarrier:

``L = max over i, t and I/Q of (nbits(fold(M_it)) - e_i)``, over the layers that are not zero columns and the components that are not zero, and ``F = L - 16``. When every such component is zero, F = 0.

``Y_it = sat(rnd(M_it, e_i + F), 18)`` (zero for a zero-column layer)

so that ``(E M)_it = Y_it 2^F``.

Cholesky inversion
------------------

The engine factors A' = L L^H, inverts L and forms X = L^-H L^-1 = A'^-1. Values of A', L and the pivots are in Q.17 and every sum is exact.

Factorization, for j = 0 to U-1:

1. ``d = rnd(A'_jj 2^17 + D 2^17 - sum over k < j of |L_jk|^2, 17)`` with D the loading (0 on the first attempt). The attempt fails when ``d < 32`` (a pivot below 2^-12). Otherwise d is clamped to at most ``2^17 - 1``, which matters only for a loaded diagonal near 1.
2. Normalize for the reciprocal square root: k is the smallest integer >= 0 with ``x = d 2^(1 + 2k) >= 2^16``, and ``r = rsqrt(x)`` (the table-and-Newton function below). The value ``1/sqrt(d / 2^17)`` is then ``r 2^(k - 17)``.
3. For i > j: ``c = rnd(A'_ji* 2^17 - sum over k < j of L_ik conj(L_jk), 17)`` where ``A'_ji*`` is ``conj(A'_ji)`` read from the upper triangle, and ``L_ij = sat(rnd(c r, 17 - k), 18)``.

The diagonal of L is never stored. The inverse diagonal is kept as ``Minv_j = r 2^k`` (Q.17).

Inversion of L, with M = L^-1 lower triangular in Q9.17 (26-bit signed):

- ``M_jj = r_j 2^(k_j)``.
- For i > j, in increasing i: ``s = rnd(sum over k = j to i-1 of L_ik M_kj, 17)`` and ``M_ij = -rnd(s r_i, 17 - k_i)``. The attempt fails when I or Q of any M_ij is outside ``[-(2^25 - 1), 2^25 - 1]``.

Explicit inverse, for i <= j: ``P_ij = sum over k >= j of conj(M_ki) M_kj`` exactly (Q.34). Then

``Lx = max over i <= j and I/Q of nbits(fold(P_ij))``, ``sx = Lx - 17``, ``X_ij = sat(rnd(P_ij, sx), 18)``, ``xe = sx - 34``

so that the value of A'^-1 is ``X 2^xe``. X is Hermitian and the lower triangle is the conjugate of the upper.

Loading and failure
~~~~~~~~~~~~~~~~~~~

When the first attempt fails, the engine repeats the whole factorization with ``D = 2^9`` (2^-8 in Q.17) added to every diagonal entry and flags the subcarrier ``LOADED``. When the loaded attempt fails as well, X = 0, xe = 0, D = 0, and the subcarrier is flagged ``FAILED``.

Equalization
------------

For every subcarrier, symbol t and layer i:

``S_it = sum over j of X_ij Y_jt`` (exact complex, X_ij for i > j taken as ``conj(X_ji)``)

``x_it = sat(rnd(S_it, e_i + ey - eH - xe - F - 12), 16)``

x is the equalized symbol in the fixed symbol scale, unit constellation energy at 2^12 (the value is ``x / 2^12``).

Gain and SINR
-------------

The noise fraction of layer i is ``nu_i = 1 - mu_i = (N0/Es + loading) (A^-1)_ii``, which is formed directly:

``p_i = t_i X_ii`` (unsigned, X_ii is real, and a negative X_ii counts as zero)

with ``t_i = n'_i`` and ``te_i = ne_i`` on the first attempt, and for a ``LOADED`` subcarrier ``t_i = rnd(n'_i, -(ne_i + 17)) + D`` and ``te_i = -17`` (the noise in Q.17 plus the loading). The value of nu_i is ``p_i 2^(te_i + xe)``.

When the inverse comes from a passing step, the error term of the step counts as noise and is added to the product. With ``f = te_i + xe`` and ``fh = max(f, -50)``:

``p_i <- rnd(p_i, fh - f) + rnd(b2, fh + 32)`` and then ``te_i + xe`` is read as fh below

so that the value of nu_i becomes ``(N0/Es) (A^-1)_ii + b^2``, and p_i has at most 51 bits. With b2 = 0 (every Cholesky inverse) p_i and its exponent are unchanged.

- ``nu16_i = min(rnd(p_i, -(te_i + xe + 16)), 2^16)`` and ``mu16_i = 2^16 - nu16_i``, the gain in Q0.16.
- For the reciprocal, ``q = nbits(p_i)`` and ``pn = floor(p_i / 2^(q - 18))`` for q >= 18 or ``p_i 2^(18 - q)`` for q < 18, so pn has its top bit at position 17, and ``g = recip(pn)``. The value of ``1/nu_i`` is ``g 2^ge`` with ``ge = -17 - q - te_i - xe``.
- When p_i = 0 on a ``FAILED`` subcarrier, g = 0, ge = 0 and mu16 = 0. When p_i = 0 otherwise (no noise left after alignment), g = 2^17, ge = 32 and mu16 = 2^16, which saturates every LLR that is not on a decision boundary.
- The SINR in unsigned Q16.4 is ``rho_i = usat(rnd(g, -ge - 4) - 16, 20)``, which is ``16 (1/nu - 1)``, the value mu/(1 - mu) of the FADE paper's sec. 2.3 for unit Es.

LLR demapper
------------

Constellation
~~~~~~~~~~~~~

A layer with Qm = 2m bits (m = 1 to 4) is two Gray-coded PAM constellations with levels a at the odd integers ``-(2^m - 1)`` to ``2^m - 1``, scaled by 1/K with K^2 = 2, 10, 42 and 170. Bits 0, 2, 4, 6 of a symbol select the I level and bits 1, 3, 5, 7 the Q level as in 3GPP TS 38.211 sec. 5.1. For the I dimension with bits c0 = b0, c1 = b2, c2 = b4, c3 = b6 the level is

- m = 1: ``a = 1 - 2 c0``
- m = 2: ``a = (1 - 2 c0) (2 - (1 - 2 c1))``
- m = 3: ``a = (1 - 2 c0) (4 - (1 - 2 c1) (2 - (1 - 2 c2)))``
- m = 4: ``a = (1 - 2 c0) (8 - (1 - 2 c1) (4 - (1 - 2 c2) (2 - (1 - 2 c3))))``

and likewise for Q with bits b1, b3, b5, b7.

Per-layer scale
~~~~~~~~~~~~~~~

For each layer and subcarrier:

``C = g W_m s`` with s the ``LLR_SCALE`` field and ``W_m = round(2^18 / K^2)`` = 131072, 26214, 6242 and 1542 for m = 1 to 4 (exact integer product)

``nc = nbits(C)``, ``cm = floor(C / 2^(nc - 16))`` and ``t = nc - 16`` when nc > 16, else ``cm = C`` and ``t = 0``

``csh = 54 - t - ge``

Per bit
~~~~~~~

For each RE and each dimension (I or Q) with the equalized component x (16-bit):

``kx = Kq_m x`` with ``Kq_m = round(2^12 K)`` = 5793, 12953, 26545 and 53405, and ``u = 256 mu16``

For each bit c of the dimension, a0 is the level whose bit c is 0 and that minimizes ``|kx - u a|``, and a1 likewise with bit c equal to 1. Among levels at equal distance the smaller a is taken. Then

``v = 2 kx - u (a0 + a1)``, ``LLR = sat(rnd((a0 - a1) v cm, csh), 8)``

which is the FADE paper's eq. (2), ``rho (min over bit 1 - min over bit 0 of |x/mu - a/K|^2)``, multiplied by the LLR scale. A positive LLR favours bit 0.

Erasure
~~~~~~~

The LLRs of layer l at (t, k) are zero when the subcarrier has ``clip_channel`` or ``FAILED``, when layer l is a zero column, or when symbol t has ``clip_sample``. The fault entry and the status counts follow ``doc/interface.rst``. The status SINR sum of layer l adds rho_l of every subcarrier where layer l is not erased for the whole subcarrier (that is, not ``clip_channel``, ``FAILED`` or a zero column).

Reciprocal and reciprocal square root
-------------------------------------

Both are a 128-entry table and one Newton step. All shifts are of non-negative integers.

``rsqrt(x)`` takes x of 18 bits with bits 17:16 not both zero (value x/2^18 in [1/4, 1)) and returns an unsigned Q1.17 value:

- ``y0 = TRS[x >> 11]`` with ``TRS[i] = min(2^18 - 1, floor(2^17 / sqrt((i + 0.5) / 128) + 0.5))``
- ``s = (y0 y0) >> 17``, ``w = (x s) >> 18``, ``u = max(3 2^17 - w, 0)``
- result ``min((y0 u) >> 18, 2^18 - 1)``

``recip(x)`` takes x of 18 bits with bit 17 set (value x/2^17 in [1, 2)) and returns an unsigned Q0.18 value:

- ``y0 = TRC[x mod 2^17 >> 10]`` with ``TRC[i] = min(2^18 - 1, floor(2^18 / (1 + (i + 0.5) / 128) + 0.5))``
- ``w = (x y0) >> 17``, ``u = max(2^19 - w, 0)``
- result ``min((y0 u) >> 18, 2^18 - 1)``

Adaptive and approximate modes
------------------------------

In adaptive mode the subcarriers at offset ``floor(S/2)`` of each group of S consecutive subcarriers are base points and get a Cholesky inverse. Groups start at subcarrier 0 of the allocation, so a group never spans two RBs. Every other subcarrier w takes one Neumann step (K = 1) from the inverse that its group's base point c holds, whether exact, loaded or zero (FADE paper eq. 13). In approximate mode there are no base points, and every subcarrier takes K Neumann terms (K is the job's Neumann terms) from an initializer built from its own diagonal (FADE paper sec. 5.3 and eq. 6). Both modes then use one residual test (FADE paper eq. 17 and Lemma 4).

Every sum in this section is exact. The layer exponents e_i, the noise terms n'_i and ne_i, A' and Y are those of w. The step works in the layer scaling of w throughout, so its result replaces a Cholesky inverse of w in ``Equalization`` and ``Gain and SINR`` unchanged.

Initial inverse from the base
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The base holds mantissas Xc (18 bits, full Hermitian) with exponent xe_c and its own layer exponents ec_i. With ``d_i = e_i - ec_i`` the initial inverse is ``D Xc D`` with ``D = diag(2^d_i)``, renormalized to one exponent:

``Lz = max over i <= j < U and I/Q of (nbits(fold(Xc_ij)) + d_i + d_j)``, over the components that are not zero, and ``sz = Lz - 17``

``Z_ij = sat(rnd(Xc_ij, sz - d_i - d_j), 18)`` for i <= j, and ``ze = xe_c + sz + 2 (eHc - eH)``

with eH and eHc the channel exponents of w and of the base from the ingress. A' of each subcarrier carries its own channel exponent as a factor ``2^(2 eH)``, which the term in ze takes out. The lower triangle of Z is the conjugate of the upper. The value of the initial inverse is ``Z 2^ze``. When every component of Xc is zero (a ``FAILED`` base), Z = 0 and ze = 0.

Initializers
~~~~~~~~~~~~

Both initializers are those of the FADE paper's sec. 5.3: Initialization 1 is ``alpha D^-1`` with ``alpha^opt = U / ||D^-1 A||_F^2``, and Initialization 2 is ``diag(alpha_i) D^-1`` with ``alpha_i = 1 / (1 + ||r_i||^2)``, r_i being row i of the off-diagonal part of ``D^-1 A``, so that its entry i is ``A_ii / sum over j of |A_ij|^2``. In the layer scaling ``(D^-1 A)_ij = (A'_ij / A'_ii) 2^(e_j - e_i)``, so the row norms carry the exponent weights of the residual norm.

For each layer i < U, with ``A'_ij = conj(A'_ji)`` for j < i and the diagonal taken as its real part:

``s_ij = (A'_ij.I)^2 + (A'_ij.Q)^2`` and ``h = 2 (e_j - e_i) - 10``

``t_ij = min(s_ij 2^h, 2^50 - 1)`` for h >= 0, and ``t_ij = floor(s_ij / 2^(-h))`` for h < 0

``S_i = min(sum over j < U of t_ij, 2^50 - 1)``

so that ``S_i 2^-24`` is ``A'_ii^2 (1 + ||r_i||^2)``. The diagonal is read as ``a_i = max(A'_ii, 2^15)``, which changes nothing on A' from the Gram array. Its reciprocal is ``qa_i = nbits(a_i)``, ``ra_i = recip(a_i 2^(18 - qa_i))``, so that ``1 / A'_ii`` has the value ``ra_i 2^(-qa_i)``. A reciprocal of an integer x > 0 is formed in the same way throughout: ``q = nbits(x)``, ``pn = floor(x / 2^(q - 18))`` for q >= 18 or ``x 2^(18 - q)`` for q < 18, and ``recip(pn)`` has the value ``2^(17 + q) / x`` approximately.

Each layer then gets an integer c_i and an exponent v_i, so that the initializer's entry i has the value ``c_i 2^(v_i)``:

- Initialization 2 (``CFG`` bit 16 set): with ``qs_i = nbits(S_i)`` and ``gs_i`` the reciprocal of S_i, ``c_i = a_i gs_i`` and ``v_i = -10 - qs_i``.
- Initialization 1 (``CFG`` bit 16 clear) with ``ALPHA`` zero: ``u_i = rnd(ra_i ra_i, 18)``, ``F = sum over i < U of S_i u_i 4^(17 - qa_i)`` (exact, the value of ``||D^-1 A||_F^2`` being ``F 2^-40``), ``qf = nbits(F)``, gf the reciprocal of F, ``c_i = U gf ra_i`` and ``v_i = 23 - qf - qa_i``.
- Initialization 1 with a non-zero ``ALPHA`` field a (a fixed alpha in Q2.14): ``c_i = a ra_i`` and ``v_i = -14 - qa_i``.

Every product is exact. The diagonal initial inverse is then

``Lz = max over i < U of (nbits(c_i) + v_i)``, ``sz = Lz - 17``

``Z_ii = min(rnd(c_i, sz - v_i), 2^17 - 1)``, ``Z_ij = 0`` for i other than j, and ``ze = sz``

Residual
~~~~~~~~

For every i and j below U (R is not Hermitian):

``T_ij = sum over k < U of Z_ik A'_kj``, with ``A'_kj = conj(A'_jk)`` for k > j

``R'_ij = [i = j] 2^17 - rnd(T_ij, -ze)``

The step fails when I or Q of any R'_ij lies outside ``[-(2^17 - 1), 2^17 - 1]``. Otherwise R' is an 18-bit matrix in Q1.17, and ``R' = I - X_0 A'`` in the scaling of w.

The true residual is ``R = E R' E^-1``, so the norm weights every entry by the layer exponents of w. Each term is rounded up, so that the test is never more optimistic than the exact norm of R'. For i, j < U:

``s_ij = (R'_ij.I)^2 + (R'_ij.Q)^2`` and ``h = 2 (e_j - e_i) - 2``

``t_ij = min(s_ij 2^h, 2^32)`` for h >= 0, and ``t_ij = ceil(s_ij / 2^(-h))`` for h < 0

``r = min(sum over i, j of t_ij, 2^32)``

so that r is ``||R||_F^2`` in unsigned Q0.32, saturating at one.

Test
~~~~

The step fails when r = 2^32. Otherwise the powers of r are formed with rounding up:

``v_1 = r`` and ``v_(k+1) = ceil(v_k r / 2^32)`` for k = 1 to K

``b2 = v_(K+1)`` is the error term ``b^2 = (||R||_F^2)^(K+1)`` in Q0.32 (32 bits, since r < 2^32). The step passes when ``b2 <= tau tau``, with tau the ``TAU`` field, so the test is ``||R||_F^2 < 1`` and ``(||R||_F^2)^(K+1) <= tau^2`` with each power rounded up.

Neumann terms
~~~~~~~~~~~~~

The iterates are ``X_k = X_0 + R X_(k-1)`` (FADE paper eq. 6 in Horner form), so ``I - X_K A = R^(K+1)``. They are Hermitian, and only the upper triangle is formed. Starting from ``W^0 = Z`` and ``we_0 = ze``, for k = 1 to K and i <= j < U:

``P_ij = rnd(Z_ij, we_(k-1) - ze - 17) + sum over l < U of R'_il W^(k-1)_lj``, with ``W_lj = conj(W_jl)`` for l > j

``L = max over i <= j and I/Q of nbits(fold(P_ij))``, ``s = L - 17``

``W^k_ij = sat(rnd(P_ij, s), 18)`` for i < j, ``W^k_ii`` has I ``sat(rnd(P_ii.I, s), 18)`` and Q zero, and ``we_k = we_(k-1) - 17 + s``

The step also fails when every component of some P is zero, when ``we_k < ze - 20`` for some k, or when ``we_K`` lies outside ``[-128, 127]``. These rules keep every intermediate inside the widths of the datapath.

Result
~~~~~~

A passing step gives ``X = W^K`` with ``xe = we_K`` in the format of the Cholesky output: 18-bit mantissas, full Hermitian rows, value ``X 2^xe = A'^-1`` approximately. It also gives b2, and the subcarrier has neither ``LOADED`` nor ``FAILED``, even when its base was loaded. A failing step is dropped and w is promoted. It gets its own Cholesky inverse, which is used as in exact mode with its own ``LOADED`` and ``FAILED`` flags, b2 = 0, and ``PROMOTED`` in its fault entry. A ``FAILED`` base gives Z = 0, so R' = I and the step fails, and every non-base subcarrier of its group is promoted.

Error bound
~~~~~~~~~~~

For a data symbol t of w, let ``x~_t`` be the vector of ``x_it / 2^12`` over the U layers and ``x*_t`` the exact solution of the system that the scheduler received, ``x*_it = (A'^-1 Y_t)_i 2^(F + eH - e_i - ey)``, with A' taken as the Hermitian matrix of values ``A'_ij / 2^17`` and Y_t the column of ``Y_it``. Every subcarrier whose inverse comes from a passing step satisfies, for every data symbol t with no component of ``x~_t`` at the saturation value:

``||x~_t - x*_t|| <= beta ||x*_t|| + q0_t`` with ``beta = b + delta``

and, where beta < 1, ``||x~_t - x*_t|| <= (beta ||x~_t|| + q0_t) / (1 - beta)``, which is ``b / (1 - b) ||x~_t|| + q`` with the quantization term ``q = delta ||x~_t|| / ((1 - b)(1 - beta)) + q0_t / (1 - beta)``. The parts are:

- ``b = sqrt(b2 / 2^32)`` and ``b1 = b^(1/(K+1))``, so that b1 bounds ``||R||_F``.
- ``delta = (1 + b1 + ... + b1^K) 2^-17.5 sqrt(sum over i, j < U of 4^(e_j - e_i))`` when ze < 0, and 0 when ze >= 0.
- ``q0_t = 2^-12 sqrt(U / 2) + sum over k = 1 to K of b1^(K-k) 2^(F + eH - ey) ||E G_k Y_t||`` with ``E = diag(2^(-e_i))``.
- ``G_k = W^k 2^(we_k) - (Z 2^ze + (R' / 2^17) W^(k-1) 2^(we_(k-1)))``, over the full matrix. It holds every rounding of ``Neumann terms``: the rounding of Z into P, the 18-bit rounding and saturation of P, the zero Q of the diagonal, and the lower triangle taken as the conjugate of the upper.

Layers flagged at the subcarrier are included in both vectors. delta is at most ``(K + 1) 2^-17.5 U 2^(max(e_j - e_i))``, about 0.003 at 40 dB between layers, so beta < 1 fails only for tau within a few thousandths of 1.

We derive it in the values of the scaling of w, where ``z* = A'^-1 Y_t`` and ``x* = c E z*`` with ``c = 2^(F + eH - ey)``:

1. A' and Y are those of the reference, so their roundings in the Gram array do not enter.
2. The base inverse, its renormalization to Z and the initializer are not a source of error, whatever their rounding. T is exact, so ``R_e = I - Z A'`` is the exact residual of Z as it is.
3. R' is R_e rounded: ``R' = R_e + Delta`` with each component of Delta within 2^-18, and Delta = 0 when ze >= 0. The true residual of the rounded R' is ``E R' E^-1``, whose entry (i, j) carries ``2^(e_j - e_i)``, so ``||E Delta E^-1||_F <= 2^-17.5 sqrt(sum 4^(e_j - e_i))``.
4. The norm is that of R' and every term is rounded up, so ``||E R' E^-1||_F <= b1``, and ``||E R'^(K+1) E^-1|| <= b`` with each power rounded up.
5. By the definition of G_k, ``W^k = Z + R' W^(k-1) + G_k`` in values, so ``W^K = sum over k = 0 to K of R'^k Z + sum over k = 1 to K of R'^(K-k) G_k``.
6. With ``Z A' = I - R' + Delta``, this gives ``I - W^K A' = R'^(K+1) - S Delta - sum over k of R'^(K-k) G_k A'`` with ``S = I + R' + ... + R'^K``.
7. The equalizer forms ``W^K Y_t``, so ``W^K Y_t - z* = -(I - W^K A') z*`` is ``-R'^(K+1) z* + S Delta z* + sum over k of R'^(K-k) G_k Y_t``.
8. Multiplied by cE, with ``||E R'^m E^-1|| <= b1^m``, the terms are at most ``b ||x*||``, ``delta ||x*||`` and the iterate part of q0_t.
9. The rounding of x to 16 bits adds at most 2^-13 per component, which is the first part of q0_t. This gives the bound in ``||x*||``, and with ``||x*|| <= ||x~|| + ||x~ - x*||`` the bound in ``||x~||``.

The weights ``2^(e_j - e_i)`` enter delta because R' is rounded in the layer scaling. They need no change of the test. The error stays within ``beta ||x*|| + q0`` for every passing step, because the step takes a fixed number of terms and no series has to converge.

G_k cannot be bounded by U and ``||x~_t||`` alone. Its rounding part is at most one LSB of W^k per component, that is ``2^-16`` of W^k's largest entry, and its mirror part comes from the non-Hermitian part of ``Delta W^(k-1)``. Applied to Y_t, both grow with the condition number of A', so no term in U and ``||x~_t||`` alone, such as ``2^-11 U ||x~_t||``, bounds them for every A'. The bit-true model gives delta and q0_t of every stepped subcarrier and symbol, and ``make test-top_bound`` holds the design to the bound at 40 dB between layers.

Transform-precoding IDFT
------------------------

A DFT-s-OFDM layer of N_RB resource blocks carries ``M = 12 N_RB`` points per data symbol, with N_RB one of the lengths ``2^a 3^b 5^c`` up to 270 that 3GPP TS 38.211 sec. 6.3.1.4 allows. The IDFT takes the M equalized symbols ``x_k`` of one (layer, symbol) row, frequency first, in the 16-bit symbol scale, and returns the unitary transform

``y_n = (1 / sqrt(M)) sum over k of x_k exp(+j 2 pi n k / M)``, n = 0 to M-1

in the same scale. The UE applies 1/sqrt(M) on its DFT, so the receiver's transform is unitary as well.

Factorization
~~~~~~~~~~~~~

M is split into four radices r_0 to r_3 by taking, again and again, the largest of 10, 9, 8, 6, 5, 4, 3 and 2 that divides what is left, and padding with radix 1 up to four stages. Every supported length needs at most four (3,240 gives 10, 9, 9, 4 and 3,072 gives 8, 8, 8, 6). With ``L_s = r_0 ... r_(s-1)`` (L_0 = 1) and ``S_s = M / (L_s r_s)``, stage s is a decimation-in-time step of the Stockham kind, so the output comes out in natural order without a digit reversal.

Each stage reads a buffer B_s of M complex values with 23-bit I and Q and has a frame exponent E_s. B_0 holds the input points unchanged and E_0 = 0.

Stage
~~~~~

1. Headroom. ``m = OR of fold(v)`` over every I and Q value of B_s, and ``h = 0`` if m = 0, else ``22 - nbits(m)``.
2. For each twiddle row n0 from 0 to L_s - 1, each butterfly j from 0 to S_s - 1 and each input p from 0 to r - 1 (r = r_s):

   - ``a_p = B_s[j + S_s p + r S_s n0] 2^h``
   - ``z_p = rnd(a_p tw(phi_p), 19)`` with the phase ``phi_p = (n0 p G_s) mod 2^32`` and ``G_s = round(2^32 / (L_s r))``

3. For each output q from 0 to r - 1, with ``Z_q = sum over p of z_p c(r, q p mod r)``:

   - ``X_q = rne(Z_q, 19 + g_r)`` when I and Q of this value both lie in ``[-2^20, 2^20)``,
   - otherwise ``X_q = 4 rne(Z_q, 21 + g_r)`` for I and Q,

   written to ``B_(s+1)[j + S_s n0 + (M / r) q]``.

4. ``E_(s+1) = E_s - h + g_r``.

Here ``round(v)`` is ``floor(v + 0.5)`` of a real value, ``c(r, e) = (round(2^19 cos(2 pi e / r)), round(2^19 sin(2 pi e / r)))`` is a butterfly root in Q1.19, and g_r is the smallest integer with ``r sqrt(2) <= 2^(g_r)``, so g is 2 for radix 2, 3 for radices 3 to 5 and 4 for radices 6 to 10. A padding stage (radix 1) has g = 0 and rounds its output in step 3 like any other stage, so ``X_0`` is ``a_p`` where I and Q both lie in ``[-2^20, 2^20)`` and ``4 rne(a_p, 2)`` otherwise.

``rne(x, s) = floor((x + 2^(s-1) - 1 + b) / 2^s)``, with b bit s of x, rounds half to even. It is used for the butterfly outputs only, because sums over the roots 1, -1, j and -j have 19 zero low bits, and rounding half up would then bias the DC output by several LSB at M = 3,240.

Step 3 keeps every value of B within 21 bits or at a multiple of 4, so a buffer word of 43 bits holds it exactly. Only values with I or Q of at least 2^20 in magnitude, a quarter of the 23-bit range, take the coarse step, and every other value is rounded to 2^-22 of the range. A frame with one large peak, such as an output that saturates far beyond 16 bits, therefore does not coarsen the rounding of the rest. The rule holds for the output of a padding stage as well.

With these shifts no value can overflow: ``|a_p| <= 2^22``, z fits 24 bits, every sum fits 46 bits and ``|X_q| <= 0.89 * 2^22`` at radices 2 to 10, so B never saturates. The frame exponent stays within -84 to 9.

Twiddle
~~~~~~~

``tw(phi)`` is formed from a 20-bit index ``i = floor((phi + 2^11) / 2^12) mod 2^20``:

- ``Q[k] = (round(2^19 cos(2 pi k / 1024)), round(2^19 sin(2 pi k / 1024)))`` for k from 0 to 255.
- The coarse factor C is ``Q[floor(i / 2^10) mod 256]`` turned by ``floor(i / 2^18)`` quarter turns, where one quarter turn maps (a, b) to (-b, a).
- The fine factor is ``F = (round(2^19 cos(2 pi f / 2^20)), round(2^19 sin(2 pi f / 2^20)))`` with ``f = i mod 2^10``.
- ``tw(phi) = rnd(C F, 19)``, a Q1.19 value within 3.5 LSB of ``2^19 exp(j 2 pi phi / 2^32)``.

The index drops the low 12 bits of the phase, which moves the angle by up to ``pi / 2^21`` and a component by up to 1.6 LSB. The two table entries and the final rounding add at most 1.8 LSB.

Normalization
~~~~~~~~~~~~~

After the fourth stage, with V = B_4 and E = E_4, t is the smallest integer with ``4^t >= M`` and ``N = round(2^(16+t) / sqrt(M))``, which lies in [2^16, 2^17). The output is

``y_n = sat(rnd(V_n N, min(16 + t - E, 40)), 16)`` for I and Q.

The shift is at least 13 for every input, and products stay below 2^39, so a shift capped at 40 gives the same result as the full one.

Error bound
~~~~~~~~~~~

Against the exact unitary IDFT y (floating point, clamped to +-32767), every transform keeps an error e that satisfies, in output LSB per I or Q value:

- RMS of e at most ``0.45 + 1.5e-4 sigma``
- largest ``|e|`` at most ``2.5 + 6e-4 sigma``

where sigma is the RMS of the exact output over its I and Q values. At unit energy (sigma = 2,896) this is 0.88 LSB RMS and 4.2 LSB peak. The fixed part covers the final rounding (0.29 LSB RMS). The part in sigma covers the rounding of the four stages and the error of the roots and twiddles.

The bound rests on two terms, which we derive per stage in output LSB. The stages after stage s and the normalization are unitary up to the factors that the frame exponents take out, so one LSB of B_(s+1) is worth ``w_s = 2^(E_(s+1)) / sqrt(L_(s+1))`` in the output, and an error of a value of B_(s+1) reaches the outputs with that weight. Let P_s be the largest I or Q of the stage's input in the same units, ``2^(E_s) / sqrt(L_s)`` per LSB of B_s.

- Rounding. Stage s rounds z to one LSB of its scaled input and X to one LSB of B_(s+1) (four for a coarse value). The headroom puts the largest scaled component at 2^21 to 2^22, so w_s is ``2^(g_s - 22)`` to ``2^(g_s - 21)`` times ``P_s / sqrt(r_s)``. Roundings that are independent and uniform give about ``w_s / sqrt(12)`` RMS on every value that is not zero.
- Roots and twiddles. A root component is within 2^-20 of its value and a twiddle component within 2^-17, so a butterfly output of stage s takes an error of up to ``r_s 2^-20 + 2^-17`` times the largest magnitude of its inputs, which the later stages carry unitarily to the outputs that share the butterfly.

For a frame whose energy is spread over its values, every P_s is a few times sigma, the rounding term is about 3 10^-6 sigma per stage, and the relative term is spread evenly, which gives the part in sigma above. Neither term is bounded by sigma in general, because P_s can reach ``sqrt(2 L_s) 32,767`` while sigma is as small as ``32,767 sqrt(L_s / M)``:

- An input that gathers its energy into the partial sums of one stage (a full-scale tone on the L_s inputs of one butterfly group, small values elsewhere) sets w_s from those sums, and every other value carries that rounding. At M = 3,072 and s = 3 this is up to 3.3 LSB, or about 1 LSB RMS, against a limit of 2.1 to 2.5 LSB RMS at the sigma of such inputs.
- An output that saturates far beyond 16 bits has a peak of up to ``sqrt(2 M) 32,767``, and the outputs that share the last butterflies with it take the relative term times that peak. When the twiddle errors of the last stage add up this is about 2^-17 of the peak, some 20 LSB at M = 3,240, against a peak limit of 22 LSB at sigma = 32,767.

The widths above are chosen so that both cases stay within the bound. Over 636 gathered transforms (every length, groups of stages 1, 2 and 3, four draws each) ``make test-model_idft_gathered`` reaches 0.45 of the RMS limit and 0.29 of the peak limit, and over 424 saturating transforms ``make test-model_idft_saturation`` reaches 0.08 and 0.25. The saturating estimate above assumes that the twiddle errors align, which leaves little margin, and neither estimate is a proof for every input, so the bound is not derived for every input. Each further bit of the stage values halves the rounding term, and each further bit of the roots and twiddles halves the relative term.

DFT-s-OFDM transform pass
-------------------------

A DFT-s-OFDM layer is equalized like a CP-OFDM layer, but its symbols go to scratch instead of the demapper (``doc/interface.rst`` gives the layout). Once the job has retired, the transform pass forms one averaged gain per DFT-s-OFDM layer, transforms every (layer, symbol) row and demaps the time points with that gain. M = 12 N is the length of the allocation.

Averaged gain
~~~~~~~~~~~~~

For a DFT-s-OFDM layer l, the sum runs over every subcarrier k of the allocation, M terms:

``Sigma_l = sum over k of mu16_l(k)``

with mu16 from ``Gain and SINR``, one value per subcarrier and layer. Erased subcarriers are included with the mu16 that the engine forms for them, so a ``FAILED`` subcarrier adds 0. Sigma_l is at most 3,240 x 2^16 and fits 28 bits unsigned. The averaged gain is the mean rounded half up:

``mu_bar16_l = floor((Sigma_l + 6 N) / (12 N))``, from 0 to 2^16

The hardware multiplies by a reciprocal constant of each of the 53 lengths, chosen so that the product gives this quotient exactly for every sum below 2^28.

SINR and LLR scale
~~~~~~~~~~~~~~~~~~

The averaged noise fraction ``nu_bar = 2^16 - mu_bar16`` goes through the rules of ``Gain and SINR`` as the product ``p = nu_bar`` with exponent ``te + xe = -16``, on a subcarrier that is not ``FAILED`` and with b2 = 0. Written out:

- mu16 is mu_bar16 unchanged.
- ``q = nbits(nu_bar)``, pn is nu_bar normalized to 18 bits as there, ``g = recip(pn)`` and ``ge = -1 - q``.
- When nu_bar = 0, g = 2^17 and ge = 32.
- ``rho_bar = usat(rnd(g, -ge - 4) - 16, 20)`` in unsigned Q16.4.
- cm and csh follow ``Per-layer scale`` with this g and ge, the layer's modulation and ``LLR_SCALE``.

For example mu_bar16 = 2^15 gives rho_bar = 16, an SINR of 1.

Transform and demapping
~~~~~~~~~~~~~~~~~~~~~~~

The input of row (l, t) is ``x_k``, the value that scratch holds for layer l at (t, k), for k = 0 to M-1. That is the equalized symbol of the RE, or zero where the RE is erased. The row is transformed as in ``Transform-precoding IDFT``, and every output y_n is demapped as in ``LLR demapper`` with x = y_n, mu16 = mu_bar16 and the layer's cm and csh. The LLRs of y_n are those of time index n.

Erasure
~~~~~~~

Row (l, t) is erased when layer l is erased at (t, k) for at least one subcarrier k of the allocation, that is when k has ``clip_channel`` or ``FAILED``, when layer l is a zero column at k, or when k has ``clip_sample`` for symbol t. Every LLR of an erased row is zero. A ``LOADED`` or ``PROMOTED`` subcarrier erases nothing.

Precoder export
---------------

For subcarrier 6 of every RB (k = 12 r + 6) the precoder exports regularized zero-forcing weights for TDD reciprocity. With H the B x U channel in integer LSB and A the regularized Gram matrix of that subcarrier, the weight matrix is ``W = H A^-1`` and the block writes ``conj(W)``, which applies to the downlink channel H^T. The inputs are those of the subcarrier as the Gram array and the Cholesky engine see them: H' (16 bits, antennas b < B, layers j < U), eH, the layer exponents e_j, the zero-column flags, and X with xe, whichever mode produced it. Because ``H = H' 2^-eH`` and ``A^-1 = 2^(2 eH) E X E 2^xe``, we have ``W = (H' E) X E 2^(xe + eH)``.

Product
~~~~~~~

The channel is first brought to the layer scale, which gives every column a norm below 1:

``hn_bj = sat(rnd(H'_bj, e_j - 17), 18)`` (Q.17)

Then, exactly, for b < B and i < U:

``S_bi = sum over j < U of hn_bj X_ji`` (X_ji for j > i taken as ``conj(X_ij)``)

S fits 40 bits signed (``|S| < 2^39``), and the value of W_bi is ``S_bi 2^(c_i)`` with ``c_i = xe + eH - 17 - e_i``.

Shared exponent
~~~~~~~~~~~~~~~

Every column of W satisfies ``sum over b of |W_bi|^2 = (A^-1 - N0 A^-2)_ii <= (A^-1)_ii``, and ``(A^-1)_ii`` is ``X_ii 2^(xe - 2 e_i + 2 eH)``. The exponent is therefore taken from the diagonal of X, before any product is formed. A layer i < U is valid when it is not a zero column. For every valid layer:

``n_i = max(nbits(Re X_ii), 1)``, ``g_i = n_i + xe - 2 e_i + 2 eH``

where a negative ``Re X_ii``, which the Cholesky engine never delivers, counts as 0.

``G = max over valid layers of floor((g_i + 1) / 2)``, and the exponent of the RB is ``EW = G - 15``

When no layer is valid, or the subcarrier is ``FAILED``, ``EW = 0``. For an inverse from the Cholesky engine EW lies within -59 to 9.

Every weight is below ``2^G``, so it fits 16 bits at EW before the final rounding. A column whose energy is spread evenly over the antennas has entries near ``2^G / sqrt(B)``, so such weights use about 12 of the 16 bits at 64 antennas. The exponent also follows the largest column, so at a large power spread the columns of the strong layers keep fewer bits than the weak layer's.

Rounding
~~~~~~~~

For every antenna b and valid layer i:

``s_i = min(max(EW - c_i, 1), 41)``, ``w_bi = sat(rnd(S_bi, s_i), 16)`` for I and Q

and the exported weight is the conjugate, ``I = Re w_bi`` and ``Q = -Im w_bi``. The weights of a layer that is not valid are zero. The value of the exported weight is ``(I + jQ) 2^EW``.

With an inverse from the Cholesky engine the limits on s_i change no result: s_i is at least 1 for every valid layer, and a shift above 40 gives zero because ``|S| < 2^39``. Saturation can occur only where a rounding carries a weight to ``2^15`` or past: the final rounding of a weight just below ``2^G``, or the rounding of X or hn.

Flags
~~~~~

- ``LOADED``: the weights are formed from the loaded inverse as it is, and the RB header says ``LOADED``.
- ``FAILED``: X is zero, so every weight is zero. EW is 0 and the header says ``FAILED``.
- ``CLIP_CHANNEL``: the weights are formed from the clipped channel, and the header says ``CLIP_CHANNEL``.

Error bound
~~~~~~~~~~~

The reference is ``W_ref = conj(H' Ar^-1) 2^eH`` in double precision, where ``Ar = H'^H H' + nq I`` (with the aligned noise nq of ``Gram array``) and, for a ``LOADED`` subcarrier, ``D 2^(2 e_i - 17)`` added to diagonal entry i. When X is the correctly rounded inverse of A' (or of ``A' + D 2^-17 I`` when loaded) in the format of ``Cholesky inversion``, the exported weights satisfy

``||(I + jQ) 2^EW - W_ref||_F <= eps T + sqrt(B U / 2) 2^EW``

``eps = kappa^1.5 U 2^-14.5 + kappa^0.5 U 2^-15.5 + (kappa B U)^0.5 2^-15.5``

with ``T = 2^eH sqrt(trace(Ar^-1))`` (an upper bound of ``||W_ref||_F``) and kappa the 2-norm condition number of ``E Ar E``. The terms follow the rounding of A', of X, of hn and of the output. The bound is a first-order one and is claimed where ``kappa^1.5 U 2^-14.5 <= 1/8``. An inverse from the Cholesky engine adds that engine's own error.
