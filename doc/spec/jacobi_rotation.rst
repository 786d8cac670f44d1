Jacobi rotation
===============

Each diagonal processor turns one Hermitian 2x2 block into the rotation that
annihilates its off-diagonal entry. The block is

.. math::

   A = \begin{bmatrix} a & b \\ \bar{b} & d \end{bmatrix}

with ``a``, ``d``, ``b.re`` and ``b.im`` in signed Q1.31 (``cm_jac_pair_t``).
The processor returns ``c`` and ``g`` in signed Q2.22 (``cm_jac_rot_t``,
``JAC_C_W`` = 24, ``JAC_C_FRAC`` = 22). The computation uses shifts, adds and
constant or small multiplies only, and every pair takes the same path and the
same number of cycles whatever its data.

Rotation convention
-------------------

We write ``b = |b| exp(j phi)`` and use the inner angle

.. math::

   \theta = \tfrac{1}{2}\,\mathrm{atan2}\big(\mathrm{sgn}(a-d)\,2|b|,\ |a-d|\big),
   \qquad |\theta| \le \pi/4, \qquad \mathrm{sgn}(0) = +1 .

The outer angle (``atan2(2|b|, a-d)/2``, up to pi/2) is never used, because it
swaps pairs and breaks the convergence of the parallel cyclic ordering. The
coefficients are

.. math::

   c = \cos\theta, \qquad g = \sin\theta \, e^{j\phi},

and the array applies the unitary

.. math::

   U = \begin{bmatrix} c & -g \\ \bar{g} & c \end{bmatrix},
   \qquad A' = U^H A U .

For columns ``p`` and ``q`` of the pair, ``A U`` replaces them by
``c * col_p + conj(g) * col_q`` and ``-g * col_p + c * col_q``. ``U^H`` then
replaces rows ``p`` and ``q`` by ``c * row_p + g * row_q`` and
``-conj(g) * row_p + c * row_q``. The eigenvector array applies the same column
rule to ``V``. With the exact angles the off-diagonal entry of ``A'`` is
zero. The float64 check in the unit testbench folder confirms this convention
on random pairs, including ``a < d``.

Ports and timing
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, already synchronized
   * - ``jac_diag_pair_valid_s0``
     - in
     - 1
     - a pair is presented in this cycle
   * - ``jac_diag_pair_s0``
     - in
     - ``cm_jac_pair_t``
     - the pair
   * - ``diag_jac_rot_valid``
     - out
     - 1
     - a rotation is presented in this cycle
   * - ``diag_jac_rot``
     - out
     - ``cm_jac_rot_t``
     - the rotation, registered

The processor is fully pipelined and has no back-pressure. It accepts one pair
in every cycle, and a pair presented in cycle ``n`` gives its rotation in cycle
``n + DIAG_LATENCY``, with

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - ``DIAG_LATENCY``
     - 32 cycles
   * - throughput
     - one pair per cycle

The module carries ``DIAG_LATENCY`` as a parameter so that the array can size
its own delay lines from it, and elaboration stops with an error for any value
other than the one built. Results leave in input order. ``diag_jac_rot`` is
defined only in cycles where ``diag_jac_rot_valid`` is asserted. Reset clears
the valid pipeline, so nothing is presented until pairs arrive after reset.

Arithmetic notation
-------------------

Every quantity below is an integer (raw two's-complement values, so Q1.31
``0.5`` is ``2^30``). The definitions use unbounded integers, and the stated
widths are large enough that no step ever overflows, so a model using 64-bit
signed integers reproduces the result bit for bit.

* ``x >> k`` is ``floor(x / 2^k)``, the arithmetic right shift, for any sign
  of ``x``.
* ``x << k`` is ``x * 2^k``.
* ``|x|`` is the absolute value.
* ``OR`` is the bitwise OR of non-negative integers.

Algorithm
---------

The steps below are listed in pipeline order.

**1. Difference and half-plane fold.**

* ``e = a - d``, ``e_neg = (e < 0)``, ``m_e = |e|`` (at most ``2^32 - 1``).
* ``fold = (b.re < 0)``. If ``fold``, then ``bx = -b.re`` and ``by = -b.im``,
  otherwise ``bx = b.re`` and ``by = b.im``. This is the pre-rotation by pi
  that puts ``b`` in the right half-plane (``bx >= 0``).
* ``b_zero = (b.re = 0 and b.im = 0)``.

**2. Normalization.** The three operands share one shift, which places the
leading one of the largest at bit 18.

* ``o = m_e OR |b.re| OR |b.im|``.
* ``L = 18`` if ``o = 0``, otherwise ``L`` is the bit index of the leading one
  of ``o`` (``floor(log2 o)``, 0 to 31).
