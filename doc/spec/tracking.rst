Warm-started tracking
---------------------

A warm job refines the eigenvectors of a subband's previous job instead of starting the Jacobi array from the
identity. We keep ``V_s``, the full ``N x N`` eigenvector matrix of the last job of subband ``s`` that wrote it
back, in a V store. A warm job transforms the new normalized average into the basis of ``V_s``, loads ``V_s`` into
the eigenvector array and runs 1 to 3 sweeps. Tracking is a run-time mode of every build, with ``N = N_ANT`` and
``P = N/8`` as in the Jacobi array section. A cold job computes exactly what it computed before tracking existed,
bit for bit and cycle for cycle up to its last weight write, and then writes its V back to the store.

Warm job
~~~~~~~~

A warm job of subband ``s`` runs these steps:

1. The averaging pass and the normalizer run as in a cold job, with the same exponent. The trace does not change
   under a unitary change of basis, so the shift ``e`` of the report keeps its meaning.
2. The tracking transform (``cm_track``) takes the normalizer's load beats and start instead of the Jacobi array.
   It computes the upper triangle of ``A0 = Vt^H Rn Vt``, where ``Rn`` is the loaded matrix and ``Vt`` the stored
   ``V_s``, and loads ``A0`` into the Jacobi array in the normalizer's beat format.
3. While it reads ``Vt`` it also loads every row of ``Vt`` into the eigenvector array, so that ``A0`` and the start
   of ``V`` belong to the same basis.
4. The Jacobi array runs ``WARM_SWEEPS`` sweeps (1 to 3) from a warm start, which keeps the loaded ``V`` instead
   of loading the identity.
5. The selector runs as in a cold job. The report has the ``warm`` bit (header bit 51) set and carries
   ``WARM_SWEEPS`` in its sweeps field.
6. The write-back copies the final ``V`` into the store for subband ``s``.

Weights from a warm job go live exactly like weights from a cold one. One sweep is the tracking mode. Two or three
sweeps follow a channel that moves faster than the accuracy target below allows for one.

Tracking transform
~~~~~~~~~~~~~~~~~~

The transform sits between the normalizer and the Jacobi array in every build. In a cold job it passes the
normalizer's ``nrm_trk_*`` signals to its ``trk_jac_*`` outputs through a multiplexer with no register, with
``trk_jac_warm`` low, so the Jacobi array sees the same beats in the same cycles as before.

In a warm job every value is an exact integer until one of the two roundings below. ``Rn[r][c]`` is a loaded entry
(Q1.31). For ``c < r`` it is the conjugate of the loaded ``Rn[c][r]``, formed by negating the sign-extended
imaginary part, which cannot overflow. ``V[r][c]`` is a stored entry (Q2.30). We use:

- ``sat_n(x)``, which clamps ``x`` to ``[-2^(n-1), 2^(n-1) - 1]``,
- ``>>>``, the arithmetic right shift (``floor`` of the quotient).

**Phase 1** forms ``T = Rn Vt`` a row at a time, with each B operand scaled to 36 bits (``Rn * 2^3``, LSB 2^-34):

``T[r][j] = sat_36((sum over c of (Rn[r][c] * 2^3) * V[c][j] + 2^29) >>> 30)``

so ``T`` has 36 bits with its LSB at 2^-34 (``TRK_T_W``, ``TRK_T_FRAC``).

**Phase 2** forms the upper triangle of ``A0 = Vt^H T``:

``A0[i][j] = sat_32((sum over r of conj(V[r][i]) * T[r][j] + 2^32) >>> 33)`` for ``i <= j``

which is Q1.31 again. The imaginary part of a diagonal entry is forced to 0, because for a Hermitian ``Rn`` it is
only rounding noise. Each sum runs over ``r`` or ``c`` from 0 to ``N - 1``. Every complex product is exact (LSB
2^-64, ``TRK_ACC_FRAC``) and each of its parts is summed exactly in a 75-bit signed accumulator (``TRK_ACC_W``). A
phase 1 sum stays within 2^72. A phase 2 sum reaches 2^73 when every term is 2^67, which needs both parts of
``V[r][i]`` at -2^31 in every row and ``T`` saturated low, so 75 bits are needed for every sum to be exact for any
input (design review, W10). Lanes below the diagonal carry 0, as in the normalizer's beats. The transform does not
renormalize, so ``A0`` keeps the exponent of ``Rn``.

