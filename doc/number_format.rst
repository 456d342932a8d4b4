Number format
=============

This specification fixes every width, rounding and saturation point of the
datapath, from the 16-bit input samples to the signed 8-bit LLRs. The RTL and
the transaction-level reference model both implement it bit for bit, so every
LLR byte and every statistic of a job is defined here. Where an operation is
listed as a sequence, the sequence is part of the definition, because a
saturation in the middle of it changes the result.

Conventions
-----------

All quantities are two's complement integers. A quantity is described by its
width and the weight of its least significant bit (LSB). ``sN`` is a signed
N-bit integer and ``uN`` an unsigned one. Products and sums are exact unless a
rounding step is written.

The following operators are used throughout.

.. list-table::
   :header-rows: 1

   * - Operator
     - Definition
   * - ``rs(x, k)``, k > 0
     - ``floor((x + 2^(k-1)) / 2^k)``, round half up (toward plus infinity)
   * - ``rs(x, k)``, k <= 0
     - ``x * 2^(-k)``, exact
   * - ``sat_s(x, N)``
     - ``x`` clamped to ``[-2^(N-1), 2^(N-1) - 1]``
   * - ``sat_u(x, N)``
     - ``x`` clamped to ``[0, 2^N - 1]``
   * - ``msb(x)``
     - position of the most significant one of a positive ``x`` (bit 0 is 0)
   * - ``abs1(x)``
     - ``x`` for ``x >= 0``, ``-x - 1`` otherwise (the bitwise complement)

A complex quantity applies every operator to its real and imaginary parts
separately. A saturation event is a real value that ``sat_s`` or ``sat_u``
actually changed. Each event is counted once in the job's saturation count,
subject to the rules of the section Statistics. The products of complex
values are always formed exactly, summed exactly, and only then rounded.

Input and signal levels
-----------------------

Channel estimates ``h`` and received samples ``y`` are ``s16`` with LSB
``2^-15``, so full scale is 1.0. The block expects the front end's gain control
to hold each user's antenna-domain channel at an average entry power near
``2^-12`` of full scale (RMS ``2^-6``), within about 6 dB. The formats below
leave at least 9 dB of headroom above that level, and every value that leaves
the range is saturated and counted.

The noise variance ``N0`` of the descriptor is ``u32`` with LSB ``2^-30``, in
units of full-scale power per antenna. It is the same quantity as the Gram
entries below, so it is added to the Gram diagonal without scaling.

Interference vectors have the format and scaling of the channel estimates. An
interferer received at a user's power therefore gives a vector at a user's
level, which uses exactly the range of a channel estimate, and every rule of
this specification for the nominal level holds for it. The section Strong
interferers gives what a stronger one does.

The channel estimates of every channel set have this format and scaling. Each
matrix is built from the estimates of one set, so channel sets change no
width, rounding or saturation point of this specification.

Beamspace FFT
-------------

In beamspace mode each lane's 64 antenna samples ``x[0..63]`` are transformed
by a radix-2 decimation-in-frequency FFT of six stages. The array is updated in
place. In stage ``s`` (1 to 6), with half span ``D = 2^(6-s)``, every pair
``a = x[n0 + n]``, ``b = x[n0 + n + D]`` with ``n0`` a multiple of ``2D`` and
``0 <= n < D`` becomes::

   x[n0 + n]     = sat_s(rs(a + b, sigma_s), 20)
   x[n0 + n + D] = sat_s(rs((a - b) * tw(n * 2^(s-1)), 14 + sigma_s), 20)

The twiddle ``tw(k)`` is ``(round(16384 cos(2 pi k / 64)),
round(-16384 sin(2 pi k / 64)))`` with ``round(v) = floor(v + 0.5)``, a pair
of ``s16`` values with LSB ``2^-14``. Inputs enter stage 1 multiplied by 4, as
``s20`` values with LSB ``2^-17``, so the stages carry two guard bits below the
input's LSB (section Accuracy gives their reason). The scaling schedule is
``sigma = (1, 0, 1, 0, 1, 0)`` for stages 1 to 6, a total gain of 1/8.
Because ``F / 8`` is unitary for a 64-point transform, the Gram matrix, the
noise variance and the LMMSE matrix keep their antenna-domain scale, and the
regularization term needs a scale factor of exactly one in beamspace mode.

The output of the transform is ``sat_s(rs(x[k], 2), 16)`` at cycle ``k`` of
the frame, which is beam ``bitrev6(k)``. Nothing downstream restores the
order. Saturation events at every stage and at the output are counted.

In antenna mode the FFT passes each sample through unchanged, with the same
latency as in beamspace mode.

Variable-point operands
-----------------------

The equalizer and the bias engine convert each complex operand ``(re, im)`` of
16 bits to a variable-point value with 12-bit mantissas and one 3-bit exponent
shared by both parts. The exponent ``e`` is the smallest value in ``0..7`` for
which both ``re >>> e`` and ``im >>> e`` lie in ``[-2048, 2047]``, and the
mantissas are ``re >>> e`` and ``im >>> e`` (arithmetic shift, so truncation
toward minus infinity). A product of two variable-point values multiplies the
mantissas (12 x 12 bits), forms the complex sum, and shifts the result left by
the sum of the two exponents, which returns it to the fixed-point grid of the
two original operands exactly.

Basepoint unit
--------------

The basepoint unit works on the rows ``h_b`` (columns 0 to ``M - 1`` at
antenna ``b``) of its H frames, as they leave the FFT. ``M`` is the build's
number of user slots, 8 in the 8-user builds and 16 in the 16-layer build. A
job has ``C = U + K`` active columns: the channel estimates of its ``U``
users, then its ``K`` interference vectors. Columns at or above ``C`` are
padded and carry zeros. The four phases are defined in the array's own scale,
``A = 64 G``, so that a nominal pivot is near 1.0.

Gram and regularization
~~~~~~~~~~~~~~~~~~~~~~~

