Every flow keeps a running mean and variance of two features: the length
sample of its packets and their inter-arrival time (IAT). Both follow one
recurrence. With x the new sample and r the update weight::

    delta  = x - mean
    mean'  = mean + delta * r
    delta2 = x - mean'
    var'   = var + (delta * delta2 - var) * r

While a feature has seen fewer than 2^k samples, r = 1/(c + 1) for c samples
before this one, which gives the exact (Welford) mean and population variance.
From then on r = 2^-k, an exponential average. The variance stays in this
bounded form (a convex combination of the old variance and a product), never
as a growing sum of squares.

The hardware evaluates the recurrence with 16-bit mantissas on a 16x16
multiplier and rounds at fixed points, adding a pseudo-random dither before
each rounding that can accumulate. This section defines every step in
integer arithmetic, so a model that follows it reproduces the stored state
bit for bit. ``floor`` rounds toward minus infinity, ``lead(v)`` is the
position of the most significant one of an integer v > 0 (``floor(log2 v)``),
and ``v / 2^n`` with a negative n is ``v * 2^-n``.

Formats
-------

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Value
   * - mean (length and IAT)
     - 33, unsigned integer M
     - M * 2^-17 (u16.17)
   * - variance exponent e
     - 6, bits 25:20 of the variance
     - see below
   * - variance mantissa f
     - 20, bits 19:0 of the variance
     - see below

A variance (e, f) with e >= 1 has the value f * 2^(e - 51) and is normalized,
so 2^19 <= f < 2^20. With e = 0 the value is f * 2^-50 and f < 2^19. This
holds values below 2^-31 on a grid of 2^-50 and makes zero (0, 0). The
largest value is (63, 0xFFFFF), just under 2^32. Every variance that the block
stores, forwards or exports is in this form, so each value has exactly one
encoding.

Weights
-------

k is the switch exponent of the packet, clamped to 8..12. P is the flow's
packet count before this packet, so the length feature has seen c = P samples
and the IAT feature c = P - 1. Each feature is in one of three phases:

===============  ==================  ===========================================
Phase            Condition           Update
===============  ==================  ===========================================
first sample     c <= 0              mean' = x, var' = 0
exact            1 <= c < 2^k        r = 1/(c + 1) from the reciprocal below
exponential      c >= 2^k            r = 2^-k
===============  ==================  ===========================================

The first-sample rule is the recurrence with r = 1. For the IAT it applies to
the second packet of a flow. The weight is held as a 16-bit mantissa R
(2^15 <= R < 2^16) and an exponent Lr, with r = R * 2^(Lr - 15). In the
exponential phase R = 2^15 and Lr = -k.

Reciprocal
~~~~~~~~~~

In the exact phase m = c + 1 (2 <= m <= 4096). The reciprocal is a seed from
a table and one Newton step, r1 = r0 * (2 - m * r0), all of it exact until the
last truncation:

#. lm = lead(m), n = m * 2^(15 - lm), so 2^15 <= n < 2^16.
#. i = floor(n / 2^9) - 64 (bits 14:9 of n) and z = Z(i).
#. e = n * z, t = 2^28 - e, w = z * t.
#. lw = lead(w) - 39 (always -1 or -2), R = floor(w / 2^(24 + lw)), and
   Lr = lw - lm.

Z(i) is the positive integer z that is a sum of at most three terms +2^b or
-2^b with 0 <= b <= 12 and is nearest to 2^12 * 128 / (129 + 2i), ties to the
smaller z. The target is the reciprocal of the middle of the interval of n
that selects entry i. The table is:

=====  =====  =====  =====  =====  =====  =====  =====  =====
i      +0     +1     +2     +3     +4     +5     +6     +7
=====  =====  =====  =====  =====  =====  =====  =====  =====
0      4064   4000   3936   3872   3824   3776   3712   3648
8      3616   3568   3520   3456   3456   3328   3328   3328
16     3200   3200   3200   3136   3104   3068   3040   3008
24     2944   2944   2944   2816   2816   2816   2816   2688
32     2688   2688   2688   2624   2624   2576   2558   2528
40     2496   2496   2432   2432   2432   2368   2368   2336
48     2336   2308   2288   2272   2240   2240   2208   2192
56     2175   2160   2144   2120   2104   2088   2072   2056
=====  =====  =====  =====  =====  =====  =====  =====  =====

