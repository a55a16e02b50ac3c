7. Numerics
===========

The matrix array forms every product exactly, and the block accumulator sums
each span of 32 K-elements exactly in fixed point. The span sum is multiplied
by its exact combined block scale and added to an FP32 accumulator with one
rounding. The vector unit then works in IEEE binary32 with every operation
rounded separately, and the quantizer rounds each output to its element format
under a block scale. This section defines every result bit for bit. The
reference model in ``dv/model/scn_model/numerics.py`` implements these rules
and supplies the expected values of the unit and top-level tests.

Element and scale encodings follow the OCP Microscaling Formats (MX)
Specification v1.0, which decides wherever another reference disagrees with
it. In particular E2M1 has no infinity or NaN, and E4M3 has no infinity.


7.1 Element and scale formats
-----------------------------

The element formats and the two scale formats are listed in the following
table. Each floating-point format has subnormals, and both zero codes of a
format decode to zero.

============ ====== ==== ================ ============= ================== ============ ===================
Format       Code   Bias Largest normal   Smallest      Smallest           Infinity     NaN
                                          normal        subnormal
============ ====== ==== ================ ============= ================== ============ ===================
INT8         0      n/a  127 (min -128)   n/a           n/a                none         none
E4M3         1      7    448 (S.1111.110) 2^-6          2^-9               none         S.1111.111
E5M2         2      15   57344            2^-14         2^-16              S.11111.00   S.11111.01/10/11
E2M1         3      1    6 (S.11.1)       1             0.5                none         none
E8M0 scale   n/a    127  2^127 (0xFE)     2^-127 (0x00) n/a                none         0xFF
============ ====== ==== ================ ============= ================== ============ ===================

INT8 is two's complement. The E2M1 magnitudes are 0, 0.5, 1, 1.5, 2, 3, 4
and 6. An E8M0 code ``e`` has the value 2^(e-127) and no sign, and code 0x00
is 2^-127, not zero. An E4M3 scale is decoded exactly like an E4M3 element, so
its sign is honoured, zero is a legal scale, and a NaN scale (0x7F or 0xFF)
makes its 16-element half block NaN.


7.2 Format codes and supported pairs
------------------------------------

The descriptor selects the element formats of A and B with the codes of
section 7.1 and the scale mode with the codes in the following table.

==== ============= =========================================================
Code Scale mode    Scales
==== ============= =========================================================
0    NONE          INT8 only. An optional FP32 scale per output column is
                   applied in the epilogue.
1    E8M0 per 32   One E8M0 scale per 32 K-elements of each row of A and
                   each column of B.
2    E4M3 per 16   One E4M3 scale per 16 K-elements of each row and column,
                   and one FP32 tensor scale per operand.
==== ============= =========================================================

Only the pairs in the following table are supported. Any other combination of
A format, B format and scale mode is a malformed descriptor.

============== ============== ========== ===============
A format       B format       Scale mode Name
============== ============== ========== ===============
INT8           INT8           0          INT8
E4M3 or E5M2   E4M3 or E5M2   1          MXFP8
E2M1           E2M1           1          MXFP4
E2M1           E2M1           2          E2M1 with E4M3
============== ============== ========== ===============

The output format ``out_fmt`` takes the values in the following table.

==== ==================== ===================================================
Code Output               Scales written
==== ==================== ===================================================
0    FP32                 none
1    INT8                 none
2    MXFP8 E4M3           one E8M0 per 32 elements
3    MXFP8 E5M2           one E8M0 per 32 elements
4    MXFP4                one E8M0 per 32 elements
5    E2M1 with E4M3 scale one E4M3 per 16 elements (the output tensor scale
                          is 1.0 and is not written)
==== ==================== ===================================================


7.3 Packing in memory
---------------------

Tensors are stored little-endian. FP8 and INT8 elements take one byte each,
and FP32 values take four bytes with the least significant byte at the lowest
address. E2M1 elements are packed two per byte, so element ``k`` is placed in
bits [3:0] of byte ``k/2`` when ``k`` is even and in bits [7:4] when ``k`` is
odd. Each E8M0 or E4M3 scale takes one byte.


