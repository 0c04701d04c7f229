Detection arithmetic
====================

This page defines every value that the detection path computes, bit for bit, so
that the fixed-point reference model and the RTL give identical LLRs. All
arithmetic is on integers. Intermediate results are exact unless a step names a
rounding, a shift or a saturation. The RTL may reorder or pipeline any step as
long as the result is the same.

Notation
--------

The following functions are used throughout.

=================  ===========================================================
Name               Meaning
=================  ===========================================================
``rnd(x, s)``      ``floor((x + 2^(s-1)) / 2^s)`` for ``s >= 1``, and ``x``
                   for ``s = 0``. This is round half up, done in hardware as an
                   add and an arithmetic right shift.
``x >> s``         ``floor(x / 2^s)``
``sat(x, n)``      ``x`` clamped to ``[-2^(n-1), 2^(n-1) - 1]``
``ssat(x, n)``     ``x`` clamped to ``[-(2^(n-1) - 1), 2^(n-1) - 1]``
``clamp(x, b)``    ``x`` clamped to ``[-b, b]`` for ``b >= 0``
``msb(x)``         ``floor(log2(x))`` for ``x > 0``
``conj(a)``        complex conjugate
=================  ===========================================================

A complex value ``a`` has parts ``Re a`` and ``Im a``, each an integer. A
complex product ``a * b`` is ``(Re a Re b - Im a Im b) + j (Re a Im b + Im a Re b)``
with both parts exact.

Constellations and bit labels
-----------------------------

Every layer carries QPSK, 16-QAM, 64-QAM, 256-QAM or 1024-QAM, chosen per
layer by the job. The block works on the odd-integer grid. A symbol is
``x = (v_re + j v_im) / sqrt(E)`` with ``v_re`` and ``v_im`` taken from the PAM
set ``{-(P-1), ..., -3, -1, 1, 3, ..., P-1}``.

==========  ======  ===  ======  ==========================
Modulation  Qm      P    E       ``C = round(2^16 / sqrt(E))``
==========  ======  ===  ======  ==========================
QPSK        2       2    2       46341
16-QAM      4       4    10      20724
64-QAM      6       8    42      10112
256-QAM     8       16   170     5026
1024-QAM    10      32   682     2510
==========  ======  ===  ======  ==========================

Bits follow 38.211 section 5.1. Of a symbol's bits ``b0 ... b(Qm-1)``, the even
ones label the real part and the odd ones the imaginary part. With the
dimension's label bits ``c0, c1, ...`` (``c_i = b_(2i)`` for the real part and
``b_(2i+1)`` for the imaginary part), the PAM value is

* QPSK: ``v = 1 - 2 c0``
* 16-QAM: ``v = (1 - 2 c0) (2 - (1 - 2 c1))``
* 64-QAM: ``v = (1 - 2 c0) (4 - (1 - 2 c1) (2 - (1 - 2 c2)))``
* 256-QAM: ``v = (1 - 2 c0) (8 - (1 - 2 c1) (4 - (1 - 2 c2) (2 - (1 - 2 c3))))``
* 1024-QAM: ``v = (1 - 2 c0) (16 - (1 - 2 c1) (8 - (1 - 2 c2) (4 - (1 - 2 c3) (2 - (1 - 2 c4)))))``

For example a 16-QAM real part of 3 has ``c0 = 0`` and ``c1 = 1``, so ``b0 = 0``
and ``b2 = 1``. A 1024-QAM real part of 11 has ``c0`` to ``c4`` all 0, and 9
differs from it in ``c4`` (``b8``) alone.

Input formats
-------------

Received samples ``y[a]`` (antenna ``a``, 0 to 7) and channel estimates
``H[a][l]`` (antenna ``a``, layer ``l``) are complex with signed 16-bit parts.
The inverse noise variance of a group is ``NVI_M * 2^(-NVI_E)`` per unit of
``|y|^2``, with ``NVI_M`` unsigned 16 bits and ``NVI_E`` unsigned 6 bits.
``NVI_M`` is expected to be normalized (bit 15 set) or zero, for precision, but
any value is legal.