The Newton step approaches from below, so r never exceeds 1/m and r <= 1/2
in every update. Over m = 2 to 65,536 the relative error of r lies between
-2^-10.5 and 0.

Dither
------

The block holds one 64-bit generator word W, which reset sets to
0x9E3779B97F4A7C15. Every update operation takes the current W and then
advances it by one xorshift step (all shifts within 64 bits)::

    W = W xor (W << 13)
    W = W xor (W >> 7)
    W = W xor (W << 17)

Init and pass operations leave W unchanged. The word that an update takes
gives the dither of each feature:

=======  =========================  ===============================
Feature  Mean dither Um (12 bits)   Variance dither Uv (8 bits)
=======  =========================  ===============================
length   bits 63:52 of W            bits 51:44 of W
IAT      bits 43:32 of W            bits 31:24 of W
=======  =========================  ===============================

W is shared by all flows, so the statistics of a flow depend on the order of
every update since reset, which the order of packets fixes.

Mean
----

Let D = x * 2^17 - M, a signed integer. If D = 0, then M' = M. Otherwise:

#. a = abs(D), ld = lead(a) (0 to 32) and d = floor(a * 2^(15 - ld)), a 16-bit
   mantissa with 2^15 <= d < 2^16 (exact for ld <= 15).
#. Product: Pm = d * R, 32 bits.
#. Y = floor(Pm * 2^(ld + Lr - 18)), the increment abs(D) * r in units of
   2^-29.
#. M' = floor((2^12 * M + Y + Um) / 2^12) if D > 0, and
   M' = floor((2^12 * M - Y + Um) / 2^12) if D < 0.

Step 4 rounds the size of the step up with a probability of
(Y mod 2^12) / 2^12 and down otherwise, so on average M' - M is exactly
sign(D) * Y * 2^-12 units. A fixed rule cannot do this. With r = 2^-k, round
to nearest stops the mean wherever abs(D) is below 2^(k - 1) units, a dead
band of 2^-6 time units at k = 12, and the mean of a sub-unit IAT settles at
an edge of that band instead of at its value. With the dither a constant x
is reached exactly and then held, because D = 0 leaves the mean alone. M'
lies between M and x * 2^17, so it never leaves the format.

Variance
--------

Product of the deltas
~~~~~~~~~~~~~~~~~~~~~

D2 = x * 2^17 - M' is normalized as in step 1 of the mean, giving ld2 and
d2. D2 is zero or has the sign of D. The product p = delta * delta2 >= 0 is
zero when D = 0 or D2 = 0. Otherwise:

* Pp = d * d2 (32 bits, 2^30 <= Pp < 2^32) and Lp = ld + ld2 - 33, so
  p = Pp * 2^(Lp - 31) and p < 2^(Lp + 1).
* Lx = Lp if Pp >= 2^31, else Lp - 1 (the exact lead of p).

Update
~~~~~~

The old variance is (e, f). Let A = max(e, 1) - 32, so the value is
V = f * 2^(A - 19) and V < 2^(A + 1).

#. Difference grid. L = Lp if p is not zero and Lp > A, otherwise L = A.
#. pa = floor(Pp / 2^(16 + L - Lp)) (0 when p is zero) and
   va = floor(f / 2^(4 + L - A)). Both are below 2^16.
#. dd = pa - va, a signed value with abs(dd) < 2^16. This is p - V on the grid
   2^(L - 15).
#. Product: Q = R * abs(dd), 32 bits. The term (p - V) * r is sign(dd) * Q *
   2^(Lr + L - 30).
#. Result grid. T = A + 1 if p is zero, otherwise T = max(A + 1,
   Lr + Lx + 2). G = T - 19.
#. vg = floor(f * 2^(A - 11 - G)) and qg = floor(Q * 2^(Lr + L - 22 - G)),
   both on the grid 2^(G - 8).
#. S = vg + Uv + qg if dd >= 0, and S = vg + Uv - qg if dd < 0.
#. N = floor(S / 256).