7.4 Rounding to binary32
------------------------

``RNE_f32(v)`` is the binary32 value nearest to the exact real number ``v``,
with ties going to the value whose significand is even. Subnormal results are
kept and subnormal inputs are never flushed. A magnitude of at least
2^128 - 2^103 rounds to infinity of the same sign. A nonzero ``v`` that rounds
to zero gives the zero of its own sign. Wherever this section says that a
value is exact, the hardware must keep all of its bits up to that one
rounding.

Every NaN written by the block accumulator, the vector unit or the quantizer
is the canonical NaN 0x7FC00000. NaN inputs to the vector unit may carry any
sign and payload.


7.5 GEMM accumulation
---------------------

7.5.1 Spans
~~~~~~~~~~~

An output is ``C[m][n] = sum over k of A[m][k] * B[n][k]`` with block scales
applied. K is padded with zero elements to a multiple of the block size (32,
or 16 in scale mode 2). The padded K range is cut into spans of 32 elements
that start at k = 0, 32, 64 and so on. In scale mode 2 the last span holds
only 16 elements when the padded K is an odd multiple of 16.

The exact sum ``P`` of the products of a span (or of a 16-element half span)
is held in two's-complement fixed point. The following table gives the value
of the least significant bit and the width that holds a full span for every
pair.

============== =============== ===========
Pair           Product LSB     Span width
============== =============== ===========
E2M1 x E2M1    2^-2            14 bits
E4M3 x E4M3    2^-18           42 bits
E4M3 x E5M2    2^-25           56 bits
E5M2 x E5M2    2^-32           70 bits
INT8 x INT8    1               32 bits
============== =============== ===========

NaN and infinity do not fit in the fixed-point sum, so they are kept as flags
beside it (section 7.5.4).

7.5.2 Span value
~~~~~~~~~~~~~~~~

In scale mode 1, span ``j`` has one E8M0 code ``sa`` from row ``m`` of A and
one code ``sb`` from column ``n`` of B. Its exact value is
``V = P * 2^(sa + sb - 254)``. The combined exponent lies between -254 and
+254, far outside the FP32 range, so the accumulator adder works with an
extended exponent and a sticky bit.

In scale mode 2, span ``j`` has two halves ``h`` (K offsets 0 to 15 and 16 to
31), each with its exact sum ``P_h`` and its E4M3 scales ``SA_h`` and
``SB_h``. With the FP32 tensor scales ``TA`` and ``TB``, the exact span value
is ``V = (P_0 * SA_0 * SB_0 + P_1 * SA_1 * SB_1) * (TA * TB)``. Every product
and the sum are exact, so the tensor scales may be folded into the B scales
(``SB_h * TA * TB`` has a 52-bit significand) without changing any result. A
span of 16 elements has only the first half. A tensor scale that is NaN or
infinite makes every span NaN, because the folded scale has no encoding for
infinity.

7.5.3 Accumulator update
~~~~~~~~~~~~~~~~~~~~~~~~

The FP32 accumulator starts at +0.0. The spans are added in increasing K order
with ``acc = RNE_f32(acc + V)``, one rounding of the exact sum per span. When
the exact sum is zero the result is +0.0, whatever the signs of the operands.
A K tile of up to 512 elements ends on a span boundary and continues the same
accumulator, so there is no rounding per tile. An accumulator that is saved at
preemption and later restored keeps its raw bits (section 6.11). The output is
the accumulator after the last span.

7.5.4 Special values
~~~~~~~~~~~~~~~~~~~~

Special values follow IEEE 754 applied to the exact span sum. The cases are
listed in the following table. A NaN result is canonical (section 7.4).