* ``k = L - 18``. For ``k >= 0``: ``e_n = m_e >> k``, ``x_n = bx >> k``,
  ``y_n = by >> k``. For ``k < 0``: the same with ``<< -k``.

Then ``0 <= e_n < 2^19``, ``0 <= x_n < 2^19`` and ``-2^19 <= y_n < 2^19``.
Right shifts truncate toward minus infinity. The truncation error is at most
one unit in ``2^18`` of the largest operand, which is well inside the angle
target.

**3. CORDIC iterations.** The phase and angle CORDICs run 18 iterations
(``i = 0`` to ``17``) and the two sine and cosine CORDICs run 20 (``i = 0`` to
``19``), with the angle table

.. math::

   \alpha_i = \mathrm{floor}\big(\mathrm{atan}(2^{-i}) \cdot 2^{22} + 1/2\big)

so angles are integers in units of ``2^-22`` rad. A vectoring iteration is

* if ``y >= 0``: ``x' = x + (y >> i)``, ``y' = y - (x >> i)``,
  ``z' = z + alpha_i``;
* otherwise: ``x' = x - (y >> i)``, ``y' = y + (x >> i)``,
  ``z' = z - alpha_i``.

A rotation iteration is

* if ``z >= 0``: ``x' = x - (y >> i)``, ``y' = y + (x >> i)``,
  ``z' = z - alpha_i``;
* otherwise: ``x' = x + (y >> i)``, ``y' = y - (x >> i)``,
  ``z' = z + alpha_i``.

Both shifted operands of an iteration are taken from the values before that
iteration.

**4. Phase CORDIC (vectoring).** Start from ``x = x_n << 4``, ``y = y_n << 4``,
``z = 0``. After 18 iterations ``X1 = x`` is ``K18 * |(x_n, y_n)| * 16`` and
``Z1 = z`` is the phase of the folded ``b``, within ``[-pi/2, pi/2]``.

**5. Gain multiply.** In parallel with step 4, ``E = (e_n * KE) >> 14``, so
that ``E`` is ``|a - d|`` on the same scale as ``X1 / 2``.

**6. Angle CORDIC (vectoring).** Start from ``x = E``, ``y = X1``, ``z = 0``.
The ratio ``y / x`` is ``2|b| / |a - d|``, and after 18 iterations
``Z2 = z`` is ``2|theta|`` within ``[0, pi/2]`` up to the CORDIC residual.
Then ``t = Z2 >> 1``.

**7. Sine and cosine CORDICs (rotation).** The theta CORDIC starts from
``(x, y, z) = (P, 0, t)`` and gives ``(C, S)``. The phi CORDIC starts from
``(P, 0, Z1)`` and gives ``(Cp, Sp)``. Both run 20 iterations side by side, and
the start value ``P`` corrects their gain. All four results are in units of
``2^-26``.

**8. Rounding and truncation.**

* ``c = (C + 8) >> 4``, rounded to ``2^-22``.
* ``s = S >> 2``, ``cp = Cp >> 2``, ``sp = Sp >> 2``, truncated to ``2^-24``
  so that no adder sits in front of the multipliers.

**9. Final products.**

* ``p_re = s * cp`` and ``p_im = s * sp``.
* If exactly one of ``e_neg`` and ``fold`` is set, then ``p_re = -p_re`` and
  ``p_im = -p_im``. This restores the sign of ``theta`` when ``a < d`` and
  undoes the pre-rotation by pi when ``fold`` is set.
* ``g.re = (p_re + 2^25) >> 26`` and ``g.im = (p_im + 2^25) >> 26``.

These round to nearest with ties toward plus infinity, after the sign is
applied. The magnitudes of ``c``, ``g.re`` and ``g.im`` never exceed
``1.001 * 2^22``, so no saturation is applied. The checker asserts the bound.

**10. Zero off-diagonal.** If ``b_zero``, the result is replaced by
``c = 2^22`` and ``g = 0``. A block that is already diagonal is then left
exactly unchanged.

Constants
---------

.. list-table::
   :header-rows: 1

   * - Name
     - Definition
     - Value
   * - ``K18``
     - ``prod(sqrt(1 + 2^(-2i)))``, ``i = 0`` to ``17``
     - 1.64676025810509
   * - ``K20``
     - the same product for ``i = 0`` to ``19``
     - 1.64676025812007
   * - ``KE``
     - ``floor(K18 * 2^17 + 1/2)``
     - 215844
   * - ``P``
     - ``floor(2^26 / K20 + 1/2)``
     - 40752055

