Entropy estimator
=================

The entropy estimator scores the first m payload bits of a packet between 0
(constant or strictly periodic) and 1 (random). It follows the approximate
entropy of the reference paper on low-entropy detection in TRNG architectures
(section Low entropy detector, power weighting). We take the Shannon entropy of
the bit sequence and of its binary derivatives up to order n - 2, and weight
order k by 2^k. A payload such as 0101... has the maximal first-order entropy,
but its first derivative is constant, so the weighted score is low.

The unit is a pipeline without a multiplier or divider. It accepts a request in
every cycle and gives the result exactly 12 cycles later.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``req_i.valid``
     - in
     - A request in this cycle
   * - ``req_i.payload``
     - in
     - Payload window W, payload byte 0 in bits 255:248
   * - ``req_i.pay_bytes``
     - in
     - Payload bytes present in the window, 0 to 32
   * - ``req_i.ent_m``
     - in
     - Window size code: 0 for m = 64, 1 for 128, 2 for 256
   * - ``req_i.ent_n``
     - in
     - Derivative count n, 4 to 8
   * - ``req_i.thr``
     - in
     - Low-entropy threshold, Q0.16
   * - ``res_o.valid``
     - out
     - Asserted exactly 12 cycles after ``req_i.valid``
   * - ``res_o.value``
     - out
     - Estimate, Q0.16, 0xFFFF when invalid
   * - ``res_o.invalid``
     - out
     - The payload is shorter than m bits
   * - ``res_o.low``
     - out
     - Valid and ``value`` below ``thr``

The other fields of ``res_o`` carry no meaning while ``res_o.valid`` is low.
The ``ent_m`` code 3 is treated as 2 (m = 256). An ``ent_n`` below 4 is treated
as 4 and one above 8 as 8.

Definition
----------

With s = log2 m and g[j] = W[255 - j] for 0 <= j < m, we define d^0 = g and
d^k[j] = d^(k-1)[j] xor d^(k-1)[j+1] for 0 <= j < m - k. c_k is the number of
ones in d^k and p_k = c_k / (m - k). With H(p) = -p log2 p - (1 - p) log2 (1 - p)
and H(0) = H(1) = 0, the estimate is::

    H_approx = (sum over k = 0 .. n-2 of 2^k H(p_k)) / (2^(n-1) - 1)

The hardware computes this in fixed point as described below. A C++ model that
follows these steps is bit-exact with the RTL. Every division below is by a
power of two and rounds toward zero (floor), unless stated otherwise.

Fixed-point algorithm
---------------------

The steps are done for every order k from 0 to 6. Orders above n - 2 get a
weight of zero in step 6.

1. **Validity.** The request is valid when 8 pay_bytes >= m.

2. **Counts.** c_k is counted exactly as defined above, over the m - k bits of
   d^k (9 bits, 0 to m - k). No bit at or beyond g[m] takes part.

3. **Fold.** With N_k = m - k, the count is folded to
   f_k = min(c_k, N_k - c_k), 0 to 128 (8 bits). H is symmetric about 1/2, so
   H(f_k / N_k) = H(p_k).

4. **Probability.** 1 / (m - k) is expanded as 2^-s (1 + k 2^-s + k^2 2^-2s + ...)
   and cut after three terms. With u_k the probability in units of 2^-16::

       u_k = f_k 2^(16-s) + f_k k 2^(16-2s) + floor(f_k k^2 / 2^(3s-16))

   The first two terms are exact integers because s <= 8. u_k is 16 bits and
   never exceeds 2^15. For k = 0 it is exactly 2^16 f_0 / m.

5. **Table.** The index i_k is a small floating-point code of u_k (10 bits,
   0 to 768). For u_k < 2^10 it is floor(u_k / 8). Otherwise, with
   e = floor(log2 u_k) between 10 and 15::

       i_k = 128 (e - 9) + floor(u_k / 2^(e-7)) - 128

   so the upper three bits count the octave of u_k and the lower seven are the
   bits that follow its leading one. The table entry T[i_k] (17 bits, Q1.16)
   replaces H(p_k).

6. **Weighted sum.** With L = n - 1::

       S = sum over k = 0 .. L-1 of 2^k T[i_k]

   S is below 2^23.

