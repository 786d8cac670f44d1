Subspace selector and job sequence
----------------------------------

After the last sweep the Jacobi array holds the eigenvalues on its diagonal, in no particular order, and the
eigenvector array holds the matching columns of V. The selector sorts the diagonal, reads the columns of the
``L = n_beam`` largest eigenvalues, rotates each column so that its first element is real and positive, quantizes
it to Q1.15 and writes it into the subband's free weight bank, beam 0 being the largest eigenvalue. It then hands
the report record to control.

Sorting
~~~~~~~

On ``jac_sel_done`` the selector captures ``jac_sel_diag`` (``N_ANT`` signed Q1.31 values) and sorts it in a
bitonic network with a register after every compare-exchange stage (21 stages at 64 antennas, 10 at 16). The sort
key of position ``p`` is the value with its sign bit inverted, followed by ``~p``, and the network orders keys
from largest to smallest. Equal values therefore keep the lower position first, and every key is distinct, so the
order is fully defined. The sorted list is ready 23 cycles after ``jac_sel_done`` at 64 antennas.

Phase normalization
~~~~~~~~~~~~~~~~~~~

For beam ``b < L`` the selector reads column ``p_b``. Element ``a`` is ``v_a`` (Q2.30 real and imaginary parts).
The phase of ``v_0`` is removed by a unit coefficient ``c + js``, close to ``2^17 * conj(v_0)/|v_0|``, found
by CORDIC. Two CORDIC datapaths run in lockstep for 18 iterations: vectoring on ``(x, y) = v_0`` and rotation of
``(p, q)`` by the same micro-rotations.

* Start: ``x, y`` are ``v_0`` sign-extended to 34 bits and ``(p, q) = (P0, 0)`` with ``P0 = 318375``, which is
  ``2^19`` divided by the CORDIC gain of 18 iterations, rounded. If ``x < 0`` then ``x, y, p`` are negated.
* Iteration ``i`` (0 to 17): with ``d = +1`` if ``y >= 0`` and ``d = -1`` otherwise,
  ``x' = x + d(y >>> i)``, ``y' = y - d(x >>> i)``, ``p' = p + d(q >>> i)``, ``q' = q - d(p >>> i)``.
  ``>>>`` is an arithmetic shift, and ``p, q`` are 21-bit signed.
* Coefficients: ``c = (p + 2) >>> 2`` and ``s = (q + 2) >>> 2`` (19-bit signed, Q1.17).
* If both parts of ``v_0`` are zero, ``c = 2^17`` and ``s = 0``, so zero stays zero and the column is only
  quantized.

Quantization
~~~~~~~~~~~~

Each element is first rounded to Q2.18, ``r = sat20((v + 2^11) >>> 12)``, then multiplied and rounded to Q1.15:

* ``W_re = r_re * c - r_im * s`` and ``W_im = r_re * s + r_im * c``,
* ``w = sat16((W + 2^19) >>> 20)`` for each part,

where ``sat_n`` saturates to the ``n``-bit two's complement range. The imaginary part of element 0 is set to zero,
which removes the residual of the CORDIC angle. A weight word has I in ``[15:0]`` and Q in ``[31:16]``. Beams
``L`` to ``N_BEAM - 1`` are written as zero.

Beam schedule
~~~~~~~~~~~~~

Each beam takes ``P = D_eig + 20 + N_ANT/8 + 3`` cycles (33 at 64 antennas with the eigenvector read latency
``D_eig = 2``): the column read, 18 CORDIC iterations and the coefficient rounding, then eight elements a cycle
through the rounding, multiply and output stages, and the beam write on the last cycle of the period. Every beam
of ``0`` to ``N_BEAM - 1`` runs the same schedule, so the selector always takes ``N_BEAM * P`` cycles after its
start. When the job has no energy, the schedule runs with the write strobes held low.

Report
~~~~~~

In the cycle after the last beam the selector raises ``sel_ctl_rpt_valid`` and presents the report record. It
holds the record until the report writer takes it with ``ctl_sel_rpt_ready`` (register section, Report ring), and
valid falls in the cycle after ready. While a record is held, the selector sorts and accepts the next start, but
does not begin its beam schedule. The header is ``cm_report_header_t`` with the frame and slot fields left 0, and
the record carries:

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``abs_slot``
     - 16
     - absolute slot of the occasion
   * - ``subband``
     - 2
     - subband of the job
   * - ``shift``
     - 7
     - normalizer shift ``e`` (an eigenvalue in accumulator LSBs is the reported value times ``2^-e``)
   * - ``sweeps``
     - 4
     - sweep count the job ran, ``WARM_SWEEPS`` in a warm job
   * - ``no_energy``
     - 1
     - trace was zero, weights kept
   * - ``restart``
     - 1
     - AVG was invalid and was replaced by the accumulation
   * - ``warm``
     - 1
     - the job was warm (tracking section)
   * - ``track_loss``
     - 1
     - the warm job lost track, from the selector's own capture test
   * - ``eigenvalues``
     - ``N_ANT`` x 32
     - sorted diagonal, largest first, Q1.31