A job uses two, four or eight receive antennas. The antennas it does not use
(4 to 7 at four antennas, 2 to 7 at two) have ``H[a][l]`` and ``y[a]`` replaced
by zero before any other step, so every sum over ``a`` below runs over eight
antennas and gives the same result as one over the job's own.

Channel scaling and the group shift
-----------------------------------

The active layers are ``l < rank`` (in SFBC mode, layers 0 and 1). Each active
column is scaled onto the odd-integer grid:

``A'[a][l] = H[a][l] * C(mod(l))``

both parts exact (at most 32 bits with sign). In SFBC mode both columns use the
modulation of layer 0. The group shift is

``g = min(20, max(1, msb(m) - 12))`` where ``m`` is the largest ``|Re A'|`` or
``|Im A'|`` over the active columns, and ``g = 1`` when ``m = 0``.

Each active column also gets its own shift. With ``m_l`` the largest
``|Re A'|`` or ``|Im A'|`` of column ``l`` alone,
``g_l = min(20, max(1, msb(m_l) - 12))``, and ``g_l = g`` when ``m_l = 0``.
The column shift is ``d_l = min(7, g - g_l)``, which lies in 0 to 7 because
``g`` is the largest ``g_l``. Inactive columns have ``d_l = 0``.

The scaled channel is ``A[a][l] = rnd(A'[a][l], g - d_l)`` for both parts. Its
parts are at most ``2^13`` in magnitude at every antenna count (the bound is
reached when rounding carries ``m_l`` up). Column ``l`` of A carries ``d_l``
more fraction bits than the group's common scale, and the QR removes them when
it writes R. R and the rotated vector are both in units of ``2^(g-17)`` of
the received sample, and ``g`` travels with the group to the LLR step.

We leave 13 bits for the largest part because the weakest column must keep its
precision beside the strongest. For the same channel a QPSK column is about
18.5 times as large as a 1024-QAM column after scaling, so when both are active
the QPSK column sets ``g``. The column shift gives a weak column up to seven
more bits of its own for the QR (for example a 1024-QAM wanted layer beside
three QPSK interferers 12 dB stronger, which would otherwise be projected from
about seven bits). Only Q and the column updates see those bits, and R is
written in the common scale, so nothing after the QR depends on ``d_l``.

Layer ordering
--------------

The QR works on columns ``v_l = A[.][l]`` and places them at tree positions
``0 ... rank-1``. Position ``rank-1`` is the top of the tree, searched first,
and position 0 is detected last. At step ``k`` (``k = 0 ... rank-1``) the norm of
every remaining column is

``n_l = sum over a of (Re v_l[a])^2 + (Im v_l[a])^2``

computed from the column as projected by the steps before ``k``. Every rule
below compares columns by their norm in the common scale, ``n_l >> (2 d_l)``,
and ties in every rule go to the lowest layer index.

================================  ================================================
Job                               Rule
================================  ================================================
Single-user, full expansion       At step 0 the column of smallest norm is set
                                  aside for the top position. Every step
                                  ``k < rank-1`` takes the remaining column of
                                  smallest norm among the others. The set-aside
                                  column is placed last.
Single-user, partial expansion    Every step takes the remaining column of
                                  smallest norm (sorted QR). The strongest
                                  column therefore ends on top.
Multi-user                        The wanted layer is set aside for the top
                                  position. The others follow sorted QR.
SFBC                              No sorting, see the SFBC section.
Rank 1                            Layer 0 at position 0.
================================  ================================================

A single-user job is full expansion when, for every active layer, the L vector
of that layer's modulation sums to ``P^2`` (so it expands its top symbol
completely). Only QPSK and 16-QAM can meet this, because every sum is at most 24.
We put the weakest column on top only then, because with a partial expansion the
list misses the transmitted top symbol about three times as often when the
weakest column is on top.

QR decomposition
----------------

The QR is a complex modified Gram-Schmidt. This equals the QR of the orthogonal
real-valued decomposition of equation (3) of *Unified Multi-Mode Signal Detector
for LTE-A Downlink MIMO System* (section II), so ``R(2k-1,2k) = 0`` and the
diagonal comes in equal pairs. At step ``k`` with the column ``v`` chosen for
position ``k`` and its norm ``n``:

