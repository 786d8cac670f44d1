Jacobi update array and eigenvector array
==========================================

The Jacobi array holds the upper triangle of the N x N Hermitian matrix A
(N = ``N_ANT``) and runs the two-sided cyclic Jacobi method on it in the
parallel cyclic (Brent-Luk) ordering. The eigenvector array holds the full
N x N matrix V and applies the same column rotations and the same column
exchange, so after the last sweep the real diagonal A[p][p] and the column p
of V belong together.

The matrix is folded onto P x P physical processors (P = N/8). Processor
(I, J) owns the 8 x 8 element block of rows 8I to 8I+7 and columns 8J to 8J+7.
The Jacobi array has only the processors with I <= J. The P diagonal ones each
contain one diagonal processor (``cm_jacobi_diag``) and feed it their four
logical 2x2 pairs on consecutive cycles. The eigenvector array has all P x P
processors. Every sweep and every job takes the same number of cycles for
every matrix, because there is no convergence test.

Numbers and words
-----------------

We use these formats throughout:

- A entries are signed 32-bit Q1.31 (``cm_jac_cpx_t``). Diagonal entries are
  real and their imaginary part is held as 0.
- V entries are signed 32-bit Q2.30. The identity is 2^30.
- Rotation coefficients c, g.re and g.im are signed 24-bit Q2.22
  (``cm_jac_rot_t``), produced as the rotation section of this specification
  defines.

Three operations are used on entries:

- ``rnd(s) = sat32(floor((s + 2^21) / 2^22))``, where s is an exact integer
  and the division by 2^22 is an arithmetic right shift by ``JAC_C_FRAC`` = 22
  bits (round half up).
- ``sat32(x)`` clamps x to [-2^31, 2^31 - 1].
- ``conj(x) = (x.re, sat32(-x.im))``. Note that the conjugate of an imaginary
  part of -2^31 is 2^31 - 1.

Every product is the exact product of a 32-bit entry part and a 24-bit
coefficient part, and every sum is exact, so only ``rnd`` loses precision.

Ordering
--------

In each step, position pair k (0 <= k < N/2) is the positions (2k, 2k+1). The
step computes one rotation per pair from the 2x2 block
``[a b; conj(b) d]`` with ``a = A[2k][2k].re``, ``d = A[2k+1][2k+1].re`` and
``b = A[2k][2k+1]``. The pair is handed to the diagonal processor as
``cm_jac_pair_t`` and its rotation (c, g) defines the unitary

::

   U_k = [ c        -g ]
         [ conj(g)   c ]

as given in the rotation section. All N/2 rotations of a step are computed
from the matrix as it stands at the start of the step.

After the rotations, the element at position p moves to position f(p)
(circle method, position 0 fixed, every other move to a neighbour pair):

======================  ==========
position p              f(p)
======================  ==========
0                       0
1                       2
even, 2 <= p <= N-4     p + 2
N-2                     N-1
odd, 3 <= p <= N-1      p - 2
======================  ==========

The inverse h, used by the hardware to find the source of position q, is
h(0) = 0, h(2) = 1, h(q) = q - 2 for even 4 <= q <= N-2, h(N-1) = N-2 and
h(q) = q + 2 for odd 1 <= q <= N-3.

The positions 1 to N-1 form one cycle of length N-1, so a sweep is N-1 steps,
every index returns to its starting position at the end of every sweep, and
every pair of indices meets in exactly one step of every sweep.

Step of the Jacobi array
------------------------

A step replaces the held upper triangle with the result of three operations,
in this order. Wherever a rule below reads an entry below the diagonal, it
reads the conjugate of the held entry A[q][p].

**Off-diagonal 2x2 blocks.** For pairs i < j the block
``X = A[2i..2i+1][2j..2j+1]`` lies wholly above the diagonal. The column
rotation of pair j is applied first and rounded, then the row rotation of pair
i. With (c, g) the rotation of pair j, for r in {0, 1}:

::

   T[r][0] = rnd( c * X[r][0] + conj(g) * X[r][1] )
   T[r][1] = rnd( c * X[r][1] - g * X[r][0] )

