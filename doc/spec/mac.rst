MAC array
---------

The MAC array (``cm_mac_array``) is a grid of ``N_BEAM`` rows by ``N_ANT/2`` columns of complex
multiply-accumulators (CMACs), 16 by 32 in the 64-antenna builds and 4 by 8 in UL16. Each CMAC holds four 16x16
multipliers. A scheduler takes one vector at a time from ingress and runs it through the array as one operation,
which is atomic over its cycles. In UL data symbols the operation is a combine, which produces all beams of the
vector. In UL sounding symbols it is a covariance update, which adds the vector's outer product into accumulators
inside the array and moves a finished subband run to the covariance store. In the TRX build the scheduler also
takes DL vectors of 16 layers from the DL ingress, and the precode operation turns each into 64 calibrated
antenna samples through a second set of reduction trees, one per column.

We write a complex sample as 16-bit two's complement I and Q in Q1.15, packed into 32 bits with I in bits [15:0]
and Q in bits [31:16]. Weights, resource elements, layers, beams and antenna samples all use this packing. The
calibration factors use the same packing in Q2.14.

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
   * - ``dl_mac_vec_valid``
     - in
     - 1
     - a DL vector is offered (TRX)
   * - ``mac_dl_vec_ready``
     - out
     - 1
     - the scheduler takes the offered DL vector in this cycle, always low in the UL builds
   * - ``dl_mac_vec_desc``
     - in
     - ``cm_vec_desc_t``
     - descriptor of the DL vector, with its DL symbol type and DL absolute slot
   * - ``dl_mac_vec_data``
     - in
     - ``N_BEAM`` x 32
     - layer ``l`` at bits [32l+31:32l]
   * - ``tim_all_ul_epoch_cur``, ``tim_all_ul_epoch_next``
     - in
     - ``cm_epoch_t``
     - current and next configuration epoch
   * - ``mac_ws_rd_valid``
     - out
     - 1
     - weight read request
   * - ``mac_ws_rd_subband``, ``mac_ws_rd_abs_slot``, ``mac_ws_rd_half``
     - out
     - 2, 16, 1
     - subband and absolute slot of the vector, antenna half
   * - ``mac_ws_rd_dir``
     - out
     - ``cm_dir_e``
     - direction of the vector, ``DIR_DL`` for a precode read
   * - ``ws_mac_weight``
     - in
     - ``N_BEAM`` x ``N_ANT/2`` x 32
     - weights of the requested half, two cycles after the request
   * - ``ws_mac_cal``
     - in
     - ``N_ANT/2`` x 32
     - calibration factors of the requested half, beside the weights (Q2.14)
   * - ``mac_ws_ul_idle``
     - out
     - 1
     - no UL vector is offered by ingress and no UL operation is issuing
   * - ``mac_ws_dl_idle``
     - out
     - 1
     - no DL vector is offered and no precode operation is issuing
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
   * - ``mac_egr_dl_valid``
     - out
     - 1
     - antennas of one precoded DL vector (no back-pressure)
   * - ``mac_egr_dl_desc``
     - out
     - ``cm_vec_desc_t``
     - descriptor of that DL vector, unchanged
   * - ``mac_egr_dl_data``
     - out
     - ``N_ANT`` x 32
     - antenna ``a`` at bits [32a+31:32a]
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
     - ``sched_drop`` pulses once for every dropped UL vector, ``dl_sched_drop`` for every dropped DL vector
   * - ``mac_ctl_quiet``
     - out
     - 1
     - soft reset has taken effect

The array also has ``clk``, ``rst_n``, ``ctl_all_enable`` and ``ctl_all_soft_reset``, and the parameters
``N_ANT``, ``N_BEAM`` and ``TRX_EN``. With ``TRX_EN`` clear the DL inputs are ignored, the DL outputs are zero
and the column trees are not built.

Scheduler
~~~~~~~~~