Capture test
~~~~~~~~~~~~

The selector makes the tracking-loss test of a warm job (tracking section, Tracking loss). From the cycle after
the beam schedule starts it reads one sorted value a cycle, for ranks 0 to 15 (0 to ``N_ANT - 1`` when
``N_ANT`` is below 16). A value of rank below ``m`` is added to ``E_best``, and the position of a rank below
``L`` (at most ``N_BEAM``) is set in the mask. The product ``E_best * CAPTURE_THR`` and the compare take one
register stage each, so the result is ready 20 cycles after the start of the schedule, long before the last beam.
``sel_seq_loss`` and ``sel_seq_mask`` hold from then until the next beam schedule starts, and the report's
``track_loss`` bit is ``sel_seq_loss``. The test adds no cycle to the job.

Selector ports
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``jac_sel_done``, ``jac_sel_diag``
     - in
     - 1, ``N_ANT`` x 32
     - end of the decomposition and the final diagonal
   * - ``sel_eig_rd_col``, ``eig_sel_col``
     - out, in
     - 6, ``N_ANT`` x ``cm_jac_cpx_t``
     - V column read, data two cycles later
   * - ``seq_sel_start``
     - in
     - 1
     - start the beam schedule once the sort is ready
   * - ``seq_sel_subband``, ``seq_sel_bank``, ``seq_sel_n_beam``, ``seq_sel_write``
     - in
     - 2, 1, 5, 1
     - target of the writes, ``L`` and the write enable, sampled with the start
   * - ``seq_sel_abs_slot``, ``seq_sel_shift``, ``seq_sel_sweeps``, ``seq_sel_no_energy``, ``seq_sel_restart``,
       ``seq_sel_warm``
     - in
     - 16, 7, 4, 1, 1, 1
     - report header fields, sampled with the start
   * - ``seq_sel_count``, ``seq_sel_capture_thr``, ``trk_sel_energy``
     - in
     - 5, 8, 36 signed
     - stored count ``m``, ``CAPTURE_THR`` and ``E_prev`` of the capture test, sampled with the start
   * - ``sel_seq_loss``, ``sel_seq_mask``
     - out
     - 1, ``N_ANT``
     - result of the capture test and the positions of beams 0 to ``L - 1``, valid with ``sel_seq_done``
   * - ``sel_seq_done``
     - out
     - 1
     - pulse in the cycle in which the record is first offered
   * - ``sel_ws_wr_valid``, ``sel_ws_wr_subband``, ``sel_ws_wr_bank``, ``sel_ws_wr_beam``, ``sel_ws_wr_weights``
     - out
     - 1, 2, 1, 4, ``N_ANT`` x 32
     - one beam a write
   * - ``sel_ctl_rpt_valid``, ``ctl_sel_rpt_ready``
     - out, in
     - 1, 1
     - report record offered, and taken in this cycle
   * - ``sel_ctl_rpt_header``, ``sel_ctl_rpt_eigen``
     - out
     - 64, ``N_ANT`` x 32
     - report record, see Report
   * - ``sel_ctl_quiet``
     - out
     - 1
     - quiet in soft reset

Job sequence
~~~~~~~~~~~~

The job sequencer runs one job at a time. It takes the oldest closed occasion from the covariance store and runs
its subbands 0 to ``n_subband - 1``, each through the states below. A soft reset returns it to ``SEQ_IDLE`` from
every state.