The unit has ``N`` complex multiply-accumulators.

- In phase 1 accumulator ``j`` adds ``Rn[r][c] * V[c][j]`` while ``c`` runs from 0 to ``N - 1``, one ``c`` a
  cycle. Each cycle reads one row of ``Vt`` from the V store and one beat word from the Rn buffer, whose entry is
  broadcast to every accumulator. A finished row of ``T`` is written to the T buffer as one word. Phase 1 takes
  ``N^2`` cycles.
- In phase 2 the accumulators form ``N/8`` rows of 8 lanes. One pass computes ``N/8`` consecutive rows of one 8 x 8
  block ``(a, g)`` of ``A0`` with ``a <= g``, reading one row of ``Vt`` and one row of ``T`` a cycle for ``N``
  cycles. The rows of a finished pass leave as load beats, one a cycle, while the next pass accumulates. There are
  ``P(P+1)/2`` blocks of ``8/P`` passes each (``N/8 = P``), so phase 2 takes ``N(N+8)/2`` cycles (2,304 at 64
  antennas and 192 at 16).

The order of the beats into the Jacobi array is free, because the array writes each beat where its row and
column group say. ``trk_jac_start`` follows the last beat, with ``trk_jac_sweeps = WARM_SWEEPS`` and
``trk_jac_warm`` high. The rows of ``Vt`` that phase 1 reads for ``T`` row 0 are rows 0 to ``N - 1`` in order, and
the unit passes each of them to the eigenvector array on ``trk_eig_load_*`` two cycles after its read (the RAM and
one register), so the load costs no extra read. The array registers the row once more and holds it in ``V`` from
the second cycle after ``trk_eig_load_valid`` (Jacobi array section, Row load). Every row is in place long before
the Jacobi start, and the warm start keeps ``V`` as loaded.

RAMs
~~~~

The three RAMs are one-port (``cm_ram_1p``, read latency 1, no write mask).

.. list-table::
   :header-rows: 1

   * - RAM
     - Words
     - Word
     - Address
     - UL64 and TRX64
     - UL16
   * - V store
     - ``4N``
     - ``N`` entries of 64 bits
     - subband, row
     - 256 x 4,096 bits
     - 64 x 1,024 bits
   * - Rn buffer
     - ``4P(P+1)`` (the beat count)
     - 8 entries of 64 bits
     - beat index in arrival order
     - 288 x 512 bits
     - 24 x 512 bits
   * - T buffer
     - ``N``
     - ``N`` entries of 2 x 36 bits
     - row of ``T``
     - 64 x 4,608 bits
     - 16 x 1,152 bits

A V store row is ``V[row][0]`` to ``V[row][N-1]`` of one subband, exactly as the eigenvector array holds it
(``V[row][col]`` is element ``(row % 8, col % 8)`` of processor ``(row/8, col/8)``). The Rn buffer is written in
arrival order and read at the index that the normalizer's fixed beat order gives a row and column group
(normalizer section, Load sequence). The transform therefore depends on that order, and its checker flags a beat
that arrives out of it.

The accesses follow one order, and no two of them meet on one RAM in one cycle:

.. list-table::
   :header-rows: 1

   * - Sequencer state
     - V store
     - Rn buffer
     - T buffer
   * - ``SEQ_LOAD`` of a warm job
     - none
     - one write for every normalizer beat
     - none
   * - ``SEQ_DECOMP`` of a warm job, phase 1
     - one row read a cycle, ``N^2`` in all (the first ``N`` also load the eigenvector array)
     - one read a cycle
     - one write every ``N`` cycles
   * - ``SEQ_DECOMP`` of a warm job, phase 2
     - one row read a cycle, ``N`` for each pass
     - none
     - one row read a cycle
   * - ``SEQ_WBACK`` of a job with energy
     - one row write a cycle, ``N`` in all
     - none
     - none

