Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and who worked concrete cases through
it. A second review of the plan added four cases. Every finding up to S4 is listed below with the fix that the
design carries and the test or run that covers it. Test names are those of the regression (``make regress``,
whose CI list ``make test`` runs, see the test plan) and of the proof target (``make formal``).

A third review covered the changes since then: the TRX64 downlink (DL ingress, the hold around UL sounding, the
precode mode, the DL direction of the weight store with its calibration tables, DL egress) and the report record
that the selector now holds until the report writer takes it. It worked cases from the specification alone, and
no simulation or proof was run for it. S5 to S11 are fixed, S5 and S7 in the specification alone.
The review found no fault in the ``L_DL`` budget (a DL vector reaches the array at most 100 cycles after its take,
which leaves 14 cycles inside the 128), the 324-cycle DL stall, the
DL credit handshake, a soft reset between a DL vector's take by the array and its presentation, the report writer
stalled while two jobs finish, the report hand-off against the ``D`` = 2 deadline, calibration writes against a
commit, or the release of an old bank against the next job's first write. A hardware reset of one domain alone
cannot happen, because the block has one clock and one reset.

A review of the egress due pointer ran two failing cases as unit tests before the fix. They are S12 and S13.

A later review took the rules that the specification gained for three open cases: the newest slot of the
covariance store across a soft reset, a drain beat that arrives after the close guard of its occasion, and a DL
vector offered while a UL vector waits for the drain registers. They are S14 to S16. The review worked cases through
the specification and the RTL, and found the faults S17 to S20. S17 to S19 were shown on a scratch testbench of
the covariance store that is not part of the project, and S20 from the specification and the scheduler RTL. The
unit tests of the covariance store then showed S21 against the first change, and a reading of the store gave
S22.

Warm-started tracking was reviewed as a change of the architecture by a reviewer who had no part in its plan. The
review worked cases through the plan with a floating-point model of the ordering (inner angle only, every pair
once in 63 steps) and found W1 to W6. While we wrote the tracking section of the specification, we worked further
cases through its rules and found W7 to W12. The angles of W7 were shown on a scratch testbench of the present
diagonal processor that is not part of the project, and the reference model of the top-level tests gave the same
trips. The unit test of the transform reached W10, and W8, W9, W11 and W12 come from the rules alone. The
fixed-point study of the job model then showed W13. Four cases gave no fault:

* A committed restart and a tracking loss in one warm job both clear V valid of the subband. The loss raises one
  alarm and flags the report, the write-back leaves V valid clear, and the next job is cold.
* A soft reset in the cycle in which the write-back ends (the cycle of ``trk_seq_wb_done``) finds the sequencer
  still in ``WBACK``, so V valid of the subband is cleared (W11 gives the rule for that cycle). The V store may then be part
  old and part new, but it is read again only after a cold job has rewritten it. A soft reset one cycle later finds
  the whole ``V`` written and V valid set, which is correct.
* A ``REFRESH`` lowered below the count of a subband makes its next job cold, whose write-back sets the count to
  0. An occasion that opened before the commit keeps the value of its own epoch.
* A no-energy warm job adds one to the count, skips the write-back and keeps the stored ``V``. Its tracking-loss
  flag is the subject of W7.

Release 1.2 was reviewed by a reviewer who had no part in the plan, who worked cases through the captured-energy
test of tracking loss, the flush on disable and the 128-antenna plan. The rows of the flush on disable and of the
superseded late set are X3 and X1. A working of the X1 stimulus through the specification showed that at ``D`` = 2
an early frame pulse alone cannot supersede a set, because the realignment that makes the set late abandons the
occasion that would wait for its bank. At ``D`` of 3 or 4 the pulse comes a slot or more after that occasion's own
slot, when the occasion can already be closed, so an early pulse can make a set superseded there (weights section,
Superseding a late set).