1. Inverse square root ``Y = isqrt(n)`` (next section), a 16-bit unsigned value
   with 14 fraction bits, and its exponent ``e``.
2. Q column: ``q_k[a] = sat(rnd(v[a] * Y, e), 16)``, both parts, a signed Q1.15
   value.
3. For every column ``w`` not yet placed, including ``v`` itself, the projection
   ``rho = sum over a of conj(q_k[a]) * w[a]`` (exact). With ``d`` the column
   shift of ``w``, its R entry is ``r = sat(rnd(rho, 14 + d), 17)`` and its
   update coefficient ``c = sat(rnd(rho, 15), 16)``, both parts.
4. For ``w = v``, ``R(k,k) = Re r``. Its imaginary part is dropped.
5. For every other column ``w`` not yet placed, ``r`` is the R entry in row ``k``
   and in the column of the position that ``w`` takes later. The column is then
   updated in its own scale: ``w[a] = sat(w[a] - rnd(q_k[a] * c, 15), 16)`` for
   both parts.

``R(k,k)`` is never negative, because each term of ``Re(conj(q) v)`` is a
product of two numbers of the same sign. For a column with ``d = 0`` the R
entry is ``2c`` up to the rounding of its last bit. A column with ``n = 0`` gives
``Y = 0``, hence a zero Q column and a zero row of R. The QR keeps Q (positions
by antennas) and the upper triangle of R, with ``R(k,j)`` for ``k < j``. Every
R entry is, up to rounding, the projection of a column of A onto a unit vector,
so its parts stay near or below ``2^15.5`` at four antennas (the longest
column) and fit the 17 bits of R. At eight antennas the longest column reaches
``2^16``, and the saturation of step 3 holds such an entry at ``2^16 - 1``.
This needs a column whose sixteen parts are all near ``2^13``, and the error it
leaves is one unit in ``2^16``.

