Fixed-point study
=================

The Jacobi and eigenvector words are 32 bits (A in Q1.31, V in Q2.30) and the
rotation coefficients 24 bits (Q2.22), with the rotation computed by the
CORDIC of the rotation section. We chose these widths with the
bit-exact reference model of the Jacobi core (``dv/model``), which takes the
word and coefficient widths as run-time settings. A narrower word is modelled
by rounding the loaded matrix to it and by rounding every update to it, in the
same way as the 32-bit design does.

Method
------

The gating matrices are those of the accuracy requirement at its hardest
point. Each is a 64 x 64 Hermitian matrix with 16 dominant eigenvalues spread
evenly over 30 dB, a 3 dB gap to eigenvalue 17, a noise floor below that and
Haar-random eigenvectors. Four seeds are used (``alder``, ``birch``,
``cedar`` and ``damson``). The matrices are normalized as the normalizer
leaves them, with the trace in [2^-2, 2^-1) of full scale, and rounded to
Q1.31.

For every run the NumPy checker compares the model's diagonal and V with
``numpy.linalg.eigh`` of the loaded matrix:

- the largest principal angle between the 16-dimensional dominant subspaces
  (target below 0.5 degrees),
- the worst error of the eigenvalues within 30 dB of the largest (target
  0.1 dB),
- the largest entry of ``|V^H V - I|``, for information.

The results below are the worst of the four seeds. They were produced by the
``jacobi-study`` make target, which runs the model top ``cm_jacobi_study``
with ``+only=jacobi_n64_gate +a_w=W +v_w=W +c_w=C +sweeps=S`` (and
``+ideal`` where stated) and then ``check_eigen.py`` on its dump.

Word width
----------

Eight sweeps, A and V of the same width W, 24-bit coefficients.

.. list-table::
   :header-rows: 1

   * - W
     - Rotation
     - Angle (deg)
     - Eigenvalue error (dB)
     - ``|V^H V - I|``
     - Targets
   * - 24
     - CORDIC
     - 5.10
     - 0.124
     - 2.9e-5
     - missed on every seed
   * - 28
     - CORDIC
     - 0.45
     - 0.004
     - 2.3e-5
     - met
   * - 30
     - CORDIC
     - 0.25
     - 0.003
     - 2.3e-5
     - met
   * - 32
     - CORDIC
     - 0.19
     - 0.002
     - 2.4e-5
     - met
   * - 24
     - ideal
     - 4.55
     - 0.082
     - 1.0e-5
     - missed on every seed
   * - 28
     - ideal
     - 0.37
     - 0.003
     - 7.0e-6
     - met
   * - 30
     - ideal
     - 0.10
     - 0.001
     - 5.7e-6
     - met
   * - 32
     - ideal
     - 0.03
     - 0.000
     - 7.1e-6
     - met

"Ideal" rotations are the exact angles of the current 2x2 block, rounded to the
coefficient word. They separate the error of the word from that of the
CORDIC. The angles per seed at W = 32 with the CORDIC are 0.19, 0.10, 0.15
and 0.15 degrees.

Coefficient width and sweeps
----------------------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Angle (deg)
     - Eigenvalue error (dB)
     - Targets
   * - W = 32, ideal rotation, 20-bit coefficients, 8 sweeps
     - 0.08
     - 0.001
     - met
   * - W = 32, ideal rotation, 16-bit coefficients, 8 sweeps
     - 1.58
     - 0.013
     - missed on every seed
   * - W = 32, CORDIC, 4 sweeps
     - 62.3
     - 1.123
     - missed on every seed
   * - W = 32, CORDIC, 6 sweeps
     - 6.07
     - 0.027
     - missed on two seeds (``cedar``, ``damson``)
   * - W = 32, CORDIC, 10 sweeps
     - 0.19
     - 0.002
     - met

Conclusions
-----------

- We confirm 32-bit A and V words. A 24-bit word misses the angle target by a
  factor of ten at the 30 dB spread, as the design review found, and 28 bits
  leaves little margin on the angle.
- We confirm 24-bit coefficients. With exact angles 20 bits would still meet
  the targets, but 16 bits would not.