X6 to X10 are faults found in the 1.2 RTL, in the port budgets of its unit constraints and in the assembled
full-size design, each with its mend or its state and the test or run that covers it.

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
   * - S5
     - TRX64 at 30 kHz, ``DL_ADVANCE`` 2, ``D`` = 2, 10 sweeps, four subbands, sounding in symbol 13 of every slot.
       The occasion of slot n closes 2,048 cycles after the UL boundary into slot n+1, and its set completes about
       165,000 cycles after that boundary (162,987 from the close). The DL boundary into n+2 comes
       184,320 - 2 x 13,152 = 158,016 cycles after it, so the set goes live for UL at n+2 and for DL at n+3, with
       a ``deadline`` alarm. The next set's first job asks for its bank about 40,000 cycles after its own close
       but waits for that DL activation, completes about 122,000 cycles after it and misses both boundaries of
       n+3. From then on every set goes live one slot late in both directions. At 8 sweeps the same happens from
       ``DL_ADVANCE`` 4 (about 133,100 cycles against 131,712). The selector section states that ``D`` = 2 holds
       at every sweep count up to 10, and the list of combinations that meet the DL deadline is not in the
       specification.
     - high
     - The selector section states ``D`` = 2 for UL at every sweep count and lists, for each sweep count at
       30 kHz, the largest ``DL_ADVANCE`` that meets the DL deadline (8 at 4 sweeps down to 1 at 10), computed
       from the job cycle count and the symbol lengths. It says what happens outside the list and that software
       sounding in every slot must stay inside it. A third bank per subband would stop a DL-late set from
       delaying the next set, and we do not add it because of its flop count.
     - Specification only. No test was added, and the outcomes outside the list come from a timeline model of
       the rules, not from a simulation of the design.
   * - S6
     - TRX64 at 273 PRBs, ``DL_ADVANCE`` 0. Symbol 13 of slot g-1 is DL with traffic at the contract rate, and a commit
       taken at the boundary B into slot g turns symbol 0 of slot g from UL data into UL sounding. At B - 128 the lead
       is looked up in the old table, so ``s_dl`` keeps taking vectors until the published type raises the hold at B. A
       DL source that spends its burst allowance at the end of its symbol leaves up to 8 DL vectors waiting when the
       first sounding vector is offered at B + 6. The UL source sends the symbol at one vector every 4 cycles after a
       16-vector burst, so a UL vector is offered at every operation boundary and the DL vectors reach the array only
       when that backlog drains, about 13,100 cycles after B. They leave egress about 13,000 cycles after their due
       cycle, with no alarm. The DL input section states that no taken DL vector waits behind a covariance update, and
       the DL output section allows a late vector only when a contract was broken, but both contracts were kept. An
       early or late frame pulse whose frame starts with a sounding symbol does the same.
     - medium
     - The commit case is fixed: with ``DL_ADVANCE`` 0 the hold is raised in the last 128 cycles of every slot
       whose end can still take a commit, whatever the next symbol's type turns out to be, and 128 cycles ahead of
       the frame start of a pending frame pulse. A realignment with a ``pulse_offset`` below 127 still gets a lead
       of only ``pulse_offset + 1`` cycles, because the pulse arrives ``pulse_offset + 5`` cycles before its frame
       start. For that case DL egress drops, with ``dl_egress_drop``, a vector that reaches it fewer than 4 cycles
       before its due cycle, when it can no longer be presented in time. No DL vector then leaves after its due
       cycle unless a port held back the vector before it. The egress section (DL fixed latency and stall rule)
       gives the exact limit.
     - ``timing_trx_hold_lead`` (a commit at the boundary, an early and a late realignment, each window required
       whole) and the hold assertions of the timing checker. ``dl_egress_*`` (vectors that arrive from 4 cycles
       before to 1 cycle after their due cycle, each drop pulse checked in its cycle) and the playout buffer
       checker, which asserts that every late vector is dropped and that an on-time vector leaves late only behind
       a held port. At the top level ``trx_realign_early_dl`` and ``trx_realign_late_dl`` realign with DL traffic
       against the TRX model's late DL drop.
   * - S7
     - TRX64 at 30 kHz, 273 PRBs, ``DL_ADVANCE`` 2, UL sounding in symbol 13 of slot m (cycles S to E) and a DL
       slot m+1. The DL boundary into m+1 falls at the start of UL symbol 12, so DL symbol 0 (long) runs from
       S - 13,152 to S + 192 and DL symbol 1 from S + 192 to E + 192. ``s_dl_tready`` is low from S - 127 to
       E + 128. DL symbol 1 can take vectors only in its last 63 cycles, at most 32 of its 3,276. DL symbol 0 has
       13,025 cycles of input, in which the DL contract allows at most 3,273 vectors. Both symbols lose vectors in
       every sounding slot, with ``dl_tag_error`` and ``dl_underrun``. With ``DL_ADVANCE`` 3 the earlier symbol
       has 12,833 cycles and loses at least 51. The DL input section says only that DL input stops for a little
       over one symbol, and nothing tells software which DL symbols a sounding symbol removes or shortens.
     - medium
     - The ingress section (DL symbols under a sounding hold) gives, for any spacing, ``DL_ADVANCE`` and sounding
       symbol, the DL symbol that loses its input and the cycles its neighbours lose, with the PRB limits that the
       DL contract leaves. Software must type that DL symbol ``SYM_IDLE`` and keep the neighbours within the
       limits.
     - Specification only. No test was added. The figures were computed from the hold window and the symbol
       lengths of the timing section.
   * - S8
     - A ``CTRL.SOFT_RESET`` write with its access phase in cycle a raises ``ctl_all_soft_reset`` from a + 1.
       ``s_dl_tready`` in a + 1 follows cycle a, when the soft reset was still low, so it is high, and the DL
       ingress section states that a beat taken then is lost without an alarm. The DL source waits for ``tready``
       and counts that beat as delivered. On the UL ports the handshake rule also keeps ``s_ul_tready`` high in
       a + 1, while the UL soft reset paragraph says that ``tready`` is low on every port while the soft reset is
       high, so the two rules disagree. The Clock and reset section requires that no port accepts a transfer
       while the logic behind it is in reset.
     - medium
     - The control unit passes the decoded ``CTRL.SOFT_RESET`` write to both ingress units in its access phase
       (``ctl_ing_soft_request``), so ``s_ul_tready`` and ``s_dl_tready`` are low from cycle a + 1. The UL and DL
       handshake rules and the soft reset paragraph of the registers section say so, and the ingress checkers
       assert it.
     - ``ingress_*`` and ``dl_ingress_*`` (a beat on every active port and on ``s_dl`` in the first soft reset
       cycle, not taken, and ``tready`` against the model in every cycle), ``control_*`` (the request in exactly
       the access phase of a write that starts a soft reset). In ``trx_reset_soft`` and ``top_reset_soft_traffic``
       the bound ingress checkers assert ``tready`` low in that cycle, but no beat is offered in it there.
   * - S9
     - Both egress units compare 16-bit cycle numbers, and neither section says how a due cycle is compared once a
       beat has waited more than 2^15 cycles. A stall of 40,000 cycles on ``m_dl`` port 2 starting in cycle s
       leaves 130 vectors held, the head due about s. When the stall ends, (now - due) mod 2^16 is 40,000, which
       the rule that the timing section uses for slot numbers reads as 25,536 cycles in the future. The head then
       waits that long with nothing presented while every arriving vector is dropped. Another reading presents it
       at once. The beam port has the same gap.
     - medium
     - Each playout buffer judges a vector once, on arrival, from its age (arrival cycle minus stamp, modulo
       2^16), and a due pointer passes it in time for its due cycle, or at once when it is late. At most one vector
       arrives a cycle, so the pointer passes at most one a cycle. A vector behind the pointer stays due whatever
       the stall length, and no cycle numbers are compared after arrival. The egress section states the rule,
       the backlog after a stall and which arrivals are dropped while the buffer is full.
     - ``egress_long_stall``, ``dl_egress_long_stall_ant64`` and ``dl_egress_long_stall_ant32`` (a 40,000-cycle
       stall under contract traffic on the beam port and on one DL port: the 130 held vectors leave one a cycle
       from the first ready cycle, and the drops and their pulses match the model cycle by cycle). The playout
       buffer checker compares the due pointer with a model of unwrapped due cycles in every test that binds it.
       ``egress_stall_32768``, ``egress_stall_65536``, ``dl_egress_stall_32768`` and ``dl_egress_stall_65536``
       hold the head for 2^15 and 2^16 cycles. At the top level ``top_egress_long_stall_ul16`` and
       ``trx_dl_long_stall`` stall the beam port and a DL port for 40,000 cycles under contract traffic.
   * - S12
     - A UL beat whose port 0 beat is 65,537 cycles old reaches egress with an age of 1, so it is on time and due
       111 cycles later. The next beat is 65,535 cycles old by the same rule, so it is late. The pass of the late
       beat raised the count of due beats at once, and the head, not yet passed, was presented 106 cycles before
       its due cycle. The specification said that no path in front of egress is that slow, but clearing
       ``CTRL.ENABLE`` for 2^16 cycles or more without a soft reset leaves up to 33 UL and 8 DL vectors in front
       of egress, and they leave with wrapped ages. In DL such a vector with a wrapped age up to 124 is presented
       instead of dropped.
     - medium
     - The due pointer never passes a vector before the cycle after it passed the vector written ahead of it. A
       late vector and a stale one judged on time both wait behind the last pass in the line, so nothing is
       presented before its due cycle and the order is kept in every case. This takes a 7-bit tail register and a
       comparator, and it changes nothing under the contracts. Stale vectors cannot be recognized from a 16-bit
       stamp, so the egress section (Due pointer) requires a soft reset before the block is enabled again after
       a disable of 2^16 cycles or more, and says what happens without it. Release 1.2 withdraws that rule,
       because a disable now flushes every vector in front of egress (X3).
     - ``egress_stale`` (the two beats above and a fresh on-time beat behind them that is due 9 cycles before the
       stale one, each presented in the cycle the stall rule gives), and the playout
       buffer checker, which models each due cycle as the later of the vector's own and the cycle after that of
       the vector written ahead of it, and asserts that no vector is loaded before it.
   * - S13
     - A late DL vector that arrives in cycle S - 1, S the first cycle of a soft reset, gave no
       ``dl_egress_drop`` pulse, while the late rule gave one in S + 1. The buffer judges the vector in S and the
       soft reset discards it. An overflow drop in S - 1 behaved the same way, and the specification did not say
       what happens to a vector that arrives in the cycle before a soft reset.
     - low
     - The soft reset discards such a vector without an alarm, late or not, as it discards everything held. The
       egress section (Soft reset and DL soft reset) says so, and the design already did it.
     - ``dl_egress_late_soft_reset`` (a late vector in S - 1, with no pulse expected and every other pulse checked
       in its cycle).
   * - S10
     - TRX64, ``DL_ADVANCE`` 2, a complete set due at slot g, and a soft reset whose first cycle carries the DL
       boundary pulse of g. The weights section says that a soft reset abandons a set not yet live in any
       direction and frees its banks, and that the set goes live for DL at that pulse, without an order between
       the two. If both are applied, the DL pointer names the abandoned set's bank and the UL pointer does not,
       the pointers never agree again and ``ws_seq_bank_free`` stays low for every later job, which is the
       deadlock of R7. The catch-up rule, live in the other direction in the first cycle, gives a third outcome.
     - medium
     - The weights section orders the first soft reset cycle: the boundary pulse's activation is taken first, then
       a set live in one direction is made live in the other, and only a set live nowhere is abandoned. The weight
       store and the reference models of its proof and SVA follow that order.
     - ``weights_trx64`` (soft reset on the DL go-live pulse, and on the UL go-live pulse of a set late for DL),
       ``weights_*`` (soft reset on the UL go-live pulse), each followed by a set that must go live on time in
       both directions, ``sva_weights_trx64``, and the ``trx`` and ``trx_bounds`` tasks of ``cm_weight_store``,
       whose soft reset input is free in every cycle.
   * - S11
     - Requests that meet with no outcome or order given. Nothing in the selector or sequencer sections stops a
       job that is running when ``CTRL.ENABLE`` is cleared, so its report can be written while software rewrites
       ``RING_BASE`` and ``RING_SIZE``, which is allowed while disabled. A ``RING_SIZE`` write can then clear
       ``RING_WR_PTR`` in the cycle in which a write response advances it, and the burst may go to either ring.
       A ``RING_RD_PTR`` write can fall on the cycle in which the writer decides whether the ring is full. An
       ``ANT64`` write while disabled can meet a vector that DL egress still presents on ports 2 and 3 under a
       stall, and the egress section says both that those ports then present nothing and that ``tvalid`` stays
       high until the beat is taken.
     - low
     - ``RING_BASE`` and ``RING_SIZE`` writes get ``PSLVERR`` while the report manager holds a record, writes or
       drops one, or waits for a response, and a record waits out the cycle in which a new ring takes effect.
       Fullness is decided with ``RING_RD_PTR`` as it was at the start of the cycle, which the design already
       did, and the registers section now says so. DL egress fixes the ports of a vector when it presents it and
       completes a presented beat whatever ``ANT64`` does later, which it already did. The egress section gives
       the cycle from which a new ``ANT64`` applies.
     - ``report_ring`` (ring writes refused with a record held and with a response due, one on the response
       cycle, a record in the cycle after a new ring, ``RING_RD_PTR`` moved on the decision cycle and one cycle
       before it), ``control_*`` (refusal while busy against the model), ``dl_egress_*`` (``ANT64`` changed while
       one port holds a beat). No test clears ``CTRL.ENABLE`` during a job at the top level.
   * - S14
     - UL16, sounding in symbols 12 and 13 of slot n. A soft reset lands in symbol 13 after the first drain beat
       of slot n has opened its occasion, abandons the occasion and frees its bank. The runs of slot n that drain
       after the soft reset ends could either be dropped or open a second occasion of slot n from part of its
       symbols, and the specification did not say which.
     - low
     - The store keeps its newest slot through a soft reset. The later beats of slot n are therefore beats of the
       newest slot with no occasion and are dropped, and slot n gives no job. The first beat of a newer slot opens
       an occasion as usual. The covariance section (Occasions and Soft reset) says so, and the design already did
       it. S17 covers a soft reset that comes before the first beat of the slot.
     - ``sound_soft_reset_newest_ul16``, ``sound_soft_reset_newest_ul64`` and directed cases in ``tb_cov_store``
       (``covariance_ul16``, ``covariance_ul64``).
   * - S15
     - Sounding in symbol 13 of slot n on one subband, whose vector with the last flag is lost, so its run stays
       open. Slot n + 1 has no sounding. The next UL vector comes more than ``CLOSE_GUARD`` cycles after the start
       of slot n + 1, ends the run, and its drain beats reach the store after the guard. Slot n never had an
       occasion, so the first late beat opened one, made slot n the newest slot and gave a job from a stale run.
     - low
     - From the expiry of the guard of slot n + 1 every older slot is closed. A drain beat of a closed slot is
       dropped, whether or not the slot had an occasion, without a count or an alarm, and it never opens an
       occasion or changes the newest slot. The covariance section (Occasions) gives the rule cycle by cycle. The
       store holds the closed boundary beside its newest slot, and the guard counts through a soft reset.
     - ``sound_late_drain_ul16``, ``sound_late_drain_ul64`` and directed cases in ``tb_cov_store``
       (``covariance_ul16``, ``covariance_ul64``), a beat in the last cycle of the guard and in the cycle after
       it. The first design opened an occasion for the late beats, and the case is caught by
       ``late_beat_no_occasion`` in ``tb_cov_store``.
   * - S16
     - TRX64. A sounding run shortened by dropped vectors leaves the drain registers busy, so the UL vector that
       ends the next run is offered but not taken for up to the rest of one 130-beat drain. A DL vector is offered
       meanwhile. The MAC section said that DL is taken only when no UL vector is offered, but not whether a UL
       vector that waits counts as offered.
     - low
     - The waiting UL vector counts as offered, so no DL vector is taken and the array idles until the drain
       registers are free. DL keeps its order and loses nothing in the array. A DL vector held so long that the
       array takes it 115 cycles or more after its take on ``s_dl`` reaches egress late and is dropped with
       ``dl_egress_drop``. The MAC section (Scheduler) says so, and the design already did it. S20 shows that the
       wait is not confined to traffic outside the contract.
     - ``trx_dl_drain_wait`` on TRX64 in the regression and its TRX16 twin in CI. With a model that takes DL
       during the wait, the TRX16 twin fails against the design.
   * - S17
     - UL16, sounding in symbol 13 of slot n only. A soft reset lands early in symbol 13, before the first run of
       slot n has drained, so the newest slot is still n - 1 or older. After the soft reset the rest of subband 0
       and subbands 1 to 3 drain with slot n, which is newer, so they open an occasion and slot n gives a job from
       part of its symbol. The soft reset paragraph of the covariance section says that the rest of an interrupted
       slot never forms an occasion, while its Occasions rules give the one seen. On the scratch testbench a beat
       of slot 1 after a soft reset inside slot 1, with slot 0 the newest, opened an occasion.
     - low
     - The sentence is limited in the specification (covariance section, Soft reset). A slot none of whose beats
       had reached the store before the soft reset opens an occasion from the runs that drain after it, and the
       runs that the soft reset abandoned are missing from it, as dropped vectors would be. Taking the slot of the
       last UL slot start as the newest slot was not chosen, because it would also drop a sounding symbol that
       starts wholly after a soft reset early in the slot.
     - Directed case ``soft_reset_before_guard`` in ``tb_cov_store`` (``covariance_ul16``, ``covariance_ul64``).
       No top-level test places the soft reset before the first beat.
   * - S18
     - UL64, sounding in symbol 13, absolute slot 1,000. ``CTRL.ENABLE`` is cleared in symbol 13 and set again
       1,000 cycles later without a soft reset, which the specification allows below 2^16 cycles. The store keeps
       its open occasion of slot 1,000 across the disable and forgets only its newest slot. The MAC array keeps
       its open run, and the elastic buffer keeps up to 33 sounding vectors of slot 1,000. After the enable that run
       drains with slot 1,000, while the absolute slot restarts from 0. On the scratch testbench the stale beat
       closed the old occasion, which was offered to the sequencer with partial data, opened a new occasion of
       slot 1,000 and made it the newest slot. Every sounding beat of slots 0 to 999 is then older and is dropped
       without an alarm, for half a second at 30 kHz and for up to 2^15 slots with a larger slot number. The sets
       from the stale occasions go live at slot 1,000 + ``D`` of the new count.
     - high
     - Not fixed in the design. The register section (``CTRL``) now requires a soft reset before the enable
       that follows a disable which caught UL sounding or DL vectors in flight, and states what happens without
       it: occasions of the new count can be dropped for up to 2^15 slots and an open occasion can be decomposed
       with part of its vectors, with no hang and no torn weight set. Making a disable act as a soft reset for
       the covariance work of the MAC array, the elastic buffer and the store is the better fix and is left open
       (README, Known issues). Release 1.2 makes that fix and withdraws the rule (X3).
     - ``sound_flush_cov_ul16`` clears ``CTRL.ENABLE`` halfway through a sounding run with an occasion open and
       enables without a soft reset, so after the flush of X3 the occasion of the new slot 1 must go live at slot
       3 from its own vectors. On the release 1.1 design the caught run drained as slot 2 of the old count, its
       jobs reported slot 2, the sounding of slot 1 was dropped and ``underrun`` and ``deadline`` were raised.
   * - S19
     - In the design as first changed for S15 the guard kept counting while the block was disabled, although the
       covariance section says it stops. A slot start with absolute slot 37 in cycle S, a disable from S + 100 to
       S + 110, and the first frame pulse after the enable later than S + 2,048. The stale guard expires after the
       enable and closes every slot before 37, so the beats of slot 0 of the new count that arrive before its own
       guard expires are dropped and slot 0 gives no occasion, or one from its later runs only. The scratch
       testbench showed slot 0 dropped.
     - medium
     - The store clears its running guards while disabled, as the covariance section states, so nothing of the
       old count survives the enable.
     - Directed case ``disable_in_guard`` in ``tb_cov_store`` (``covariance_ul16``, ``covariance_ul64``), which
       failed on the first change.
   * - S20
     - UL64, 97 PRBs on four subbands of 32, 32, 32 and 1 PRBs in a sounding symbol, which passes every ingress
       check and keeps the upstream contract. Subband 2 ends when the first vector of subband 3 is taken, and its
       drain holds the drain registers for about 134 cycles. Subband 3 has 12 vectors, so its last vector waits
       about 90 cycles for them. The next data vectors wait behind it, beyond the 76 cycles of the ``L_UL``
       budget, so beam beats miss their due cycle under the contract, and a burst of the next symbol can overrun
       the elastic buffer. In TRX64 the UL backlog is still draining when DL input resumes 128 cycles after the
       symbol, and DL vectors can be dropped as late under both contracts. The MAC section rests the no-stall
       claim, the ``L_DL`` budget and S16 on a smallest run of 72 vectors, but no section limits the size of a
       subband. Only the model and the top-level tests split the PRBs evenly with at least 6 PRBs a subband.
     - medium
     - The upstream contract of the ingress section requires at least 6 PRBs (72 vectors) in every subband of a
       sounding symbol, the split that the model and the tests already use, and the MAC section cites that rule.
       A smaller subband is outside the contract, where S16 applies.
     - Every top-level sounding test keeps the rule. No test runs a subband below 6 PRBs.
   * - S21
     - In the design as first changed for S15, two cases left a slot open that the covariance section closes. A
       slot start in the last cycle of the previous guard took the guard register before the expiry could close
       the older slots. An early frame pulse that starts a slot inside the guard of the previous one restarted the
       guard, so the slots before the previous one closed ``CLOSE_GUARD`` cycles late. In both, a late beat of a
       slot with no occasion opened one and gave a job.
     - medium
     - Two guards run side by side, one per slot start, and an expiring guard always moves the closed slots,
       also in a cycle with a slot start.
     - Directed cases ``start_at_guard_end`` and ``start_inside_guard`` in ``tb_cov_store`` (``covariance_ul16``,
       ``covariance_ul64``), which failed on the first change.
   * - S22
     - The newest slot moved only with a drain beat. After more than 2^15 slots without sounding (about 16 s at
       30 kHz) every new slot compared as older than the remembered one, so every occasion was dropped for up to
       another 16 s.
     - medium
     - The store forgets its newest slot once that slot is closed. The closed slots keep its late beats out.
     - ``a_newest_dropped_closed`` and ``a_newest_forward`` in the covariance store's checker, in every test
       that binds it. No directed case runs a gap of 2^15 slots.
   * - W1
     - 64 antennas, L = 16, a 27 dB spread, the average moved by a random unitary of 2 degrees each occasion. One
       warm sweep left the largest principal angle at 1.0 to 1.8 degrees on all 200 occasions with a flat noise
       floor, and above 0.5 degrees on 177 of 200 with a sample-covariance floor. At 0.5 degrees a move it stayed
       at 0.24 degrees or below, and three sweeps at 2 degrees a move gave 0.02.
     - high
     - One sweep is the tracking mode, with its target stated for moves of up to 0.5 degrees. ``WARM_SWEEPS``
       runs from 1 to 3, and three sweeps carry the target at moves of up to 2 degrees (tracking section,
       Accuracy and unitarity).
     - ``track_chain_sweep1_flat_ul64``, ``track_chain_sweep1_sample_ul64``, ``track_chain_sweep3_flat_ul64`` and
       ``track_chain_sweep3_sample_ul64`` (256 warm occasions, one sweep at 0.5 degrees and three at 2 degrees, every
       job bit-exact against the model and checked against ``eigh``). ``track_chain_sweep1_ul64`` and
       ``track_chain_sweep3_ul64`` with eight warm occasions in CI.
   * - W2
     - Tracking loss compared every ``|theta|`` with a threshold. Pairs of nearly equal diagonals (noise positions,
       repeated eigenvalues) rotate by 44 to 45 degrees in a normal warm sweep, so any threshold either fired on
       every job or never.
     - high
     - A pair is compared only when its diagonals differ by at least 3 dB (``|a - d| >= min(a, d)``), against
       ``ANGLE_THR`` in units of 2^-12 rad (715, about 10 degrees, at reset). Normal motion then peaks at 0.3 to
       3.6 degrees and a replaced channel at 20 to 35.
     - Directed trip cases of the diagonal processor (``jacobi_diag_*``) at the gate and threshold edges. No loss
       in the ``track_chain_*`` runs. ``track_chain_replaced_ul64`` and
       ``sound_track_loss_ul16`` (also UL64 and TRX64), each flagged on the first warm job with the next job cold.
       ``sound_track_repeated_ul16`` with no loss.
   * - W3
     - A warm job flags tracking loss, or a restart is committed while it runs, and V valid is cleared. Its own
       write-back then sets the flag again, so the next job runs warm from the lost ``V``. With no periodic
       refresh nothing ever forced a cold job.
     - high
     - One clear-pending bit for the running job, set by every clear event of its subband. The write-back sets V
       valid only when the job lost no track and the bit is clear. The decision is taken when the averaging pass
       ends, so an event during the pass gives a cold job.
     - ``sound_track_restart_ul16`` and ``sound_track_loss_ul16`` (also UL64 and TRX64), each followed by jobs
       that must be cold, against the model. The proof ``cm_vvalid`` of the V valid rule, and ``a_vvalid_rise``
       and ``a_vvalid_clear`` of ``cm_vvalid_sva``, which the proof reads and every simulation binds.
   * - W4
     - Disabled at 64 antennas, set to 32 and enabled. The first job ran warm from the top-left 32 x 32 block of a
       64 x 64 ``V`` (singular values 0.06 to 1.0), which gave a principal angle of 69 degrees and eigenvalues 1.6
       to 3.1 dB low, with no way back. The reverse change read V words never written.
     - medium
     - Every change of ``ANT64`` pulses ``cov_seq_avg_clear`` for every subband, which clears AVG valid and every
       V valid, so each subband's next job is cold. The V store always holds ``N x N`` matrices. W8 gives a case
       that this misses.
     - ``sound_track_ant_change_ul64`` and ``sound_track_ant_change_trx64``, which change from 64 to 32 antennas,
       with the first job after the change cold and bit-exact against the model (``sound_track_ant_change_ul16``
       shows UL16 ignoring ``ANT64``). The two antenna change cases of ``covariance_ul64`` check the pulse for every
       subband in both directions. No top-level test makes the change from 32 to 64 antennas.
   * - W5
     - With no refresh, the coefficient rounding (the cosine rounds to exactly 1 at small angles, so
       ``c^2 + |g|^2 > 1``) grows the column norms linearly: 1.7e-3 after 200 warm occasions and 0.1 dB of
       eigenvalue error after about 2,900.
     - medium
     - ``REFRESH`` runs from 1 to 256 with no setting that never refreshes, counted as warm jobs since the last
       cold job that wrote its ``V`` back. The tracking section states the unitarity bound over 256 warm jobs.
     - The four 256-occasion ``track_chain_*`` runs and the four ``track_study_*`` runs of the fixed-point study
       at ``8N`` snapshots, with the unitarity check on every stored ``V``.
       ``sound_track_refresh_ul16`` and ``sound_track_refresh_ul64``, with ``REFRESH`` lowered below the count so
       that the next job is cold.
   * - W6
     - The write-back is added to every job, cold ones included. The second transform phase over the upper
       triangle, with only the accumulators on or above the diagonal busy, takes ``N^2`` rather than about
       ``N^2/2`` cycles.
     - low
     - The deadline covers every mix of cold and warm jobs with their write-backs (selector section, Deadline with
       tracking). Phase 2 keeps every accumulator busy as ``N/8`` rows of 8 lanes and takes ``N(N+8)/2`` cycles,
       2,304 at 64 antennas. A warm job of one sweep meets the 16,000-cycle target with its write-back (tracking
       section, Cycle counts).
     - The warm job's cycles in ``track_ul64_*`` and ``track_ul16*``, the same for every matrix.
       ``sound_track_cycles_ul64`` (a warm job at one and three sweeps and a cold job at 64 antennas) and
       ``sound_track_deadline_ul64`` (cold and warm occasions in turn at ``D`` = 2 and 10 sweeps, no deadline
       alarm). ``trx_track_deadline_advance7`` and ``trx_track_deadline_advance8`` put four warm jobs of three
       sweeps after cold jobs of four at the limit of the DL table, which is met at ``DL_ADVANCE`` 7 and missed at
       8 with one deadline alarm.
   * - W7
     - UL64 with 32 antennas and tracking on. The cold job leaves ``V`` exactly block diagonal, so ``A0`` of the
       next warm job is exactly zero outside the top-left 32 x 32 block, and every warm sweep meets pairs of two
       zero positions (``a = d = 0``, ``b = 0``). The gate passes them because ``0 >= 0``. The angle CORDIC,
       started from (0, 0), adds every ``alpha_i``, so ``t = 3,655,921`` (49.9 degrees), above every
       ``ANGLE_THR`` up to 3,570. With the trip taken on ``t`` alone, every warm job flags tracking loss and raises
       the alarm, and the next job is cold. A warm job of a no-energy subband (``A0`` all zero) does the same and
       clears a V valid flag that a no-energy job should leave. The reference model, built to that rule, flagged
       496 trips in each warm job at 32 antennas of the first form of ``sound_track_ant_change_ul64``, which
       changed from 32 to 64 antennas, and 78 in each of ``sound_track_repeated_ul16``, whose channel has 13 zero
       eigenvalues.
     - high
     - A pair with ``b = 0`` never trips, because the processor applies the identity to it and its angle counts as
       zero. The processor already carries the ``b = 0`` flag to its last stage. A pair of diagonals within a few
       LSBs of zero with a non-zero ``b`` still passes the gate with an angle set by rounding (``a = 3``,
       ``d = 1``, ``b = 1`` gives ``t = 1,647,116``, 22.5 degrees), which only a matrix with no noise floor above a
       few LSBs gives. That case is left open, and the tracking section states it.
     - Directed trip cases of ``jacobi_diag_*`` with ``a = d = 0`` and ``b = 0`` (no trip) and ``b`` not zero
       (trip). ``sound_track_repeated_ul16`` and ``sound_track_no_energy_ul16``, each with no loss.
       ``track_ul64_active_32`` checks that ``A0`` is zero outside the active block. No test runs a warm job at 32
       antennas on the 64-antenna build, because ``sound_track_ant_change_ul64`` and
       ``sound_track_ant_change_trx64`` change from 64 to 32 antennas and end with the cold job after the
       change.
   * - W8
     - UL64 at 32 antennas with tracking on. The occasion of slot n has closed, and the block is disabled before
       the sequencer takes it. ``ANT64`` is set and the block enabled. The change clears AVG valid and every V
       valid, but the occasion of slot n, accumulated at 32 antennas, is decomposed after it. Its jobs restart AVG
       from that accumulation, run cold and set V valid with the ``V`` of a 32-antenna matrix. The next occasion,
       at 64 antennas, then runs warm from that ``V``, which is the failing case of W4, and with ``k >= 1`` it
       also averages the 32-antenna matrix into its own.
     - medium
     - A change of ``ANT64`` on a 64-antenna build abandons the open occasion and every closed occasion that the
       sequencer has not taken, through the soft reset's abandon path (covariance section, Antenna count
       change). The first occasion opened after the change is accumulated afresh and its jobs are cold, and the
       software rule of a soft reset before the enable is withdrawn. An occasion that the sequencer took before
       the change still runs its remaining jobs from the old accumulation and sets V valid, so software changes
       ``ANT64`` only after the reports of the slots before the disable (tracking section, 32 antennas on the
       64-antenna build). Release 1.2 abandons a taken occasion at the disable and withdraws the rule (X3).
     - The antenna change cases of ``covariance_ul64``. A change right after the last drain beats abandons a
       closed and an open occasion with beats still in the pipeline, and a change between the passes of a taken
       occasion lets it finish and abandons the closed one behind it. ``covariance_ul16`` runs the same cases and
       decomposes every occasion. ``a_ant64_abandon``, ``a_ant64_no_write``, ``a_ant64_no_offer`` and
       ``a_ant64_keeps_taken`` in the store's checker. ``sound_track_ant_pending_ul64`` and
       ``sound_track_ant_pending_trx64`` (regression) make the change at 32 antennas with a closed occasion that
       the sequencer has not taken and an open one. Neither gives a job or a report, and the first 64-antenna
       occasion is cold. On the design before the fix the closed occasion was decomposed after the enable, and a
       later warm job lost track. Since the flush of X3 the disable itself abandons both occasions and cuts the
       job that waits for the stalled report writer, so the test expects only the report whose burst had started
       before the disable.
   * - W9
     - ``RESTART`` is set and committed while ``CTRL.ENABLE`` is clear, for example with other settings before an
       enable. The request completes at once, but the timing unit pulses ``tim_seq_restart`` only for a commit
       taken while the block is enabled, and ``RESTART`` stays set until such a commit. No V valid flag is
       cleared, so the jobs after the enable run warm from the ``V`` stored before the disable until software
       next commits, and that later commit, made for another reason, then clears every V valid flag.
     - low
     - A commit request that completes while the block is disabled pulses ``tim_seq_restart`` with
       ``tim_ctl_commit_done`` when the committed ``RESTART`` is set, and clears ``RESTART``, exactly as a commit
       taken while enabled does (registers section, Commit). The V valid flags do not depend on the timeline, so
       the pulse need not wait for a boundary. Every V valid flag is cleared before the enable, and the first job
       of every subband after it is cold. The software rule of committing ``RESTART`` after the enable is dropped.
     - ``commit_ul`` and ``commit_trx``: a request pending at the disable, ``RESTART`` alone and with ``SHADOW1``
       in one request, a 1 written in the done cycle, and the first commit after the enable, which gives no
       pulse. ``control_*``: the clear while disabled, with other settings, and writes around the acknowledgement
       while disabled. The timing bench's model (``timing_*``, ``sva_timing``), ``a_restart_is_commit`` of the
       timing checker, ``a_restart_offered`` of the control checker, ``a_restart_pulse_given`` and
       ``a_restart_pulse_caused`` of the top checker, the proofs ``cm_timing_commit`` and ``cm_shadow_write``,
       and mutant M56. At the top level ``sound_track_restart_disabled_ul16`` commits ``RESTART`` alone while the
       block is disabled, and ``sound_track_restart_settings_ul16`` commits it with the warm sweep count, refresh
       period, beam count and symbol table in one request. In both ``RESTART`` reads 0 after the request, the
       first job of every subband after the enable is cold and the next occasion warm, bit-exact against the
       model and live on the predicted cycle. Both failed on the design before the fix, with ``RESTART`` still
       set and warm first jobs.
   * - W10
     - A phase 2 sum of the transform reaches 2^73 when each of its 64 terms is 2^67, which needs ``V[r][i]`` at
       (-2^31, -2^31) in every row and ``T[r][j]`` at (-2^35, -2^35). That is one above the range of a 74-bit
       accumulator, so the sum wraps and the entry comes out at -2^31 instead of 2^31 - 1. The eigenvector array
       never holds such a ``V``, but a testbench can load one through the write-back and get such a ``T`` from a
       full-scale ``Rn``.
     - low
     - ``TRK_ACC_W`` is 75 bits, so the transform is exact for every input.
     - ``track_ul64_extreme_v``, which loads exactly this ``V`` with every ``Rn`` entry at 2^31 - 1 and expects
       the exact result.
   * - W11
     - A committed restart, or a soft reset, in the cycle of ``trk_seq_wb_done`` for subband s. The write-back
       sets V valid from the registered clear-pending bit, which the event has not yet set, while the event clears
       it. If the set wins, the next job of s runs warm from a ``V`` that the event declared stale.
     - medium
     - A clear event wins over the write-back in the same cycle, and a clear event in the decision cycle makes the
       job cold (tracking section, V valid).
     - ``a_vvalid_clear`` of ``cm_vvalid_sva`` (V valid of s clear in the cycle after a clear event of s),
       ``a_vvalid_rise`` and the proof ``cm_vvalid``. ``sound_track_reset_wback_ul16`` places a soft reset near
       the end of a write-back.
   * - W12
     - UL16, ``D`` = 4, sounding in four slots in a row as in ``sound_no_bank``, tracking on. Occasion 3 is skipped
       while the jobs of occasion 1 run and occasion 2 holds the other bank. The ``no_bank`` pulse clears every V
       valid flag, so the running job leaves its flag clear and the next job of each subband is cold. Those jobs
       belong to occasions 1 and 2 and set V valid again, so the jobs of occasion 4, the first after the skip, run
       warm from the ``V`` of occasion 2 across two slots of channel motion. The clear never reaches the jobs it
       was meant for.
     - low
     - The covariance store marks the first occasion it opens after a skip and offers the mark with it on
       ``cov_seq_occ_cold``. Every job of a marked occasion is cold, and its write-back sets V valid as usual.
       The ``no_bank`` pulse no longer clears any V valid flag, so the jobs of occasions opened before the skip
       keep their decision. A soft reset drops a pending mark (covariance section, Skip mark).
     - The skip cases of ``covariance_ul64`` and ``covariance_ul16``, which check the mark on the occasion after
       the skip and on no other, one mark for two skips, its drop by a soft reset and its loss with a realigned
       occasion. ``job_chain_track_ul16``, whose occasion after a skip runs cold with V valid set and whose jobs
       before it run warm. ``a_skip_mark`` in the store's checker, ``a_marked_cold`` and ``a_marked_wb_sets`` of
       ``cm_vvalid_sva`` and the proof ``cm_vvalid``. Mutants M57 to M59. ``sound_track_no_bank_ul16``,
       whose occasions before the skip stay warm and whose occasion after it is cold, and
       ``sound_track_skip_mark_ul16``, whose marked occasion opens while the warm jobs of two earlier occasions
       are still to run and whose next occasion is warm again. On the design before the fix the skip made the
       jobs after it cold and left the marked occasion warm.
   * - W13
     - 64 antennas, three warm sweeps at 2 degrees a move, a sample-covariance noise floor of ``2N`` snapshots
       instead of ``8N``. The noise eigenvalues spread over about 12 dB, so pairs of noise positions whose
       diagonals differ by just over 3 dB pass the gate, and their angles reached 14.4 degrees. Tracking loss was
       flagged at ``ANGLE_THR = 715`` on 5 of 256 warm jobs. The top-level tests met the same with ``k = 0``,
       where each AVG is a new sample covariance of 72 vectors a subband and its noise positions move by 10 to 15
       degrees between occasions.
     - medium
     - The captured-energy test replaces the angle test (tracking section, Tracking loss). Noise positions do not
       enter it, and the ``2N`` floor keeps ``E_prev / E_best`` at 0.9995 or more against the default
       ``CAPTURE_THR`` of 218.
     - ``track_study_sweep3_sample_2n`` and its 16- and 32-antenna forms, with no loss. The top-level tracking
       tests run at ``k = 0`` on 24 PRBs, ``sound_track_stationary_*`` among them.
   * - X1
     - Sounding every slot at ``D`` = 2 with four subbands. One set finishes late (an early frame pulse cuts a slot
       short, or a long report stall) and is held to the next boundary. The next occasion's first job needs a
       bank, but one bank is active and the other pending, so it waits for that boundary, finishes after its own
       go-live slot and is late too. Every later set goes live one slot late, with a deadline alarm in every slot,
       in every build. In TRX64 a set late for DL only would lock DL alone in the same way, because it went live
       for UL first and the next job waited for its DL boundary.
     - high
     - A complete set that is late and live in no direction is abandoned whole when a job waits for a bank
       (``seq_ws_bank_wait``). ``deadline`` pulses once more, ``SUPERSEDED`` counts it, and the job goes on. In
       TRX64 UL takes a set only after DL, so a set late for DL only is late in both directions and can be
       superseded. The weights section argues that sounding every slot inside the deadline table cannot lock into
       lateness in either direction.
     - ``sound_supersede_stall_ul16`` (CI), ``sound_supersede_stall_ul64`` and ``sound_supersede_stall_trx64``
       (regression) stall the report writer from the first job of occasion 2 into slot 4, so set 2 is late and
       the first job of occasion 3 supersedes it. ``SUPERSEDED`` must read 1 and ``ALARM_COUNT[6]`` 2, set 2 never
       goes live, and every later set goes live on its slot. On the release 1.1 design the UL16 run lost the
       next occasion to ``no_bank``, raised three deadline pulses and differed from the model in 1,152 of 2,304
       beams, from slot 5 on. With the release 1.2 weight store and control, the UL16, UL64 and TRX64 runs pass.
       ``sound_late_pulse_*`` makes set 2 late with an early frame pulse instead. The realignment abandons the
       open occasion 3 (covariance section), so the next occasion closes after set 2 has gone live at slot 5
       and nothing is superseded. At ``D`` = 2 an early pulse cannot therefore give the failing case of this row,
       and only the stall form tests the fix. The supersede cases of ``weights_ul16``, ``weights_ul64``, ``weights_trx64`` and their SVA runs (a late set
       superseded in a run of sounding every slot, a set late for DL only superseded, a late set live for DL only
       not superseded), ``a_late_set_gives_way``, ``a_supersede_only_late_set`` and ``a_ul_after_dl`` in the
       store's checker, and the ``ul``, ``trx`` and ``trx_bounds`` tasks of ``cm_weight_store``.
   * - X3
     - UL64 with tracking on. The block is disabled 5,000 cycles after an occasion closed and ``ANT64`` is changed
       at 20,000. The running job and the three not yet started run to the end while the block is disabled, on the
       accumulation of the old antenna count, set AVG valid and V valid and complete a set, which goes live. A
       flush at the enable would find nothing left to abandon.
     - high
     - Clearing ``CTRL.ENABLE`` starts the soft reset (registers section, Enable and disable). The disable
       abandons the running job and the jobs not yet run, every occasion, every pending set and every vector in
       front of egress, and V valid follows the soft reset's rules. No job starts and no data port takes a beat
       while the block is disabled. In the first cycle that shows a changed ``ANT64`` the covariance store clears
       AVG valid and so every V valid flag, and the control pulses ``ctl_all_ant_change``, on which the weight
       store retires the active weights, so the beams are zero until the first set of the new count is live. The
       software rules of S12, S18 and W8 are withdrawn.
     - ``control_ul64``, ``control_trx64`` and ``control_ul16``, with directed disables (alone, with
       ``SOFT_RESET``, inside a soft reset held by slow units, an enable during the flush), and
       ``a_disable_request``, ``a_disable_flush`` and ``a_request_cause`` in the control's checker. The case
       ``disable_flush`` of ``covariance_ul64`` and ``covariance_ul16``, a disable in mid-pass with a taken and a
       closed occasion, an ``ANT64`` change while disabled and an occasion of slot 0 after the enable, with
       ``a_soft_reset_abandon`` in the store's checker. The case ``disable_flush`` of ``ingress_cases``. Two
       disables in ``job_chain_track_ul16`` and ``job_chain_track_ul64``, one in a write-back and one in an
       averaging pass, each followed by 400 idle cycles and the jobs that the bench's V valid model predicts.
       The proof ``cm_vvalid_flush`` (unbounded), in which no job starts and no V valid flag or count moves while
       the block is disabled.
       ``sound_flush_ant_change_ul64`` and
       ``sound_flush_ant_change_trx64`` (regression) disable in the decomposition of the second warm job of an
       occasion at 64 antennas, clear ``ANT64`` and enable. Only the first job may report, nothing of the
       occasion goes live, the beams of four symbols before the new set are compared with zero, and the first
       32-antenna jobs are cold, each bit-exact against the model. The tests of S12 and S18 without a soft reset
       (``trx_long_disable_no_soft_reset``, its TRX16 twin in CI, and ``sound_flush_cov_ul16``) now expect
       correct outputs, and every sounding test that disables checks that no UL port takes a beat while
       disabled. ``sound_ant_change_ul64`` and ``sound_track_ant_change_*`` compare the beams between the change
       and the first set of the new count with zero, which covers the retire. The project has no UL128 build, so
       the row's UL128 form is not run. ``sound_flush_ant_change_ul64`` and ``_trx64``, which need the flush and
       the retire together, pass on a merge of these tests with the release 1.2 RTL (test plan, CI and the
       regression).
   * - X4
     - The beam count changes between two jobs of a subband. From 4 to 16 on a stationary channel, ``E_prev``
       covers 4 positions and ``E_best`` 16, so the test trips with nothing moved. From 16 to 4 together with a
       replaced channel, the two sums match and the loss is missed.
     - medium
     - The count ``m`` is stored with the mask, and ``E_best`` sums the ``m`` largest sorted values.
     - ``sound_track_beams_*``, which changes the beam count from 1 to ``N/4`` and back on a stationary channel
       with no loss, and down to 1 with a replaced channel, which loses track. All against the reference model.
   * - X5
     - The capture test works on the exponential average. At ``k = 1`` a replaced channel makes up half of the
       first average, and a resolvable stationary channel with few snapshots can look like a replacement.
     - medium
     - The default ``CAPTURE_THR`` of 218 comes from the cases of the tracking-loss target (tracking section,
       Default threshold). A replacement is flagged on its first warm job at ``k = 0`` and at ``k = 1`` with
       ``L <= N/4``, and never from ``k = 3`` on. Two limits remain open: at ``k = 1`` the flag needs dominant
       eigenvalues with a spread, and a stationary channel with equal dominant eigenvalues just above
       ``1 + sqrt(N/K)`` is flagged.
     - ``track_study_*``, ``track_capture_*`` at 64 and 16 antennas and on 32 antennas of the 64-antenna build,
       ``sound_track_stationary_*``, ``sound_track_loss_*``, ``sound_track_replaced_k1_*``,
       ``sound_track_replaced_k3_*`` and ``sound_track_ant32_*``. ``track_capture_stationary_equal_ul16`` is a
       known failure. The 128-antenna runs are not done.
   * - X6
     - A ``CTRL`` write of 0 whose access phase is cycle ``F - 3``, ``F`` being the frame start of a frame pulse,
       or ``B - 3`` before a natural slot boundary ``B``. ``ctl_all_enable`` falls in ``F - 2``, and in cycle
       ``F`` the timing unit published ``tim_ws_ul_slot_start`` and ``tim_ing_ul_sym_start`` with
       ``tim_ing_ul_valid`` low, which failed the timing checker's ``a_slot_start_is_symbol_zero``. The stage-1 event flags were not gated with the enable as the valid flags
       were, so an event registered in the last enabled cycle reached the outputs after the valid flag had fallen.
     - medium
     - Stage 1 loads the idle position in every disabled cycle, so the valid flags, the event pulses and the
       position outputs change together, and no symbol start, slot start or realignment is published from the
       third cycle after the access phase of the disable. The DL hold falls with the UL valid flag.
     - ``timing_ul_disable_edge``, ``timing_trx_disable_edge``, ``sound_disable_edge_ul16``,
       ``trx_disable_edge_trx16`` and ``trx_disable_edge``, which disable in every cycle from 6 before to 2 after a
       frame start, a natural boundary and a late pulse's frame start. All failed before the mend.
   * - X7
     - A hardware reset while the memory system, which is not reset with the block, still owes the write response
       of a report burst. ``m_axi_bready`` was tied high, so the writer took the response while in reset. A
       response that came after the reset belonged to no burst, but the writer counted it, and its outstanding
       count went from 0 to 3. No burst was issued again, ``rpt_ctl_busy`` stayed high and ring register writes
       got ``PSLVERR``. The next report record was never taken, so the job after it never began its beam
       schedule, and a soft reset could not end because the writer never reported quiet. Only another hardware
       reset with the memory idle recovered the block.
     - high
     - ``m_axi_bready`` comes from a flop reset low, so it is low in reset and in the first cycle after it. A
       response is counted only while a burst whose last W beat was sent waits for it, and any other response is
       taken and ignored (registers section, Report ring).
     - ``report_ring_reset_in``, ``report_ring_reset_after`` and ``report_ring_reset_burst``, which hold the
       response of one report and hold ``rst_n`` low for 1 to 4 cycles with a memory that is not reset with the
       block. The owed response comes from the first cycle of the reset, from the first cycle after it, or while
       the first burst after the reset waits for its address handshake. The response must be taken once and
       outside reset, and the next three reports must land in slots 0 to 2. All three failed on the writer before
       the mend. The bench checks ``m_axi_bready`` low in reset in every run, and the writer's checker asserts it.
       At the top level ``sound_reset_response_*_ul16_*`` and ``sound_reset_burst_cut_ul16_curlew`` do the same
       through a sounding occasion.
   * - X8
     - A ``CAL_DATA`` write with ``apb_pstrb`` not all set cleared the byte lanes of the shadow calibration entry
       whose strobe was low, which the registers section says keep their value.
     - medium
     - The strobes go with the data to the weight store, which merges the entry per byte lane.
     - ``control_trx64``, ``weights_trx64``, ``trx_cal_strobe_trx16``, ``trx_cal_strobe``.
   * - X9
     - Every unit is synthesized and laid out with an input delay and an output delay of 30% of the period on its
       ports, so a unit can spend 70% of the period on each side of a unit boundary. A path from a register of
       one unit through logic in the next into its register can take 1.4 periods and still pass the timing of
       both units, and the top is synthesized with the units as black boxes.
     - medium
     - Paths between units are timed by assembling the design from timing models of the unit netlists, each
       checked against its netlist, with 10% of the period as wire on every unit net and a margin for the models'
       error (implementation notes, Paths between units). The shells and the top glue are synthesized with the
       models of their black boxes. Budgets that add up (30% in, 80% out) were tried first and fail on the
       combinational paths from an input to an output of twelve units. The assembly finds the faults of row X10.
     - ``make timing-assembled``, ``make timing-selftest``, ``make timing-ul16``.
   * - X10
     - Broadcast nets that fan out from one driver to many unit or element pins are left without buffers, because
       each unit is built for 2 fF on its outputs, synthesis builds no trees for pins of black boxes, and neither
       the top nor an array shell with its elements is laid out. In the assembled UL64 and TRX64 designs they
       miss the clock by up to 131 ns: the array sequencers' broadcasts into their elements, the control unit's
       soft reset into 12 units, and the transform's row address and the selector's column read into the
       eigenvector array. The APB read from ``apb_paddr`` to ``apb_prdata`` through the control unit's decode
       misses by 215.3 ps under the block's port budgets and the wire.
     - high
     - Open. Fan-out and transition limits on the Jacobi shell's synthesis removed half of its slew violations and
       none on the rotation broadcast, which is also the shell's output port. The nets need buffer trees from a
       layout of the top and of each array with its elements, or registered copies of each broadcast near its
       readers, and the APB read a registered decode or a wait state.
     - ``make timing-assembled`` fails.
