Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete cases through
it. A second review of the plan added four cases. Every finding is listed below with the fix that the design
carries and the test or run that covers it. Test names are those of the regression (``make test``) and of the
proof target (``make formal``).

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 30 27

   * - ID
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - R1
     - The angle ``atan2(2|b|, a-d)/2`` reaches pi/2 when ``a < d``, which reverses the index travel of the
       cyclic ordering and stalls convergence (principal angles of 84 to 89 degrees after 8 sweeps).
     - high
     - The diagonal processors form only the inner angle, ``|theta| <= pi/4``. Sorting is left to the selector.
     - ``jacobi_diag_*`` (directed ``a < d`` pairs), ``jacobi_core_*`` (cases ``jacobi_n16_ad_order`` and ``jacobi_n64_ad_order``, bit-exact and
       checked against ``eigh``)
   * - R2
     - Four jobs of 50,000 cycles after an occasion in symbol 13 miss ``D`` = 2 at 30 kHz.
     - high
     - 63 cycles a step, 31,766 cycles for 8 sweeps and about 32,800 cycles a job at 64 antennas. The deadline
       monitor flags combinations that cannot meet the deadline.
     - ``sound_symbol13_ul64``, ``sound_sweeps10_ul64`` (deadline outcome against the model), ``jacobi_core_ul64``
       (cycle counts)
   * - R3
     - With ``D`` = 4 and occasions every two slots, a job overwrote the bank of a set still waiting to go live,
       and lowering ``D`` let an older set go live after a newer one.
     - high
     - A pending set owns its bank until it is live in every direction and the old bank is released in both.
       Jobs wait for a bank that is neither active nor pending.
     - ``sound_d4_alternate_ul16``, ``sound_d_lowered_ul16``, ``weights_*``, proof ``cm_weight_store``,
       ``trx_r3_d4_alternate`` and ``trx_r3_d_lowered`` on TRX64
   * - R4
     - A 24-bit Jacobi word missed the accuracy targets at a 30 dB spread (6 to 11 degrees).
     - high
     - Trace normalization into [2^-2, 2^-1) of full scale, 32-bit words and 24-bit coefficients. The
       fixed-point study is in the specification.
     - ``jacobi_core_ul64`` (gating matrices checked against ``eigh``), ``sound_accuracy_ul64``
   * - R5
     - Downlink precoding with ``W`` instead of ``conj(W)`` reaches a single user with zero gain.
     - high
     - DL precodes with ``conj(W)`` through the same conjugating product as combine.
     - ``trx_r5_single_ue`` (gain through ``h_a = j^a`` against an independent computation, beside the bit-exact
       comparison)
   * - R6
     - A commit taken at the UL slot boundary changed the output shift of vectors still in flight.
     - high
     - Commit into a configuration epoch applied by each vector's slot stamp. Current and next epochs are kept.
     - ``commit_ul``, ``commit_trx``, ``top_commit_before``, ``top_commit_late``, ``top_commit_live_before``,
       ``top_commit_live_near``, ``top_commit_gap``, proofs ``cm_timing_commit`` and ``cm_shadow_write``
   * - R7
     - A soft reset between the UL and DL activation of a set left the directions on different banks and every
       later job waiting.
     - high
     - A soft reset makes a set that is live in one direction live in the other.
     - ``trx_r7_soft_reset_split`` (the set is live in both directions after the reset and the next occasion goes
       live on time in both)
   * - R8
     - A late frame pulse counted air slot 0 twice, so a set went live one slot early.
     - medium
     - A late pulse inside slot 0 restarts slot 0 without counting a boundary.
     - ``timing_*``, ``top_pulse_late``, ``top_pulse_early``, ``top_pulse_late_cut``, ``sound_pulse_late_ul16``,
       ``sound_pulse_early_ul16``, ``sound_pulse_missing_ul16``, ``sound_soak_ul16_short``
   * - R9
     - Three serial CORDICs at one iteration a cycle pushed a step to 90 to 105 cycles.
     - medium
     - Operands normalized to about 20 bits, two iterations a cycle, 32-cycle diagonal chain.
     - ``jacobi_diag_*`` (latency), ``jacobi_core_*`` (63 cycles a step)
   * - R10
     - An 8-entry drain took longer than the shortest 6-PRB run and stalled the scheduler.
     - low
     - Drain of 16 entries a cycle with dense packing and parity banking.
     - ``sound_prb24_full_ul16``, ``sound_prb24_full_ul64``, ``covariance_*``
   * - R11
     - A reset in the averaging pass left AVG half updated, and after power-up AVG held SRAM contents.
     - medium
     - A valid flag per subband. An invalid AVG is replaced by the next accumulation.
     - ``sound_reset_hw_avg_ul16``, ``sound_reset_soft_avg_ul16``, ``sound_reset_hw_jacobi_ul16``,
       ``sound_reset_soft_jacobi_ul16``, ``covariance_*``
   * - S1
     - A change from 32 to 64 antennas averaged power-up SRAM contents into the covariance.
     - high
     - The AVG valid flags of all subbands are cleared when the antenna count setting changes.
     - ``sound_ant_change_ul64``, ``covariance_*``
   * - S2
     - A soft reset withdrew an offered stream beat and could cut an AXI4 burst short.
     - high
     - Every unit finishes a beat it has offered and every issued burst with its response before it reports
       quiet. The soft reset ends only when every unit is quiet.
     - ``top_reset_soft_traffic``, ``egress_*``, ``report_axi_*``, ``control_*``
   * - S3
     - After an early frame pulse the DL absolute slot number could stay one ahead of UL.
     - medium
     - At realignment the DL number is derived from the UL number and the static advance.
     - ``timing_trx_*``
   * - S4
     - Switching banks only at the first vector of the new slot delayed every-slot sounding at ``D`` = 2 past
       its deadline.
     - high
     - A direction's pointers switch once the new slot has begun and no older vector of that direction is left
       in the ingress buffer or the array.
     - ``sound_every_slot_ul16``, ``sound_every_slot_ul64``, ``weights_*``