.. list-table::
   :header-rows: 1

   * - State
     - Work
     - Left on
   * - ``SEQ_IDLE``
     - waits for a closed occasion while the block is enabled and takes it
     - the take
   * - ``SEQ_START``
     - pulses ``seq_ws_job_valid`` and ``seq_cov_avg_start`` for the subband
     - the next cycle
   * - ``SEQ_AVG``
     - averaging pass (the last subband's pass releases the bank). Its end decides the job cold or warm and starts
       the normalizer
     - ``cov_seq_avg_done``
   * - ``SEQ_LOAD``
     - normalization and load, into the Jacobi array or, in a warm job, into the tracking transform
     - ``nrm_seq_done``
   * - ``SEQ_DECOMP``
     - the Jacobi decomposition with the occasion's sweep count, or in a warm job the tracking transform and the
       warm sweeps
     - ``jac_seq_done``
   * - ``SEQ_BANK``
     - waits while ``ws_seq_bank_free`` of the subband is low, because a bank that is active or pending must never
       be written, and shows the wait on ``seq_ws_bank_wait`` so that a late pending set can be superseded. A
       no-energy job writes nothing and does not wait. Then starts the selector
     - the selector start
   * - ``SEQ_SELECT``
     - the selector's beam schedule and report
     - ``sel_seq_done``
   * - ``SEQ_WBACK``
     - the write-back of ``V`` into the V store. A no-energy job skips this state
     - ``trk_seq_wb_done``

A job ends with ``SEQ_WBACK``, or with ``SEQ_SELECT`` when it has no energy. After the job of the last subband the
sequencer returns to ``SEQ_IDLE``, and after any other it starts the next subband in ``SEQ_START``. The tracking
section gives the decision, the write-back and the sequencer's tracking ports.

In the cycle after ``sel_seq_done`` of the last subband the sequencer pulses ``seq_ws_set_valid`` with the
occasion's absolute slot, the mask of the subbands that ran and the keep mask of those that had no energy. The
weight set is then complete. When the last job has energy, the pulse comes in the same cycle as
``seq_trk_wb_start``, so the set record goes out before that job's write-back.

The sequencer has these ports besides those of the covariance store, normalizer and selector sections:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``jac_seq_done``
     - in
     - 1
     - the Jacobi array's ``jac_sel_done``
   * - ``seq_ws_job_valid``, ``seq_ws_job_abs_slot``, ``seq_ws_job_d_delay``
     - out
     - 1, 16, 3
     - pulse at every job start, with the occasion's slot and ``D``
   * - ``ws_seq_bank_free``, ``ws_seq_bank``
     - in
     - 4, 4
     - per subband, a bank may be written and which one
   * - ``seq_ws_bank_wait``
     - out
     - 1
     - high in every cycle of ``SEQ_BANK`` of a job with energy
   * - ``seq_ws_set_valid``, ``seq_ws_set_abs_slot``, ``seq_ws_set_d_delay``, ``seq_ws_set_mask``,
       ``seq_ws_set_keep``
     - out
     - 1, 16, 3, 4, 4
     - the set is complete
   * - ``seq_ctl_quiet``
     - out
     - 1
     - quiet in soft reset

Job cycle count
~~~~~~~~~~~~~~~

From ``seq_cov_avg_start`` to the last weight write, with a free weight bank, a job takes

``C_job = C_avg + C_load + C_jac + C_sel``

* ``C_avg = W + 12`` to ``seq_nrm_start``, ``W`` being the word count (130 at 64 antennas),
* ``C_load = B + 7`` to ``nrm_jac_start``, ``B`` being the beat count (295 at 64 antennas),
* ``C_jac``, the Jacobi array's cycles from ``nrm_jac_start`` to ``jac_sel_done`` (31,766 at 64 antennas and
  8 sweeps, from its own section),
* ``C_sel = S + 2 + N_BEAM * P`` to the last write, ``S`` being the sort stages (551 at 64 antennas).

At 64 antennas ``C_job = 988 + C_jac``, which is 32,754 cycles at 8 sweeps and 40,692 at 10 sweeps, and
``C_jac`` grows by 3,969 cycles a sweep. The count does not depend on the matrix. At 16 antennas
``C_job = 172 + C_jac``. A job that waits for its weight bank, or for the report writer to take the previous job's
record, is longer by the wait. The write-back of tracking follows the last weight write of every job with energy,
and a warm job has the tracking transform and fewer sweeps in place of ``C_jac`` (tracking section, Cycle counts).

The hand-offs around the jobs take fixed cycles, the same in every build, at every sweep count and for cold, warm
and no-energy jobs. A job ends with its last V store write, or with the write cycle of its last beam when it has
no energy and so no write-back.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - close of an occasion (covariance section), sequencer idle
     - ``seq_cov_avg_start`` of its first job
     - 3
   * - end of a job
     - ``seq_cov_avg_start`` of the next job of the occasion
     - 3
   * - end of the last job of an occasion
     - ``seq_cov_avg_start`` of the first job of the next occasion, already closed
     - 4
   * - first cycle of ``sel_ctl_rpt_valid``, report writer idle with fewer than 2 bursts outstanding and room in
       the ring
     - first cycle of ``m_axi_awvalid``
     - 1

Activation deadline
~~~~~~~~~~~~~~~~~~~

No per-job figure binds. The limit is the activation deadline of ``D`` = 2 with four subbands at 64 antennas and 30
kHz. An occasion in slot ``n`` closes 2,048 cycles after the UL boundary into slot ``n + 1``, whatever its last
sounding symbol (covariance section), and its four jobs then run back to back. Each job but the last adds its
write-back (below), so with the hand-offs above a set of four cold jobs is complete ``4 C_job + 3 C_wb + 12``
cycles after the close, and the figures here are those of four cold jobs. The UL boundary into slot ``n + 2`` comes
184,320 cycles after the UL boundary into slot ``n + 1`` and the DL boundary ``DL_ADVANCE x 13,152`` cycles before
that.