.. list-table:: Angle table, units of ``2^-22`` rad
   :header-rows: 1

   * - ``i``
     - ``alpha_i``
     - ``i``
     - ``alpha_i``
     - ``i``
     - ``alpha_i``
   * - 0
     - 3294199
     - 6
     - 65531
     - 12
     - 1024
   * - 1
     - 1944679
     - 7
     - 32767
     - 13
     - 512
   * - 2
     - 1027515
     - 8
     - 16384
     - 14
     - 256
   * - 3
     - 521583
     - 9
     - 8192
     - 15
     - 128
   * - 4
     - 261803
     - 10
     - 4096
     - 16
     - 64
   * - 5
     - 131029
     - 11
     - 2048
     - 17
     - 32
   * -
     -
     -
     -
     - 18
     - 16
   * -
     -
     -
     -
     - 19
     - 8

The RTL holds the same table at ``2^-30`` rad and rounds it to ``2^-22``. For
``i`` = 0 to 19 the two give the values above exactly.

Internal widths
---------------

The widths are signed and hold the largest value that the steps above can
produce, so none of them wraps.

.. list-table::
   :header-rows: 1

   * - Stage
     - ``x``, ``y``
     - ``z``
     - Largest magnitude
   * - normalized operands
     - 20
     - (none)
     - ``2^19``
   * - phase CORDIC
     - 26
     - 24
     - ``K18 * sqrt(2) * 2^23 < 2^25``
   * - gain product ``E``
     - 24
     - (none)
     - ``K18 * 2^22``
   * - angle CORDIC
     - 27
     - 24
     - ``K18 * sqrt(E^2 + X1^2) < 2^26``
   * - sine and cosine CORDICs
     - 28
     - 24
     - ``K20 * P < 2^26 + 1``
   * - ``s``, ``cp``, ``sp``
     - 26
     - (none)
     - ``2^24 + 1``

Every ``z`` stays within ``sum(alpha_i) = 7311842 < 2^23``.

Pipeline
--------

The processor takes two CORDIC iterations in each cycle. Register stage ``n``
holds the pair's values ``n`` cycles after the cycle in which it was presented,
so stage 32 is the output register.

.. list-table::
   :header-rows: 1

   * - Register stage
     - Work
   * - 1
     - step 1
   * - 2
     - step 2
   * - 3 to 11
     - phase CORDIC, iterations ``2(n-3)`` and ``2(n-3)+1`` in stage ``n``,
       gain multiply in stage 3
   * - 12 to 20
     - angle CORDIC, iterations ``2(n-12)`` and ``2(n-12)+1``, ``Z1`` delayed
   * - 21 to 30
     - theta and phi CORDICs side by side, iterations ``2(n-21)`` and
       ``2(n-21)+1``
   * - 31
     - step 8 and the partial products of step 9
   * - 32
     - sums and sign of step 9, step 10, output register

Special cases
-------------

* ``b = 0``, including the all-zero block: ``c = 2^22``, ``g = 0``.
* ``a = d`` with ``b != 0``: ``sgn(0) = +1``, so ``theta`` is ``+pi/4`` up to
  the CORDIC residual.
* ``a < d``: ``theta`` is negative and the rotation stays within pi/4 of the
  identity.
* Full scale (``b.re = b.im = -2^31``, ``a - d = 2^32 - 1``): the shift is 13
  to the right and no width is exceeded.
* Tiny values (for example ``b = -j * 2^-31`` with ``a = d``): the shift is up
  to 18 to the left, and the result has the same accuracy as at full scale.
* ``b`` nonzero but smaller than ``2^(L-18)``: the normalized ``b`` can be zero
  or one unit. The rotation is then within ``2^-18`` rad of the identity, as
  the exact one is.

Accuracy
--------

The bounds below hold against the exact ``theta`` and ``phi`` of the
unquantized pair. The unit testbench checks every one of them on every pair it
sends, and the checker asserts the unit norm.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
   * - ``|theta_hw - theta|``, with ``theta_hw = sgn(a-d) atan2(|g|, c)``
     - ``2^-16`` rad
   * - ``|sin(theta)| * |phi_hw - phi|``
     - ``2^-16``
   * - ``|c - cos(theta)|``, ``|g - sin(theta) exp(j phi)|``
     - ``2^-16``
   * - ``| c^2 + |g|^2 - 1 |``
     - ``2^-20``
   * - off-diagonal of ``U^H A U``
     - ``2^-15 * sqrt((a-d)^2 + 4|b|^2)``

The angle error is dominated by half the residual of the angle CORDIC
(``atan(2^-17) / 2``), the residual of the theta CORDIC (``atan(2^-19)``) and
the normalization truncation. The phase CORDIC residual enters ``g`` scaled by
``sin(theta)``. The testbench measured at most ``9.2e-6`` rad for ``theta`` on
60,000 random pairs. The Jacobi sweeps remove the small off-diagonal remainder in later steps. The
unit norm does not depend on the angle error, because the gain is applied once
as a constant and the two rotation CORDICs each keep the length of their start
vector.