Phase 1 starts after the normalizer's last beat, and phase 2 after the last ``T`` row has been written. A finished
row of ``T`` is written in a cycle in which no row of ``T`` is read, because phase 2 reads only after phase 1 ends.
The write-back runs only in the sequencer's ``SEQ_WBACK`` state, which never overlaps ``SEQ_LOAD`` or ``SEQ_DECOMP``
of any job. The transform fills the Rn buffer in ``SEQ_LOAD`` of a warm job and runs both phases in its
``SEQ_DECOMP``, before the Jacobi start. The transform's checker (``cm_track_chk``) asserts that the V store is
accessed only as the table gives.

Write-back
~~~~~~~~~~

After the selector has written the last beam (``sel_seq_done``), a job with energy enters ``SEQ_WBACK``. The
sequencer pulses ``seq_trk_wb_start`` with the job's subband on ``seq_trk_subband``. The transform reads rows 0 to
``N - 1`` of the eigenvector array on ``trk_eig_rd_row``, one a cycle from the cycle after the start. Each row
arrives on ``eig_trk_row`` two cycles after its address and is written into the V store row of that subband in
the next cycle. ``trk_seq_wb_done`` pulses one cycle after the last write. The row read does not disturb the
array and is independent of the selector's column read.

The sequencer sends the set record before the write-back. In the job of the last subband of an occasion,
``seq_ws_set_valid`` pulses in the same cycle as ``seq_trk_wb_start``, so the write-back never delays the
activation of a set, and only the next job waits for it.

Cold jobs write back too, so that a subband can turn warm on its next job. A no-energy job skips ``SEQ_WBACK`` and
leaves the stored ``V_s`` and its V valid flag as they are, because its ``V`` comes from an all-zero matrix. The
end of ``SEQ_WBACK`` sets or clears the flag as given under V valid. The sequencer then starts the next job.

Cold or warm
~~~~~~~~~~~~

The sequencer keeps, for every subband ``s``, a V valid flag ``vvalid[s]`` and a 9-bit count ``count[s]``
(``TRK_REFRESH_W``) of warm jobs since the last cold job that wrote its ``V`` back. It decides in the cycle the
averaging pass of the job ends (``cov_seq_avg_done``), before the normalizer starts. The job is warm when all of
these hold, and cold otherwise:

- ``TRACK_EN`` is set in the occasion's epoch,
- the occasion is not marked as the first after a skip (``cov_seq_occ_cold`` low when it was taken),
- ``vvalid[s]`` is set,
- the averaging pass did not restart AVG (``cov_seq_avg_restart`` low),
- ``count[s]`` is below ``REFRESH`` of the occasion's epoch.

A warm decision adds one to ``count[s]``, and the end of a cold job's write-back sets it to 0. A cold job with no
energy, or one that a soft reset abandons before its write-back ends, leaves the count as it was, because the stored
``V`` has not been refreshed. The next job is then cold again if the count has reached ``REFRESH``. ``REFRESH`` runs
from 1 to 256 with no setting that never refreshes, because only a cold job removes the small loss of unitarity that
every warm sweep adds. A ``REFRESH`` lowered below the count of a subband makes its next job cold. With
``REFRESH = 1`` warm and cold jobs alternate. The settings come from the epoch that the occasion captured when it
opened (covariance section, Occasions), so every job of one occasion uses the same ones.

The covariance store marks the first occasion that it opens after it has skipped one for want of a bank, and
offers the mark with the occasion on ``cov_seq_occ_cold``. The sequencer keeps the mark of the occasion it takes,
and every job of a marked occasion is cold whatever ``vvalid[s]`` and ``count[s]`` say. Its write-back sets
``vvalid[s]`` and restarts the count like that of any other cold job, so the next occasion can be warm again. The
skipped occasion leaves a gap in the channel history behind the ``V`` of every subband, and only the jobs that
come after the gap need the cold start (design review, W12).