The scheduler starts one operation at a time, and an operation keeps the array for all of its cycles. The array
is free at an operation boundary when the block is enabled, not in soft reset, no operation is still using the
array and none of the covariance stalls below applies. At a free boundary the scheduler takes the UL vector if
ingress offers one, and the DL vector otherwise. So ``mac_dl_vec_ready`` is high only when ``ing_mac_vec_valid``
is low, and UL goes ahead of DL at every boundary. A vector is taken in the cycle in which valid and ready are
both high. The operation that follows depends only on the port and the vector's symbol type.

.. list-table::
   :header-rows: 1

   * - Port
     - Symbol type
     - Operation
     - Cycles
     - Output
   * - UL
     - ``SYM_UL_DATA``
     - combine
     - 2
     - one beam beat, ``L_MAC`` cycles after the vector is taken
   * - UL
     - ``SYM_UL_SOUND``
     - covariance
     - 4
     - accumulators only, no beam beat
   * - UL
     - ``SYM_IDLE`` or ``SYM_DL``
     - drop
     - 1
     - ``sched_drop`` pulse one cycle later
   * - DL
     - ``SYM_DL``
     - precode
     - 2
     - one antenna beat, ``L_PRECODE`` cycles after the vector is taken
   * - DL
     - ``SYM_IDLE``, ``SYM_UL_DATA`` or ``SYM_UL_SOUND``
     - drop
     - 1
     - ``dl_sched_drop`` pulse one cycle later

A vector taken in cycle ``T`` therefore lets the next vector be taken at ``T+2`` after a combine or a precode,
``T+4`` after a covariance update and ``T+1`` after a drop. This gives one vector every 2 cycles in combine and
every 4 cycles in covariance mode, for 64 and 32 antennas and in UL16, and one DL vector every 2 cycles when no
UL vector is offered. UL combine at one vector every 4 cycles leaves the other 2 cycles of every 4 to precode.

A DL operation neither opens nor closes a covariance run, and it never touches the accumulators. A UL vector
waits at most for the rest of one precode (1 cycle) because of DL, which the ``L_UL`` budget of the egress
section covers. A DL vector waits at most for the rest of the operation in progress (3 cycles after a covariance
update) when no UL vector is offered, and it can wait as long as UL vectors keep coming. The DL input hold of the
timing section keeps DL away from the UL sounding symbols, which use the whole array. A UL vector that waits for the
drain registers (Covariance below) counts as offered, so no DL vector is taken during that wait, and the array
idles until the drain registers are free. DL keeps its order and loses nothing in the array. The wait lasts at
most the rest of one drain and occurs only after a sounding run shortened by dropped vectors, which is outside
the UL contract, so the DL throughput under the contracts is unchanged. A DL vector held by such a wait can
reach DL egress after its due cycle and is then dropped there with ``dl_egress_drop`` (egress section).

The scheduler never drops, repeats or reorders a vector that it has taken, in either direction. Every combined
vector and every precoded vector leaves with its descriptor unchanged, in the order taken within its direction.

The pipeline latencies are constants. ``mac_egr_beam_valid`` is high exactly ``L_MAC = 9`` cycles after the cycle
in which a combine vector was taken, and ``mac_egr_dl_valid`` exactly ``L_PRECODE = 10`` cycles after the cycle in
which a precode vector was taken. The egress playout budgets ``L_UL`` and ``L_DL`` include them.

The weight store answers a read two cycles after the request. The scheduler requests the first half in the cycle
in which it takes a combine or precode vector, with the subband, absolute slot and direction of that vector, and
the second half in the next cycle. Requests never collide, because the operation after a combine or precode is
taken two cycles after it at the earliest. A covariance update and a drop read no weights.

``mac_ws_ul_idle`` is high when ``ing_mac_vec_valid`` is low and no UL operation is issuing, that is, from 3
cycles after a combine vector was taken and from 5 cycles after a covariance vector. ``mac_ws_dl_idle`` is the
same for the DL port and precode, high from 3 cycles after a precode vector was taken while no DL vector is
offered.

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
Each row registers its products as they arrive from the cells, because they cross the array, and then sums them
in two levels of eight terms (four columns of two products, then eight partial sums). The rounding constant is
added to the first half's sum while it waits, and the second half's sum is added to it. The sums are exact, so
this order gives the same result as the formula.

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
run that the subband size rule of the ingress upstream contract allows (72 vectors, 288 cycles) outlasts a drain (130 beats), so the stall
only happens for a run shortened by dropped vectors or a held ``cov_mac_drain_ready``. It delays vectors and never
loses one.