For ``i >= j``::

   G[i][j] = sum over b of conj(h_b[i]) * h_b[j]        exact, LSB 2^-30
   G[i][i] = G[i][i] + l[i]                             active columns only, i < C

The loading ``l[i]`` is the noise variance ``N0`` in a job without soft input
and is given in the section Soft input otherwise. The sum over the antennas
cannot overflow 40 bits, and the loaded diagonal fits in 41. The Cholesky
input, ``s24`` with LSB ``2^-20``, is ``A[i][j] = sat_s(rs(G[i][j], 4), 24)``
for active columns. For every padded column ``i >= C`` the row is replaced by
a unit diagonal: ``A[i][i] = 2^20`` and ``A[i][j] = 0``. The diagonal is real, and its imaginary part is neither
stored nor updated.

Cholesky
~~~~~~~~

The lower factor ``L`` with ``A = L L^H`` is computed column by column, for
``j = 0`` to ``M - 1``:

1. The pivot ``d`` is ``A[j][j]``. If ``d < 2^6`` (``2^-14``), ``d`` is set to
   ``2^6``, and the event is counted as a floored pivot when ``j < C``.
2. ``r[j] = rsqrt(d)``, ``u25`` with LSB ``2^-17``, as defined below.
3. For ``i > j``: ``L[i][j] = sat_s(rs(A[i][j] * r[j], 17), 24)``, LSB
   ``2^-20``.
4. For ``i > j`` and ``j < k <= i``, in increasing ``k``:
   ``A[i][k] = sat_s(A[i][k] - rs(L[i][j] * conj(L[k][j]), 20), 24)``. On the
   diagonal (``k = i``) only the real part ``|L[i][j]|^2`` is formed.

Every pivot is at least ``2^-14``, so every ``r[j]`` is finite and the
diagonal of ``L``, ``1 / r[j]``, stays positive. ``L[j][j]`` itself is never
needed. The floor is far below the pivots of a regularized channel at the
nominal level, so it acts only on rank-deficient matrices, such as two users on
one beam or an interference vector equal to a user's channel estimate, with
zero noise variance.

An all-zero interference vector leaves the pivot ``rs(N0, 4)`` alone, which is
floored and counted when ``N0`` is below 1016 (in its LSB of ``2^-30``), as at
30 dB SNR. Every other entry of its row and column is zero, so the users' W
entries, terms and saturation events are exactly those of the same job
without that vector.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

``rsqrt(d)`` for ``2^6 <= d < 2^23`` (LSB ``2^-20``) normalizes ``d`` to
``m`` in ``[1, 4)`` and refines a table seed with two Newton steps::

   p  = msb(d)                         6..22
   s  = floor((p - 20) / 2)            -7..1
   m  = d * 2^(2 - 2s)                 u24, LSB 2^-22, in [2^22, 2^24)
   y  = SEED[m >> 18]                  u17, LSB 2^-16
   repeat twice:
     a = rs(y * y, 16)                 LSB 2^-16
     b = rs(m * a, 22)                 LSB 2^-16
     c = 3 * 2^16 - b                  LSB 2^-16
     y = rs(y * c, 17)                 LSB 2^-16
   r  = y * 2^(1 - s)                  u25, LSB 2^-17

The seed table has 48 entries, for index ``i`` from 16 to 63:
``SEED[i] = round(2^16 / sqrt((i + 0.5) / 16))``. No step can overflow, and
none saturates.

Forward substitution
~~~~~~~~~~~~~~~~~~~~

For every antenna row ``b``, with ``v[i] = conj(h_b[i])``, the unit solves
``L z = v``. The running sum ``acc`` is ``s24`` with LSB ``2^-23`` and ``z`` is
``s16`` with LSB ``2^-16``. For ``i = 0`` to ``M - 1``::

   acc = sat_s(v[i] * 2^8, 24)               v[i] exact, so an imaginary part of -2^15 clips here
   for k = 0 .. i-1:  acc = sat_s(acc - rs(L[i][k] * z[k], 13), 24)
   z[i] = sat_s(rs(acc * r[i], 24), 16)

Back substitution
~~~~~~~~~~~~~~~~~

For every antenna row ``b`` the unit solves ``L^H w = z``. The running sum and
``w`` are ``s24`` with LSB ``2^-20``. For ``i = M - 1`` down to ``0``::

   acc = z[i] * 2^4
   for k = M-1 .. i+1 (decreasing):  acc = sat_s(acc - rs(conj(L[k][i]) * w[k], 20), 24)
   w[i] = sat_s(rs(acc * r[i], 17), 24)

``w`` is in the array's scale, and ``W = G^-1 H^H = 64 A^-1 H^H``, so ``w`` with
LSB ``2^-20`` is the W entry with LSB ``2^-14`` in true scale. The stored entry
of antenna ``b`` and column ``u`` is ``W[b][u] = sat_s(rs(w[u], 6), 16)`` per
part, LSB ``2^-8``, range plus or minus 128. The range covers the entries of
a regularized matrix at the nominal level unless two users differ in a single
beam by about the noise amplitude, where a beamspace entry can reach
``1 / (2 sqrt(N0))`` and clips. Rows are stored and read in the order the
antennas arrived, which is beam order ``bitrev6(b)`` in
beamspace mode.

A rank-deficient matrix (two users on one beam with zero noise variance) is
kept finite by the pivot floor, but the entries of the affected users clip,
and the clips are counted. These users are unresolved (section Bias engine,
Unresolved users).

With interference vectors, ``W`` is the joint LMMSE matrix of the users and the
interference streams. Its columns ``u < U`` are the IRC filter of the users,
``Hu^H (Hu Hu^H + Hi Hi^H + N0 I)^-1`` in true scale, with ``Hu`` the users'
channel estimates and ``Hi`` the interference vectors. Its columns ``U`` to
``C - 1`` are formed like the others, and no later unit uses them.

Bias engine
-----------