The decision was first planned for the start of the job. Taking it when the averaging pass ends instead makes every
clear event that lands during the pass give a cold job, so a job never runs warm from a ``V`` that an event has
already declared stale. The normalizer's first beat comes after the decision. ``seq_trk_warm`` is high in
``SEQ_LOAD`` and ``SEQ_DECOMP`` of a warm job and low in every other state, and ``seq_trk_subband`` and
``seq_trk_sweeps`` hold for the whole job and its write-back.

V valid
~~~~~~~

The write-back of a job sets ``vvalid[s]`` when the job lost no track and its clear-pending bit is clear, and
clears it otherwise. The clear-pending bit belongs to the running job. The job's decision clears it, and every
clear event of the job's subband from the next cycle until the job's ``SEQ_WBACK`` ends sets it. An event before the
decision has already made the job cold, so the bit need not keep it. A bit per subband would reduce to this one
bit, because only one job runs at a time and the bit of every other subband would always be clear when it could
matter.

A hardware reset clears every ``vvalid`` at once, and the other events below clear it in the cycle after they are
seen:

.. list-table::
   :header-rows: 1

   * - Event
     - Seen as
     - Subbands
   * - hardware reset
     - ``rst_n``
     - all
   * - a clear of AVG valid that the covariance store announces (a soft reset in the subband's averaging pass, a
       change of ``ANT64``)
     - ``cov_seq_avg_clear[s]``
     - those pulsed
   * - a soft reset while the sequencer is in ``SEQ_WBACK`` of ``s``
     - ``ctl_all_soft_reset``
     - ``s``
   * - a commit that carries ``RESTART`` of ``SHADOW2``, taken while the block is enabled or completed while it
       is disabled
     - ``tim_seq_restart``
     - all
   * - tracking loss of the job
     - ``sel_seq_loss`` with ``sel_seq_done`` of a warm job
     - the job's subband

A disable starts a soft reset (registers section, Enable and disable), so it clears the flags exactly as a soft
reset in the same cycle would. An occasion skipped for want of a bank clears no flag. The jobs of the occasions opened before the skip keep their
normal decision, and the mark of the next occasion makes its jobs cold (Cold or warm). A restart committed while
the block is disabled clears the flags when the request completes, so software can commit it with the other
settings before the enable (design review, W9).

A clear event always wins over the write-back in the same cycle, so ``vvalid[s]`` is clear in the cycle after any
clear event of ``s``. A clear event in the decision cycle makes the job cold, and leaves its clear-pending bit
clear.

The effect is that every job of ``s`` decided after a clear event is cold. A job that an event meets after its
decision leaves the flag clear at its write-back, so the next job is cold as well. A no-energy job leaves the flag
as it is.

Tracking loss
~~~~~~~~~~~~~

A warm job measures how much of the new dominant energy the previous dominant subspace still captures (design
review, W13). ``E_prev`` is the energy of the new average in the subspace that the subband's last write-back
chose, and ``E_best`` is the largest energy that a subspace of the same dimension can hold. A drift of a few
degrees moves the ratio by well under 1%, while a replaced channel drops it towards the share of the trace that a
random subspace captures. Noise positions, repeated eigenvalues and the zero positions of a 32-antenna run do not
enter the test.

**Capture mask.** The sequencer keeps, for every subband ``s``, a mask ``mask[s]`` of ``N`` bits and a count
``m[s]`` of ``TRK_COUNT_W`` (5) bits. The end of the write-back of a job with energy (the cycle of
``trk_seq_wb_done`` in ``SEQ_WBACK`` with no soft reset, as for ``vvalid``) stores the selector's ``sel_seq_mask``
of the job in ``mask[s]`` and the job's beam count ``L`` (``N_BEAM`` of ``SHADOW0``, ``seq_sel_n_beam``) in
``m[s]``, both visible from the next cycle. A no-energy job and a write-back abandoned by a soft reset store
nothing. Mask and count are reset to 0 by a hardware reset and kept by a soft reset. They are read only by a warm
job, which needs ``vvalid[s]`` and so a completed write-back since the last clear event.

