Raipur-ATTN numerics specification
==================================

Every value that the engine writes is defined here bit by bit. The RTL and
the reference model are both written from this document, and they must agree
on every bit of every output, NaN flags included.

Keys and values stay in their stored format until they meet a multiplier.
Every dot product is summed as an exact fixed-point integer after the
products are aligned to the largest one, and only the alignment truncates.
Softmax works in base 2 with an integer running maximum, so each rescale is an
exact power of two and is folded into the next rounding.

Notation
--------

- FP32 and BF16 are the IEEE 754 binary32 and the bfloat16 formats.
- ``floor`` rounds toward minus infinity. ``>>`` on a non-negative integer
  drops the bits shifted out.
- RNE is round to nearest, ties to even.
- Every NaN that the engine produces is the canonical quiet NaN, 0x7FC0_0000
  in FP32 and 0x7FC0 in BF16. NaN inputs of any payload are accepted.

FP32 results
------------

Every FP32 result is the exact value of its operation rounded once by RNE to
FP32 with gradual underflow: results below 2^-126 in magnitude are rounded to
the subnormal grid of 2^-149, and results of magnitude 2^128 or more after
rounding become infinities of the same sign. An exact result of zero is +0,
whatever the signs of the operands. An inexact result that rounds to zero
keeps the sign of the exact result. FP32 inputs are taken at their IEEE value,
subnormals included. Infinity and NaN follow IEEE 754: NaN in gives NaN out,
infinity times zero and infinity minus infinity give NaN, and infinity
otherwise survives with its sign.

This rule defines the three FP32 operations used below:

- ``mul(a, b)``, the product;
- ``scale_add(a, ka, b, kb)``, the value ``a * 2^-ka + b * 2^-kb`` for integers
  ``ka, kb`` from 0 to 511;
- ``recip(a)``, the value ``1 / a``, so recip of zero is infinity and recip
  of infinity is zero.

Input decoding
--------------

Each BF16 or FP8 element decodes to a sign s, an 8-bit integer significand
M and an exponent E, with value ``(-1)^s * M * 2^E``, or to a special value.

.. list-table::
   :header-rows: 1

   * - format
     - encoding
     - M
     - E
   * - BF16, exponent field f = 0
     - subnormal or zero
     - fraction t (7 bits)
     - -133
   * - BF16, 1 <= f <= 254
     - normal
     - 128 + t
     - f - 134
   * - BF16, f = 255
     - infinity if t = 0, else NaN
     -
     -
   * - FP8 E4M3, f = 0
     - subnormal or zero
     - 16 t (t is 3 bits)
     - -13
   * - FP8 E4M3, 1 <= f <= 15 and not NaN
     - normal
     - 16 (8 + t)
     - f - 14
   * - FP8 E4M3, f = 15 and t = 7
     - NaN (either sign)
     -
     -

FP8 E4M3 has no infinity.

Products
--------

A lane product of two decoded elements a and b has sign ``s_a xor s_b``,
significand ``M_a * M_b`` (16 bits) and exponent ``E_a + E_b``. If either is
NaN, or one is infinity and the other has M = 0, the product is NaN. If
either is infinity otherwise, the product is an infinity with the product's
sign. A product with a zero significand is zero.

Aligned sum
-----------

An aligned sum of n lanes with fraction width F turns lane products
(s_i, M_i, E_i) into one FP32 value.

1. Let ``Emax`` be the largest E_i over the lanes that are finite with
   M_i not zero. If there is none, the finite part is zero.
2. Each such lane gives ``A_i = (M_i << F) >> (Emax - E_i)``, an exact
   integer that drops the bits shifted out (a shift of the lane width plus F
   or more gives 0).
3. ``S`` is the exact signed sum of ``(-1)^s_i * A_i``, and the finite part
   is ``S * 2^(Emax - F)``.
4. If any lane is NaN, or lanes hold both plus and minus infinity, the sum is
   NaN. Otherwise if a lane holds an infinity, the sum is that infinity.
   Otherwise it is the finite part rounded to FP32. The score dot product
   keeps its exact finite part instead (see Scores).