For each user ``u < U`` the bias engine accumulates, with half variable-point
complex MACs on ``W[b][u]`` and ``h_b[u]``::

   mu_acc = sum over b of Re(vp(W[b][u]) * vp(h_b[u]))        exact, LSB 2^-23
   mu     = rs(mu_acc, 7) clamped to [1, 2^16 - 1]             u16, LSB 2^-16

The bias of a user that the format resolves lies between 0 and 1 up to the
rounding of the sum, so the clamp of ``mu`` removes only that rounding error
near its ends. A user whose bias leaves the range by more is unresolved
(section Unresolved users), and its SINR term is not formed from ``mu``. The
clamp is not a saturation event, and neither end of it is counted. Both terms below use
the reciprocal ``recip(x)`` of a ``u16`` value ``x >= 1`` (LSB ``2^-16``),
which returns the pair ``(T, p)``. A table seed is refined by one Newton
step::

   p  = msb(x)
   n  = x * 2^(15 - p)                bit 15 set, LSB 2^-16
   T0 = RECIP[(n >> 7) & 255]         u16, LSB 2^-15
   d  = 2^32 - n * T0                 LSB 2^-31
   T  = rs(T0 * d, 24)                u24, LSB 2^-22

with ``RECIP[i] = round(2^24 / (i + 256.5))`` for ``i`` from 0 to 255, so that
``1 / x ~ T * 2^-(p + 7)`` in the value domain, with a relative error below
``2^-16``. The inverse bias and the SINR term are::

   (T, p)     = recip(mu)
   inv_bias   = sat_u(rs(T, p - 5), 16)                        LSB 2^-12
   (Tq, pq)   = recip(2^16 - mu)
   sinr       = rs(mu * Tq, 17 + pq)                           u22, LSB 2^-6

For a resolved user ``sinr`` approximates ``mu / (1 - mu)``, the
post-equalization SINR of the unbiased estimate. Its 22 bits hold every value the clamped ``mu`` can give
(up to about 48 dB), so it never saturates. ``inv_bias`` saturates at and
below a ``mu`` of 1/16, an SINR of about -12 dB. The terms of padded users
are zero. The terms of the interference columns ``U`` to ``C - 1`` are never
used, and the bias engine counts no event for them.

Unresolved users
~~~~~~~~~~~~~~~~

The term ``mu / (1 - mu)`` is the SINR of the estimate only while the stored
W is the LMMSE filter of the matrix up to rounding. Near a rank deficiency it
is not. A floored pivot loads its column far beyond ``N0``, and the rounding
of both substitutions, which the reciprocal of a small pivot amplifies,
dominates the W entries of the columns that share it. The filter row of such
a user then passes another column's symbol while ``mu`` stays near 1 or
leaves the range of a bias. The bias engine therefore measures, for each user
``u < U``, the gain of its filter row on the sum of the other active
columns::

   g_b[u]   = sum over j < C, j != u of h_b[j]                   exact, s20, LSB 2^-15
   x_acc[u] = sum over b of vp(W[b][u]) * vpg(g_b[u])             exact, s44, LSB 2^-23
   x[u]     = sat_s(rs(x_acc[u], 11), 16)                         per part, LSB 2^-12

The product is the full complex product, and ``vpg`` is the variable-point
conversion of the section Variable-point operands with the exponent in
``0..8``, so that it takes the 20-bit parts of ``g``. The columns of the sum
include the interference vectors. In a soft-input job the part of ``x`` that
the effective channel of the unit columns does not account for is::

   Tc[u][j] = sat_s(rs(-w_j[u], 8), 16)                           per part, LSB 2^-12
   d[u]     = x[u] - sum over j < C, j != u of Tc[u][j]           exact, s21 per part

``Tc[u][j]`` equals ``T[u][j]`` for the users' columns (section Effective
channel and noise term) and is formed the same way for the interference
columns.

A user ``u < U`` is unresolved at the basepoint when any of the following
holds:

1. Its own pivot was floored in step 1 of the Cholesky factorization.
2. ``rs(mu_acc, 7) > 2^16 + 2^12``, a bias above ``1 + 2^-4``.
3. In a job without soft input, with ``mu`` the clamped value,
   ``2^6 (Re(x)^2 + Im(x)^2) > max(mu (2^16 - mu), 2^28)``.
4. In a soft-input job, with ``n[u]`` the value of the formula of the section
   Effective channel and noise term before any replacement,
   ``Re(d)^2 + Im(d)^2 > max(2^4 n[u], 2^22)``.

In value terms, test 3 finds the other columns' gain ``|x|^2`` above both
``4 mu (1 - mu)``, four times the noise and interference that the term
assumes, and 1/4, which places another column's symbol within 6 dB of the
user's own. Test 4 asks the same of the gain that the cancellation does not
know of, against four times the noise term and the same 1/4. The floor of
1/4 keeps both tests clear of the rounding of W at the nominal level on
nearly every channel of ``make study``, whose counts of unresolved users the
README gives under Measured results.

In a job without soft input an unresolved user takes ``sinr = 0``. In a
soft-input job it takes the largest noise term, ``n[u] = 2^24 - 1`` (section
Effective channel and noise term). Its ``inv_bias``, and in a soft-input job
its ``mu`` and ``T`` entries, are formed as for any other user. No test is a
saturation event, and no saturation of ``x`` or of ``Tc`` of an interference
column is counted.

Test 1 holds for a floored user at every noise variance. Tests 3 and 4 hold
for a user whose row passes the symbols of the other columns, floored or not,
at more than a quarter of its own power, once its term would claim more than
four times what that gain allows. Test 2 holds for a bias that only the
rounding of an unresolved filter gives. The term of a user that no test
finds is formed as above and is bounded by nothing else. Two columns of
opposite gain can cancel in ``x``, and a lane between a basepoint where the
user is unresolved and one where it is resolved takes the interpolated term
of both.

Interpolation
-------------

Lane ``l`` between basepoint lanes ``a`` and ``b`` takes the weight index
``n = l - a`` over the stride ``S = b - a`` (5 or 15) and the integer weight
``c = round(1024 n / S)``. Every interpolated value (each part of each W entry,
each inverse bias and each SINR term) is::

   V_l = rs((1024 - c) * V_a + c * V_b, 10)

