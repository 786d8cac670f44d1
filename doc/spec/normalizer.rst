Normalizer and array loader
---------------------------

The normalizer scales the averaged matrix of one subband by a power of two, rounds it to the 32-bit Jacobi word
(Q1.31) and loads it into the Jacobi array. One exponent for the whole matrix keeps the array in block floating
point. Every eigenvalue, every diagonal entry and every intermediate of a 2x2 rotation is bounded by the trace,
so placing the trace in [2^-2, 2^-1) of full scale keeps one guard bit and wastes no headroom.

Exponent
~~~~~~~~

The trace ``T`` comes from the averaging pass as a 55-bit integer in units of the accumulator LSB. With
``m = floor(log2 T)`` (0 to 53), the entries are scaled by ``2^(29 - m)``, so ``T * 2^(29-m)`` lies in
[2^29, 2^30). The report carries the shift ``e = 29 - m`` as a signed 7-bit value, and an accumulator-scale
eigenvalue is the Jacobi diagonal value times ``2^-e``.

``T <= 0`` is the no-energy case. Every diagonal entry of a positive semi-definite matrix is then zero and so is
every off-diagonal entry. The normalizer uses ``m = 0``, loads the matrix as usual and flags the job, and the
subband keeps its previous weights. The job takes the same cycles as any other.

Rounding
~~~~~~~~

Each real and imaginary part ``x`` (48-bit) is converted as

``y = (floor(x * 2^(30 - m)) + 1) >>> 1``

which is ``x * 2^(29-m)`` rounded to the nearest integer with halves rounded up. For ``m <= 29`` the result is
exact. The result is saturated to 32 bits, which never takes effect on a positive semi-definite matrix because
no entry exceeds ``T`` in magnitude. The imaginary part of a diagonal entry is zero.

Load sequence
~~~~~~~~~~~~~

A load beat (``cm_jac_load_t``) carries eight consecutive entries of one row, columns ``8g`` to ``8g + 7``. The
beats run row by row, ``r`` from 0 to ``N_ANT - 1``, and inside a row ``g`` from ``floor(r/8)`` to
``N_ANT/8 - 1``, which is 288 beats at 64 antennas and 24 at 16 antennas. Lanes below the diagonal are sent as
zero and are ignored by the array.

For each beat the normalizer reads AVG words ``w`` and ``w + 1`` (one of each parity, so both RAMs are read in
one cycle), where ``w = floor(b / 16)`` and ``b = e(r, r) + 8g - r`` is the index that column ``8g`` would have.
Lane ``i`` takes entry ``b + i``. One beat is issued every cycle. The pipeline is the RAM read, a data register,
the lane select, the shift and the rounding, so a beat leaves 5 cycles after its read and ``nrm_jac_start`` pulses with the
sweep count on the cycle after the last beat.

Timing
~~~~~~

From ``seq_nrm_start`` the normalizer takes 2 cycles to find ``m``, issues the beats on consecutive cycles and
pulses ``nrm_jac_start`` and ``nrm_seq_done`` together, ``B + 7`` cycles after ``seq_nrm_start`` for ``B``
beats (295 at 64 antennas).

The beats and the start reach the Jacobi array through the tracking transform, whose ``nrm_trk_*`` inputs take the
normalizer's ``nrm_jac_*`` outputs. In a cold job the transform passes them on unchanged in the same cycle. In a
warm job it keeps them and loads the array with the transformed matrix (tracking section).

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``seq_nrm_start``, ``seq_nrm_subband``, ``seq_nrm_trace``, ``seq_nrm_sweeps``
     - in
     - 1, 2, 55, 4
     - start a load with the subband's trace and the job's sweep count
   * - ``nrm_cov_rd_valid``, ``nrm_cov_rd_subband``, ``nrm_cov_rd_word``, ``cov_nrm_rd_data``
     - out, out, out, in
     - 1, 2, 8, 32 x 96
     - AVG read port of the covariance store
   * - ``nrm_jac_load_valid``, ``nrm_jac_load``
     - out
     - 1, ``cm_jac_load_t``
     - load beat, one a cycle, no back-pressure
   * - ``nrm_jac_start``, ``nrm_jac_sweeps``
     - out
     - 1, 4
     - start the decomposition after the last beat
   * - ``nrm_seq_done``, ``nrm_seq_shift``, ``nrm_seq_no_energy``
     - out
     - 1, 7, 1
     - load finished, shift ``e`` and the no-energy flag (held until the next start)
   * - ``nrm_ctl_quiet``
     - out
     - 1
     - quiet in soft reset