- At 32 bits the accuracy is set by the CORDIC, not by the word. Exact
  rotations reach 0.03 degrees where the CORDIC gives 0.19. The CORDIC rotates
  every pair by up to its residual even when the pair is already diagonal, so
  the sweeps cannot remove that error. The angle target is met with a margin
  of about 2.5. Any change to the rotation arithmetic must be rerun through
  this study.
- The accuracy targets need eight sweeps. Four sweeps miss them on every
  gating matrix and six on two of four, although the programmable range
  starts at four.

Invariants
----------

The reference model checks two invariants at the end of every sweep of every
run, in the study and in the Jacobi testbench. With N the matrix size, s the
number of sweeps completed and ``eps = 2^-20`` (the rotation section's bound
on ``|c^2 + |g|^2 - 1|``):

.. list-table::
   :header-rows: 1

   * - Invariant
     - Bound
     - Worst seen (N = 64, 8 sweeps, every case)
   * - V stays unitary: largest ``|Re| + |Im|`` of an entry of ``V^H V - I``
     - ``(N - 1) * s * eps + 2^-26``
     - 2.4e-5 against 4.8e-4
   * - Trace kept across a sweep: change of the diagonal sum over one sweep
     - ``(N - 1) * (eps * |trace| + N * 2^-30)``
     - 1.8e-6 against 3.0e-5

Each rotation may change a column norm by at most ``eps``, and each step
rounds every diagonal entry twice. The model also checks that every sweep
rotates each of the N(N-1)/2 index pairs exactly once and ends with every
index back at its starting position.

Tracking transform
------------------

The transform of a warm job (tracking section) multiplies the stored V at
its full 32-bit width. The store holds that word anyway, and the 33 x 36-bit
products fit the same split multiplies as the other units, so nothing is
gained by rounding V to the coefficient width first. T keeps 3 more fraction
bits than the Jacobi word (Q2.34 in 36 bits), so that its rounding adds less
than one LSB of the Jacobi word to A0.

With V unitary, every entry of ``T = Rn Vt`` and of ``A0 = Vt^H T`` is bounded
by the largest eigenvalue of Rn, which the normalizer keeps below the trace
and so below 2^-1. Neither saturation takes effect in operation.

Rounding T adds at most 2^-35 to each part of an entry, and phase 2 sums
these errors weighted by a column ``v_i`` of V. Each part of a computed A0
entry therefore lies within

``0.5 + ||v_i|| * sqrt(2N) * 2^-4``

LSBs (2^-31) of the exact ``Vt^H Rn Vt`` of the stored V and the loaded Rn,
the first term being the rounding of A0 itself. For a unit column that is
1.21 LSBs at 64 antennas and 0.85 at 16.

The study runs the bit-exact job model alone (``tb_track_study``) over one cold job and 256 warm jobs on the
moving channels of the accuracy targets (tracking section), with ``REFRESH = 256``, and ``track_study.py``
compares every ``A0`` with ``Vt^H Rn Vt`` in float64 and checks every stored ``V``:

.. list-table::
   :header-rows: 1

   * - Run
     - Warm sweeps and move
     - Floor
     - Worst ``| ||v|| - 1 |``
     - Worst off-diagonal of ``V^H V``
     - Worst ``A0`` error (LSB)
   * - ``track_study_sweep1_flat``
     - 1, 0.5 degrees
     - flat
     - 4.0e-4
     - 8.9e-6
     - 0.62
   * - ``track_study_sweep1_sample``
     - 1, 0.5 degrees
     - ``8N`` snapshots
     - 4.9e-4
     - 2.6e-5
     - 0.61
   * - ``track_study_sweep3_flat``
     - 3, 2 degrees
     - flat
     - 1.08e-3
     - 4.7e-5
     - 0.61
   * - ``track_study_sweep3_sample``
     - 3, 2 degrees
     - ``8N`` snapshots
     - 1.30e-3
     - 7.4e-5
     - 0.60

Random matrices with a random unitary ``V`` gave at most 0.60 LSB of ``A0`` error, within the bound above. With
``V`` rounded to 24 bits before the transform the error grew to 10.6 LSBs, which is why the full word is used. The
worst run stays inside the unitarity bound of the tracking section (Accuracy and unitarity) by a factor of 1.5 on
the column norms and 3.3 on the coupling. The norm error grows about linearly with the warm sweeps, as the design
review (W5) expects, and a refresh period of 256 keeps it within the bound.