This is a convex combination, so it never saturates, and ``c = 0`` or
``c = 1024`` returns a basepoint value exactly. A basepoint lane uses its own
values. A valid lane past the last basepoint of a partial group uses that
basepoint's values.

.. list-table:: Interpolation weights ``c``
   :header-rows: 1

   * - Stride
     - n = 0 .. S
   * - 5
     - 0, 205, 410, 614, 819, 1024
   * - 15
     - 0, 68, 137, 205, 273, 341, 410, 478, 546, 614, 683, 751, 819, 887,
       956, 1024

Equalizer
---------

Each lane forms, for every user ``u < U``::

   x_acc[u] = sum over b of vp(W_l[b][u]) * vp(y_b)             exact, LSB 2^-23
   x[u]     = sat_s(rs(x_acc[u], 10), 16)                       LSB 2^-13

The accumulator needs 40 bits and cannot overflow in 64 terms, so the order of
the antennas does not matter. A term is gated, contributing zero, when both::

   mag(y_b)       < thr_data
   mag(W_l[b][u]) < thr_matrix

hold, with ``mag(v) = max(abs1(re), abs1(im))`` on the 16-bit fixed-point
values and the descriptor's ``u16`` thresholds in the same LSB as the value
compared. Zero thresholds therefore gate nothing. The FR1 build has no gating.
The W entries of columns at or above ``U``, interference columns included, are
masked like those of padded users. Their MACs are not performed, are not
counted as gated and give no estimate.

LLR unit
--------

For each user ``u`` of a lane, with the lane's interpolated terms::

   z  = sat_s(rs(x * inv_bias, 12), 16)                         LSB 2^-13
   v  = sat_s(rs(z * C_Q, 15), 16)                              LSB 2^-10
   g  = rs(sinr * K_Q, 14)                                      u24, LSB 2^-6

``v`` is the estimate on the constellation's odd-integer grid, and ``g`` the
LLR scale. For each axis (I and Q), with ``m = Q / 2`` bits per axis::

   t_0 = v
   t_k = A_k * 2^10 - abs(t_(k-1))      k = 1 .. m-1, s17, A_k = 2^(m - k)
   LLR = sat_s(rs(t_k * g, 14), 8)

Bit ``2k`` of the symbol takes ``t_k`` of the I axis and bit ``2k + 1`` that of
the Q axis, which is the bit order of 3GPP TS 38.211, section 5.1. A positive
LLR favours a 0 bit. The LLR is in units of 1/4 of the natural-log likelihood
ratio, from the max-log approximation ``4 SINR t / c^2`` with
``c^2`` the constellation's normalization.

.. list-table:: Modulation constants
   :header-rows: 1

   * - Modulation
     - Q
     - ``C_Q`` (u16, LSB 2^-12, ``round(4096 c)``)
     - ``K_Q`` (u16, LSB 2^-14, ``round(16384 * 4 / c^2)``)
   * - QPSK
     - 2
     - 5793
     - 32768
   * - 16-QAM
     - 4
     - 12953
     - 6554
   * - 64-QAM
     - 6
     - 26545
     - 1560
   * - 256-QAM
     - 8
     - 53405
     - 386

Soft input
----------

In a soft-input job the LLR unit works on each user's estimate after the
expected symbols of the other users have been subtracted, and it takes the
SINR of each resource element from the variance that the priors leave. The
basepoint unit loads each matrix column with its own precision and forms the
effective channel ``T = W H`` of the filter and a noise term ``n`` per user. The lane side maps each prior to a soft symbol,
subtracts the cancellation term from the equalizer output and forms the
SINR. Every value of a job without soft input is the value given by the
sections above, and the value units of ``T`` and ``n`` are those of the
estimate ``x``, in which each user's symbol has unit power.

The fixed delay of every frame and end-of-job token on its way to the LLR
unit (architecture specification, Soft input) changes no value.

Precision and loading
~~~~~~~~~~~~~~~~~~~~~

The precision ``r[u]`` of each user ``u < U`` is read from the prior header
as ``u16`` with LSB ``2^-8``, from 1.0 to 255.996. Interference columns have
no precision and take ``r[c] = 256`` (1.0). The loading of each active column
``c < C`` is::

   l[c] = rs(N0 * r[c], 8)                                     u40, LSB 2^-30

A job without soft input takes ``r[c] = 256`` for every column, so ``l[c]``
equals ``N0`` exactly.

The floor's addition ``f[j]`` of column ``j`` is ``2^6 - d`` when the pivot
``d`` of step 1 of the Cholesky factorization is floored and zero otherwise,
``u24`` with LSB ``2^-20``. Its total loading in the array is::

   lambda[j] = l[j] + 16 * f[j]                                u41, LSB 2^-24 in the array scale

The array factors ``A_f``, the Cholesky input with the floor's additions on
its diagonal, and the effective channel of its filter is
``T = W H = I - A_f^-1 diag(lambda)``, with ``A_f`` and ``lambda`` in the
array scale and up to the rounding of the Cholesky input. The unit columns
give it without a divide. ``T[u][j]`` is the part of user ``j``'s symbol
in user ``u``'s estimate, row ``u`` and column ``j``.

Unit columns
~~~~~~~~~~~~

In a soft-input job both substitutions take ``C`` unit columns after the 64
antenna rows, one for each active column ``j = 0`` to ``C - 1`` in increasing
order. A job without soft input takes none. Unit column ``j`` has the shift
``k_j = floor((18 - msb(lambda[j])) / 2)``, and ``k_j = 0`` when
``lambda[j]`` is zero. It enters the forward substitution with the initial
value::

   acc = sat_s(rs(lambda[j], 1 - k_j), 24)     for i = j
   acc = 0                                     for i != j

in place of ``sat_s(v[i] * 2^8, 24)``, and the back substitution with::

   acc = sat_s(rs(z[i], k_j - 4), 24)

