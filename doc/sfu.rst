Special function unit
=====================

Each slice has one SFU with two lanes and six pipeline stages. It computes
RCP, RSQ, EX2 and LG2 by looking up a quadratic polynomial for a segment of
the reduced argument and evaluating it in fixed point. The results are
approximations with a fixed error bound, and the algorithm below is exact to
the bit, so a reference model can reproduce every result.

Pipeline and timing
-------------------

An eight-lane instruction passes through the two lanes in four passes, one
pair of lanes per cycle. Lanes 0 and 1 enter in the cycle of the request, and
the collector's operands for lanes 2 to 7 are held in the SFU, so the
collector is free at once. ``sfu_ready_o`` is low for the three cycles after
an accepted request, so a new instruction can be accepted every fourth cycle.
Finished pairs are gathered, and the writeback carries all eight lanes.

For a request in cycle t:

===== ============= =============
Lanes Enter stage 1 Leave stage 6
===== ============= =============
0, 1  t             t + 6
2, 3  t + 1         t + 7
4, 5  t + 2         t + 8
6, 7  t + 3         t + 9
===== ============= =============

``sfu_wb_o`` is valid in cycle t + 9 (``SfuLatency`` + 3) when the request had
``wr_rd`` set. Inactive lanes are computed like active ones, and the mask is
passed on to the register file.

The six stages are argument reduction, coefficient lookup with the square of
the offset, the two products, the polynomial sum, normalization, and the final
subnormal shift, rounding and packing.

Argument reduction
------------------

A subnormal argument of RCP, RSQ or LG2 is first normalized, so every finite
nonzero argument is x = m * 2^e with m in [1, 2). The functions are reduced as
follows.

==== ===================================== ===== ============================
Op   Reduced argument                      Table Result
==== ===================================== ===== ============================
RCP  m                                     0     y * 2^-e
RSQ  m, e even                             1     y * 2^(-e/2)
RSQ  m, e odd                              2     y * 2^(-(e-1)/2)
EX2  r, with a = n + r and n an integer    3     y * 2^n
LG2  m                                     4     e + y
==== ===================================== ===== ============================

For EX2 the argument is first turned into a two's-complement fixed-point
number with 30 fraction bits. The magnitude is truncated to 2^-30 and then
negated for a negative argument, and n and r are the integer and fraction
fields of that number, so r is in [0, 1). For LG2 the sum e + y is formed in
fixed point with 28 fraction bits, and then normalized like any other result.

The reduced argument selects one of 128 segments and an offset h in it:

* RCP, RSQ and LG2: the top 7 of the 23 fraction bits of m give the segment
  and the low 16 bits give h, in units of 2^-23.
* EX2: the top 7 of the 30 bits of r give the segment and the low 23 bits give
  h, in units of 2^-30.

Interpolation
-------------

Each table entry holds three coefficients as two's-complement integers: C0
with 30 bits (units 2^-28), C1 with 24 bits (units 2^-22) and C2 with 16 bits
(units 2^-14). With H the offset in units of 2^-30 (the RCP, RSQ and LG2
offsets are shifted left by 7), the hardware computes

* H' = floor(H / 2^7), the offset cut to units of 2^-23,
* S = floor(H'^2 / 2^16), the square in units of 2^-30,
* Y = floor((C0 * 2^24 + C1 * H + C2 * S * 2^8) / 2^24),

and y = Y * 2^-28. Every product and sum is exact before the final floor.
When the reduced argument is exactly the start of the range (m = 1, except
for RSQ with an odd exponent, and r = 0 for EX2), Y is replaced by the exact
value, 2^28 for RCP, RSQ and EX2 and 0 for LG2. RCP and LG2 of powers of two,
RSQ of even powers of two and EX2 of integers are therefore exact.

Tables
------

The coefficients of segment i come from a quadratic that interpolates the
table's function at three Chebyshev nodes of the segment. With the segment
start x_i = 1 + i/128 (tables 0, 1, 2 and 4) or x_i = i/128 (table 3) and the
width w = 1/128, the nodes are

    h_k = w/2 * (1 - cos((2k + 1) * pi / 6)),  k = 0, 1, 2,

and c0 + c1 * h + c2 * h^2 passes through f(x_i + h_k) at each node. The
coefficients are rounded to the nearest integer after scaling, C0 =
round(c0 * 2^28), C1 = round(c1 * 2^22) and C2 = round(c2 * 2^14).

===== ===================
Table Function f(x)
===== ===================
0     1 / x
1     1 / sqrt(x)
2     1 / sqrt(2x)
3     2^x
4     log2(x)
===== ===================

The ROM ``gsc_sfu_table.sv`` is written by ``rtl/exec/gsc_sfu_table_gen.py``
in double precision. The unit test regenerates it and fails when the
committed file differs.

Normalization and rounding
--------------------------

y is brought to [1, 2) by a shift of at most one place, and the exponent is
adjusted to match. A result below the normal range is shifted right into
subnormal form, with every bit shifted out kept as sticky. The approximation
is then rounded to nearest even at 24 significant bits, and a result whose
exponent reaches 255 becomes infinity. Rounding acts on the approximate value,
so the result is not the correctly rounded function value in general.

Special cases
-------------

Every NaN result is the canonical quiet NaN 0x7fc00000.

============= ====== ====== ====== ======
Argument      RCP    RSQ    EX2    LG2
============= ====== ====== ====== ======
NaN           NaN    NaN    NaN    NaN
+0            +inf   +inf   1      -inf
-0            -inf   -inf   1      -inf
+inf          +0     +0     +inf   +inf
-inf          -0     NaN    +0     NaN
finite, < 0   1/x    NaN    2^x    NaN
============= ====== ====== ====== ======

EX2 of an argument of magnitude 512 or more gives +inf or +0 directly. Other
overflow and underflow follow from the exponent, so EX2 of 128 or more gives
+inf and EX2 of -150 or less gives +0.

Accuracy
--------

The error is measured in ulp of the exact result as a binary32 number (2^-149
for results below the normal range). For LG2 of arguments in [0.5, 2] the
bound is an absolute error instead, because the result goes to zero at 1.

=========================== ============ ====================
Operation                   Bound        Largest error seen
=========================== ============ ====================
RCP                         1 ulp        0.826 ulp
RSQ                         1 ulp        0.653 ulp
EX2                         1 ulp        0.568 ulp
LG2, x outside [0.5, 2]     1 ulp        0.596 ulp
LG2, x in [0.5, 2]          2^-24        2^-24.53
=========================== ============ ====================

The largest errors come from the sweep of ``make unit-exec-long``: 4,000,000
arguments whose fraction bits step through all 128 segments of every table,
with random exponents across the range in which the result is finite, and
random and special operands mixed in, and part of the RCP and EX2
arguments chosen to give subnormal results. They are compared with the host's
double-precision 1/x, 1/sqrt(x), exp2 and log2. Every result must also match,
to the bit, a C++ model of the algorithm above that the testbench builds from
the table formula, and the exactly known results must match the host. The
regular ``unit-exec`` run makes the same checks on 20,000 arguments.