* UL: the set completes 165,035 cycles after the UL boundary into ``n + 1`` at 10 sweeps, so ``D`` = 2 holds for
  UL at every sweep count. ``sound_sweeps10_ul64`` shows its last report address two cycles later.
* DL in TRX64: ``D`` = 2 holds for ``DL_ADVANCE`` up to the value in the table below, which also gives the margin
  before the DL boundary at that value. 15 kHz slots are twice as long, so ``D`` = 2 holds there at every
  ``DL_ADVANCE``. Fewer subbands complete earlier.

.. list-table::
   :header-rows: 1

   * - Sweeps
     - Set complete after the UL boundary into ``n + 1``
     - Largest ``DL_ADVANCE`` at 30 kHz
     - Margin
   * - 4
     - 69,779
     - 8
     - 9,325
   * - 5
     - 85,655
     - 7
     - 6,601
   * - 6
     - 101,531
     - 6
     - 3,877
   * - 7
     - 117,407
     - 5
     - 1,153
   * - 8
     - 133,283
     - 3
     - 11,581
   * - 9
     - 149,159
     - 2
     - 8,857
   * - 10
     - 165,035
     - 1
     - 6,133

Outside the table the set completes after the DL boundary into slot ``n + 2``. It raises ``deadline`` and is
late in both directions, even when it completes before the UL boundary (weights section, Deadline alarm). With
sounding every other slot it goes live in both directions at ``n + 3``, and every set does the same. With sounding
in every slot the first job of the next occasion normally reaches its bank wait before the DL boundary into
``n + 3`` and supersedes the late set, and the next set is then late in the same way. Such a run supersedes one
set after another, with two ``deadline`` pulses each, and the weights stay on the last set that went live.
Software must therefore keep the sweep count and ``DL_ADVANCE`` inside the table when it sounds in every slot,
and may go outside it only with sounding every other slot or less often, accepting the delay of one slot in both
directions.

Deadline with tracking
~~~~~~~~~~~~~~~~~~~~~~

Tracking lengthens a set in two ways. Every job with energy adds its write-back ``C_wb``, because the sequencer
starts the next job only after it. The set is complete with the last weight write of its last job, before that
job's write-back, so three write-backs lie in its path. A warm job replaces ``C_jac(S)`` with
``C_trk + C_jac(S_w)``. With the same 12 cycles of hand-offs, a set of ``k`` warm and ``4 - k`` cold jobs
completes

``F(k) = 2,048 + 12 + k C_warm + (4 - k) C_cold - C_wb``

cycles after the UL boundary into ``n + 1``, with ``C_cold``, ``C_warm`` and ``C_wb`` from the tracking section
(Cycle counts). For four cold jobs at 10 sweeps this is
``2,060 + 4 x 40,761 - 69 = 165,035``, which is the last row of the table above, and for four warm jobs of one
sweep ``2,060 + 4 x 11,466 - 69 = 47,855``. The write-back of the last job delays the first job of the next
occasion by ``C_wb`` when that occasion is already waiting.

Each subband decides on its own, so every ``k`` from 0 to 4 can occur. All four jobs are cold after a restart or
with aligned refresh counts, and all four are warm in steady tracking. ``F`` is linear in ``k``, so the worst mix
is four jobs of the longer kind. From the two job formulas

``C_warm - C_cold = C_trk - (S - S_w) (N - 1) STEP``

so a warm job is the longer one only when ``S - S_w`` sweeps (3,969 cycles each) take less than ``C_trk``. With
``S`` from 4 to 10 and ``S_w`` from 1 to 3 that is the case only for ``S = 4`` with ``S_w = 3``. Four warm jobs
complete at:

.. list-table::
   :header-rows: 1

   * - Warm sweeps
     - Set complete after the UL boundary into ``n + 1``
     - Largest ``DL_ADVANCE`` at 30 kHz
     - Margin
   * - 1
     - 47,855
     - 10
     - 4,945
   * - 2
     - 63,731
     - 9
     - 2,221
   * - 3
     - 79,607
     - 7
     - 12,649

The worst mix is therefore four cold jobs, whose row of the table above holds, except at 4 cold sweeps with 3 warm
sweeps. There the four warm jobs are worst and complete at 79,607 cycles, so the largest ``DL_ADVANCE`` falls from
8 to 7. Every mix completes before the UL boundary into ``n + 2``. A job that waits for its weight bank or for the
report writer is longer by the wait, as before.

Soft reset
~~~~~~~~~~

The selector and the sequencer drop their job at once. The write strobe falls, and the weight store abandons a set
that is live in no direction once the boundary pulses of the first soft reset cycle are taken. A report record that
is already held stays offered, and the report writer takes and discards it. ``seq_ctl_quiet`` follows the soft reset
one cycle later, and ``sel_ctl_quiet`` one cycle later and once no record is held.