**E_prev.** In a warm job ``cm_track_energy``, inside the transform, watches the beats that the transform sends to
the Jacobi array. A beat with ``trk_jac_load_valid`` and ``trk_jac_warm`` high whose column group is ``row / 8``
carries the diagonal entry of its row in lane ``row % 8``. When ``seq_trk_mask[row]`` is set, the real part of that
entry (signed Q1.31, exactly as loaded after the rounding and saturation of phase 2) is added to the sum

``E_prev = sum over p with mask[s][p] = 1 of A0[p][p]``

which is signed and ``TRK_ENERGY_W`` (36) bits wide. The mask holds at most 16 positions, so the sum is exact.

**E_best.** The selector sums the ``m`` largest values of the sorted diagonal of the job, that is eigenvalues 0
to ``m - 1`` of the report, where ``m = seq_sel_count`` is the stored count of the previous write-back and not the
beam count of the running job (design review, X4). The values are the signed Q1.31 entries of ``jac_sel_diag``
that the selector sorts, and the sum is signed and 36 bits wide. ``m`` never exceeds ``N_BEAM`` of the build,
because ``SHADOW0`` holds ``N_BEAM`` to that range. The selector ranks the 16 largest values (all ``N_ANT`` when
that is fewer), so the sum is exact for any ``m`` up to 16.

**Test.** The job has lost track when

``warm and (not no_energy) and (E_prev * 256 < E_best * CAPTURE_THR)``

with ``CAPTURE_THR`` the unsigned 8-bit field of the occasion's epoch (registers section, ``SHADOW2``). Both
products are exact signed integers of 44 bits. A cold job never flags. A warm no-energy job loads an all-zero
``A0`` and has ``E_prev = E_best = 0``, so it would not flag either, and the selector also masks its test with the
no-energy flag to keep that independent of the transform. Every Jacobi rotation leaves a diagonal that majorizes
the one before it, so ``E_prev <= E_best`` up to rounding, and the positions that the exchange network moves do
not matter.

**Default threshold.** The reset value of ``CAPTURE_THR`` is 218 (0.8516). We set it with the job model alone
(``tb_track_study``), which gives ``E_prev / E_best`` of every warm job over the cases of the tracking-loss target.
Every case ran at 64 and 16 antennas and on 32 antennas of the 64-antenna build, with ``L = N/4`` and dominant
eigenvalues spread over 27 dB as in the accuracy runs. The stationary channel is drawn afresh from ``K``
snapshots every occasion, with its weakest dominant eigenvalue at ``1 + sqrt(N/K)`` over a white floor.

.. list-table::
   :header-rows: 1

   * - Case
     - Runs
     - ``E_prev / E_best``
   * - warm accuracy runs (one sweep at 0.5 degrees, three at 2 degrees, flat and ``8N`` floors, 256 warm jobs)
     - 12
     - 0.9994 or more
   * - three sweeps at 2 degrees on a ``2N`` floor, 256 warm jobs
     - 3
     - 0.9995 or more
   * - stationary channel at ``k = 0``, ``K = 2N``, 32 occasions
     - 3
     - 0.9948 or more
   * - first warm job after a replacement at ``k = 0``
     - 9
     - 0.19 to 0.44
   * - first warm job after a replacement at ``k = 1``
     - 27
     - 0.59 to 0.733
   * - first warm job after a replacement at ``k = 3``, and the two jobs after it
     - 9
     - 0.90 to 0.93, then above 0.97

The default is the geometric mean of the lowest ratio that must not flag (0.9948) and the highest one that must
(0.733), rounded down to 8 bits. This leaves a margin of 0.14 above and 0.12 below the threshold. The test
list gives the runs as ``track_study_*`` and ``track_capture_*``, and ``dv/scripts/track_study.py --capture``
repeats the derivation from their logs.

At larger ``k`` the test flags a replacement only on its first warm job, if at all, because the warm sweeps follow
the average while it blends. At ``k = 2`` that job saw 0.80 to 0.87 in 16 runs outside the test list, so most
replacements are flagged and some are not. From ``k = 3`` on no replacement is flagged at the default
threshold. Software that knows of a replacement must use the restart request.