With (c, g) the rotation of pair i, for col in {0, 1}:

::

   X'[0][col] = rnd( c * T[0][col] + g * T[1][col] )
   X'[1][col] = rnd( c * T[1][col] - conj(g) * T[0][col] )

Each complex product expands to real products of the integer parts, for
example ``(g * x).re = g.re * x.re - g.im * x.im`` and
``(conj(g) * x).im = g.re * x.im - g.im * x.re``. The real and the imaginary
part of each output are rounded separately from the exact sum of their three
real products. Together this is ``X' = U_i^H (X U_j)`` with a rounding after
each side.

**Diagonal 2x2 blocks.** For pair k the block is
``X = [a b; conj(b) d]`` with a and d real. The same two formulas are applied
with i = j = k. Only ``a' = X'[0][0].re`` and ``d' = X'[1][1].re`` are
kept. The written entries are A[2k][2k] = (a', 0), A[2k+1][2k+1] = (d', 0)
and A[2k][2k+1] = (0, 0), whatever the computed values are.

**Exchange.** The rotated matrix A' is permuted, so that
``A_new[f(p)][f(q)] = A'[p][q]``. Equivalently every held entry p <= q of the
new matrix is ``A_new[p][q] = A'[h(p)][h(q)]`` when ``h(p) <= h(q)``, and
``conj(A'[h(q)][h(p)])`` otherwise. An entry whose indices cross is therefore
stored as the conjugate of its source. The diagonal entries stay real.

Step of the eigenvector array
-----------------------------

V is updated with the rotations of the same step, column pair by column pair.
For every row r and pair k, with (c, g) the rotation of pair k:

::

   V'[r][2k]   = rnd( c * V[r][2k]   + conj(g) * V[r][2k+1] )
   V'[r][2k+1] = rnd( c * V[r][2k+1] - g * V[r][2k] )

which is ``V' = V U`` with one rounding. The columns are then permuted like the
positions of A: ``V_new[r][f(p)] = V'[r][p]``. V is set to the identity
(V[p][p] = (2^30, 0), every other entry (0, 0)) at every cold start. A warm
start keeps V as the row load left it.

Interfaces
----------

Both arrays run on ``clk`` with the synchronized ``rst_n``. A job is loaded,
started, and read out after ``jac_sel_done``. The load and start inputs of
the Jacobi array (``nrm_jac_*``) are driven by the tracking transform's
``trk_jac_*`` outputs, which pass the normalizer through in a cold job
(tracking section). The arrays make no tracking-loss test. The selector makes
it from the final diagonal (tracking section, Tracking loss).

``cm_jacobi_array`` ports (parameter ``N_ANT``, 16 or 64):

=========================  =====  ======================================  ==============================================
port                       dir    type                                    meaning
=========================  =====  ======================================  ==============================================
``ctl_all_enable``         in     logic                                   start accepted only while high
``ctl_all_soft_reset``     in     logic                                   drop the job, ignore start and load
``jac_ctl_quiet``          out    logic                                   soft reset seen and the array idle
``nrm_jac_load_valid``     in     logic                                   load beat valid
``nrm_jac_load``           in     ``cm_jac_load_t``                       row, column group and eight entries
``nrm_jac_start``          in     logic                                   start pulse
``nrm_jac_sweeps``         in     logic [3:0]                             sweep count, sampled with the start
``trk_jac_warm``           in     logic                                   warm start, sampled with the start
``jac_busy``               out    logic                                   job running
``jac_sel_done``           out    logic                                   one-cycle pulse, A and V final
``jac_sel_diag``           out    logic [N_ANT-1:0][31:0]                 real diagonal A[p][p].re
``jac_eig_start``          out    logic                                   start V for a job
``jac_eig_warm``           out    logic                                   the start keeps V (warm job)
``jac_eig_rot_valid``      out    logic                                   rotations of one step valid
``jac_eig_rot``            out    ``cm_jac_rot_t`` [N_ANT/2-1:0]          rotation of every pair k
``eig_jac_step_done``      in     logic                                   eigenvector step finished
=========================  =====  ======================================  ==============================================

``cm_eigvec_array`` ports (parameter ``N_ANT``):

=========================  =====  ======================================  ==============================================
port                       dir    type                                    meaning
=========================  =====  ======================================  ==============================================
``ctl_all_soft_reset``     in     logic                                   drop the step in progress
``eig_ctl_quiet``          out    logic                                   soft reset seen and the array idle
``jac_eig_start``          in     logic                                   load the identity, or keep V when warm
``jac_eig_warm``           in     logic                                   warm start, with ``jac_eig_start``
``jac_eig_rot_valid``      in     logic                                   rotations of one step valid
``jac_eig_rot``            in     ``cm_jac_rot_t`` [N_ANT/2-1:0]          rotation of every pair k
``eig_jac_step_done``      out    logic                                   one-cycle pulse after each step's exchange
``sel_eig_rd_col``         in     logic [5:0]                             V column to read
``eig_sel_col``            out    ``cm_jac_cpx_t`` [N_ANT-1:0]            V[r][col] for every row r
``trk_eig_load_valid``     in     logic                                   row load valid
``trk_eig_load_row``       in     logic [5:0]                             row to load
``trk_eig_load_data``      in     ``cm_jac_cpx_t`` [N_ANT-1:0]            V[row][col] for every column col
``trk_eig_rd_row``         in     logic [5:0]                             V row to read
``eig_trk_row``            out    ``cm_jac_cpx_t`` [N_ANT-1:0]            V[row][col] for every column col
=========================  =====  ======================================  ==============================================

Load
~~~~

A beat with ``nrm_jac_load_valid`` high writes, for every lane l, the entry
A[row][8 * col_group + l] from ``entry[l]``. A lane whose column is below the
row is ignored, and so is a whole beat whose row or column group lies outside
the matrix. On the diagonal lane only the real part is taken and the
imaginary part is stored as 0. An entry keeps its value until a beat writes
it, so every one of the N(N+1)/2 held entries must be loaded for every job,
which takes N/8 * (N/8 + 1) * 4 beats (288 at 64 antennas, 24 at 16). Beats may
come in any order and at any rate, and a later beat to the same entry wins.
Beats are ignored while ``jac_busy`` is high, while soft reset is asserted
and in the cycle of an accepted start, and a checker assertion flags a beat
while busy. A start may follow the last beat in the next cycle. Diagonal
entries and the entries of a 32-antenna run are loaded like any other (the
zeros of antennas 32 to 63 included).

Start and done
~~~~~~~~~~~~~~

A start pulse is accepted when the array is idle, ``ctl_all_enable`` is high
and soft reset is low. A start while busy is ignored and flagged by a checker
assertion. An accepted start samples the sweep count S and ``trk_jac_warm``.
The range is 4 to 10 for a cold start and 1 to 3 for a warm one, and a checker
assertion flags any other value. The array still runs exactly S sweeps, with 0
taken as 16. The job runs S * (N-1) steps. The start is passed to the
eigenvector array as ``jac_eig_start`` in the next cycle, with ``jac_eig_warm``
high for a warm start.

``jac_busy`` is high from the cycle after the start up to and including the
cycle of ``jac_sel_done``. From ``jac_sel_done`` on, ``jac_sel_diag`` holds
the final diagonal until the next load beat or start, and V can be read until
the next start. Because the positions return to the start after every sweep,
``jac_sel_diag[p]`` and V column p belong to the same eigenpair.

``jac_eig_rot_valid`` is a one-cycle strobe in every step, and
``jac_eig_rot[k]`` is the rotation of pair k for that step. The eigenvector
array pulses ``eig_jac_step_done`` once its update and exchange of that step
are complete, and ``jac_sel_done`` follows the pulse of the last step by one
cycle.

Soft reset drops the job at once. ``jac_busy`` falls in the next cycle, no
done is given, the update pipelines are emptied, and the held entries of A and
V are left as they are, so the next job must load A again. A quiet output is
high in every cycle that follows a cycle in which soft reset was asserted and
its array was idle (from the third cycle of soft reset at the latest). A new job may be loaded and started in the cycle after
soft reset is released, and it gives exactly the result it would give after a
hardware reset.

Row load
~~~~~~~~

A cycle with ``trk_eig_load_valid`` high loads row ``trk_eig_load_row`` of V:
processor (row/8, J) writes its element row (row % 8), columns 0 to 7, from
``trk_eig_load_data[8J]`` to ``trk_eig_load_data[8J + 7]``. The array
registers the row before it fans out to the processors, so a row given in
cycle t is held in V from cycle t + 2, and a row or column read from that
cycle returns it. One row can be loaded every cycle. Rows are loaded only
between the end of one job and the start of the next, and a checker
assertion flags a load while the array runs a job. A warm start keeps every
loaded row, which the checker also asserts.

Row read
~~~~~~~~

``eig_trk_row[c]`` in cycle t + 2 is V[r][c], as V stood in cycle t, for the
row r given on ``trk_eig_rd_row`` in cycle t (the low log2(N) bits are used).
A row can be read every cycle. The read does not change V and is independent
of the column read, so both can run in the same cycle.

Column read
~~~~~~~~~~~

``eig_sel_col[r]`` in cycle t + 2 is V[r][c] for the column c given on
``sel_eig_rd_col`` in cycle t (the low log2(N) bits are used). A column can be
read every cycle, in any order. Reads while the array is busy return
intermediate values.

Structure
---------

Every Jacobi processor (``cm_jacobi_proc``) holds its 64 entries in flops and
has one two-sided block unit (``cm_jacobi_rot_block``), which takes one 2x2
block a cycle through a column unit and a row unit (``cm_jacobi_rot``). The
entries are read and written in place during the update. The exchange is one
parallel load of every entry from its source, through fixed wiring between
neighbouring processors, with the conjugation of crossing entries in the
wiring. A diagonal processor stores only its upper triangle (36 entries with
real diagonal) and has a pair feeder (``cm_jacobi_proc_pair``) around its
``cm_jacobi_diag``. Every eigenvector processor (``cm_eigvec_proc``) holds 64
entries and has one column unit, which takes one row pair a cycle.

Each rotation unit forms its twelve 32 x 24 products in three stages (operand
copies, four 16 x 12 quarter products, recombination), adds the three products
of each output part with the rounding constant in a fourth stage, and shifts
and saturates on the way to the next register. A unit therefore has a
latency of four cycles, and the block unit eight.

Cycle counts
------------

A step takes ``STEP = DIAG_LATENCY + 31`` cycles. Within step cycle t:

=============================  =============================================================
step cycles                    action
=============================  =============================================================
0 to 3                         diagonal pair m = t read from the held matrix
1 to 4                         pair m presented to the diagonal processor
DIAG_LATENCY + 1 to + 4        rotation m returned
DIAG_LATENCY + 5               rotations broadcast along processor rows and columns,
                               ``jac_eig_rot_valid`` high
DIAG_LATENCY + 6 to + 21       sixteen 2x2 blocks issued, one a cycle, to the update pipeline
DIAG_LATENCY + 14 to + 29      blocks written back (pipeline of 8 cycles)
DIAG_LATENCY + 30              exchange of every entry in one cycle
=============================  =============================================================

The eigenvector processors issue 32 row pairs of their block in step cycles
DIAG_LATENCY + 6 to + 37, write them back four cycles later, exchange in step
cycle DIAG_LATENCY + 42 and pulse ``eig_jac_step_done`` in step cycle
DIAG_LATENCY + 43, which overlaps the next step of the Jacobi array.

With the start pulse in cycle 0, step 0 begins in cycle 1 and
``jac_sel_done`` is high in cycle ``S * (N-1) * STEP + 14``. The step length does
not depend on N, and the job count is
the same for every matrix and depends only on N and S.

With ``DIAG_LATENCY`` = 32 from the rotation section, a step is 63 cycles:

=======  ========  ==========  =====================  =====================
N        S         steps       job cycles             budget
=======  ========  ==========  =====================  =====================
64       1 (warm)  63          3,983                  --
64       3 (warm)  189         11,921                 --
64       4         252         15,890                 --
64       8         504         31,766                 36,288
64       10        630         39,704                 --
16       8         120         7,574                  --
=======  ========  ==========  =====================  =====================
