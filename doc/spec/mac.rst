MAC array
---------

The MAC array (``cm_mac_array``) is a grid of ``N_BEAM`` rows by ``N_ANT/2`` columns of complex
multiply-accumulators (CMACs), 16 by 32 in the 64-antenna builds and 4 by 8 in UL16. Each CMAC holds four 16x16
multipliers. A scheduler takes one vector at a time from ingress and runs it through the array as one operation,
which is atomic over its cycles. In UL data symbols the operation is a combine, which produces all beams of the
vector. In UL sounding symbols it is a covariance update, which adds the vector's outer product into accumulators
inside the array and moves a finished subband run to the covariance store. The downlink precode operation of the
TRX build is specified below but not built yet.

We write a complex sample as 16-bit two's complement I and Q in Q1.15, packed into 32 bits with I in bits [15:0]
and Q in bits [31:16]. Weights, resource elements and beams all use this packing.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``ing_mac_vec_valid``
     - in
     - 1
     - a vector is offered
   * - ``mac_ing_vec_ready``
     - out
     - 1
     - the scheduler takes the offered vector in this cycle
   * - ``ing_mac_vec_desc``
     - in
     - ``cm_vec_desc_t``
     - tag, last flag, symbol type, absolute slot and arrival stamp of the vector
   * - ``ing_mac_vec_data``
     - in
     - ``N_ANT`` x 32
     - antenna ``a`` at bits [32a+31:32a]
   * - ``tim_all_ul_epoch_cur``, ``tim_all_ul_epoch_next``
     - in
     - ``cm_epoch_t``
     - current and next UL configuration epoch
   * - ``mac_ws_rd_valid``
     - out
     - 1
     - weight read request
   * - ``mac_ws_rd_subband``, ``mac_ws_rd_abs_slot``, ``mac_ws_rd_half``
     - out
     - 2, 16, 1
     - subband and absolute slot of the vector, antenna half
   * - ``ws_mac_weight``
     - in
     - ``N_BEAM`` x ``N_ANT/2`` x 32
     - weights of the requested half, one cycle after the request
   * - ``mac_ws_ul_idle``
     - out
     - 1
     - no UL vector is offered by ingress and no operation is in the array
   * - ``mac_egr_beam_valid``
     - out
     - 1
     - beams of one combined vector (no back-pressure)
   * - ``mac_egr_beam_desc``
     - out
     - ``cm_vec_desc_t``
     - descriptor of that vector, unchanged
   * - ``mac_egr_beam_data``
     - out
     - ``N_BEAM`` x 32
     - beam ``b`` at bits [32b+31:32b]
   * - ``mac_cov_drain_valid``
     - out
     - 1
     - a drain beat is offered
   * - ``cov_mac_drain_ready``
     - in
     - 1
     - the covariance store takes the beat
   * - ``mac_cov_drain_subband``, ``mac_cov_drain_abs_slot``
     - out
     - 2, 16
     - subband and occasion slot (the run's absolute slot)
   * - ``mac_cov_drain_entry_base``
     - out
     - 12
     - entry index of lane 0, a multiple of 16
   * - ``mac_cov_drain_last``
     - out
     - 1
     - last beat of the run
   * - ``mac_cov_drain_entry``
     - out
     - 16 x 96
     - lane ``i`` at bits [96i+95:96i]: real part in the low 48 bits, imaginary part in the high 48 bits
   * - ``mac_cov_run_end``
     - out
     - 1
     - one-cycle pulse when a run's accumulators move to the drain registers
   * - ``mac_ctl_alarm``
     - out
     - ``cm_alarm_t``
     - ``sched_drop`` pulses once for every dropped vector
   * - ``mac_ctl_quiet``
     - out
     - 1
     - soft reset has taken effect

The array also has ``clk``, ``rst_n``, ``ctl_all_enable`` and ``ctl_all_soft_reset``.

Scheduler
~~~~~~~~~

``mac_ing_vec_ready`` is high when the block is enabled, not in soft reset, no operation is still using the array
and none of the stalls below applies. A vector is taken in the cycle in which valid and ready are both high. The
operation that follows depends only on the vector's symbol type.

.. list-table::
   :header-rows: 1

   * - Symbol type
     - Operation
     - Cycles
     - Output
   * - ``SYM_UL_DATA``
     - combine
     - 2
     - one beam beat, ``L_MAC`` cycles after the vector is taken
   * - ``SYM_UL_SOUND``
     - covariance
     - 4
     - accumulators only, no beam beat
   * - ``SYM_IDLE`` or ``SYM_DL``
     - drop
     - 1
     - ``sched_drop`` pulse one cycle later

A vector taken in cycle ``T`` therefore lets the next vector be taken at ``T+2`` after a combine, ``T+4`` after a
covariance update and ``T+1`` after a drop. This gives the specified throughput of one vector every 2 cycles in
combine and every 4 cycles in covariance mode, for 64 and 32 antennas and in UL16. In the TRX build ``SYM_DL`` is
the precode operation of the DL input, and only ``SYM_IDLE`` is dropped there.

The scheduler never drops, repeats or reorders a vector that it has taken. Every combined vector leaves with its
descriptor unchanged, in the order taken.

The pipeline latency is a constant, ``L_MAC = 9``: ``mac_egr_beam_valid`` is high exactly 9 cycles after the cycle
in which the vector was taken. The egress playout budget ``L_UL`` includes it.

``mac_ws_ul_idle`` is high when ``ing_mac_vec_valid`` is low and no operation is issuing, that is, from 3 cycles
after a combine vector was taken and from 5 cycles after a covariance vector.

Combine
~~~~~~~

For a vector ``y`` of subband ``s`` and absolute slot ``n`` the array computes every beam

.. math::

   z_b = \mathrm{sat}_{16}\left(\left(\sum_{a=0}^{N_{ANT}-1} \overline{w_{b,a}}\, y_a + 2^{S-1}\right) \gg S\right),
   \qquad S = 12 + \texttt{out\_shift}

on I and Q separately, with these rules:

* ``w`` is the weight set that the weight store selects for subband ``s`` and slot ``n``.
* Every product is exact (32 bits) and the sums are exact in a 40-bit accumulator (``COMBINE_ACC_W``), so the
  result does not depend on the order of the additions. In full, ``acc_I = sum(wI*yI + wQ*yQ)`` and
  ``acc_Q = sum(wI*yQ - wQ*yI)``.
* ``>>`` is an arithmetic shift right, so the rounding adds half an LSB and rounds ties toward plus infinity.
* ``sat16`` clamps to [-32768, 32767]. I and Q saturate independently.
* ``out_shift`` (0 to 7) and ``n_beam`` come from the vector's own epoch. The epoch is
  ``tim_all_ul_epoch_next`` if ``n - next.first_slot`` is non-negative as a 16-bit signed number, else
  ``tim_all_ul_epoch_cur``.
* Beams ``b >= n_beam`` are zero.

The vector is processed in two halves, antennas 0 to ``N_ANT/2-1`` in the first cycle and the rest in the second.
Each row sums its ``N_ANT/2`` products in a pipelined tree, and the two half sums are added before rounding. The
scheduler reads the weights of each half from the weight store one cycle ahead (``mac_ws_rd_half`` 0, then 1).

Covariance
~~~~~~~~~~

A run is a sequence of consecutive sounding vectors with the same subband, symbol and absolute slot. For each run
the array accumulates the upper triangle of

.. math::

   R_{pq} = \sum y_p\, \overline{y_q}, \qquad p \le q,

that is ``re = sum(pI*qI + pQ*qQ)`` and ``im = sum(pQ*qI - pI*qQ)``, exactly, in 48-bit two's complement. The
diagonal is real (``re = sum(pI^2 + pQ^2)``, ``im = 0``). A run holds at most 3,276 vectors, so no entry can
overflow.

Entries are numbered in row-major upper-triangle order with ``N = N_ANT`` (64 for 32-antenna runs too):

.. math::

   e(p, q) = pN - \frac{p(p-1)}{2} + (q - p), \qquad 0 \le p \le q < N

which gives ``E = N(N+1)/2`` entries, 2,080 for 64 antennas and 136 for UL16.

Every CMAC has four active accumulators (one per cycle of the operation) and four drain registers. A fixed mapping
table, generated into ``cm_cov_map_table`` by ``rtl/mac/gen_cov_map.py``, assigns each (cycle, row, column) one
off-diagonal entry or one pair of diagonal entries. A diagonal pair uses the real lane for one entry and the
imaginary lane for the other, so the ``N(N-1)/2`` off-diagonal entries and ``N/2`` diagonal pairs fill exactly
``4 x N_BEAM x N_ANT/2`` slots. With ``H = N/2`` and ``R = N/4`` (the row count), CMAC (``r``, ``c``) works on:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Entries
   * - 0
     - (``r``, ``H+c``)
   * - 1
     - (``R+r``, ``H+c``)
   * - 2
     - the triangle of antennas 0 to ``H-1``: (``r``, ``c``) for ``c >= R``; for ``c < R``, (``r``, ``c``) if
       ``r < c``, (``H-2-r``, ``H-1-c``) if ``c <= r < R-1``, and the diagonal pair (``c``, ``H-1-c``) if
       ``r = R-1``
   * - 3
     - the same as cycle 2 on antennas ``H`` to ``N-1``

So every operand comes from a few row and column buses and the mapping needs no run-time state.

When a run ends, its accumulators are copied into the drain registers in one cycle (``mac_cov_run_end``), and the
next run starts from zero. A run ends in one of two ways:

* The vector carries the last flag of its symbol (``desc.last``). The copy happens 7 cycles after it is taken.
* The vector taken next does not continue the run (another subband, symbol, slot or symbol type). The copy
  happens 3 cycles after that vector is taken, in the same cycle in which it starts the next run. If that vector
  also carries the last flag, the run would need the drain registers twice, so the scheduler first spends one
  cycle closing the open run alone (taking nothing) and the copy happens 3 cycles after that cycle.

The drain registers form 16 shift chains in entry order and present one beat a cycle while
``cov_mac_drain_ready`` is high. Beat ``k`` (``k = 0`` to ``ceil(E/16) - 1``, 130 beats for 64 antennas, 9 for
UL16) carries entries ``16k`` to ``16k+15`` in lanes 0 to 15 with ``entry_base = 16k``. Lanes past ``E - 1``
are zero. ``mac_cov_drain_last`` marks the final beat. Subband and slot are those of the run.

A run needs the drain registers to be free. A vector that would end a run (by its last flag, or by closing the
previous run) is therefore not taken while an earlier run is still draining or waiting for its copy. The shortest
run of the specification's smallest allocation (72 vectors, 288 cycles) outlasts a drain (130 beats), so the stall
only happens for a run shortened by dropped vectors or a held ``cov_mac_drain_ready``. It delays vectors and never
loses one.

Precode (TRX build, not built)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a downlink symbol the array will compute ``x_a = sum_b conj(w_(b,a)) s_b`` for the ``N_BEAM`` layers ``s``,
using the same conjugating multiplier mode as combine and the column trees, in two cycles (antenna halves), with
the same rounding and saturation as combine. Calibration follows in egress. In the UL builds ``SYM_DL`` vectors are
dropped as above.

Soft reset and enable
~~~~~~~~~~~~~~~~~~~~~

While ``ctl_all_enable`` is low or ``ctl_all_soft_reset`` is high the scheduler takes nothing. On soft reset the
array abandons the open run and any drain that has not offered a beat, finishes a drain beat that is already
offered (``mac_cov_drain_valid`` never falls without a transfer), lets the combine pipeline empty, and then raises
``mac_ctl_quiet``. It keeps nothing else. Hardware reset clears the same state.