Note that the flag at ``k = 1`` relies on a spread of the dominant eigenvalues. When they are nearly equal, an
average that is half an unrelated channel still leaves a ratio near 1. The stationary target has the converse
limit. With equal dominant eigenvalues just above ``1 + sqrt(N/K)`` the sample eigenvectors are mostly noise, the
ratio falls to between 0.39 and 0.73, and every warm job loses track (``track_capture_stationary_equal_ul16``, a
known failure). At 16 antennas such a channel is first left alone at about six times ``1 + sqrt(N/K)`` with ``2N``
snapshots, and at about twice with ``8N``.

**Cycles.** The test adds no cycle to any job. Its signals are timed as follows, with ``t`` the cycle of
``sel_seq_done`` where it applies:

.. list-table::
   :header-rows: 1

   * - Signal
     - Cycle
   * - ``seq_trk_mask``
     - ``mask[s]`` of ``seq_trk_subband``, stable for the whole job. It changes only in the cycle after the end of
       a write-back, when the next job has not started.
   * - ``trk_sel_energy``
     - a beat of cycle ``b`` enters the sum in cycle ``b + 2``. The first warm beat after a hardware reset, a soft
       reset or a ``trk_jac_start`` starts a new sum. ``trk_jac_start`` follows the last beat by one cycle, so the
       final ``E_prev`` of a warm job holds from the cycle after its ``trk_jac_start`` until the second cycle after
       the first load beat of the next warm job. It reads 0 after a hardware reset.
   * - ``seq_sel_count``, ``seq_sel_capture_thr``
     - ``m[s]`` of the job's subband and ``CAPTURE_THR`` of the occasion's epoch, stable from ``seq_sel_start`` to
       ``sel_seq_done``. The selector samples them and ``trk_sel_energy`` with ``seq_sel_start``.
   * - ``sel_seq_loss``, ``sel_seq_mask``
     - valid in cycle ``t``. ``sel_seq_mask`` has a bit set for exactly the positions whose V columns the selector
       wrote as beams 0 to ``L - 1`` (``L = seq_sel_n_beam``). ``sel_seq_loss`` is the result of the test and is
       0 in a cold or no-energy job.
   * - report header bit 52
     - ``sel_seq_loss`` of the job, in the record offered from cycle ``t``.
   * - ``seq_ctl_track_loss``
     - one pulse in cycle ``t + 1`` for a warm job with ``sel_seq_loss`` set in cycle ``t`` and no soft reset in
       cycle ``t``. ``STATUS`` bit 16 and ``ALARM_COUNT[16]`` change in cycle ``t + 2``.
   * - ``vvalid[s]``
     - clear from cycle ``t + 1`` after a loss, and left clear by the end of the job's write-back.

In release 1.1 the alarm followed ``jac_seq_done``. It now comes after the selector's last beam, because ``E_best``
needs the sorted diagonal.

When a warm job loses track, the sequencer clears ``vvalid[s]``, so the next job of ``s`` is cold, and pulses the
``track_loss`` alarm once (alarm 16, registers section). The selector sets the ``track_loss`` bit (header bit 52)
of the job's report from its own test. The job keeps its sweep count and its cycles, its weights go live as
usual, and its write-back runs and stores its mask like that of any job with energy.

32 antennas on the 64-antenna build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The transform works at the full ``N`` of the build, like the Jacobi array. A 32-antenna run loads zeros outside
the top-left 32 x 32 block of ``Rn``, and ``A0`` is exact for that. The V store always holds full ``N x N``
matrices. A change of ``ANT64`` clears AVG valid of every subband and with it every ``vvalid``, so the first job
of each subband after it is cold. The change also abandons the open occasion and every closed occasion that the
sequencer has not taken (covariance section, Antenna count change), so no occasion accumulated at the old count is
decomposed after it, and the first occasion opened after the change is accumulated afresh (design review, W8).

The control accepts the change only while the block is disabled, and the disable abandons a taken occasion with
its running job and the jobs not yet run (registers section, Enable and disable). No job of the old count can
therefore finish after the change, and software may change ``ANT64`` at any time while the block is disabled
(design review, X3).

Reset
~~~~~