================================================== ===========================
Condition                                          Effect
================================================== ===========================
E8M0 scale 0xFF in span j, from A or B             V is NaN
E4M3 scale NaN in a half span                      V is NaN
NaN element (E4M3 S.1111.111, E5M2 NaN)            V is NaN
Infinite element times a zero element              V is NaN
Products of +Inf and of -Inf in one span           V is NaN
Infinite products of one sign only                 V is that infinity
TA or TB NaN or infinite                           V is NaN
Accumulator NaN, or V NaN                          result NaN
Accumulator and V infinite with opposite signs     result NaN
Accumulator or V infinite otherwise                result is that infinity
Rounded sum beyond the FP32 range                  result is the signed
                                                   infinity
================================================== ===========================

An E4M3 scale of zero is legal and makes its half span contribute zero.
Because an E2M1 element is always finite, a zero scale never meets an
infinity. An accumulator that has reached infinity stays there until a NaN or
an infinity of the other sign arrives.

7.5.5 INT8 path
~~~~~~~~~~~~~~~

INT8 products are summed in a 32-bit two's-complement accumulator that wraps
modulo 2^32, so the summation order does not matter. The epilogue converts the
integer ``acc`` with one rounding. With the per-column scale ``s`` enabled the
result is ``RNE_f32(acc * s)`` of the exact product. A NaN ``s`` gives NaN, an
infinite ``s`` gives NaN when ``acc`` is zero and the signed infinity
otherwise, and an exact zero product takes the IEEE product sign (an ``acc``
of zero counts as positive). Without the scale the result is ``RNE_f32(acc)``,
which is exact for magnitudes up to 2^24. Because K is at most 65,535 and
every product is at most 2^14 in magnitude, the sum stays below 2^30, so a
descriptor never reaches the wrap.

7.5.6 Accuracy
~~~~~~~~~~~~~~

Each update rounds once with a relative error of at most 2^-24, and the
magnitude of the accumulator never exceeds the sum of the magnitudes of the
scaled products added so far. A finite output therefore meets
``|C - exact| <= ceil(K/32) * 2^-24 * sum|a_k * b_k * scales|``, plus
``ceil(K/32) * 2^-150`` where intermediate sums fall in the subnormal range.
This matches the bound of the requirement when K is counted after padding to
a multiple of 32 and no sum is subnormal. A large span followed by many spans below half an ulp of the
accumulator is the worst case, and the tests include it.


7.6 Vector unit arithmetic
--------------------------

Every vector unit operation is an IEEE binary32 operation with round to
nearest even. Subnormal inputs and results are kept, and a multiply followed
by an add is two roundings (there is no fused multiply-add). In the step
lists below, each line with one operator is one rounded operation, and named
constants are the FP32 bit patterns of section 7.6.2.

7.6.1 Epilogue
~~~~~~~~~~~~~~

The epilogue of a GEMM or convolution row applies, in order:

1. On the INT8 path, the conversion of section 7.5.5 (with or without the
   per-column scale). Other paths start from the FP32 accumulator.
2. Optionally the bias add ``y = y + bias[n]``, with one FP32 bias per column.
3. Optionally ReLU or GELU.

ReLU returns ``y`` when ``y > 0``, NaN when ``y`` is NaN, and +0.0 otherwise,
so -0.0 and -Inf give +0.0. GELU is defined in section 7.6.6. A vector job
applies the same steps to rows read from the scratchpad, where its
elementwise scale is one FP32 multiply ``y = x * scale[n]`` ahead of the bias.

7.6.2 Constants and tables
~~~~~~~~~~~~~~~~~~~~~~~~~~

The exponential, reciprocal and reciprocal square root are fixed-point
units. Each unpacks its FP32 operand, treats special inputs on the side,
works on integers and rounds once, at its last step, with ``RNE_f32`` of
section 7.4. In sections 7.6.3 to 7.6.5 every quantity is an integer, every
product is exact, and ``a >> n`` is ``floor(a / 2^n)`` for an integer ``a``
of either sign (an arithmetic shift). ``RNE(v)`` is the integer nearest to
the real number ``v``. None of the constants or table entries below is a
tie.