Precode
~~~~~~~

For a DL vector ``s`` of subband ``sb`` and absolute slot ``n`` the array computes every antenna

.. math::

   p_a = \mathrm{sat}_{16}\left(\left(\sum_{l=0}^{L-1} \overline{w_{l,a}}\, s_l + 2^{S-1}\right) \gg S\right),
   \qquad S = 12 + \texttt{dl\_shift}

.. math::

   x_a = \mathrm{sat}_{16}\left(\left(p_a\, c_{a,sb} + 2^{13}\right) \gg 14\right)

on I and Q separately, with these rules:

* ``w`` is the weight set that the weight store selects for subband ``sb``, slot ``n`` and the DL direction. The
  weights are those of combine, conjugated in the same way, so a beam formed on receive is sent back on the same
  spatial signature.
* ``L`` is ``n_beam`` of the vector's epoch, chosen by ``n`` exactly as in combine. Layers ``l >= n_beam`` are
  cleared before the multipliers and add nothing.
* The products and the layer sum are exact, ``acc_I = sum(wI*sI + wQ*sQ)`` and ``acc_Q = sum(wI*sQ - wQ*sI)``,
  and rounding and saturation follow the combine rules.
* ``c`` is the Q2.14 calibration factor of antenna ``a`` and subband ``sb`` in the vector's epoch, which the weight
  store returns with the weights. The complex product is exact, ``xI = pI*cI - pQ*cQ`` and
  ``xQ = pI*cQ + pQ*cI``, and each part is rounded and saturated on its own.
* ``dl_shift`` (0 to 7) comes from the vector's epoch.

Cell (``l``, ``c``) multiplies layer ``l`` by the conjugate weight of antenna ``c`` in the first cycle and of
antenna ``N_ANT/2+c`` in the second, with the same multiplier mode as combine. Each column registers the real
products of its 16 layer terms, adds them with the rounding constant in the next stage, shifts and saturates, and multiplies by the
calibration factor of its antenna, so the array holds 32 calibration multipliers in the 64-antenna builds. The
factors wait beside the sums for 5 cycles. The first half's antennas are held until the second half is done, and
the beat carries all ``N_ANT`` antennas.

The array computes every antenna of the build. In a 32-antenna run antennas 32 to 63 come from whatever weights
the store holds for them, and DL egress does not present them.

Soft reset and enable
~~~~~~~~~~~~~~~~~~~~~

While ``ctl_all_enable`` is low or ``ctl_all_soft_reset`` is high the scheduler takes nothing from either port.
On soft reset the array abandons the open run and any drain that has not offered a beat, finishes a drain beat that
is already offered (``mac_cov_drain_valid`` never falls without a transfer), lets the combine and precode
pipelines empty, and then raises ``mac_ctl_quiet``. It keeps nothing else. Hardware reset clears the same state.

Timing
~~~~~~

Every stage of the trees holds one level of adders or one multi-operand sum from registers, and the stage that
reads the products of the cells holds at most one adder. Each unit is synthesized alone at the 64-antenna sizes at
the slow corner (ASAP7 RVT SS, 2.713 ns) and its written netlist is timed alone, for example
``make build/synth/ul64/cm_mac_col/sta.rpt``. The figures below are those of that report.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Worst setup slack
   * - ``cm_mac_row``
     - 20,633
     - +257.1 ps (first tree level)
   * - ``cm_mac_col``
     - 11,766
     - +312.5 ps (calibration product)
   * - ``cm_mac_cell`` (15, 31)
     - 4,078
     - +225.0 ps (accumulator step)
   * - ``cm_mac_cell`` (15, 0), diagonal
     - 4,466
     - +218.2 ps (covariance products)
   * - ``cm_mac_array`` shell
     - 619,735
     - +298.8 ps

The unit inputs carry 30% of the period as input delay. In the array the operands come from the shell's broadcast
registers and the weight store's output registers, so the budget stands for that fan-out tree and its wires.