A hardware reset clears every ``vvalid``, every count, every capture mask with its count ``m`` and the
clear-pending bit. The V store is not cleared. Its
contents are never read before a cold job of the subband has written them, because every subband's first job
after the reset is cold.

A soft reset abandons the transform or the write-back at once, and no V store write happens after the cycle of the
reset. ``trk_ctl_quiet`` follows the same rule as the normalizer's quiet output. The soft reset keeps the V store,
every ``vvalid`` and every count, with two exceptions that the V valid table gives. A soft reset in the averaging
pass clears AVG valid and so ``vvalid`` of that subband, and one during ``SEQ_WBACK`` of ``s`` clears ``vvalid[s]``,
because the stored ``V_s`` may then be part old and part new. A soft reset elsewhere in a warm job leaves
``vvalid[s]`` set, because the job wrote nothing to the store, and the count keeps that job.

Cycle counts
~~~~~~~~~~~~

A job is counted from ``seq_cov_avg_start`` to its last V store write, with a free weight bank. The parts are
those of the selector section (Job cycle count) and:

* ``C_trk``, from ``nrm_trk_start`` to ``trk_jac_start``, ``N^2 + N(N+8)/2 + L_trk`` cycles in a warm job, where
  ``L_trk`` is the transform's fixed pipeline latency,
* ``C_wb``, from the last weight write to the last V store write, ``N + 5`` cycles. Two cycles pass from the last
  weight write to ``seq_trk_wb_start``, and ``trk_seq_wb_done`` comes ``N + 4`` cycles after that.

With ``S`` the cold and ``S_w`` the warm sweep count:

* ``C_cold = C_avg + C_load + C_jac(S) + C_sel + C_wb``,
* ``C_warm = C_avg + C_load + C_trk + C_jac(S_w) + C_sel + C_wb``.

``C_jac`` grows by one sweep's cycles for each sweep, and a no-energy job has no ``C_wb``. Neither count depends
on the matrix. A warm job at 64 antennas and one sweep must take at most 16,000 cycles.

.. list-table::
   :header-rows: 1

   * - Figure
     - 64 antennas
     - 16 antennas
   * - ``C_trk`` (``L_trk``)
     - 6,426 (26)
     - 468 (20)
   * - ``C_wb``
     - 69
     - 21
   * - ``C_warm``, one sweep
     - 11,466
     - 1,620
   * - ``C_warm``, three sweeps
     - 19,404
     - 3,510
   * - ``C_cold``, 8 sweeps
     - 32,823
     - 7,767

``C_trk`` and the write-back were measured in ``track_ul64_directed`` and ``track_ul16``, which gave 6,714 and 492
cycles from the first normalizer beat to ``trk_jac_start`` (the 288 and 24 beats come first) and a write-back of
68 and 20 cycles from ``seq_trk_wb_start`` to ``trk_seq_wb_done``, the same in every job. The job counts follow
from the formulas, and ``sound_track_cycles_ul64`` and ``sound_track_cycles_ul16`` measured all six exactly, with
the last weight write ``C_wb`` cycles before the last V store write.

Accuracy and unitarity
~~~~~~~~~~~~~~~~~~~~~~

The warm targets hold for occasions whose average moves from the previous one by a random unitary, with 64
antennas, ``L = 16`` dominant eigenvalues spread over 27 dB, a 3 dB gap between eigenvalues ``L`` and ``L + 1``,
and a flat noise floor or a sample-covariance floor of ``8N`` snapshots. After one cold job and over 256
consecutive warm jobs (``REFRESH = 256``):

.. list-table::
   :header-rows: 1

   * - Warm sweeps
     - Move per occasion
     - Largest principal angle to ``numpy.linalg.eigh``
     - Dominant eigenvalues within 30 dB of the largest
   * - 1
     - up to 0.5 degrees
     - below 0.5 degrees
     - within 0.1 dB
   * - 3
     - up to 2 degrees
     - below 0.5 degrees
     - within 0.1 dB

No tracking loss may be flagged in these runs. When the channel is replaced by an unrelated one, the first warm
job must flag tracking loss and the next job of the subband must be cold. The capture test must also stay quiet
on a sample-covariance floor of only ``2N`` snapshots, where the angle test of release 1.1 flagged noise pairs
(design review, W13).