The FP32 constants used by GELU and the quantizer are given in the following
table. Each is ``RNE_f32`` of the stated exact value.

=================== ========== ================== ===========================
Name                Bits       Value              Definition
=================== ========== ================== ===========================
``GELU_A``          0x3D372713 0.04471499845      0.044715
``GELU_B``          0xBFCC422A -1.595769167       -2 * sqrt(2/pi)
``ONE``             0x3F800000 1                  1
``QUANT_INV_SIX``   0x3E2AAAAB 0.1666666716       1/6
=================== ========== ================== ===========================

The integer constants of the exponential are given in the following table.

=================== ===== ============ ===================================
Name                Width Value        Definition
=================== ===== ============ ===================================
``EXP_LOG2E``       40    0xB8AA3B295C ``RNE(2^39 / ln 2)``
``EXP_SQUARE_COEF`` 16    0xF5FE       ``RNE(2^18 * (ln 2)^2 / 2)``
``EXP_CUBE_COEF``   12    0xE36        ``RNE(2^16 * (ln 2)^3 / 6)``
=================== ===== ============ ===================================

The lookup tables are listed in the following table. Entry ``i`` of each
integer table is ``RNE`` of the value given, and the width is that of the
largest entry. In the reciprocal square root tables ``p = floor(i/64)`` and
``r = i mod 64``.

===================== ======= ===== ============================================
Table                 Entries Width Entry ``i``
===================== ======= ===== ============================================
``EXP_T_TABLE``       64      33    ``2^32 * 2^((2i + 1)/128)``
``EXP_U_TABLE``       64      29    ``2^28 * ln 2 * 2^((2i + 1)/128)``
``RECIP_A_TABLE``     128     20    ``2^20 / c`` with ``c = 1 + (2i + 1)/256``
``RECIP_B_TABLE``     128     13    ``2^13 / c^2`` with ``c`` as above
``RSQRT_A_TABLE``     128     19    ``2^19 / sqrt(c)`` with
                                    ``c = 2^p * (1 + (2r + 1)/128)``
``RSQRT_B_TABLE``     128     13    ``2^14 * 2^(p - 1) / c^(3/2)`` with ``c`` as
                                    above
``E4M3_RECIP_TABLE``  127     32    +0.0 for i = 0, otherwise ``RNE_f32`` of
                                    1 / (value of E4M3 code i)
``RECIP_COUNT_TABLE`` 64      32    ``recip`` (section 7.6.4) of the FP32 value
                                    of i, so entry 0 is +Inf
===================== ======= ===== ============================================

The package ``scn_vec_table_pkg`` holds these constants and tables. It is
written by the generator ``rtl/vector/scn_vec_tables.py``, which encloses
each irrational value in an interval of width 2^-200 or less with integer and
``Fraction`` arithmetic and accepts an entry only when both ends of the
interval round alike.

7.6.3 Exponential
~~~~~~~~~~~~~~~~~

``exp(x)`` is computed as ``2^t`` with ``t = x * log2(e)`` held in fixed point
with 32 fraction bits. The integer part ``k`` of ``t`` becomes the exponent,
and the top six fraction bits select a segment of width 1/64. The power of
two of the fraction is the table value at the segment centre times
``2^(g / 2^32)``, where ``g`` is the offset from the centre, and that factor
is expanded to a cubic in ``g``. The linear term takes its coefficient from
a second table, and the square and cube terms share one small product.

1. If ``x`` is NaN the result is NaN. +Inf gives +Inf and -Inf gives +0.0.
   A finite ``x`` with a biased exponent field of 134 or more
   (``|x| >= 128``) gives +Inf when positive and +0.0 when negative. Every
   other input, zeros and subnormals included, takes steps 2 to 7.
2. With ``s`` the sign bit, ``b`` the biased exponent field and ``f`` the
   fraction field, ``m = f + 2^23`` when ``b > 0`` and ``m = f`` when
   ``b = 0``. ``P = m * EXP_LOG2E`` (below 2^64) and
   ``a = P >> (157 - max(b, 1))``, which equals ``floor(|x| * EXP_LOG2E /
   2^7)``, the magnitude of ``t`` with 32 fraction bits. The shift is 24 to
   156, so ``a`` is zero for ``b`` below 94.