The factorization reconstructs the scaled channel in the common scale: with
``Ac[a][l] = rnd(A'[a][l], g)``, for every active position ``p`` and antenna
``a``, each part of
``Ac[a][layer(p)] - sum over k <= p of q_k[a] * R(k,p) / 2^16`` is at most 2.5 in
magnitude (in SFBC, for each of the two factorizations), at every antenna
count. The bound is in units of A, which has four times the range of the 1.0
scaled channel against the same Q1.15 columns, so it is tighter relative to A
than the 1.0 bound of 2. The QR unit's testbench checks it on every record
that it reads back, and the model's self-checks on the committed QR cases and
on random groups of every kind.

Inverse square root
-------------------

For ``n > 0``: ``e = floor(msb(n) / 2)`` and ``N = n * 2^(28 - 2e)`` for
``e <= 14``, and ``N = floor(n / 4)`` for ``e = 15``, which lies in
``[2^28, 2^30)``. A column of A has a norm of at most ``16 * 2^26 = 2^30`` at
eight antennas (``2^29`` at four), and the projections shorten it apart from a
few units of rounding, so ``n < 2^31`` and ``e <= 15``. The shift is a left
shift for every norm of a two- or four-antenna group.

The seed is ``Y0 = SEED[N >> 24]``, with the 48-entry table

``SEED[i] = round(2^14 / sqrt((i + 0.5) / 64))`` for ``i = 16 ... 63``

(round half up, with ``SEED[16] = 32268`` and ``SEED[63] = 16448``). Two Newton
steps follow, each computing from ``Y``:

* ``U = N >> 14``
* ``p = (Y * Y) >> 14``
* ``w = (p * U) >> 16``
* ``t = max(0, 49152 - w)``
* ``Y' = (Y * t) >> 15``

The result after the second step is ``Y``. It approximates ``2^14 / sqrt(N / 2^30)``
and never exceeds ``2^15``. For ``n = 0``: ``Y = 0`` and ``e = 0``.

Factorization record
--------------------

The QR unit keeps, per group, Q and the upper triangle of R by position, the
layer and modulation of each position, the group shift ``g``, the PED shift
``s`` and the prior weight ``(Y, u)`` of the next section, ``NVI_M``,
``NVI_E``, the context tag and the error flag (``lcw_rec_t``). Positions at or
above the rank hold a zero Q column and zero R entries, the layer number equal
to the position and that layer's modulation, so the layers always form a
permutation of 0 to 3. In SFBC mode positions 0 and 1 hold ``F_even`` (layers 0
and 1) and positions 2 and 3 hold ``F_odd`` (layers 1 and 0), every position has
layer 0's modulation, and of the off-diagonal entries only ``R(0,1)`` and
``R(2,3)`` are used. Off-diagonal entries are indexed by position pair in the
order (0,1), (0,2), (0,3), (1,2), (1,3), (2,3).

Metric scale
------------

Metrics are squared distances shifted right by a PED shift ``s`` that the QR
unit chooses per group, so that one output LLR unit always spans about four
metric units, whatever the noise weight and the group shift. A fixed shift
sized for the strongest column leaves a weak wanted layer with too coarse a
metric, and a prior could not be converted into it with any precision. With
the group's ``NVI_M``, ``NVI_E``, ``g`` and the job's ``LLR_SCALE`` (unsigned,
8 fraction bits):

* ``G = min(65535, rnd(NVI_M * LLR_SCALE, 16))``, the LLR factor.
* ``s = min(31, max(0, NVI_E + 26 - 2 g - msb(G) - 1 - K))`` with ``K = 2``,
  and ``s = 31`` when ``G = 0``.
* ``T = NVI_E + 26 - s - 2 g``, the LLR shift (a signed value).

When no clamp applies, ``T = msb(G) + 1 + K``, so ``G 2^(-T)`` lies in
``[2^(-K-1), 2^(-K))`` LLR units per metric unit. For example ``NVI_M =
0x8000``, ``NVI_E = 20``, ``g = 8`` and scale 1.0 give ``G = 128``,
``s = 20`` and ``T = 10``. A zero factor gives the largest shift, and every
LLR of such a group is then decided on metrics of prior penalties alone.

Derivation of ``T``: a difference ``d`` of a PED is in units of ``2^(g-17)`` of
the received sample, so a metric unit is ``2^(s + 2 g - 34)`` units of
``|y|^2``. Multiplying by ``NVI_M 2^(-NVI_E)`` and ``LLR_SCALE 2^(-8)`` and
folding the ``2^16`` of ``G`` gives ``delta G 2^(s + 2g - 26 - NVI_E)``.

Prior weight. A prior of ``|a|`` LLR units is ``|a| 2^T / G`` metric units. The
QR unit forms the reciprocal per group as a mantissa ``Y`` with 14 fraction
bits and a shift ``u``, without a divide. With ``E = T - msb(G) - 1``:

* If ``G = 0`` or ``E >= 7``: ``Y = 2^14`` and ``u = 7`` (the cap, 128 metric
  units per LLR unit).
* Otherwise ``Gn = G * 2^(15 - msb(G))``, in ``[2^15, 2^16)``, the seed
  ``Y0 = WSEED[(Gn >> 9) - 64]`` with the 64-entry table
  ``WSEED[i] = floor(2^21 / (64 + i + 0.5) + 0.5)`` (``WSEED[0] = 32514``,
  ``WSEED[63] = 16448``), one Newton step ``t = (Gn * Y0) >> 16`` and
  ``Y = (Y0 * (2^15 - t)) >> 14``, and ``u = min(31, 14 - E)``.

``Y`` fits 16 unsigned bits and ``u`` lies in 7 to 31. The cap keeps the
penalties of an RE's 40 bits below ``2^20``, far from ``MET_MAX``, and it is
what a zero noise weight takes. With the example above ``E = 2``, ``Gn =
32768``, ``Y0 = 32514``, ``t = 16257``, ``Y = 32766`` and ``u = 12``, so a prior
of 1 is 8 metric units, the inverse of ``G 2^(-T) = 1/8``.

Rotation
--------

Each RE's rotated vector at position ``k`` is

``S_k = sum over a of conj(q_k[a]) * y[a]`` (exact, over eight antennas), then
``z_k = clamp(sat(rnd(S_k, g - 2), 23), B_k)`` for both parts, where
``rnd(S_k, -1)`` is ``2 S_k`` (a group shift of 1), with the bound

``B_k = R(k,k) P_k + sum over j > k of (|Re R(k,j)| + |Im R(k,j)|) (P_j - 1)``

where ``P_j`` is the PAM size of position ``j``'s modulation and the sum runs
over the positions ``j`` below the rank (in SFBC mode over ``j = 1`` for
``k = 0`` and ``j = 3`` for ``k = 2``, and over no position for ``k = 1`` and
``k = 3``). ``B_k`` is at most ``2^16 (32 + 3 * 2 * 31) < 2^24``, so the
saturation to 23 bits can cut a part that the bound would keep.

Positions at or above the rank give ``z = 0``, except in SFBC mode, where
positions 2 and 3 hold the odd RE's rotated vector over ``F_odd``.

The bound is that of every noise-free part of ``z_k`` over the constellation,
with one more step of ``R(k,k)`` beyond the outer symbol, so apart from the
rounding of y, H and R it only cuts parts that no symbol could have produced.
Without it a saturated received sample puts ``z_k`` far outside the lattice,
where every distance saturates and the LLRs lose their order. The floating-point
run of ``make accuracy`` applies the same bound to its own R and rotated vector,
because the clamp is part of the algorithm. In normal operation at low SNR it
also cuts the noise tails of some parts (about 5% of the parts of QPSK 4x4 at
4 dB).

Priors
------

A job with priors (DESC_CFG.APR) takes one prior group per RE, laid out as the
LLR group that the RE sends (``interface.rst``). Prior ``a`` of an LLR is a
signed byte in the units of the output LLR, positive for bit 0, and only its
magnitude up to 127 is used (-128 counts as 127). The rotation unit moves each
RE's priors into position order with the record's layer map:

=====================  ========================================================
Job                    Prior bytes to positions
=====================  ========================================================
Single-user, rank 2+   Layer ``l``'s bytes (``Qm`` of them, after those of the
                       layers below ``l``) go to the position that holds layer
                       ``l``, bit ``b`` to bit ``b``