in place of ``z[i] * 2^4``. Every other step of both substitutions is the
same as for an antenna row. The forward substitution therefore solves
``L z = 2^k_j lambda[j] e_j``, whose solution has a norm of at most
``2^k_j sqrt(lambda[j])`` with ``lambda[j]`` taken as a value in the array
scale. That is below 0.18 for every ``lambda[j]``, and the back substitution
removes the factor ``2^k_j``. The forward initial value saturates only for
a loading of 16 or more in the array scale, where the Cholesky input's
diagonal has saturated already. The result ``w_j[i]`` of the back
substitution, ``s24`` with LSB ``2^-20``, is entry ``i`` of column ``j`` of
``A_f^-1 diag(lambda) = I - T``::

   w_j[i] = delta(i, j) - T[i][j]

No W entry is formed from a unit column, and no conjugate is taken. The
entry of row ``u`` of unit column ``j`` gives ``T[u][j]``. For ``u != j`` the
entries are bounded by ``|T[u][j]| <= sqrt(lambda[j] / lambda[u]) / 2``,
which is ``sqrt(r[j] / r[u]) / 2`` and below 8 when no pivot is floored.

Effective channel and noise term
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bias engine keeps, for each user ``u < U`` and each other user
``j < U``, ``j != u``::

   T[u][j] = sat_s(rs(-w_j[u], 8), 16)                         per part, LSB 2^-12

The range of plus or minus 8 holds every ratio of the users' precisions. The
noise term ``n[u]`` is the variance of the noise and of the interference
columns in user ``u``'s estimate. Its first part is formed from the stored
W entries, which are the filter the equalizer applies, and its second from
the unit columns of the interference vectors::

   S[u] = sum over b of (Re(W[b][u])^2 + Im(W[b][u])^2)        exact, u38, LSB 2^-16
   P[u] = sum over c = U .. C-1 of (Re(w_c[u])^2 + Im(w_c[u])^2)   exact, u50, LSB 2^-40
   n[u] = sat_u(rs(N0 * S[u] + 2^6 * P[u], 24), 24)            u24, LSB 2^-22

``N0 * S[u]`` needs 70 bits and may be formed over two pipeline stages. The
range of ``n``, 4.0, is 16 times the largest noise term of the LMMSE filter
with equal precisions, ``mu (1 - mu) <= 1/4``, which leaves room for
precisions that differ between users.

A user that is unresolved at the basepoint (section Unresolved users), a
user whose own pivot is floored among them, takes the largest noise term,
``n[u] = 2^24 - 1``, in place of the value above. Its ``mu``, ``T`` entries
and ``S[u]`` are dominated by rounding, and their quotient says nothing of
the element. With the largest term, every lane that takes this basepoint
with interpolation weight ``w`` has ``n_l[u] >= 4 w``, so the per-element
SINR of that user stays near zero there, as the SINR term of a job without
soft input, which is zero for the same user, does. The replacement is not a
saturation event. A saturation of ``n[u]`` by the formula above is counted,
whether or not the value is then replaced.

Terms of the bias engine
~~~~~~~~~~~~~~~~~~~~~~~~

In a soft-input job the bias engine forms ``mu`` and ``inv_bias`` as in the
section Bias engine. The field of the SINR term carries ``mu`` itself,
zero-extended to 22 bits, and ``sinr`` is not formed. Beside these terms it
sends each user's ``T[u][j]`` and ``n[u]``.

.. list-table::
   :header-rows: 1

   * - Term of user ``u < U``
     - Format
     - Counted saturations
   * - ``inv_bias``
     - ``u16``, LSB ``2^-12``
     - as in a job without soft input
   * - ``mu``, in the field of the SINR term
     - ``u22``, LSB ``2^-16``, below ``2^16``
     - none
   * - ``T[u][j]``, ``j < U``, ``j != u``
     - ``s16`` per part, LSB ``2^-12``
     - every part
   * - ``n[u]``
     - ``u24``, LSB ``2^-22``
     - yes

Terms of padded users are zero. ``T`` and ``n`` are interpolated per part by
the rule of the section Interpolation, which gives ``T_l[u][j]``, ``n_l[u]``
and ``mu_l[u]`` for each lane, and never saturates. The interpolated ``mu_l``
is at least 1 and below ``2^16``.

Soft mapper
~~~~~~~~~~~

For each lane and each user ``j < U``, the ``Q[j]`` prior bytes (``s8``, 1/4
nat, positive favours 0) of the lane are mapped to the mean ``xh[j]`` and
variance ``e[j]`` of the symbol, taking the bits as independent. Byte ``q``
is bit ``q`` of the symbol in the bit order of the LLR unit, so bit ``2k`` is
bit ``k`` of the I axis and bit ``2k + 1`` bit ``k`` of the Q axis. A byte
``b`` gives the mean of the sign ``1 - 2 x bit`` and its variance from two
tables of 129 entries::

   t = TANH[b] for b >= 0, -TANH[-b] otherwise                 s14, LSB 2^-12
   s = SECH[abs(b)]                                            u13, LSB 2^-12

with ``TANH[i] = round(4096 tanh(i / 8))`` and
``SECH[i] = round(4096 / cosh(i / 8)^2)`` for ``i`` from 0 to 128. A byte of
plus or minus 39 or more gives ``t`` of plus or minus 4096 exactly, and one of
42 or more gives ``s = 0``.

The constellations of 3GPP TS 38.211, section 5.1, are nested. With
``m = Q / 2`` bits per axis and signs ``s_0`` to ``s_(m-1)`` of the axis's
bits, the axis value is ``s_0 a_0`` on the odd-integer grid, with
``a_k = 2^(m-1-k) - s_(k+1) a_(k+1)`` and ``a_(m-1) = 1``. Each axis takes its
own ``t_k`` and ``s_k``::

   a_(m-1) = 2^12
   a_k     = 2^(m-1-k+12) - rs(t_(k+1) * a_(k+1), 12)          k = m-2 .. 0, u16, LSB 2^-12
   mean    = t_0 * a_0                                         exact, s29, LSB 2^-24
   var     = sum over k of s_k * rs(a_k * a_k, 12)             exact, u33, LSB 2^-24