The truncation in step 2 is the only loss before the single rounding. The
value partial with BF16 values truncates each half of a lane apart (Value
accumulation below).

.. list-table::
   :header-rows: 1

   * - use
     - lanes
     - lane significand
     - F
   * - score dot product
     - d
     - 16 bits (query BF16 times key)
     - 15
   * - page sum of probabilities
     - 16 tokens
     - 24 bits (probability)
     - 4
   * - value partial sum
     - 16 tokens
     - 32 bits (probability times value)
     - 4

Scores
------

Scores are kept in fixed point from the dot product to the exponent, so that
the only losses before the probability are the alignment of step 2, the
rounding of the scale constant to 32 significant bits and of the job
constant to its integer, together below 2^-30 of the score, and the final
rounding to the 2^-24 grid.

The scale constant of head dimension d is ``c_d = c_sig * 2^-34`` with
``c_sig`` = 0xB8AA_3B29 for d = 64 and 0x8293_EDEC for d = 128, which is
log2(e) / sqrt(d) rounded to 32 significant bits. ``K_SCALE`` is taken as
``(-1)^s_K * M_K * 2^E_K`` with M_K from 2^23 to 2^24 - 1, the 24-bit
significand and exponent of its FP32 encoding. A subnormal ``K_SCALE`` is
normalized first, its significand shifted left until bit 23 is set and E_K
lowered by the same count. The job constant is
``C = (-1)^s_K * C_sig * 2^(E_K - 10)`` with ``C_sig = floor(M_K * c_sig /
2^24 + 1/2)``, from 2^30 to 2^32 - 1, and ``C_sig`` = 0 when ``K_SCALE`` is
zero.

For each head h and attended token t, the raw score is the aligned sum over
j = 0 to d - 1 of the products of query element q[h][j] (BF16) and key
element k[t][j], as the exact integer S with ``raw = S * 2^(Emax - 15)``, or
a NaN or an infinity by step 4 of the aligned sum. The score is:

- NaN if the raw score or ``K_SCALE`` is NaN, if the raw score is infinite
  and ``K_SCALE`` is zero, or if the raw score is zero (S = 0 and no
  infinite lane) and ``K_SCALE`` is infinite;
- otherwise an infinity if the raw score or ``K_SCALE`` is infinite, with
  the sign of their product;
- otherwise the finite value ``s = floor(V + 1/2) * 2^-24`` with
  ``V = (-1)^s_K * S * C_sig * 2^(Emax + E_K - 1)``, saturated to -2^16 and
  2^16 - 2^-24. V is rounded to the nearest integer with ties toward plus
  infinity, so a score of either sign below half a step is zero.

A finite score is therefore an integer number of 2^-24 steps, held as a
41-bit signed value. Saturation does not change any probability, because
every score of 2^15 or more already reaches the top of the running maximum
and every score below -2^15 - 256 gives a zero probability. A finite product
never becomes an infinity. The score of a token that is not attended is
minus infinity, whatever its key holds.

Softmax
-------

Each head h keeps an empty bit, a poison bit, an integer running maximum m
and an FP32 running sum l. At job start every head is empty and not
poisoned. A page is processed for every head, one page at a time in token
order, as follows.

1. Poison. A score that is NaN or plus infinity sets the head's poison bit
   and is then treated as minus infinity for the rest of these steps.
2. Page maximum. ``Mp`` is the largest score of the page. If ``Mp`` is minus infinity, the page leaves m, l and the
   empty bit unchanged, its probabilities are all zero, and its shift is 0
   and it is not fresh.
3. Running maximum. ``c = ceil(Mp)``, saturated to -32768 to 32767. If the
   head is empty, the page is fresh, ``m' = c`` and the shift is 0.
   Otherwise ``m' = max(m, c)`` and the shift is ``min(m' - m, 511)``. The
   empty bit is cleared and m becomes ``m'``.