Multi-user             The wanted layer's bytes go to the top position
                       ``rank - 1``. Every other position has zero priors
Rank 1 and SFBC        Bytes 0 to ``Qm - 1`` go to position 0
=====================  ========================================================

For every position ``k`` and bit ``b`` the RE then carries three values:
``nz = (a != 0)``, ``neg = (a < 0)`` and the converted magnitude
``p = rnd(min(|a|, 127) * Y, u)`` with the group's weight, at most 16,256.
Positions and bits without a prior, jobs without priors and fill REs have all
three zero, and so does an RE whose prior group the input replaced by zeros.

The penalty of PAM value ``v`` in dimension ``d`` of position ``k`` is the sum
of ``p`` over the dimension's label bits ``c_i`` (bit ``b = 2i + d``) where
``c_i(v)`` differs from ``neg``:

``pen_k(v, d) = sum over i of (c_i(v) != neg[2i + d]) * p[2i + d]``

So a value pays the converted magnitude of every prior that it contradicts,
and a zero prior adds nothing. For example a 16-QAM real part with priors
``+40`` on ``b0`` and ``-20`` on ``b2`` at ``Y = 2^14``, ``u = 12`` (4 metric
units per LLR unit) has ``p = 160`` and ``80``. The value 3 (``c0 = 0``,
``c1 = 1``) pays nothing, 1 pays 80, -3 pays 160 and -1 pays 240.

Search
------

Distances and metrics are the same in every stage:

* A partial Euclidean distance of a difference ``d`` is
  ``PED(d) = min(MET_MAX, (ssat(d, 21))^2 >> s)`` with the group's PED shift
  ``s``. The square is below ``2^40``.
* A metric, and every sum of PEDs and prior penalties below, is saturated at
  ``MET_MAX = 2^28 - 1``. Because every term is non-negative, the order of the
  additions and where the saturation is applied do not matter.
* The cancelled observation at position ``k`` for a path ``x`` is
  ``e_k = z_k - sum over j > k of R(k,j) * x_j`` (exact), with ``x_j = v_re + j v_im``.
  Each part of ``z_k`` is at most ``2^22`` in magnitude and each part of a term
  at most ``2 * 2^16 * 31``, so the parts of ``e_k`` stay below ``2^24`` and fit
  26 bits.