The mean of a level ``a_k`` lies between 1 and ``2^(m-k) - 1``, and the
variance of the axis is the sum of ``(1 - t_k^2) a_k^2`` over its bits, which
has no negative term. The soft symbol is::

   xh[j] = rs(mean * N_Q, 25 + m)                              s16 per part, LSB 2^-14
   e[j]  = rs((var_I + var_Q) * V_Q, 24 + 2m)                  u16, LSB 2^-14

Neither can overflow. Zero priors give ``xh = 0`` and ``e = 1.0`` exactly,
and priors of 42 or more in magnitude give the constellation point and
``e = 0``.

.. list-table:: Soft mapper constants
   :header-rows: 1

   * - Modulation
     - m
     - ``N_Q`` (u16, ``round(2^(15+m) / c)``)
     - ``V_Q`` (u16, ``round(2^(14+2m) / c^2)``)
   * - QPSK
     - 1
     - 46341
     - 32768
   * - 16-QAM
     - 2
     - 41449
     - 26214
   * - 64-QAM
     - 3
     - 40450
     - 24966
   * - 256-QAM
     - 4
     - 40211
     - 24672

Here ``c^2`` is 2, 10, 42 or 170, the constellation's normalization.

Cancellation and interference power
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each valid lane and user ``u < U``, with the lane's interpolated terms
and the soft symbols of the lane's other users, the sums are exact and are
rounded once, so the order of their terms does not matter::

   cancel_acc = sum over j < U, j != u of T_l[u][j] * xh[j]     exact, s35, LSB 2^-26
   cancel     = rs(cancel_acc, 13)                              exact, s22, LSB 2^-13
   xs         = sat_s(x - cancel, 16)                           LSB 2^-13
   npi        = 2^16 * n_l[u]
                + sum over j < U, j != u of (Re(T_l[u][j])^2 + Im(T_l[u][j])^2) * e[j]
                                                                exact, u50, LSB 2^-38

A user's own priors never enter its own estimate or ``npi``, so its LLRs are
extrinsic. The widths hold 7 other users with every ``T`` part at its bound
of 8 and the largest soft symbol of 256-QAM (``15 / sqrt(170)`` per part),
a term of at most about 129. With 15 other users the sum reaches about
``2^34.1`` of its LSB and the term about 276, so the 16-layer build widens
``cancel_acc`` to ``s36`` and ``cancel`` to ``s23`` (section The 16-layer
build), and neither is ever saturated.

Per-element SINR
~~~~~~~~~~~~~~~~

The SINR of the unbiased estimate is ``mu_l^2 / npi``. It is formed with the
reciprocal of the section Bias engine, applied to ``npi`` with
``n = floor(npi * 2^(15 - p))``, which truncates when ``p > 15``. Then
``1 / npi ~ Tn * 2^-(23 + pn)`` for the integer ``npi``, and::

   (Tn, pn) = recip(npi)
   a        = rs(mu_l * Tn, 16)                                 u24
   sinr     = rs(mu_l * a, pn - 5) clamped to [0, 2^22 - 1]     u22, LSB 2^-6

An ``npi`` of zero gives ``sinr = 2^22 - 1``. It needs a noise variance of
zero, a resolved user, and other users whose priors leave no variance or
whose ``T`` entries are zero. The clamp holds the SINR at
about 48 dB, the largest SINR term of a job without soft input, whose ``mu``
is clamped for the same reason. Users of a
line-of-sight channel at 30 dB SNR reach it in ordinary operation, so, like
the clamp of ``mu``, it is not a saturation event and neither end is
counted.

LLR unit with soft input
~~~~~~~~~~~~~~~~~~~~~~~~

In a soft-input job the LLR unit takes ``xs`` in place of ``x`` and the
``sinr`` above in place of the interpolated SINR term::

   z  = sat_s(rs(xs * inv_bias, 12), 16)                        LSB 2^-13
   g  = rs(sinr * K_Q, 14)                                      u24, LSB 2^-6

Every other line of the section LLR unit is unchanged.

With all priors zero and ``r = 1.0`` for every user, ``xs`` equals ``x`` and
``npi`` is close to ``mu (1 - mu)``, the variance that the LMMSE filter leaves,
so ``sinr`` is close to the term ``mu / (1 - mu)`` of a job without soft
input. The two agree only at the basepoint lanes and only up to rounding,
because between basepoints a job without soft input interpolates the SINR
term and a soft-input job interpolates ``mu``, ``T`` and ``n``.

Statistics
----------

A job's saturation count is the number of saturation events of its frames and
matrices. Events are counted only for valid lanes, active columns and active
users. In the FFT they are counted for the lanes of the frame's lane mask,
which in an H frame are the columns below ``C``. In the basepoint unit they
are counted for values whose columns are all below ``C``, the stored ``W``
entries included. In the bias engine, the equalizer and the LLR unit they are
counted for valid lanes and users below ``U``. Padded columns carry zeros and
a unit diagonal, so they never saturate or floor. In a soft-input job the
values of the unit columns are counted in the basepoint unit like those of
the antenna rows, ``T[u][j]`` and ``n[u]`` in the bias engine for users
below ``U``, and ``xs`` in the LLR unit for valid lanes and users below
``U``. The soft mapper, the interpolation, the cancellation term and ``npi``
never saturate, and the clamp of the per-element ``sinr`` is not counted.
The floored-pivot count is the number of floored pivots of the columns below
``C``, interference columns included. The gated count is the number of gated
complex MACs of valid lanes and users below ``U``.

Strong interferers
------------------