3. ``t = a`` when ``s = 0`` and ``t = -a - 1`` (the bitwise complement of
   ``a``) when ``s = 1``. ``k = t >> 32``, which lies in [-185, 184], and
   ``u = t - k * 2^32`` is the low 32 bits of ``t``. ``j = u >> 26`` (0 to
   63) and ``g = u - j * 2^26 - 2^25`` (-2^25 to 2^25 - 1).
4. ``L = (EXP_U_TABLE[j] * g) >> 28``
5. ``h = g`` when ``g >= 0`` and ``h = -g - 1`` when ``g < 0``. Then
   ``q = ((h >> 9) * (h >> 9)) >> 16``,
   ``c = EXP_SQUARE_COEF + ((EXP_CUBE_COEF * (g >> 12)) >> 18)``,
   ``w = (q * c) >> 16`` and ``Q = ((EXP_T_TABLE[j] >> 17) * w) >> 15``.
6. ``Y = EXP_T_TABLE[j] + L + Q``. ``Y`` lies in [2^32 - 5, 2^33).
7. The result is ``RNE_f32(Y * 2^(k - 32))``. It is +Inf when the value is
   2^128 - 2^103 or more, and it is subnormal or +0.0 when the value is
   small.

It follows that ``exp(+-0)`` and ``exp`` of every subnormal are 1.0. The
overflow and underflow thresholds are those of the exactly rounded
exponential: 0x42B17217 (88.7228317) gives 0x7F7FFF84 and 0x42B17218 gives
+Inf, and 0xC2CFF1B4 (-103.972076) gives 0x00000001 and 0xC2CFF1B5 gives
+0.0.

7.6.4 Reciprocal
~~~~~~~~~~~~~~~~

The reciprocal interpolates a seed ``y0`` from a 128-entry table, linearly
about the centre of each segment, and refines it with one Newton step
``y = y0 + y0 * (1 - m * y0)``.

1. NaN gives NaN, +-0 gives +-Inf and +-Inf gives +-0.
2. The significand is normalized. With ``b`` and ``f`` as in section 7.6.3,
   ``M = f + 2^23`` and ``E = b - 127`` when ``b > 0``. A subnormal input,
   whose fraction field has ``n`` significant bits (1 to 23), gives
   ``M = f * 2^(24 - n)`` and ``E = n - 150``. In both cases
   ``|x| = M * 2^(E - 23)`` with ``2^23 <= M < 2^24``.
3. ``i = (M >> 16) - 128`` is the top seven fraction bits (0 to 127), and
   ``v = (M mod 2^16) - 2^15`` is the offset from the segment centre
   (-2^15 to 2^15 - 1).
4. ``Y0 = RECIP_A_TABLE[i] - ((RECIP_B_TABLE[i] * v) >> 16)``
5. ``e = (2^43 - 1 - M * Y0) >> 11``. It lies in [-2^17, 2^17).
6. ``Y = Y0 * 2^12 + (((Y0 >> 4) * e) >> 16)``. ``Y`` lies in
   [2^31, 2^32).
7. The result is ``RNE_f32(Y * 2^(-32 - E))`` with the sign of ``x``. It is
   subnormal for ``|x| > 2^126`` and infinite for ``|x| <= 2^-128``.

Powers of two give exact results, because ``Y`` is then 2^32 - 2.

7.6.5 Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reciprocal square root uses a seed as in section 7.6.4, from the half of
each 128-entry table that the parity of the exponent selects, and one Newton
step ``y = y0 + y0 * (1 - m * y0^2) / 2``.

1. NaN gives NaN, +0 gives +Inf, -0 gives -Inf, +Inf gives +0.0, and any
   other negative input (-Inf included) gives NaN.