* Slicing one dimension with observation ``E`` and diagonal ``R = R(k,k)`` gives
  ``s = -(P-1) + 2 * count`` of the levels ``t`` in
  ``{-(P-2), ..., -2, 0, 2, ..., P-2}`` (31 levels for 1024-QAM) with
  ``E > R t``. For ``R > 0`` this is the PAM value that minimizes
  ``|E - R s|``, ties to the smaller ``s``. Note that ``R`` can round to 0 while
  ``E`` is not 0, and the count rule then gives ``P-1`` for ``E > 0``. The
  comparisons are exact, never saturated.
* A position's PED is ``PED(Re e_k - R v_re) + PED(Im e_k - R v_im) +
  pen_k(v_re, 0) + pen_k(v_im, 1)``, where ``pen`` is the prior penalty of the
  section on priors. It is zero in a job without priors.

Top stage. The top position is ``t = rank - 1``, with ``P`` from its modulation
and ``L`` the job's L vector for that modulation. With ``E = Re z_t``,
``F = Im z_t`` and ``R = R(t,t)``, the parent order ranks the PAM values by
``(|E - R s|, s)`` ascending, giving ``p_0, p_1, ...``, and the child order ranks
them by ``(|F - R s|, s)``, giving ``c_0, c_1, ...``. Slot numbers run over
``m = 0 ... P-1`` and, within each, ``j = 0 ... L[m]-1``, in that order. Slot
``i`` holds the candidate with ``v_re = p_m``, ``v_im = c_j`` and metric
``PED(E - R p_m) + PED(F - R c_j) + pen_t(p_m, 0) + pen_t(c_j, 1)``. The ranks
are distance-only, with or without priors. It travels on lane ``i mod 8`` in phase
``floor(i / 8)``. Slots from ``sum(L)`` to 23 are empty. For example the 64-QAM
default ``[5,5,3,3,2,2,0,0]`` fills slots 0 to 19: five children of each of the
two nearest real values, three of the next two and two of the two after.

Because the sum of ``L`` is at most 24, so is every entry. Even with ``P = 32``
the top stage therefore needs the child ranks ``c_0`` to ``c_23`` at most, and
PEDs for at most 24 parent ranks, those with a non-zero entry.

Lower stages. For positions ``k = t-1`` down to 0, each candidate computes
``e_k`` from its own symbols above ``k``, slices both dimensions and adds the
position's PED to its metric.

The list is the set of filled slots with their symbol vectors and metrics.

Counter-hypotheses
------------------

The list minimum ``M`` is the candidate of smallest metric, ties to the lowest
slot. Its cancelled observations ``e_k(M)`` are computed with its own symbols.

A flip path exists for every sent bit (position ``k``, dimension and label bit
``c_i``). Bit ``b_(2i)`` of a position is the real part's ``c_i`` and
``b_(2i+1)`` the imaginary part's, so a 1024-QAM position has ten flip paths,
five per dimension. A flip path takes ``M``'s symbols above ``k``. At position
``k`` it keeps ``M``'s value in the other dimension and replaces the flipped
dimension's value by the PAM value whose bit ``c_i`` differs from ``M``'s,
minimizing ``|E - R(k,k) s|`` over those values with ``E`` the dimension's part
of ``e_k(M)``, ties to the smaller ``s``. In a job with priors this value
``v1`` competes with a second value ``v2`` (see Priors), and the flip path
keeps the one of lower cost. Below ``k`` it slices every position again from its
own cancelled observations, as the lower stages do. Its metric is the saturated
sum of all its position PEDs, the ones above ``k`` being ``M``'s.