An interferer received 10 dB above a user's nominal power has an
antenna-domain RMS of about ``2^-6 * sqrt(10)``, 0.05 of full scale. The
widths and saturation points above treat it as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Point
     - Limit
     - Interferer 10 dB above a user
   * - input samples ``h`` and ``y``
     - full scale 1.0, 36 dB above the nominal RMS
     - room, 26 dB
   * - beamspace FFT output
     - 1.0 in one part of a beam, which a single plane wave reaches at an
       amplitude of 1/8 per antenna, 18 dB above the nominal RMS
     - room, about 8 dB for a line-of-sight interferer alone on its beam and
       less on a beam it shares with users, and any event is counted
   * - Gram sum
     - 40 bits, cannot overflow
     - room
   * - Cholesky input, diagonal
     - 8.0 in the array scale, 9 dB above the nominal pivot of 1.0
     - the interferer's diagonal, near 10, saturates at every basepoint, one
       counted event per basepoint and interference vector
   * - Cholesky input off the diagonal, ``L``
     - 8.0, and ``|A[i][j]|`` is at most ``sqrt(A[i][i] A[j][j])``, about 3.2
       for a user at 1.0 and the interferer at 10
     - room
   * - equalizer output ``x``
     - 4.0, and only the users' estimates are formed
     - room, also with the part of the interferer left in them (below)

The saturated diagonal states the interferer's power too low while its
coupling to the users is kept. In the block-inverse form of the IRC filter,
the part of an interferer with unclipped diagonal ``d`` that is left in each
user's estimate is then ``(d - 8) / 8`` times its coupling without any
rejection, about a quarter for ``d = 10``. The interferer is therefore
rejected only partly. Its pivot also falls by the clipped amount. When much
of the interferer's channel lies in the span of the columns before it (an
interferer near the direction of a user or of another clipped interferer, on
a user's beam in beamspace mode, or among the many columns of the 16-layer
build), the pivot can fall below ``2^-14`` and is floored and counted. The
back substitution then carries the error into every user, and the W entries
and terms of users far from the interferer can saturate as well. The section
Accuracy gives the SINR that remains.

An interferer received at a user's power never reaches these limits. Nor does
a stronger one when the front end's gain control holds every column,
interference vectors included, within the 6 dB of the nominal level that the
formats are designed for. An interferer 10 dB above the users then places the
users about 6 dB below the nominal level and the interferer about 4 dB above
it, where its diagonal is near 2.5.

The 16-layer build
------------------

The 16-layer build uses every width, rounding and saturation point of this
specification unchanged, apart from the exact sums over users of the section
Soft input, and it has neither the beamspace FFT nor gating. Only the number
of user slots ``M`` is 16, so the basepoint unit factors a 16 by 16 matrix
(136 entries in the lower triangle) and each substitution runs over 16 users.
Apart from the sums of the section Soft input, no value of the datapath is a
sum over users. The Cholesky update and both substitutions subtract up to 15
terms from a running value (7 in the 8-user builds), and each term is
saturated to 24 bits as it is subtracted, so no width grows with ``M``.

The quantities below follow the user count.

.. list-table::
   :header-rows: 1

   * - Quantity
     - 8-user builds
     - 16-layer build
   * - user index
     - 3 bits
     - 4 bits
   * - user count ``U``
     - 4 bits, 1 to 8
     - 5 bits, 1 to 16
   * - column count ``C``
     - 4 bits, 1 to 8
     - 5 bits, 1 to 16
   * - bits per symbol Q of all users
     - 32 bits
     - 64 bits
   * - saturation events of one frame in the LLR unit, at most
     - 1,536, or 1,792 with soft input
     - 3,072, or 3,584 with soft input
   * - ``cancel_acc``, ``cancel``
     - ``s35``, ``s22``
     - ``s36``, ``s23``
   * - ``npi``
     - ``u50``
     - ``u51``
   * - ``P[u]``
     - ``u50``
     - ``u51``

The count of saturation events takes 16 lanes, every user and 12 saturation
points a user (``z`` and ``v`` in both parts and up to 8 LLRs), and 2 more
with soft input (``xs`` in both parts). The sums of the section Soft input
are exact and grow with the number of users, which the last three
rows give.

Accuracy
--------

A NumPy study (``make study``) runs a bit-accurate model of this specification
(``dv/py/lup_format.py``) against a floating-point LMMSE detector with the
same basepoints and interpolation of the matrix and the inverse bias. It uses
8 line-of-sight and 8 non-line-of-sight seeded channel sets, 8 users at
256-QAM, 30 dB SNR and channel estimates with an error at the same SNR, and
compares each user's post-equalization SINR of the unbiased estimates. The
worst differences and the gains that have a target are given with it in the
README, Measured results. The other figures of this section come from
``make study``, and those of the threshold sweep from
``format_study.py --sweep``.

The 16-layer build was studied in the same way with 16 users in antenna mode,
with the seeds of the 8-user sets, at 30 dB SNR and 256-QAM. Every user meets
the accuracy target at both strides, so the build needs no widening.

The study set three choices of this specification. The FFT stages carry two
guard bits, without which the beamspace difference reached 0.44 dB. The
reciprocal is refined by a Newton step, because a 0.2% error of the inverse
bias alone costs about 0.2 dB at the 40 dB SINR of line-of-sight users. W is
stored with LSB ``2^-8``, because two users on almost the same beam drove W
past plus or minus 32 and cost 4 dB at LSB ``2^-10``.

Interference-rejection combining
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The study also runs jobs with interference vectors: 6 users and 2 interferers
in the 8-user builds, in both modes, and 12 users and 4 interferers in the
16-layer build, in antenna mode. The users are drawn as above, with the seeds
of the sets above, at 256-QAM and 30 dB SNR. Each interferer belongs to a
second cell. It has its own seeded channel of the set's kind (one dominant
path, or six spread paths), sends 256-QAM symbols and is received at the
users' nominal power (entry power ``2^-12``), and in a second run 10 dB above
it. Its channel estimate, with the users' estimation error, is its
interference vector. The float detector forms
``H^H (H H^H + G G^H + N0 I)^-1`` at the same basepoints and interpolates it
and the inverse bias as above. The format is also run without the
interference vectors (K = 0) on the same received data, and the gain is the
least, over the sets, of the rise of a set's mean SINR over that run.