2. ``M`` and ``E`` are found as in section 7.6.4. ``p = E mod 2`` (0 or 1,
   also for negative ``E``) and ``r = (E - p) / 2``.
3. ``i = 64p + (M >> 17) - 64`` (0 to 127) and ``v = (M mod 2^17) - 2^16``
   (-2^16 to 2^16 - 1).
4. ``Y0 = RSQRT_A_TABLE[i] - ((RSQRT_B_TABLE[i] * v) >> 18)``. ``Y0`` lies
   in [2^18, 2^19).
5. ``S = (Y0 * Y0) >> 6``, ``Z = M * S * 2^p`` and
   ``e = (2^55 - 1 - Z) >> 23``. ``e`` lies in [-2^18, 2^18).
6. ``Y = Y0 * 2^13 + (((Y0 >> 3) * e) >> 17)``. ``Y`` lies in
   [2^31, 2^32).
7. The result is ``RNE_f32(Y * 2^(-32 - r))``. It is always normal.

7.6.6 GELU
~~~~~~~~~~

The tanh form ``0.5 x (1 + tanh(sqrt(2/pi) (x + 0.044715 x^3)))`` equals
``x / (1 + exp(-2 sqrt(2/pi) (x + 0.044715 x^3)))``, which is evaluated with
the exponential and reciprocal above.

1. ``x2 = x * x``, ``x3 = x2 * x``, ``t = x3 * GELU_A``, ``u = x + t``,
   ``z = u * GELU_B``
2. ``e = exp(z)`` (section 7.6.3)
3. ``d = ONE + e``, ``r = recip(d)`` (section 7.6.4)
4. ``y = x * r``

NaN gives NaN and +Inf gives +Inf through these steps. The steps give NaN for
-Inf, so -Inf is defined to give -0.0. Below about x = -10.06 the exponential
overflows and the result is -0.0, where the exact magnitude is below 2^-124.

7.6.7 Lane reduction tree
~~~~~~~~~~~~~~~~~~~~~~~~~

Sums and maxima over the 32 lanes of a row use one fixed pairwise tree. The
first level combines lanes (0,1), (2,3) and so on up to (30,31). Each further
level combines neighbouring results of the level before in the same way, in
lane order, until one value is left after five levels. A lane excluded by a
length enters a sum as +0.0 and a maximum as -Inf. In a sum, every node is one
FP32 add. In a maximum, the node of ``a`` (lower lanes) and ``b`` gives NaN if
either is NaN, ``b`` if ``b > a``, and ``a`` otherwise.

7.6.8 Softmax
~~~~~~~~~~~~~

A row softmax over the first ``L`` lanes (1 to 32) of a row ``x`` is
computed as follows. Excluded lanes give +0.0.

1. ``m`` = tree maximum of ``x``
2. ``e_i = x_i - m``, ``e_i = exp(e_i)``
3. ``s`` = tree sum of ``e``
4. ``r = recip(s)``
5. ``y_i = e_i * r``

Attention keeps a running maximum ``m`` (initially -Inf), a running sum ``s``
(initially +0.0) and an output row ``O`` (initially +0.0 in every lane) for
each query row. Each key tile of scores ``S`` with ``L`` valid keys is
processed as follows.

1. ``x_i = S_i * score_scale``, with lanes at or past ``L`` excluded
2. ``m_t`` = tree maximum of ``x``, ``m_new`` = maximum node of ``m`` (as
   ``a``) and ``m_t`` (as ``b``)
3. ``e_i = x_i - m_new``, ``e_i = exp(e_i)``
4. ``c = m - m_new``, ``c = exp(c)``. This is the rescale factor, and it is
   +0.0 for the first tile.
5. ``s = s * c``, then ``s = s + (tree sum of e)``, and ``m = m_new``
6. ``e`` is quantized to MXFP8 E4M3 (section 7.7) and used as P in the PV
   product.
7. ``O_i = O_i * c``, ``O_i = O_i + PV_i``

After the last key tile, ``r = recip(s)`` and ``y_i = O_i * r``. A row whose
valid scores are all -Inf gives NaN, as the IEEE operations imply.