The hypothesis set is the list and the flip paths. The decision ``D`` is the
member of smallest metric. Ties go to the list first, lowest slot first, then to
flip paths in the order: position from ``rank-1`` down to 0, then the real
dimension's label bits from ``c0`` up to ``c4`` (as many as the modulation
has), then the imaginary dimension's. At a 1024-QAM position the order is
``b0, b2, b4, b6, b8, b1, b3, b5, b7, b9``. For every sent bit, ``lambda_D`` is
``D``'s metric and ``lambda_C`` the smallest metric among the members whose bit
differs from ``D``'s, read from each member's own symbols. Such a member always
exists. If ``D = M`` it is the bit's own flip path, and otherwise either ``M``
or that flip path differs from ``D``. The bit's metric difference is
``delta = lambda_C - lambda_D``, which is never negative.

Sent bits are every bit of every layer in single-user mode and the wanted
layer's bits in multi-user mode. In multi-user mode only the wanted layer has
flip paths.

Second flip value. With priors, the nearest value with ``c_i`` flipped can
contradict the prior of another bit of the same dimension, and that prior
would then decide the flipped bit's counter-hypothesis. For example, with an
all-zero channel every value has distance 0, ``M`` takes the sliced value -3
and the nearest value with ``c0`` flipped is 1, which can pay a sibling's prior
that ``M`` does not. The flip path of bit ``c_i`` at position ``k`` therefore
also scores ``v2``, the value whose label has ``c_i`` flipped from ``M``'s and
every other label bit ``c_j`` of the dimension equal to ``neg[2j + d]`` where
``nz[2j + d]`` is set and to ``M``'s ``c_j`` elsewhere. With
``cost(v) = min(MET_MAX, PED(E - R(k,k) v) + pen_k(v, d))`` the flip path takes
``v2`` when ``cost(v2) < cost(v1)`` and ``v1`` otherwise, so a job whose priors
are all zero detects exactly as without priors. The other dimension keeps
``M``'s value and its penalty.

Rank 1
------

Single-user rank 1 uses maximal-ratio combining and no search. With ``E`` one
part of ``z_0`` and ``R = R(0,0)``, each PAM value has the metric
``m(s) = PED(E - R s) + pen_0(s, d)`` for dimension ``d`` of the part. The dimension's decision is the value of smallest
``(m(s), s)``, and each of its label bits gets ``delta`` as the smallest ``m(s)``
over the values whose bit differs from the decision's, minus ``m(decision)``.

SFBC
----

SFBC jobs carry two transmit ports with the Alamouti code of equation (6) of
*Unified Multi-Mode Signal Detector for LTE-A Downlink MIMO System* (section
III.C). Consecutive REs ``2i`` (even) and ``2i+1`` (odd) of a job form a pair
and share one channel group, because the group size is even. Both symbols use
the modulation of layer 0.

The QR makes two factorizations per group from the same scaled columns ``A``,
with the group shift computed over columns 0 and 1 and without sorting:
``F_even`` of ``[A_0 A_1]`` and ``F_odd`` of ``[A_1 A_0]``, as in equation (7).
Each RE is rotated with its own factorization. The even RE's unknowns at
positions 0 and 1 are ``x1`` and ``-conj(x2)``, and the odd RE's are ``conj(x1)``
and ``x2``. With ``z``, ``R`` the even RE's values at positions 0 and 1 and
``z'``, ``R'`` the odd RE's, which are positions 2 and 3 of the record and of
the odd RE's rotated vector:

* ``x2``, real part ``s``: ``m(s) = PED(Re z_1 + R(1,1) s) + PED(Re z'_1 - R'(1,1) s)``
* ``x2``, imaginary part ``s``: ``m(s) = PED(Im z_1 - R(1,1) s) + PED(Im z'_1 - R'(1,1) s)``

Each sum saturates at ``MET_MAX``. The decision ``x2`` takes the smallest
``(m(s), s)`` per part. Cancellation follows equation (12):
``u = z_0 - R(0,1) * (-conj(x2))`` and ``u' = z'_0 - R'(0,1) * x2``, exact. Then

* ``x1``, real part ``s``: ``m(s) = PED(Re u - R(0,0) s) + PED(Re u' - R'(0,0) s)``
* ``x1``, imaginary part ``s``: ``m(s) = PED(Im u - R(0,0) s) + PED(Im u' + R'(0,0) s)``