The new variance is N * 2^G. T bounds it from both sides: var' < 2^(T + 1),
and var' >= 2^(T - 3) unless the old variance is below 2^-31 and p is small.
So N < 2^20, and away from the bottom of the range lead(N) >= 16. The result
is then normalized:

* If N = 0, the result is (0, 0).
* Otherwise s = min(19 - lead(N), G + 50), f' = N * 2^s, and e' = G + 51 - s
  if f' >= 2^19, else e' = 0.

Step 7 dithers the rounding of step 8 in the same way as the mean. Because
abs(delta) and abs(delta2) are at most 65535, an update never produces a
variance above 2^32 - 2^13, the value (63, 0xFFFFE), so the largest encoding
(63, 0xFFFFF) is never reached and never needs to be handled. For every other
input S is never negative, abs(dd) < 2^16, N < 2^20, s never exceeds 3 and e'
never exceeds 63, so nothing saturates. A model should check these five facts,
because the hardware has no room beyond them. The grid G follows from
the leading-one positions of V, p and r, which the stored form gives exactly,
so the result does not depend on whether V came from the table or from an
operation still in flight.

Operations
----------

The feature ALU applies one of three operations to the four statistics of an
entry.

=========  ====================================================================
Operation  Result
=========  ====================================================================
update     the length feature with the length sample and c = P, the IAT feature
           with the IAT sample and c = P - 1, as above
init       a new flow: length mean = length sample, the other three statistics
           zero
pass       the statistics unchanged
=========  ====================================================================

Tree codes
----------

The decision tree sees each statistic as a 16-bit feature of the state after
the packet's update.

* Mean code: floor(M / 2^17), the integer part of the mean.
* Variance code: e * 2^10 + floor(f / 2^9) mod 2^10, the exponent over the
  ten mantissa bits below the leading one.

Because every variance is normalized, the variance code never decreases when
the value increases, and an unsigned compare against a threshold orders
variances correctly. A threshold for a variance v >= 2^-31 is
(lead(v) + 32) * 2^10 plus the ten bits of v that follow its leading one.

Accuracy
--------

We compare the bit-exact arithmetic with the same recurrence in double
precision with exact reciprocals. A mean or variance is within 0.5 % when
``|bit-exact - double| <= max(0.005 * |double|, 2^-17)``. The absolute term
is one unit of the mean's last place. It covers a variance of zero, which the
bit-exact arithmetic gives exactly for a constant feature, and values that
pass near zero.

The unit tests check this bound after every packet. Flows of 4,096 packets
run at k = 8, 10, 11 and 12 at time scale 0, with:

* lengths uniform on 64..98 and IATs uniform on 0..65535,
* lengths 1000, then 1000 and 1010 alternating, with IATs repeating 6, 7, 7,
* line-rate IATs of 6 or 7 time units (variance below one unit),
* constant lengths and IATs,
* alternating extremes 0 and 65535, and rare large outliers.

Flows of 65,536 packets run at k = 8 and 12, far into the exponential phase,
with:

* the 6, 7, 7 flow above,
* IAT means below one time unit: 0 or 1 at random (mean 1/2), 0, 0, 1
  repeating (1/3), 1 with probability 1/4 (1/4) and 1 in 7 (1/7),
* IATs 0, 1 or 2 at random, line-rate IATs of 6 or 7, uniform lengths and
  IATs, rare large outliers, and a step of the IAT from 1000 to 1 halfway.

``make accuracy`` (also run by ``make test``) gives the worst relative error.
At 4,096 packets it is 4.2e-4 (8 % of the bound), in an IAT variance of about
0.12 with k = 12. At 65,536 packets it is 3.8e-3 (76 % of the bound), in the
IAT mean of 1/7 with k = 12. Constant features give a variance of exactly
zero.

The dither trades the bias of a fixed rounding for noise that does not grow
with the length of the flow. The rounding error of one update has a mean of
zero and a variance of at most a quarter of a squared unit of the last place,
and the exponential average keeps about 2^(k - 1) updates of it. The mean
therefore carries noise with a standard deviation of up to 2^((k - 3) / 2)
units of 2^-17, or 1.7e-4 time units at k = 12. At k = 12 its peaks come near
the bound for an IAT mean of 1/7 and pass it for IAT means below about 0.08
time units, so the time scale should keep IAT means above that.