7. **Normalization.** Division by 2^L - 1 is the series 2^-L + 2^-2L + ...,
   taken on S with four guard bits::

       Q = sum over j = 1 .. 7 of floor(16 S / 2^(jL))
       V = floor((Q + 8) / 16)

   Q is below 2^20 and V is at most 65536. The terms past the seventh are zero
   for every L from 3 to 7.

8. **Result.** For a valid request, value = min(V, 0xFFFF), invalid = 0 and
   low = (value < thr). Otherwise value = 0xFFFF, invalid = 1 and low = 0.

Table
-----

Entry i = 128 a + b (a = floor(i / 128), b = i mod 128) covers the range of p
from lo to lo + w:

* a = 0: lo = b 2^-13 and w = 2^-13.
* a >= 1: lo = 2^(a-7) (1 + b / 128) and w = 2^(a-14).

The entry is the mean of H at both ends of its range, with the ends clamped to
1/2, in units of 2^-16 and rounded half up::

    T[i] = floor(2^16 (H(min(lo, 1/2)) + H(min(lo + w, 1/2))) / 2 + 1/2)

Entry 0 is the exception and holds 0, because only p = 0 reaches it. Entries 769
and up are never reached and hold 65536 like entry 768. No entry lies within
10^-6 of a rounding tie, so any double-precision evaluation of the formula gives
the same table. A script generates the RTL table from this formula.

Accuracy
--------

Steps 3 to 5 take a finite set of inputs, so we bound them by checking every
(m, k, c). The largest difference between T[i_k] and H(p_k) is 0.0015423,
reached at m = 64, k = 0, c = 16 (p = 1/4 falls on the edge of a table range).
H_approx is a weighted mean of the H(p_k), so its error from the table is no
larger. Steps 7 and 8 add at most 2^-16 over every S and L (the saturation of
1.0 to 0xFFFF included). The estimate is therefore within 0.0015576
(about 2^-9.33) of the floating-point formula for every m, n and payload, which
meets the 2^-8 target with margin. The unit testbench recomputes both bounds
and reports the largest error seen in simulation.

Pipeline
--------

The weighted sum and the normalization each take a carry-save stage and an add,
so that no stage holds more than one carry-propagate add. A tree of 3:2 counters
reduces the seven weighted table entries of S, or the seven terms of Q with the
rounding constant 8, to a carry-save pair, and the next stage adds the pair. The
pair of Q + 8 is kept 21 bits wide and added modulo 2^21, because its words can
carry past bit 20 although Q + 8 cannot.

The window size and L are decoded in front of the first register, and each
stage reads its own copies of them, so that no mode register drives a whole
stage:

* In the derivative stage, every order has one enable for m above 64 and one
  for m above 128 per group of 16 bits, and each enable masks at most 16
  derivative bits.
* The fold and the probability stages keep one copy of the size code per order.
* The weighted sum reads one enable per order (k < L), decoded a stage earlier.
* The normalization keeps one copy of L per term of the series.

We added the copies because a single register that masked the derivatives of
all seven orders missed the clock on its buffer tree. The copies are equal, so
they carry the ``keep`` attribute, which stops synthesis from joining them.
They change no result and no latency.

The unit keeps 16 bits of V. Over every sum that the table can produce, V is
at most 0xFFFF (reached at m = 256), so the minimum of step 8 never acts and
is not built.

.. list-table::
   :header-rows: 1

   * - Register
     - Contents
   * - 1
     - Request, validity, mask enables
   * - 2
     - Derivative bits counted in groups of 16
   * - 3
     - c_k
   * - 4
     - f_k
   * - 5
     - f_k k and f_k k^2
   * - 6
     - i_k
   * - 7
     - T[i_k]
   * - 8
     - S in carry-save form
   * - 9
     - S
   * - 10
     - Q + 8 in carry-save form
   * - 11
     - V
   * - 12
     - Result (``res_o``)

Examples
--------

.. list-table::
   :header-rows: 1

   * - Payload (m = 64)
     - value, n = 4
     - value, n = 8
   * - all zeros or all ones
     - 0x0000
     - 0x0000
   * - 0101...
     - 0x2492
     - 0x0204
   * - 0011...
     - 0x6DB2
     - 0x060C
   * - 00010111...
     - 0xFFDE
     - 0x7BD0

The last pattern shows why n matters: its derivatives up to order 2 look
random, and only the higher orders expose the period of 8 bits. The testbench checks every entry of this table.