and ``x1`` is decided the same way. The deltas of each part's bits are formed as
for rank 1 from these summed metrics. In a job with priors the even RE's
penalties ``pen_0(s, d)`` are added to x1's summed metrics before its decision.
x2's decision for the cancellation above stays distance-only, and x2's sent
values are decided again from x2's summed metrics plus the odd RE's penalties.
An RE's prior group therefore applies to the symbol that it sends. This keeps the order of the successive
cancellation of equations (11) to (13) but replaces their equal-gain sums by
squared Euclidean distances. The even RE sends ``x1``'s bits and the odd RE
sends ``x2``'s.

When a pair has no odd RE (the job ends on an even RE), or its odd RE is a fill
RE, the odd RE's ``z'`` and ``R'`` are taken as zero. Its terms are then zero and
the even RE is detected alone.

LLRs
----

For every sent bit with metric difference ``delta`` and no prior of its own
(``nz = 0``, which covers every bit of a job without priors):

* ``G = min(65535, rnd(NVI_M * LLR_SCALE, 16))``, per group and job, with
  ``LLR_SCALE`` the job's unsigned scale with 8 fraction bits.
* ``T = NVI_E + 26 - s - 2 g`` (Metric scale).
* ``v = rnd(delta * G, T)`` for ``T >= 1``, and ``delta * G * 2^(-T)`` for
  ``T <= 0``.
* The magnitude is ``min(LLR_CLIP, max(1, v))``.
* The LLR is the magnitude when the decision's bit is 0 and its negative when it
  is 1, as a signed 8-bit value.

The result approximates ``LLR_SCALE / 256`` times the max-log LLR
``(lambda_C - lambda_D) / sigma^2``. Such an LLR is never zero and its sign
always matches the decision, so an exact tie, an all-zero channel or a zero
noise weight gives magnitude 1.

A bit with a prior of its own (``nz = 1``) sends its extrinsic value. In
max-log the bit's own penalty ``p`` sits on exactly one side of its metric
difference, so we take it out in the metric domain before scaling:

* ``x = (dec ? -delta : delta) - (neg ? -p : p)``, a signed value of 29 bits,
  positive for bit 0.
* ``v = min(LLR_CLIP, rnd(|x| G, T))`` for ``T >= 1``, and
  ``min(LLR_CLIP, |x| G 2^(-T))`` for ``T <= 0``, with no floor.
* The LLR is ``v`` for ``x > 0``, ``-v`` for ``x < 0`` and 0 for ``x = 0``.

The extrinsic value may disagree with the decision, and it is 0 when the
channel says nothing about the bit: a zero noise weight, an all-zero channel
or an exact tie. Sending the a posteriori value minus the prior in LLR units
would send the prior back inverted in those cases (design review P1). For
example a bit with prior +100 of a group with ``NVI_M = 0`` has
``delta = p``, ``dec = 0`` and ``x = 0``.

Fill REs
--------

A fill RE is a slot that the input aligner inserts to close a job that its
stream cut short. It has no received vector, no factorization and no priors. Its rotated
vector and R are zero, and it goes through its job's normal detection. Every LLR
it sends therefore has magnitude 1, except at an odd position of an SFBC job:
there it completes the pair as a zero RE, the even RE is detected alone, and the
fill RE sends ``x2``'s LLRs as detected from the even RE alone.

Default L vectors
-----------------

Each entry is at most ``P`` and each vector sums to at most 24. The reset values
of the descriptor registers are below. The 256-QAM vector was chosen among
eleven disc-shaped vectors of 24 extensions by the floating-point model on 2x2
256-QAM. All were within 0.04 dB of exact max-log at a BER of 1e-2, and this one
decided the fewest bits differently from exact max-log. The 1024-QAM vector is
chosen the same way, among disc-shaped vectors of 24 extensions, by the
floating-point model on 2x2 1024-QAM.

==========  =====================================================
Modulation  L
==========  =====================================================
QPSK        [2, 2]
16-QAM      [4, 4, 4, 4]
64-QAM      [5, 5, 3, 3, 2, 2, 0, 0]
256-QAM     [6, 5, 4, 3, 3, 2, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0]
1024-QAM    [6, 6, 4, 4, 2, 2], then 26 zeros (entries 6 to 31)
==========  =====================================================