7.6.9 Layer normalization
~~~~~~~~~~~~~~~~~~~~~~~~~

Layer normalization over the first ``n`` lanes (1 to 32) of a row uses one
FP32 ``gamma`` and ``beta`` per lane and the FP32 field ``eps``. Excluded
lanes give +0.0.

1. ``a = recip(n)``, with ``n`` converted exactly to FP32
2. ``mean`` = tree sum of ``x``, ``mean = mean * a``
3. ``d_i = x_i - mean``, ``q_i = d_i * d_i``
4. ``var`` = tree sum of ``q``, ``var = var * a``
5. ``w = var + eps``, ``g = rsqrt(w)``
6. ``y_i = d_i * g``, ``y_i = y_i * gamma_i``, ``y_i = y_i + beta_i``

7.6.10 Depthwise convolution
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A DWCONV output (section 6.7) of one channel at one output pixel sums over
the KH × KW kernel positions. At each position ``x`` is the input value,
converted to FP32 as section 6.7 gives for the input format, or +0.0 at a
padded position, and ``w`` is the FP32 weight of the channel. A padded
position therefore still gives NaN for an infinite or NaN weight. The
positions are taken with ``ky`` outer and ``kx`` inner.

1. ``acc = x * w`` at the first position
2. ``p = x * w``, ``acc = acc + p`` at every later position

The elementwise steps of section 7.6.1 then follow, with the scale and bias
of the channel.

7.6.11 Measured accuracy
~~~~~~~~~~~~~~~~~~~~~~~~

The error of each function was measured against float64 evaluation of the
exact function of the same FP32 input by ``python3
dv/model/tests/test_numerics.py --full``, which ran the reference model of
the fixed-point units of sections 7.6.3 to 7.6.5. An ulp is that of the
exact result in FP32 (2^-149 in the subnormal range). The results are given
in the following table. The CI run of the same script repeats the sweeps
with a step of 9973 instead of 97 (7 and 5 for the significand sweeps, 997
for the edges) and checks the same bounds.

============== ================================================= ======== ============= ==========
Function       Sweep                                             Points   Maximum error Bound
============== ================================================= ======== ============= ==========
exp            every 97th bit pattern in [-104, 89] of both      23.3 M   0.523 ulp     1.05 ulp
               signs, and 200,000 random inputs
recip          every significand in [1, 2)                       8.39 M   0.512 ulp     1.05 ulp
recip          every 31st subnormal input and every 31st input   0.81 M   0.510 ulp     1.05 ulp
               above 2^126 (subnormal results)
rsqrt          every significand in [1, 4), which covers every   16.8 M   0.518 ulp     1.05 ulp
               positive input
GELU x >= -1   every 97th finite bit pattern of both signs       44.1 M   2.81 ulp      3.5 ulp
GELU [-3, -1)  as above                                          44.1 M   13.5 ulp      16 ulp
GELU x < -3    as above                                          44.1 M   3.0e-9        4e-9
                                                                          absolute      absolute
============== ================================================= ======== ============= ==========

The significand sweeps are exhaustive, because recip and rsqrt scale the
result of the significand by an exact power of two. The same run checks the
ranges that sections 7.6.3 to 7.6.5 state for the intermediate values
(``Y`` of each function, ``e`` of recip and rsqrt and ``Y0`` of rsqrt) over
its sweeps, and it compares the model's array code bit for bit with a
step-by-step transcription of those sections on Python integers, on 45,015
inputs (6,765 in CI). GELU becomes ill-conditioned for negative inputs, because exp
multiplies the relative error of its argument ``z`` by ``|z|``. Its relative
error therefore grows in the negative tail while the absolute error stays
small.


7.7 Quantizer
-------------

The quantizer takes one row of 32 FP32 values per cycle. Lanes past N enter
it as +0.0.

7.7.1 MX outputs
~~~~~~~~~~~~~~~~