The stored ``V`` is exactly the ``V`` the eigenvector array left, and the transform only reads it, so its loss of
unitarity comes from the rotations alone and grows with every sweep since the last cold job loaded the identity.
Over 256 warm jobs of up to three sweeps after a cold job, every column of the stored ``V`` must keep its norm
within 2^-9 of 1, and no off-diagonal entry of ``V^H V`` may exceed 2^-12 in magnitude. The fixed-point
study (Tracking transform) gives the figures behind the bound.

Ports of the transform
~~~~~~~~~~~~~~~~~~~~~~

``cm_track`` (parameter ``N_ANT``):

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``ctl_all_soft_reset``, ``trk_ctl_quiet``
     - in, out
     - 1, 1
     - soft reset and quiet, as in every unit
   * - ``seq_trk_warm``, ``seq_trk_subband``, ``seq_trk_sweeps``
     - in
     - 1, 2, 2
     - the job is warm (high in ``SEQ_LOAD`` and ``SEQ_DECOMP`` of a warm job), its subband and its warm sweep
       count (held for the job and its write-back)
   * - ``nrm_trk_load_valid``, ``nrm_trk_load``, ``nrm_trk_start``, ``nrm_trk_sweeps``
     - in
     - 1, ``cm_jac_load_t``, 1, 4
     - the normalizer's beats and start
   * - ``trk_jac_load_valid``, ``trk_jac_load``, ``trk_jac_start``, ``trk_jac_sweeps``, ``trk_jac_warm``
     - out
     - 1, ``cm_jac_load_t``, 1, 4, 1
     - beats and start to the Jacobi array, passed through in a cold job
   * - ``trk_eig_load_valid``, ``trk_eig_load_row``, ``trk_eig_load_data``
     - out
     - 1, 6, ``N_ANT`` x ``cm_jac_cpx_t``
     - one row of ``Vt`` a cycle into the eigenvector array, warm job only
   * - ``seq_trk_wb_start``, ``trk_seq_wb_done``
     - in, out
     - 1, 1
     - write-back start, and done one cycle after the last V store write
   * - ``trk_eig_rd_row``, ``eig_trk_row``
     - out, in
     - 6, ``N_ANT`` x ``cm_jac_cpx_t``
     - row read of the eigenvector array, data two cycles later, the address from a register
   * - ``seq_trk_mask``
     - in
     - ``N_ANT``
     - capture mask of the job's subband (Tracking loss)
   * - ``trk_sel_energy``
     - out
     - 36, signed
     - ``E_prev`` of the last warm job (Tracking loss)

The sequencer gains these ports:

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``cov_seq_avg_clear``
     - in
     - 4
     - one-cycle pulse for every clear of AVG valid, one bit a subband
   * - ``cov_seq_occ_cold``
     - in
     - 1
     - the offered occasion is the first after a skip, and its jobs are cold
   * - ``tim_seq_restart``
     - in
     - 1
     - a commit with ``RESTART`` set was taken or completed
   * - ``seq_trk_warm``, ``seq_trk_subband``, ``seq_trk_sweeps``, ``seq_trk_wb_start``, ``trk_seq_wb_done``
     - out, out, out, out, in
     - 1, 2, 2, 1, 1
     - job and write-back handshake with the transform
   * - ``seq_trk_mask``
     - out
     - ``N_ANT``
     - capture mask of the job's subband
   * - ``seq_sel_warm``
     - out
     - 1
     - report header bit 51, taken by the selector with its start
   * - ``seq_sel_count``, ``seq_sel_capture_thr``
     - out
     - 5, 8
     - stored count ``m`` of the job's subband and ``CAPTURE_THR`` of the occasion's epoch
   * - ``sel_seq_loss``, ``sel_seq_mask``
     - in
     - 1, ``N_ANT``
     - result of the capture test and the positions of beams 0 to ``L - 1``, with ``sel_seq_done``
   * - ``seq_ctl_track_loss``
     - out
     - 1
     - ``track_loss`` alarm pulse