4. Probabilities. A token with score minus infinity has probability exactly
   zero. For any other score s, ``X = (s - m') * 2^24``, an exact integer;
   X above 0 is set to 0. If ``X < -254 * 2^24`` the probability is exactly
   zero. Otherwise ``n = floor(X / 2^24)`` (from -254 to 0),
   ``f = X - n * 2^24`` (24 bits), ``j = f >> 18`` and ``r = f mod 2^18``,
   and

   - ``T[j] = round(2^(j / 64) * 2^27)`` for j = 0 to 63, rounded half away
     from zero;
   - ``h = r >> 9``;
   - ``Q = 2^27 + ((r * 11629080) >> 21) + ((r * r * 15743) >> 37)
     + ((h * h * h * 227) >> 30)``;
   - ``P = min((T[j] * Q + 2^30) >> 31, 2^24 - 1)``.

   The probability is ``P * 2^(n - 23)``, a 24-bit significand and an
   exponent from -277 to -23. It lies within 2^-23.5 of ``2^(X / 2^24)``
   relative to that value.
5. Page sum. ``sum`` is the aligned sum of the page's 16 probabilities as
   lanes (sign 0, M = P, E = n - 23; zero probabilities are zero lanes).
6. Running sum. ``l = sum`` if the page is fresh, otherwise
   ``l = scale_add(l, shift, sum, 0)``.

At job end a head that is still empty has m = minus infinity and l = 0. A
poisoned head has m = l = NaN, and its outputs are NaN. Otherwise m is the
FP32 value of the integer m and l is the running sum.

Value accumulation
------------------

Each probability carries an attended bit. It is set for a token whose score
is not minus infinity after step 1 of the softmax, and clear for every other
token, whatever the token's key held. A probability that underflowed in
step 4 is zero but attended.

Each head h keeps d FP32 accumulators ``acc[h][j]``. For every page and every
element j, the value partial ``y`` is the aligned sum over the page's 16
tokens of these lanes:

- a token that is not attended is a zero lane, whatever its value holds (NaN
  and infinity included);
- an attended token with a non-zero probability gives the product of the
  probability (sign 0, M = P, E = n - 23) and the decoded value element,
  with the product rule above;
- an attended token whose probability underflowed to zero acts as a positive
  probability below every representable one. A NaN value gives a NaN lane,
  an infinite value an infinity of the value's sign, and a finite value a
  zero lane.

The last rule keeps the engine in agreement with an exact attention, in
which such a token still has a tiny positive weight.

With BF16 values, step 2 of the aligned sum aligns the two halves of the
value significand apart. For a lane with probability significand P and value
significand M, let ``H = P * (M >> 4)`` and ``L = P * (M mod 16)``, so that
the lane significand is ``16 H + L``. The lane gives

``A_i = (((H << 4) << F) >> (Emax - E_i)) + ((L << F) >> (Emax - E_i))``

with E_i and Emax as in step 1, taken from the whole product. Each half
drops its own shifted-out bits, so A_i can be one less than the alignment of
``16 H + L`` as one number. This lets each half of a BF16 value use the
multiplier of an FP8 value with no carry between them. FP8 values have
``M mod 16 = 0`` and are aligned as one product. Then

- ``acc = y`` on the head's fresh page;
- ``acc = scale_add(acc, shift, y, 0)`` on every later page;
- the accumulator is unchanged by pages before the fresh page (their result
  is not observable).

Partial output
--------------

For each head h below G:

- empty head: m = minus infinity (0xFF80_0000), l = +0, body +0;
- poisoned head: m, l and body are NaN;
- otherwise: m and l as above, and body element ``mul(acc[h][j], V_SCALE)``.

Normalized output
-----------------

For each head h below G, element j:

- poisoned head: NaN;
- empty head, or l = +0: +0;
- otherwise the output is the exact product ``acc[h][j] * w`` rounded once
  by RNE to BF16, with gradual underflow to the BF16 subnormals, overflow to
  infinity, and IEEE rules for infinities and NaN (an exact zero gives +0).
  An inexact result that rounds to zero keeps the sign of the exact result.

The weight w is the exact product ``V_SCALE * recip(l)`` rounded once by RNE
to 24 significant bits with no bound on its exponent, so that w neither
underflows nor overflows and a subnormal ``V_SCALE`` keeps every bit of its
significand. Infinities and NaN follow IEEE 754, and a zero product gives a
zero w.

Merge
-----

A merge job reads partial records i = 0 to ``PART_COUNT - 1``. For each head
h below G, with m_i and l_i taken from record i:

1. The merged head is poisoned if any m_i or l_i is NaN.
2. Record i contributes to the head if m_i and l_i are not NaN and l_i is not
   zero. Its integer maximum is ``c_i = ceil(m_i)`` saturated to -32768 to
   32767 (minus infinity gives -32768 and plus infinity 32767).
3. ``M = max(c_i)`` over the contributing records, and record i's shift is
   ``k_i = min(M - c_i, 511)``.
4. In index order, the first contributing record sets ``L = scale_add(0, 0,
   l_i, k_i)`` and ``acc[j] = scale_add(0, 0, body_i[j], k_i)``. Each later
   one sets ``L = scale_add(L, 0, l_i, k_i)`` and
   ``acc[j] = scale_add(acc[j], 0, body_i[j], k_i)``.
5. The output follows the normalized output rule with ``w = recip(L)``, the
   FP32 reciprocal with no value scale: NaN if poisoned, +0 if no record
   contributes, otherwise ``acc[j] * w`` rounded to BF16. L = +0 is not an empty head and gives
   ``acc[j] * recip(+0)``.

A record that does not contribute is ignored, body and all.

Accuracy
--------

The engine must keep at least 99.9% of output elements within 2 BF16 ulp of
a float64 attention computed on the same decoded inputs, and none beyond 4
ulp. ``dv/model/f64_check.py`` measures this on every normalized job that the
tests check, and the README gives the figure with the make target that
measured it.

The bound applies only where the rules above can follow float64 attention.
That is a job with finite scales and a finite w, in which every attended
score is finite and lies between -32768 and 32767, and an output element
whose float64 value is finite and below the BF16 overflow threshold.
Elsewhere the saturated running maximum and the FP32 range define the
result, and the bit-exact model alone checks it. For example, every score
above 32767 gets probability 1, and a head whose scores all lie more than
126 below -32768 has a subnormal or zero running sum, so it writes
infinities or zeros where float64 attention gives a weighted average.

The error of an output element is the per-token error of its probabilities
times the cancellation ratio ``sum |p v| / |sum p v|`` of the element. A
score is exact but for its rounding to 2^-24, which moves its probability by
less than 2^-25.5, and the probability lies within 2^-23.5 of
``2^(X / 2^24)``. A score of either sign below half a step rounds to zero,
so tokens whose scores differ by less than that get the same probability.
The FP32 page sums and accumulators then add their own rounding, and the
output weight adds one rounding to 24 bits at any exponent. The accuracy
tests measure the bound on jobs chosen for large ratios:

.. list-table::
   :header-rows: 1

   * - test
     - elements
     - within 2 ulp
     - beyond 4 ulp
     - worst element
   * - ``top-accuracy_recipe``
     - 64
     - all
     - none
     - 0.50 ulp at a ratio of 1.6
   * - ``top-accuracy_gaussian``
     - 14,080
     - all
     - none
     - 1.28 ulp at a ratio of 3.6e5
   * - ``top-accuracy_channel``
     - 25,600
     - all
     - none
     - 0.52 ulp at a ratio of 7.3e3
   * - ``top-accuracy_subnormal_k``
     - 2,368
     - all
     - none
     - 0.50 ulp at a ratio of 1.8
   * - ``top-accuracy_tiny_scores``
     - 1,216
     - all
     - none
     - 0.50 ulp at a ratio of 176
   * - ``top-accuracy_subnormal_v``
     - 1,792
     - all
     - none
     - 0.50 ulp at a ratio of 20

An element whose ratio is large enough can still land beyond 4 ulp,
because the FP32 page sums and accumulators round at 2^-24 whatever the
probability width.