For out_fmt 2, 3 and 4 the row is one block of 32 along N, and its E8M0
scale is found as follows. ``emax_elem`` is 8 for E4M3, 15 for E5M2 and 2 for
E2M1.

1. If any lane is NaN or infinite, the scale is 0xFF and every element code is
   zero. The scale already makes the block NaN, so the element codes carry no
   value.
2. ``amax`` is the largest magnitude in the block. If ``amax`` is zero the
   shared exponent ``X`` is -127.
3. Otherwise ``X = floor(log2(amax)) - emax_elem``, clamped to [-127, 127].
   ``floor(log2(amax))`` is the unbiased exponent of ``amax``, or for a
   subnormal ``amax`` the position of its leading one (-127 to -149).
4. The scale code is ``X + 127``.
5. Each element is the exact quotient ``x_i * 2^-X`` rounded once to the
   element format, to nearest with ties to even. Subnormals of the element
   format are kept, and a magnitude past the largest normal (448, 57344 or 6)
   saturates to it. The sign is kept, so -0.0 gives the negative zero code.

The upper clamp is never reached from FP32 inputs, because ``X`` is at most
125. Values in the top binade of a block can exceed the largest normal after
scaling (for example an E4M3 block with ``amax`` of 500) and then saturate.

7.7.2 E2M1 with E4M3 scales
~~~~~~~~~~~~~~~~~~~~~~~~~~~

For out_fmt 5 the row is two blocks of 16 (lanes 0 to 15 and 16 to 31).
Each block is quantized as follows without any division.

1. If any lane of the block is NaN or infinite, the scale is 0x7F and every
   element code is zero.
2. ``amax`` is the largest magnitude in the block.
3. ``f = amax * QUANT_INV_SIX``
4. The scale code ``c`` is ``f`` rounded to E4M3 to nearest with ties to
   even, with subnormals kept and saturation at 448. It is never negative.
5. ``R = E4M3_RECIP_TABLE[c]``
6. Each element is ``x_i * R`` (one FP32 multiply) rounded to E2M1 to nearest
   with ties to even, with saturation at 6.

A block with ``f <= 2^-10`` (``amax`` up to about 0.00586) gets scale code 0.
Its ``R`` is +0.0, so every element is a zero code with the sign of its input.
Note that such blocks are lost, because there is no output tensor scale to
bring them into range.

7.7.3 INT8 and FP32 outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An INT8 output is the FP32 value rounded to an integer with ties to even and
saturated to [-127, 127]. NaN gives 0, and +-Inf gives +-127, so -128 is never
written. An FP32 output is written with its bits unchanged, except that NaN is
0x7FC00000.


7.8 Reference model checks
--------------------------

The reference numerics are checked by ``dv/model/tests/test_numerics.py``
against independent implementations, which are listed in the following
table. The script runs in CI and ends with ``TEST model_numerics PASS``.
It does not use onnxruntime.

================================ ==============================================
Check                            Independent reference
================================ ==============================================
Decode of every E4M3, E5M2,      ml-dtypes (float8_e4m3fn, float8_e5m2,
E2M1 and E8M0 code               float4_e2m1fn, float8_e8m0fnu)
Element rounding with saturation ml-dtypes conversion of the clipped value,
                                 at every midpoint and 40,000 random values
RNE_f32 of exact values          NumPy float64 to float32 casts, and a
                                 Fraction search for significands of 54 to
                                 140 bits
Span sums and accumulation       Fraction arithmetic on ml-dtypes decodes,
                                 bit for bit, for every supported pair
Accuracy bound of section 7.5.6  exact Fraction and float64 dot products,
                                 K from 1 to 520, plus the large-then-small
                                 cases
INT8 path                        NumPy int64 sums wrapped to 32 bits
exp, recip, rsqrt, GELU          float64, with the bounds of section 7.6.11
Tree sums, softmax, layer norm   a separately written recursive tree, and
                                 float64 within stated tolerances
Quantizer                        ml-dtypes conversions of the scaled values,
                                 and the scale rule computed with frexp
================================ ==============================================