With each interferer at a user's power, every user meets the accuracy target
against the float IRC detector, and the interference vectors raise the mean
SINR of every set. No value saturates and no pivot is floored.

The other sets gain least at stride 15, where the interpolation error of
their multipath channels limits the SINR of both detectors to about 10 dB.
The sets' mean SINR of the format lies in the ranges below.

.. list-table::
   :header-rows: 1

   * - Build, mode, stride
     - IRC, line of sight
     - K = 0, line of sight
     - IRC, other sets
     - K = 0, other sets
   * - 8 users, antenna, 5
     - 30.1 to 40.7 dB
     - 18.7 to 32.4 dB
     - 26.5 to 28.8 dB
     - 13.3 to 18.2 dB
   * - 8 users, beamspace, 5
     - 30.1 to 40.7 dB
     - 18.7 to 32.4 dB
     - 26.5 to 28.8 dB
     - 13.3 to 18.2 dB
   * - 8 users, antenna, 15
     - 27.8 to 38.4 dB
     - 18.7 to 30.5 dB
     - 9.4 to 12.0 dB
     - 8.1 to 10.0 dB
   * - 8 users, beamspace, 15
     - 27.8 to 38.3 dB
     - 18.7 to 30.5 dB
     - 9.4 to 12.0 dB
     - 8.1 to 10.0 dB
   * - 16 users, antenna, 5
     - 29.3 to 36.7 dB
     - 14.8 to 21.8 dB
     - 25.9 to 28.7 dB
     - 10.7 to 12.9 dB
   * - 16 users, antenna, 15
     - 28.9 to 34.6 dB
     - 15.0 to 21.5 dB
     - 9.2 to 12.8 dB
     - 7.5 to 8.8 dB

With each interferer 10 dB above a user's power, the figures below have no
target. The column of saturations gives the basepoint unit's events a
basepoint, averaged over the line-of-sight and the other sets. The beamspace
FFT saturated no value.

.. list-table::
   :header-rows: 1

   * - Build, mode, stride
     - Worst difference, line of sight
     - Worst difference, other sets
     - Gain, line of sight
     - Gain, other sets
     - Saturations a basepoint
   * - 8 users, antenna, 5
     - 33.7 dB
     - 30.7 dB
     - 7.41 dB
     - 0.66 dB
     - 2.00 and 1.32
   * - 8 users, beamspace, 5
     - 33.7 dB
     - 30.7 dB
     - 7.40 dB
     - 0.67 dB
     - 2.00 and 1.32
   * - 8 users, antenna, 15
     - 29.9 dB
     - 13.4 dB
     - 7.38 dB
     - -0.22 dB
     - 2.00 and 1.31
   * - 8 users, beamspace, 15
     - 30.0 dB
     - 13.4 dB
     - 7.44 dB
     - -0.21 dB
     - 2.00 and 1.31
   * - 16 users, antenna, 5
     - 54.7 dB
     - 36.8 dB
     - -26.20 dB
     - -8.29 dB
     - 1,501 and 2.45
   * - 16 users, antenna, 15
     - 54.7 dB
     - 21.8 dB
     - -25.95 dB
     - -11.13 dB
     - 1,498 and 2.42

Each interferer's diagonal clips at 8.0, as the section Strong interferers
gives. That is two events a basepoint in the line-of-sight sets of the 8-user
builds, whose interferers arrive at exactly their stated power, and fewer in
the other sets, whose interferers fade with their paths. The part of each
interferer left in the users' estimates costs users up to 34 dB against the
float detector in the 8-user builds, although the interference vectors still
raise the mean SINR of every line-of-sight set. In the 16-layer build the four
clipped interferers drive a pivot to the floor at most basepoints of the
line-of-sight sets (one floored pivot a basepoint on average), the errors
spread to every user, and a set's mean SINR falls up to 26 dB below that of
the same job without interference vectors. Interferers well above the users
therefore need the gain control of the section Strong interferers.

Gating thresholds
~~~~~~~~~~~~~~~~~

The cost of a pair of gating thresholds is the largest drop of any user's
SINR against the same fixed-point run without gating. Its gated share is the
number of gated complex MACs over all complex MACs of the active users, and
the least share of the 8 line-of-sight sets is reported. Both thresholds were
swept independently on a logarithmic grid (data 16 to 2,048, matrix 2 to
2,048, each also without a limit) over the line-of-sight sets in beamspace
mode at stride 5 (``format_study.py --sweep``). The table lists the pairs
that bound the trade-off.

.. list-table::
   :header-rows: 1

   * - Data threshold
     - Matrix threshold
     - Worst SINR cost
     - Least gated share
     - Mean gated share
   * - 64
     - 16
     - 0.024 dB
     - 0.2%
     - 0.8%
   * - 91
     - 32
     - 0.095 dB
     - 2.5%
     - 4.0%
   * - 128
     - 32
     - 0.48 dB
     - 4.4%
     - 7.4%
   * - 256
     - 64
     - 6.9 dB
     - 22%
     - 29%
   * - 724
     - 64
     - 12.0 dB
     - 45%
     - 52%

The recommended thresholds are 64 for the data and 16 for the matrix, the
first row of the table, and they cost 0.010 dB at stride 15. No pair of the grid
meets both gating targets. Within 0.1 dB at most 2.5% of the MACs are gated,
by data 91 and matrix 32, which leave no margin on these sets and are not
recommended for that reason. A least share of 40% is first reached at a cost
of 12 dB.

The reason is the leakage of the line-of-sight beams. The users arrive at
angles that fall between the beams of the 64-point FFT, so each user's energy
spreads over every beam, with a sidelobe amplitude that falls only in inverse
proportion to the distance in beams. The eight users together leave almost no
beam near the noise level (a data threshold of 32 alone gates about 1%). At a
post-equalization SINR near 40 dB, a cost of 0.1 dB allows the gated terms
about 56 dB less power than the signal, far below the leakage that any useful
thresholds remove.
