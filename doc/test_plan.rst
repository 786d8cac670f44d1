Top-level test plan
===================

The top-level testbench drives ``cm_top`` through its ports only. A transaction-level model of the uplink chain,
written from the interface specification, predicts every beam beat bit for bit with the cycle in which it is
presented, and every alarm that the control unit must count. The scoreboard compares each beam beat in order
(tag, ``tlast``, all ``N_BEAM`` beams and the presentation cycle) and fails a test that compared none.

Beams built from zero weights are zero whatever the datapath does, so every uplink test first sounds. One
occasion in slot 0, with a random low-rank channel drawn from the test's seed, runs four sweeps with ``D`` = 2 and
``k`` = 0. The bit-exact sounding model in ``dv/model`` predicts the weight set from the samples the testbench
sent, and the chain model switches to it at slot 2, where the measured traffic runs. The design's weights are never
read.

The scoreboard also fails a test in which fewer than 90% of the compared beats are built from live weights and
carry a non-zero beam. A test that also compares beats from zero weights on purpose (the sounding tests up to
their first set, and the hardware reset tests after the reset) takes the 90% over its live beats only, and must
still compare at least one. The ``zero_weights`` test is the only exempt one, and it fails if any beat it
compares was built from live weights.

Testbench
---------

The testbench is class-based SystemVerilog without a methodology library. It builds in the simulator and in
Verilator 5.052 (``--binary --timing --assert``), where it also gives line, branch and cover-point coverage.

.. list-table::
   :header-rows: 1

   * - Component
     - Job
   * - UL driver
     - plans every vector of a symbol at the contract rate with bursts of up to ``B`` vectors and a per-port skew
       of up to ``W`` cycles before or after the port 0 beat, offers each beat for one cycle (a beat offered while ``tready`` is low is lost), injects one error per
       symbol on request, and drives random beats on the ignored ports of a 32-antenna run
   * - UL monitor
     - hands every beat taken to the model with its cycle
   * - beam monitor
     - drives ``m_beam_tready`` (always, random, or rare long stalls), checks that ``tvalid`` never falls and the
       payload holds until a transfer, and records the first cycle each beat was presented
   * - APB requester
     - reads and writes registers, and places an access phase on a chosen cycle
   * - AXI4 responder
     - memory behind the report port with random ready and response delays, optional error responses, and checks
       of burst type, size, length, ID, cache and protection attributes, write strobes, 4 KB crossings, ``wlast``
       and the outstanding limit
   * - sounding environment
     - draws a random low-rank channel for each occasion, plans its sounding symbols, predicts the set with the
       sounding model and makes it live in the chain model at the slot the model decides
   * - frame pulse generator
     - pulses at chosen cycles (on time, early, late or none)
   * - scoreboard
     - in-order comparison of beam beats against the model, with the stall rule applied to the presentation cycle

Stimulus comes from the testbench's own generator, seeded from a readable seed name (``+SEED=amber``), so a seed
gives the same stimulus in both simulators. The model sits in ``dv/model`` and holds the air-interface timing
(frame start at pulse plus offset plus 5, symbol and slot lengths, absolute slots, epochs and the commit rule),
ingress deskew, tag checks, short symbols and the elastic buffer, the scheduler timing, the combine arithmetic and
the egress due cycle.

To keep a run short, every test aligns to the first frame pulse after enable, sounds in slot 0 and runs a few
symbols from slot 2. The default is symbols 12 and 13 of slot 2 and symbols 0 and 1 of slot 3, so that the traffic
crosses a slot boundary. ``+FIRST_SYMBOL=n`` and ``+SYMBOLS=n`` move and size the window, counted from slot 2.

Every report that the occasion writes is compared in full with the model (header, exponent and eigenvalues), except
in the report error tests. The address phase of a set's last report must come within the model's completion window
of that set, widened by 64 cycles for the hand-off from the last weight write to the report manager, which the
model does not time to the cycle. This times the set completion at the AXI4 port. The set must go live at slot 2.

Tests
-----

Each test is selected with ``+TEST=name`` on the one testbench. The seed column gives the named seed of the
regression.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Checks
   * - ``full_load``
     - amber
     - 64 antennas, 16 beams, 4 subbands, 273 PRBs, 30 kHz at the contract rate with bursts, every beam beat
       bit-exact and presented exactly ``L_UL`` cycles after its port 0 beat
   * - ``zero_weights``
     - amber
     - ``full_load`` without sounding in slots 0 and 1: every bank reads zero before the first set, so every beam
       is zero
   * - ``full_load_random_ready``
     - birch
     - as ``full_load`` with ``tready`` high 70% of the cycles, presentation at the later of the due cycle and the
       cycle after the previous transfer
   * - ``full_load_stalls``
     - cedar
     - as ``full_load`` with rare stalls of up to 300 cycles, which the playout buffer absorbs without loss
   * - ``ant32``
     - dune
     - 32 antennas on the 64-antenna build, 8 beams, random beats on ports 2 and 3
   * - ``prb24``
     - elm
     - 24 PRBs on 4 subbands (6 PRBs a subband)
   * - ``scs15``
     - fern
     - 15 kHz spacing, symbol lengths and long symbols 0 and 7
   * - ``full_scale``
     - gale
     - every sample at +32767 or -32768 on I and Q
   * - ``random_config``
     - oak, pine
     - one constrained draw of antennas, PRBs, spacing, subbands, beams, output shift and the ``tready`` pattern
   * - ``egress_stall``
     - cedar
     - one stall of 600 cycles, longer than the playout buffer absorbs: 130 beats held, later ones dropped and
       counted, the backlog leaves one beat a cycle
   * - ``egress_long_stall`` on UL16
     - tamarack
     - one stall of 40,000 cycles from symbol 0 of slot 2, so that the oldest held beat is more than 2^15 cycles
       past its due cycle: 130 beats held, every later beat of the stall dropped as the model predicts and
       counted, the 130 leave in the cycles right after the stall, one a cycle, and every beat after the backlog
       is presented ``L_UL`` cycles after its port 0 beat. On UL16, because the playout buffer does not depend
       on the antenna count
   * - ``report_axi_error``
     - quill
     - the occasion in symbol 12 of slot 0, one job and one report per subband, every write response SLVERR:
       ``axi_error`` once per report, the write pointer still advances, header fields
   * - ``report_ring_full``
     - quill
     - the same occasion with a ring of 2 slots: the first report is written, the others are dropped with
       ``report_drop``. The set completion is not timed, because the last report never reaches the port
   * - ``apb_rules``
     - amber
     - ``ID`` and ``BUILD``, ``PSLVERR`` for a static write while enabled, a field out of range, an unmapped and an
       unaligned address, byte-lane writes
   * - ``commit_before``
     - heath
     - commit request with its access phase 3 cycles before the slot boundary, taken there (the new symbol table
       idles the next symbol, whose vectors are dropped and counted)
   * - ``commit_late``
     - heath
     - the same request 2 cycles before the boundary, not taken there, ``COMMIT.REQUEST`` still set after it
   * - ``commit_live_before``
     - heath
     - new output shift and half the beam count, with the access phase 3 cycles before the boundary after slot 2,
       while the last vectors of slot 2 are still in the array and egress: slot 2 keeps the old settings, slot 3
       has the new ones
   * - ``commit_live_near``
     - heath
     - the same change 1 cycle before that boundary, taken at the next one (slot 4)
   * - ``commit_gap``
     - hazel
     - a commit taken at slot 3 and a second request 500 cycles before slot 4: ``COMMIT.REQUEST`` reads 1 in
       slots 4 to 10, the new output shift starts with slot 11 and not before
   * - ``err_tag_mismatch``, ``err_subcarrier``, ``err_subband``, ``err_symbol``, ``err_slot``
     - iris
     - one bad tag inside a symbol, the dropped vectors, their successors, ``tag_error`` and ``underrun`` counts
   * - ``err_missing_beat``
     - iris
     - one beat left out on the last port, the underrun and the successor's tag error
   * - ``err_short_symbol``
     - iris
     - a symbol that ends without its last subcarrier, one ``underrun``
   * - ``err_overrun``
     - iris
     - 200 vectors at one a cycle, elastic buffer overrun and late beats
   * - ``pulse_late``, ``pulse_early``
     - mist
     - a pulse outside the window in slot 0 of the second frame, whose own pulse came on time (late, slot 0
       restarts, no boundary), and in slot 3 (early, forced boundary), ``ABS_SLOT``, ``POSITION``, the alarm
       counts, and traffic on the new alignment, whose first vector starts a new symbol at the tag check because
       it carries the realignment mark
   * - ``pulse_late_cut``
     - mist
     - a late pulse whose frame start falls 6,000 cycles into symbol 0 of slot 0 of the second frame, with that
       symbol in flight. The upstream stops the symbol 64 cycles before the frame start and restarts it, so the
       cut symbol ends short with exactly one ``underrun`` and no ``tag_error``
   * - ``reset_hw_idle``, ``reset_hw_traffic``
     - juniper
     - hardware reset between symbols and in mid-symbol, an APB read and a UL beat in the first cycle after the
       release (the beat must not be taken, the read waits for ``pready``), reset values, clean traffic after,
       whose beams are zero because the reset leaves every bank reading zero
   * - ``reset_soft_idle``, ``reset_soft_traffic``
     - kestrel
     - soft reset between symbols and in mid-symbol, beats offered in every cycle of the reset so that the first
       cycle after it takes one, back-to-back register reads through the reset, registers kept, clean traffic
       after
   * - ``full_load`` from a random start
     - larch
     - ``full_load`` with every flop of ``cm_top`` at a random two-state value before reset
   * - ``full_load`` on UL16
     - amber
     - the same testbench built with ``+define+CM_N_ANT=16`` (one port, four beams)

The scoreboard resynchronizes on the tag after a lost or an extra beat, so one discrepancy gives one report. After
the traffic of every test the alarm counters ``tag_error``, ``underrun``, ``overrun``, ``sched_drop`` and
``egress_drop`` and their ``STATUS`` bits are read and compared with the model's count, and the other seven
alarms must read zero unless the test provokes them.

The uplink and sounding testbenches assert in every cycle with ``rst_n`` low that every ``s_ul_tready``,
``apb_pready`` and ``m_axi_bready`` is low, and that ``m_beam_tvalid``, ``m_axi_awvalid`` and ``m_axi_wvalid``
are low.

Cover points
------------

The cover points are covergroups of the environment, collected in Verilator, which measures explicit bins only.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
   * - ``cg_symbol``
     - symbol type of every planned symbol in its epoch: idle, UL data, UL sounding (the TRX build adds DL)
   * - ``cg_error``
     - every injected error kind: tag mismatch, subcarrier, subband, symbol, slot, missing beat, short symbol,
       overrate
   * - ``cg_backpressure``
     - beam ``tready`` always high, random, long stalls
   * - ``cg_commit``
     - commit access phase relative to the slot boundary: the last cycle still taken (3 before), the first cycle
       missed (2 before), within one cycle of it, further ahead
   * - ``cg_reset``
     - hardware and soft reset, each idle and in mid-traffic
   * - ``cg_track``
     - the cold or warm decision of every job: warm, or cold with ``TRACK_EN`` clear, in the first occasion after a
       skip, after an AVG restart, with V valid clear, or at the refresh count. Every V valid clear event that
       clears a set flag: hardware reset, AVG valid clear, soft reset in a write-back, restart, tracking loss. The
       capture test of every warm job, kept or lost, with its beam count equal to, above or below the stored count

``make coverage`` hits these bins with one UL16 top-level run for each error kind, for each commit phase
(``commit_before``, ``commit_late``, ``commit_live_near``, ``commit_gap``) and for each ``full_load`` pattern of
``tready``, with ``reset_hw_idle`` and ``reset_soft_idle``. The TRX16 runs ``trx_reset_hw`` and
``trx_reset_soft`` give the two resets in mid-traffic. A new bin needs a run of the CI set
(``COV_RUNS`` in ``dv/coverage/coverage.mk``) that hits it.

``cg_track`` is bound into the job sequencer (``dv/coverage/cm_track_cov.sv``), so every coverage build that holds
the sequencer collects it from the design's own decision and clear signals. A cold job counts under the first reason
in the order of the table. The hardware reset bin compares with the flags of the cycle before the reset, because the
reset clears them at once.

The top-level runs of the coverage set (``COV_RUNS``) leave tracking disabled. The tracking transform and the warm
paths of the Jacobi and eigenvector arrays are therefore covered by two unit runs in that set, ``track_ul16`` and
``jacobi_warm_ul16``, and the sequencer's tracking rules by the job chain's tracking run ``job_chain_track_ul16``.
The other transform runs and the coverage run ``track_chain_replaced_ul16`` (a 16-antenna chain whose channel is
replaced at occasion 4) add no line or branch to that set and run only in ``make coverage-full``. The control
unit's run ``control_trx64`` is in that set for ``SHADOW2``, alarm 16 and the registers that no top-level run
writes.

``job_chain_track_ul16`` is the one run of the coverage set that enables tracking. It runs ``tb_job_chain`` with
``+track`` on the ``job_chain_ul16`` build and hits all sixteen bins of ``cg_track`` by itself. For the capture
test we ran it alone by ``make coverage-run-job_chain_track_ul16``, where the run took 0.5 CPU seconds and the
capture bins were hit 43 times kept, 4 times lost, and 36, 5 and 6 times with the same, a raised and a lowered
beam count. ``make coverage`` was not run on this change. The top-level tracking tests reach the same decision and
clear bins, but ``make coverage-run-top_sound_ul16_sound_track_warm`` alone took 685 CPU seconds, so they run only
in ``make coverage-full``.

Sounding tests
--------------

The sounding testbench (``dv/top_sound``) checks the sounding path in full and the exact activation:

* ``sound_accuracy`` and ``sound_symbol13`` check the first beam built from a new set on its predicted cycle and
  every later beam bit for bit, with the eigenvalues of every report.
* ``sound_every_slot``, ``sound_d4_alternate`` and ``sound_d_lowered`` check activation order and bank ownership.
* ``sound_no_bank`` sounds in four slots in a row at ``D = 4``. Occasion 1 holds bank B while its jobs wait for
  set 0, and occasion 2 holds bank A behind it, so occasion 3 is skipped with one ``no_bank`` alarm, which is read
  after its slot.
* ``sound_random`` commits random output shifts, beam counts and delays while sets are live.
* ``sound_report_stall`` holds ``awready``, ``wready`` and ``bvalid`` low for two job lengths from the middle of
  the first job of an occasion. The first record waits in the selector, the second job holds its weights back
  until the writer has taken it, and the model delays the job timing by the same rule. Every report, every
  beam on the new weights and the set completion window are checked, and the test fails if no report was
  offered during the stall.
* ``sound_reset_response_in_reset`` (UL16, seeds wren and heron) resets the block while the report port owes a
  write response. The ring is at 0x1000_0000 with 8 slots and one subband sounds in slot 0. The memory takes the
  address and every W beat of the report and holds ``bvalid`` low. The seed draws a gap of 3 to 6 cycles after
  the last W beat, a reset of 1 to 4 cycles and the response code (wren 6, 1 and OKAY, heron 3, 4 and SLVERR).
  The memory stays out of the reset and raises ``bvalid`` in the first cycle of the reset. In every cycle of the
  internal reset, which is released two edges after ``rst_n`` rises, a UL beat, an APB access phase and the
  response are offered, and every ``s_ul_tready``, ``apb_pready``, ``m_axi_bready``, ``m_axi_awvalid`` and
  ``m_axi_wvalid`` must be low. In the first cycle after it the beat must not be taken and ``pready`` and
  ``bready`` must still be low, and the read of ``RING_WR_PTR`` held across the reset must end in the next cycle
  with 0. ``RING_BASE`` and ``RING_SIZE`` must then read 0. The block is set up again, where both must be written
  without ``PSLVERR`` and read back, and sounds again. Its report must lie in slot 0 of the ring with the model's
  header and eigenvalues, ``RING_WR_PTR`` must read 1, ``axi_error`` must not count, the set must go live at
  slot 2 on the predicted cycle, and a soft reset of the idle block must end within 4,000 cycles.
* ``sound_reset_response_after`` (UL16, seeds hornbeam and lapwing) is the same test with the response raised in
  the first cycle after the internal reset instead, so no response is offered in the reset. Hornbeam draws a gap
  of 4 cycles, a reset of 3 and OKAY, lapwing 4, 2 and SLVERR.
* ``sound_reset_response_late`` (UL16, seed rook, a gap of 6 cycles, a reset of 3 and SLVERR) holds the owed
  response through the reset and the new setup. Once the first report burst after the reset has its address,
  ``wready`` stalls and the owed response is raised. It must be taken before that burst's last W beat, and
  ``RING_WR_PTR`` must still read 0 while the burst waits. The other checks are those of the tests above.
* ``sound_reset_burst_cut`` (UL16, seed curlew) stalls ``wready`` after a number of W beats that the seed draws
  (6 for curlew) and resets the memory with the block, as the interface specification requires when a reset can
  cut a burst. The reset lasts 3 cycles, and the checks are those of the owed response tests.
* ``sound_ingress_errors`` (seed sloe, UL16 and UL64) puts every ingress error inside sounding symbols, with ``k = 1`` so
  that each AVG carries into the next occasion. Occasion 0 gets a wrong subcarrier, subband, symbol and slot in one
  symbol, and the wrong subband moves one vector into the next subband's matrix. Occasion 1 gets a missing beat,
  an overrate of one subband's length and a subband that the last port alone corrupts in one symbol, and a short
  symbol after it, whose last run stays open until the data of symbol 13. On the one port of UL16 the missing beat
  costs its successor with ``tag_error`` and the corrupted port is a plain subband error. The deskew outcomes
  (``underrun`` for the missing beat, ``tag_error`` for ports that disagree) need four ports. So does a long
  stall, because the one-vector run of the wrong subband holds the array for a 130-beat drain at 64 antennas and
  the elastic buffer overruns behind it, so the test also runs on UL64. A soft reset after the first drain of occasion 3 abandons it, and the store drops
  the rest of that slot, so it has no report and no set. A soft reset inside the first run of occasion 4 loses
  that run, and the vectors after it open the occasion. Every report, every beam on the three sets and the alarm
  counters are compared with the model. The test also fails when the model predicts no tag error, underrun or
  overrun, or when an occasion keeps all or none of its planned vectors.
* ``sound_soft_reset_newest`` (UL16, and UL64 in the regression) sounds in symbols 3, 6 and 9 of slot 3 and
  soft-resets the block in symbol 3 after two subbands have drained. The store keeps slot 3 as its newest slot,
  so the rest of symbol 3 and symbols 6 and 9 are dropped and slot 3 has no job, report or weight set. The
  occasion of slot 4 must then match the model in its reports and weights and go live on the predicted cycle of
  slot 6. The test fails unless every run of symbols 6 and 9 reaches the store in the model after the reset.
* ``sound_late_drain`` (UL16, and UL64 in the regression) loses the last vector of a sounding symbol, left out or
  failing the tag check, so that its run stays open until the first data vector of the next slot. With one
  subband and ``k = 1`` it covers four late drains: one long after the close of a slot that has an occasion (its
  beats must not join it), one that straddles the close with four beats before it, one of a slot with no other
  sounding (no occasion, no report and no ``no_bank``), and one whose first beat is taken in the last cycle of
  the guard and opens an occasion of one word. The first late drain gives the model's cycles from the data vector
  to the first drain beat, which place the other two. Every report, beam and alarm counter is compared with the
  model, and the test fails unless the model sees exactly these four late drains.
* ``sound_realign_open_early`` and ``sound_realign_open_late`` (UL16) leave an occasion open across a frame
  realignment at ``D = 2``. Occasion 16 goes live at slot 18 first. The early case sounds in symbol 3 of slot 18
  and forces a frame start 60,000 cycles into that slot, and the late case sounds in symbol 1 of slot 20 (slot 0
  of the second frame) and restarts slot 0 60,000 cycles into it. The open occasion must give no job, report or
  set, so every beam of the slot where its set would have gone live is compared against the set of occasion 16,
  and a torn set shows as a mismatch. Occasion 22 is sounded after the realignment and must go live at slot 24
  from its first beam. The test fails unless the model has a drain beat of the cut occasion before the pulse.
* ``sound_flush_cov`` (UL16, design review S18) sounds in symbols 3 to 5 of slot 2 and clears ``CTRL.ENABLE``
  halfway through the first run of symbol 4, when the runs of symbol 3 have opened occasion 2 and that run is in
  the MAC array. The test fails unless the model holds both at the disable and neither after it. The block is
  enabled without a soft reset, and the occasion of the new slot 1 must report and go live at slot 3 from its own
  vectors, bit-exact, with no alarm.
* ``sound_flush_ant_change`` (UL64 and TRX64 in the regression, design review X3) runs a cold and a warm
  occasion with tracking at 64 antennas and clears ``CTRL.ENABLE`` halfway between the model's latest decision
  and earliest last weight write of the second job of the warm occasion. Only its first job may report, and
  nothing of the occasion goes live. ``ANT64`` is then cleared and the block enabled. The beams of four symbols
  before the first 32-antenna set goes live are compared with zero, which the nonzero floor does not count as
  live, and that set's four jobs must be cold. UL16 ignores ``ANT64``, so the test has no 16-antenna form.
* ``sound_supersede_stall`` (UL16, and UL64 and TRX64 in the regression, design review X1) sounds in symbol 1 of
  every slot at ``D = 2``, on four subbands at 16 antennas and two at 64, which leaves about half a slot of margin
  in both. The report port stalls from the middle of the first job of occasion 2 to 2,000 cycles into slot 4, so
  set 2 completes late and the first job of occasion 3 finds it pending at its bank wait and supersedes it.
  ``SUPERSEDED`` must read exactly 1, ``ALARM_COUNT[6]`` must hold the late pulse and the supersede pulse, set 2
  must never go live, and every other set must go live at its occasion plus 2. Data in symbol 13 of every slot
  shows which set is live. A longer stall holds the accumulation bank of occasion 2 past the first drain beat of
  occasion 4, which is then skipped for want of a bank.
* ``sound_late_pulse`` (UL16, and UL64 and TRX64 in the regression) runs the same sounding and makes set 2 late
  with an early frame pulse 20,000 cycles into slot 3 instead. The realignment abandons the open occasion 3
  (covariance section), so set 2 goes live at slot 5, one slot late, and ``SUPERSEDED`` must read 0. The sounding
  model does not model that abandon, so the test removes the open occasion from the model at the pulse. Slot 3,
  which the pulse cuts short, carries no data. At ``D`` = 2 an early pulse alone cannot give a superseded set,
  because the realignment that shortens the slot also abandons the occasion that would wait for the late set's
  bank. At ``D`` of 3 or 4 the pulse comes a slot or more after that occasion's own slot, when the occasion can
  already be closed, and its first job then supersedes the late set with ``SUPERSEDED`` 1 and two ``deadline``
  pulses (weights section, Superseding a late set). No test runs that case.
* ``sound_disable_edge`` (UL16) clears ``CTRL.ENABLE`` with its access phase in each cycle from ``S - 6`` to
  ``S + 2`` of three kinds of slot start ``S``: the first frame start after an enable, the natural boundary into
  slot 1, and the frame start of a late pulse 2,000 cycles into slot 0, with ``PULSE_OFFSET`` 40 and 24 PRBs.
  The set of occasion 0 is live before the first disable, and each disable is followed by an enable on a new
  frame. A probe of the testbench records every cycle in which ``tim_ing_ul_sym_start``,
  ``tim_ws_ul_slot_start`` or ``tim_all_realign`` is high while ``tim_ing_ul_valid`` is low, or a DL event
  while ``tim_ing_dl_valid`` is low, and the test fails on any. The probe also records where each valid flag
  falls. A disable in access phase cycle ``a`` holds the published position from ``a + 3`` (timing section,
  Enable, soft reset and hardware reset), so the valid flags of running counters must fall exactly in ``a + 3``,
  and the slot start at ``S`` must be published exactly when ``S <= a + 2``. A late frame start never gives a
  slot start, and it pulses ``tim_all_realign`` under the same rule. ``POSITION`` and ``ABS_SLOT`` must read 0
  after each flush and follow the model while the counters run. A late disable from ``S - 3`` on must add one
  ``pulse_late`` and an earlier one none, because a pulse counts only while ``ctl_all_enable`` holds up to
  ``S - 3`` (timing section, Frame pulse alignment). The run ends with data on the live weights, and every beam
  and alarm count is compared with the model.

The sounding model takes its vectors from the chain model's ingress, never from the stimulus plan. The chain model
passes each sounding vector that the MAC array takes and each run end, and the sounding model adds a run to its
occasion when the run's drain reaches the covariance store. It applies the store's rules for the newest slot, the
close guard and the soft reset, which abandons every occasion but keeps the newest slot. A tag error, an underrun,
an overrun or a soft reset inside a sounding symbol therefore changes the model's covariance as it changes the
design's. Beat ``w`` of a drain is taken ``w + 1`` cycles after the copy, and the model drops every beat after
the close of its slot, whether or not the slot has an occasion. The store's one-cycle stall after two beats of one
parity never applies, because the run-end rule of the MAC section leaves at least three idle cycles between two
drains. The model fails the run if a drain would follow the one before it back to back with a beat of its parity.
An early or late frame pulse abandons the open occasion with its bank and its skip mark, so the model drops it and
later beats of its slot. It fails the run when the first drain beat of an
occasion lies within 24 cycles of a soft reset, because it does not follow a soft reset through the drain
registers of the MAC array to the cycle.

The sounding model knows the job timing only to a window, because it does not time the hand-offs between jobs to
the cycle. It places the bank take of each occasion at the first drain beat, which follows from the run-end rule of
the MAC section and the chain model's scheduler timing, within 24 cycles either way. When a bank release falls
inside that window, the model cannot tell whether the occasion is skipped, and the run fails with a model error.

It observes the design at its ports and registers, with one exception. The reset tests must land inside an
averaging pass, which lasts ``W + 12`` cycles (21 at 16 antennas) and whose start no port shows, so the
testbench reads ``seq_cov_avg_start`` to place the reset. That read never gives an expected value.

Tracking tests
~~~~~~~~~~~~~~

The sounding model keeps, per subband, the V valid flag, the count of warm jobs since the last cold job, the V
that the last job with energy wrote back and that job's capture mask and beam count. It takes the cold or warm
decision at the end of each averaging pass, runs a warm job through the reference model's warm run, which makes
the captured-energy test bit for bit, and expects the warm and loss bits of the report header, the
``track_loss`` counter at 0x0A0 and ``STATUS`` bit 16. Every write of a V valid flag is known to a window of
cycles: a write-back, a tracking loss, or a clear event (restart pulse, AVG valid clear, soft reset in a
write-back). A clear event after a job's decision and up to its last V word sets that job's clear-pending bit. An event in the
decision cycle or before it has already made the job cold and leaves the bit clear. A restart or a soft reset can be known
only after the model has computed jobs that it changes, so the model then runs those occasions again from its
state before the first of them. A run fails when a flag write falls inside the window of a decision that it would
change.

A skipped occasion clears no flag. The model links every occasion to the one the covariance store opened before
it, and a soft reset or a hardware reset breaks the link. An occasion whose predecessor was skipped is marked, and
all its jobs are cold. Whether an occasion is skipped is known when it closes, which is always before its
successor is run. A restart committed while the block is disabled is a clear event two cycles after the access
phase of the ``COMMIT`` write.

A disable flushes as a soft reset does, from the cycle after the access phase of its ``CTRL`` write. The model
abandons the open run, every occasion and every set not yet live, and forgets the newest slot. Of the set whose
jobs the flush cuts, the jobs that wrote their V back keep their results, a job in its decomposition keeps the
AVG of its averaging pass and loses its report and write-back, a job in its averaging pass clears AVG valid and V
valid, and a job in its write-back keeps its report and clears V valid. A job that has written its weights has
offered its record, and the writer starts its burst at once, so that report is written even behind a stalled
port. A run fails when the flush falls between two of these phases. On a 64-antenna build a change of ``ANT64``
then clears AVG valid and every V valid flag, and it zeroes both weight banks of every subband in the chain model,
so the beams are zero until the first set of the new count goes live.

A job with energy that reaches its bank wait while the previous set is pending and late supersedes that set. The
model abandons it whole, counts it for ``SUPERSEDED`` and adds a second ``deadline`` pulse in the window of the
bank wait. A run fails when the bank wait may fall on either side of the late set's activation.

The model places a warm job between a lower bound (averaging pass, ``N^2`` cycles of the first transform phase,
``4(P+1)N`` of the second, the Jacobi sweeps and the selector) and an upper bound that adds the normalizer beats
the transform absorbs and 256 cycles of transform pipeline. The write-back adds ``N`` to ``N + 24`` cycles to every
job with energy. A cold job keeps its count to the last weight write.

The tests run with ``k = 0`` on 24 PRBs in four subbands unless the case calls for another ``k``, so every AVG is
a new sample covariance of 72 vectors a subband. The captured-energy test ignores the noise positions that moved
by 10 to 15 degrees between such occasions and tripped the angle test of release 1.1, which had made the tests
run at ``k = 3`` and, at 64 antennas, on the full band. The warm jobs of a fixed channel keep ``E_prev / E_best``
between 0.86 and 0.994 on UL16.

Every test below also fails when the model's decisions differ from the pattern of cold, warm and lost jobs that
the test sets up, so a stimulus that misses its case cannot pass. All run on UL16 in CI. Those whose last column
names UL64 and TRX64 also run there in the regression, and TRX64 also in ``make test-trx-full``.
``sound_track_ant_pending`` runs on UL64 and TRX64 only, in the regression, because UL16 ignores ``ANT64``.
Only the UL64 and TRX64 runs of ``sound_track_cycles`` check the one-sweep target, which is set at 64 antennas.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Also on
   * - ``sound_track_warm``
     - cold, then two warm occasions on the same channel, each set live on its predicted cycle
     - UL64, TRX64
   * - ``sound_track_refresh``
     - refresh period 3, then lowered to 1 below the count of 2, so the next job is cold
     - UL64, TRX64
   * - ``sound_track_restart``
     - at ``D = 4`` a restart is committed while the warm first job of occasion 1 waits for its weight bank.
       Its later jobs and the next job of subband 0 are cold, and ``SHADOW2.RESTART`` reads 0 once taken
     - UL64, TRX64
   * - ``sound_track_clear_window``
     - ``D = 3``. A held report port delays a warm job of subband 2 so that its averaging pass starts 6 cycles
       ahead of the boundary that takes a ``RESTART`` commit. The job is cold, its write-back sets V valid, and the
       next occasion is cold in subbands 0 and 1 and warm in 2 and 3. The cycles from a release of the port to
       the next averaging start are measured on the occasion before, and the test fails unless the restart pulse
       lies between the start and the done of that pass
     - none
   * - ``sound_track_restart_disabled``
     - a cold occasion, then ``RESTART`` alone committed while the block is disabled. ``COMMIT.REQUEST`` and
       ``RESTART`` read 0 once the request has completed, the first job of every subband after the enable is cold
       and the next occasion warm, each set live on its predicted cycle (design review, W9)
     - none
   * - ``sound_track_restart_settings``
     - as ``sound_track_restart_disabled``, with the warm sweep count, refresh period, beam count and sounding
       symbol committed in the same request, which the jobs after the enable must use
     - none
   * - ``sound_track_loss``
     - the channel is replaced at ``k = 0`` after a cold occasion. Every first warm job loses track (report,
       ``STATUS``, counter, ``irq``) and the next jobs are cold
     - UL64, TRX64
   * - ``sound_track_stationary``
     - a stationary channel at ``k = 0``, a cold occasion and four warm ones with no loss
     - UL64, TRX64
   * - ``sound_track_replaced_k1``
     - ``L = N/4``, users spread over 27 dB, the channel replaced at ``k = 1`` after a warm occasion. The first
       warm job after it loses track and the next jobs are cold
     - UL64, TRX64
   * - ``sound_track_replaced_k3``
     - as ``sound_track_replaced_k1`` at ``k = 3``, where no job may lose track
     - UL64, TRX64
   * - ``sound_track_beams``
     - the beam count goes from 1 to ``N/4``, back to 1 and up again on a stationary channel with no loss, then
       falls to 1 as the channel is replaced, which loses track (design review, X4)
     - UL64, TRX64
   * - ``sound_track_ant32``
     - 32 antennas and ``L = 8`` on the 64-antenna build. A stationary channel keeps track over three warm
       occasions, and a replacement at ``k = 0`` loses it
     - UL64 and TRX64 only
   * - ``sound_track_ant_change``
     - ``ANT64`` cleared while disabled after a warm 64-antenna occasion. At 64 antennas the next job is cold and
       bit-exact, on UL16 it stays warm. The job after it is warm with no loss
     - UL64, TRX64
   * - ``sound_track_ant_pending``
     - 32 antennas. A no-energy occasion holds the sequencer while the report port stalls, so at the disable
       occasion 1 is closed and not taken and occasion 2 is open. The flush cuts the second job of the no-energy
       occasion, and only the report of its first job, whose burst the writer has started, is written when the
       port opens. ``ANT64`` is set and the block enabled. No other job of the old count runs, and the first
       64-antenna occasion is cold (design review, W8 and X3)
     - UL64 and TRX64 only
   * - ``sound_track_reset_wback``
     - soft reset near the end of the write-back of a warm job's second subband, whose next job is cold
     - UL64, TRX64
   * - ``sound_track_reset_hw``
     - hardware reset inside a warm job, then cold and warm occasions after a new bring-up
     - UL64, TRX64
   * - ``sound_track_no_bank``
     - the ``no_bank`` case with tracking. The skip lands in a warm job's bank wait and clears nothing, so the
       occasions opened before it stay warm, and the first occasion after the skip is cold (design review, W12)
     - UL64, TRX64
   * - ``sound_track_skip_mark``
     - as ``sound_track_no_bank`` with sounding in slots 0 to 5. The marked occasion 4 opens while the warm jobs of
       occasions 1 and 2 are still to run. Occasions 1 and 2 are warm, occasion 4 cold and occasion 5 warm again
     - none
   * - ``sound_track_no_energy``
     - a warm no-energy job does not lose track and keeps the stored V, mask and flag, so the next job is warm
       from the older V
     - UL64, TRX64
   * - ``sound_track_repeated``
     - two equal eigenvalues in warm jobs, no loss, projector compared with ``eigh`` from the dump
     - UL64, TRX64
   * - ``sound_track_enable_edge``
     - ``TRACK_EN`` written in the cycle before the boundary that takes a pending commit stays out of that epoch
     - UL64, TRX64
   * - ``sound_track_cycles``
     - job cycles from the averaging start to the later of the last weight write and the last V word. A cold job
       must keep the specification's count, a warm job of one sweep must take at most 16,000 cycles at 64
       antennas and the same for every matrix, and two more sweeps must add exactly two sweeps
     - UL64, TRX64
   * - ``sound_track_deadline``
     - ``D = 2``, 10 sweeps, sounding in every slot, cold and warm occasions in turn, with no deadline alarm. On
       TRX64 it runs at ``DL_ADVANCE`` 0, where the DL and UL boundaries coincide
     - UL64, TRX64

The DL side of the deadline with tracking is tested on TRX64 by ``trx_track_deadline_advance7`` and
``trx_track_deadline_advance8`` (TRX64 downlink, Tests), which place the worst warm mix of the table on each side
of its largest ``DL_ADVANCE``.

The cycle test, the write-back reset and ``sound_track_clear_window`` read six strobes inside the block through
probes of the testbench (``seq_cov_avg_start``, ``cov_seq_avg_done``, ``tim_seq_restart``, ``sel_ws_wr_valid``,
``seq_trk_wb_start`` and ``trk_seq_wb_done``). They are measured or place stimulus, and never give an expected
value. ``sound_track_clear_window`` also hands the averaging start it reads to the model, which then times that
job from it, because the model's window of a job start is some 400 cycles wide.

With the captured-energy test every tracking test of UL16 passes on the design as merged in commit f9358b3, the
new cases and the repeated-eigenvalue dump included. On UL64 all 19 tracking entries pass, on that commit or on
960dbed, whose design differs only in how the selector forms its threshold product, and ``sound_track_cycles_ul64``
measured the same 11,466 and 19,404 cycles as before. All 19 TRX64 tracking entries pass as well. The UL16
sounding tests outside tracking were not run again. The figures below are those of release 1.1.

On the integrated design of release 1.1 every tracking test of UL16 passes, the repeated-eigenvalue dump included
(``eigh`` check in all 12 jobs), and so do the existing UL16 sounding tests with the changed model. On commit 7a01a43 all 13 UL64 tracking tests pass, each run on its own through its
``$(BUILD)/test/sound_track_<case>_ul64.rc`` target, and the UL64 repeated-eigenvalue dump passes the ``eigh``
check in all 12 jobs.
The measured job cycles, from the averaging start, are:

.. list-table::
   :header-rows: 1

   * - Job
     - UL16, last weight
     - UL16, last V word
     - UL64, last weight
     - UL64, last V word
   * - cold, 8 sweeps
     - 7,746
     - 7,767
     - 32,754
     - 32,823
   * - warm, 1 sweep
     - 1,599
     - 1,620
     - 11,397
     - 11,466
   * - warm, 3 sweeps
     - 3,489
     - 3,510
     - 19,335
     - 19,404

A cold job keeps the specification's count to its last weight write, and the write-back adds ``N + 5`` cycles. A
warm job is the same for every subband and matrix, and two more sweeps add exactly two sweeps (1,890 and 7,938
cycles). The warm job of one sweep at 64 antennas is 4,534 cycles under the target of 16,000.

The sounding model takes the early bound of a warm job from the same count, with the load and ``L_trk`` before the
Jacobi start, and keeps its slack on the late bound only. Without the load and ``L_trk`` the early bound was 328
cycles short a warm job at 64 antennas, and the completion window of four warm jobs held the DL boundary at
``DL_ADVANCE`` 8.

On TRX64 all 13 tracking tests pass. We ran each by the rule that ``make test-trx-full`` runs for it,
``make BUILD=<folder> <folder>/test/sound_track_NAME_trx64.rc``, at most three at a time with the default time-out.
The four older entries ran on commit 7a01a43 and the nine new ones on commit dec7b60, which adds them to
``dv/tests.mk`` and changes nothing else. The repeated-eigenvalue dump passes the ``eigh`` check in all 12 jobs,
and the job cycles are exactly those of the UL64 columns above. The machine was shared, with a load average of 11
to 58 on its eight cores, so the wall time, which includes the build of each run, is only a guide.

=================================== ====== ======
Test                                Result Wall s
=================================== ====== ======
``sound_track_warm_trx64``          pass      357
``sound_track_refresh_trx64``       pass      652
``sound_track_restart_trx64``       pass      488
``sound_track_loss_trx64``          pass      459
``sound_track_ant_change_trx64``    pass      246
``sound_track_reset_wback_trx64``   pass      433
``sound_track_reset_hw_trx64``      pass      706
``sound_track_no_bank_trx64``       pass      668
``sound_track_no_energy_trx64``     pass      406
``sound_track_repeated_trx64``      pass      534
``sound_track_enable_edge_trx64``   pass      684
``sound_track_cycles_trx64``        pass      472
``sound_track_deadline_trx64``      pass      705
=================================== ====== ======

We ran the new and changed tests of the skip mark, the abandon on a change of ``ANT64`` and the restart committed
while disabled (design review, W8, W9 and W12) first on the RTL of commit 6577d03, before the fixes, and then on the
RTL of commit f6d2e05, which has all three. Each test ran through its ``$(BUILD)/test/<name>.rc`` target, at most
two at a time on a machine with a load average of about 60, and the CPU time is user plus system time from
``/usr/bin/time``. Every test that we ran on 6577d03 failed there as its design review row predicts. On f6d2e05 all
passed, and so did the 12 other UL16 tracking tests and ``sound_ant_change_ul64`` with the changed model. The UL64
and TRX64 entries of the other tracking cases were not run again.

.. list-table::
   :header-rows: 1

   * - Test
     - On 6577d03
     - On f6d2e05
     - CPU s
   * - ``sound_track_restart_disabled_ul16``
     - ``RESTART`` reads 1 after the request, and the jobs of occasion 0 after the enable are warm
     - pass
     - 54
   * - ``sound_track_restart_settings_ul16``
     - the same, with warm jobs of three sweeps
     - pass
     - 83
   * - ``sound_track_no_bank_ul16``
     - jobs ``wccc`` in occasion 1 and ``cwww`` in occasion 2, and occasion 8 warm
     - pass
     - 67
   * - ``sound_track_no_bank_ul64``
     - not run
     - pass
     - 240
   * - ``sound_track_no_bank_trx64``
     - not run
     - pass
     - 244
   * - ``sound_track_skip_mark_ul16``
     - jobs ``wc`` in occasion 1 and ``cw`` in occasion 2, and occasion 4 warm
     - pass
     - 71
   * - ``sound_track_ant_pending_ul64``
     - the closed occasion 1 is decomposed after the enable, and a later warm job loses track
     - pass
     - 130
   * - ``sound_track_ant_pending_trx64``
     - not run
     - pass
     - 136

We ran the tests of the clear-pending window, the open occasion cut by a realignment, the report windows and the
DL late limit across a drain wait on commit 1b90a71, each through its make target, at most two at a time. The CPU
time is user plus system time from ``/usr/bin/time``. All passed:

.. list-table::
   :header-rows: 1

   * - Test
     - CPU s
   * - ``sound_track_clear_window_ul16``
     - 15
   * - ``sound_realign_open_early_ul16``
     - 23
   * - ``sound_realign_open_late_ul16``
     - 21
   * - ``trx_dl_drain_limit_trx16``
     - 15
   * - ``trx_dl_drain_past_trx16``
     - 14
   * - ``sound_track_random_ul16_robin``
     - 21
   * - ``sound_track_random_ul16_kestrel``, ``plover``, ``dunlin``
     - 47, 48, 45
   * - ``sound_track_ant_pending_ul64``
     - 107

Each of the new tests tells the old model from the new one against the design. With the clear-pending bit set
from the averaging start, the model runs occasion 5 of ``sound_track_clear_window_ul16`` as ``cccw`` where the
design reports ``ccww``. Without the abandon on realignment, the model of ``sound_realign_open_early_ul16`` makes
the cut set live and every beam of that slot mismatches. With the drain registers freed one cycle later,
``trx_dl_drain_limit_trx16`` fails because the design presents the vectors that the model calls late. With the
changed model the other UL16 tracking tests, ``sound_report_stall_ul16``, ``sound_pulse_early_ul16``,
``sound_pulse_late_ul16``, ``sound_soak_ul16_short``, ``trx_dl_drain_wait_trx16``, ``trx_realign_early_dl`` and
``trx_realign_late_dl`` passed as well. The UL64 and TRX64 entries of the other tracking cases were not run again.

Random tracking
~~~~~~~~~~~~~~~

``sound_track_random`` runs the tracking rules in random order on UL16, with ``k = 0`` on the full band of 273
PRBs, so that every AVG is the occasion's own sample covariance. The run draws ``D``, the cold sweep count, the
subband and beam counts and the sounding symbol (3 to 6) once. Each slot gets data in symbols 0 and 13, and an
occasion with a chance of 70% when the slot before it has none. Per occasion it draws:

* a move of the channel, each user column turned by 0 to 3 degrees towards an independent one, or (12%) a
  replacement by an unrelated channel,
* a silent subband (20%), which gives a no-energy job,
* report port back-pressure, with ``awready`` and ``wready`` ready 40% to 100% of the cycles and (25%) a stall
  that the model carries as the port's closed window. The stall can be as long as the jobs of the set, which then
  wait for it, because the selector holds each record until the writer has taken it,
* a soft reset inside a write-back (20%). The occasion must then have finished every job before the next
  occasion's slot, and data symbol 0 of the slot after it is left out so that no vector is in flight.

A commit is requested from 1,000 to 40,000 cycles ahead of a boundary at least 8 slots after the previous one. Its
``SHADOW2`` write draws ``TRACK_EN``, ``WARM_SWEEPS`` (always a new value), ``REFRESH`` (half the time below the
largest warm count when that is 2 or more), ``CAPTURE_THR`` (the default of 218 half the time, else from 218 to
255, from 150 to 218 or from 0 to 100) and ``RESTART``. A second ``SHADOW2`` write follows in cycle ``B - 1`` (25%), ``B - 2``, ``B - 3``, ``B - 4``, ``B``,
``B + 1`` or 5 to 500 cycles ahead, and joins the epoch only from ``B - 3`` or earlier. ``SHADOW2`` is read back
after each write, in ``B - 1`` and from ``B`` on, against the register as the test keeps it: ``RESTART`` clears
at the boundary unless a write came in ``B - 2`` or ``B - 1``. A soft reset with no job or occasion in flight is
drawn in 30% of the slots. A complete set that still waits to go live is abandoned by it, and its write-backs stay,
so the next job of each subband can run warm from the V of a set that never went live.

Three cases are kept out of the draws: an occasion skipped for want of a bank, a restart committed while the block
is disabled and a change of ``ANT64``. The run fails if the model skips an occasion. A restart is also left out
when its pulse would meet a job window that the model cannot resolve, that is the job's averaging start, its
decision or its last V word.

Every report is checked as it is written (``watch_reports``): its header against the model's next report and its
address phase against the model's window, which runs to the opening of a closed port plus the time to write one
report. Every report header (warm and loss bits included), the eigenvalues, every beam bit for bit, the first beam of every
set on its cycle, ``ALARM_COUNT[16]`` and ``STATUS`` bit 16 are compared with the model. On the model's jobs the
test also checks two rules of the tracking section: the job after a lost one or after a cut write-back in the same
subband is cold, and a warm job with energy on a replaced channel loses track when ``CAPTURE_THR`` is 218 or
more. Some draws are forced so that a short run still sees each case: a replacement until the model has run a lost
job, with ``CAPTURE_THR`` at 150 or more until then, a new warm sweep count at every commit while the warm jobs have
run one count only, and a count that no warm job has run yet when there is one, a silent subband until it has run a no-energy job, a write-back
reset on the first occasions until one lands, a stall from the fourth occasion on, a restart in the first commit of
a run under 40 slots and a ``REFRESH`` below the count at its first chance. At the end the test prints what was
drawn and fails a run without cold, warm, lost and no-energy jobs, warm jobs of two sweep counts, a restart, a
replacement, a stall and a write-back reset. A run of 40 slots or more must also have every warm sweep count, two
commits, a ``REFRESH`` below the count, a second write after ``B - 3`` and an idle soft reset.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed
     - Slots
     - Make target
   * - ``sound_track_random_ul16_robin``
     - robin
     - 12
     - ``make test``
   * - ``sound_track_random_ul16_*``
     - kestrel, plover, dunlin
     - 60 each
     - ``make regress``

With the captured-energy test we ran the CI seed and the three regression seeds on UL16 through their make
targets, two at a time. The design and the model agree on every report, beam, alarm count and ``SHADOW2`` read in
all four. The CI seed, kestrel and dunlin pass. Plover fails its draw counts with no ``REFRESH`` below a warm
count, because commits 3 and 4 turned ``TRACK_EN`` off from slot 23 to slot 40, and is listed as a known failure.
The three regression seeds gave 134 cold, 60 warm and 19 lost jobs, 20 commits with 7 restarts and 14 channel
replacements.

Before the captured-energy test, with the angle threshold, the CI seed, the three regression seeds and bunting
(30 slots) ran with the draws of that release, and the three regression seeds gave:

.. list-table::
   :header-rows: 1

   * - Drawn or predicted
     - Count
   * - slots
     - 180
   * - cold, warm and lost jobs
     - 108, 86 and 39
   * - no-energy jobs
     - 13
   * - commits, with a restart
     - 21, 7
   * - channel replacements
     - 16
   * - report port stalls
     - 11
   * - soft resets in a write-back
     - 9
   * - idle soft resets, of them dropping a complete set
     - 30, 16

Earlier versions of the draws, which differed in the forced draws or in the test's own checks, ran 36 more runs of
12 to 60 slots. None showed a mismatch between the design and the model. Eleven failed only their draw counts (no
lost job, no no-energy job, a single warm sweep count or no ``REFRESH`` below the count), which led to the forced
draws above. The CI seed took 58 CPU seconds (user and system) and 39 s of wall time through ``make BUILD=<folder>
<folder>/test/sound_track_random_ul16_robin.rc`` at a load average of about 20 on the eight cores, and a run of 60
slots took 98 to 152 CPU seconds. At a load average of about 60 the same kind of run of 12 to 16 slots took up to
102 CPU seconds.

Soak
----

``sound_soak`` runs thousands of slots on UL16 at 24 PRBs. Every slot carries the data and sounding symbols of its
epoch's table (data in symbol 0, now and then in symbol 13, and at most one sounding symbol in between), and the
rest of the table is idle. Epochs with random ``D``, ``k``, sweeps, beam and subband counts, output shift and
symbol table are committed at random cycles. A quarter of the commit access phases fall exactly one cycle before a
slot boundary, a tenth each on the last cycle still taken and on the first one missed, and a quarter within 1,000
cycles ahead. The second frame and three frames in ten after it start with a missing, early or late pulse, the
others with an on-time pulse anywhere inside the tolerance window. Around a frame that starts out of time no
occasion and no commit is placed, so that no set or request is pending across a realignment. Every activation's
first beam is checked on its cycle, and every beam bit for bit, so a set used in part in any slot would show as a
mismatch. The eight seeds of ``make soak`` give 2,000 slots, 1,400 at 30 kHz and 600 at 15 kHz.

The symbols of a slot are planned in time order, because the UL driver plays each port in planning order and a
symbol planned late would be pushed out of its window. The soak also checks at the ports and registers:

* every planned sounding vector reaches the covariance store in the model, so that a stimulus that breaks the
  upstream contract fails as such and not only through the alarm counters,
* each report when its header is written: occasion, subband, sweeps, shift and flags against the model's next
  report, and its address phase against the model's window for that job, and a report still missing once its
  window has passed,
* ``ALARM_COUNT`` of ``deadline`` and ``no_bank`` once a slot, between the counts that the model says must and may
  have been reached by the access phase. The reads follow the random draws of the slot and are left out when the
  next slot has begun, so that they do not move the stimulus of a seed.

.. list-table::
   :header-rows: 1

   * - Run
     - Seed
     - Spacing
     - Slots
     - Make target
   * - ``sound_soak_ul16_short``
     - quince
     - 30 kHz
     - 60
     - ``make test``
   * - ``soak_ul16_30k_*``
     - alder, rowan, hornbeam, linden
     - 30 kHz
     - 350 each
     - ``make soak``
   * - ``soak_ul16_15k_*``
     - sorrel, teasel, yarrow, vetch
     - 15 kHz
     - 150 each
     - ``make soak``

The soak seeds with the symbols of a slot planned in time order gave:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
     - Occasions
     - Deadline alarms
     - Skipped for want of a bank
     - Wall time
   * - ``sound_soak_ul16_short`` (quince)
     - pass
     - 16
     - 0
     - 0
     - 120 s
   * - ``soak_ul16_30k_alder``
     - pass
     - 94
     - 5
     - 0
     - 411 s
   * - ``soak_ul16_30k_rowan``
     - pass
     - 109
     - 1
     - 0
     - 586 s
   * - ``soak_ul16_30k_hornbeam``
     - pass
     - 109
     - 5
     - 4
     - 421 s
   * - ``soak_ul16_30k_linden``
     - pass
     - 122
     - 4
     - 0
     - 559 s
   * - ``soak_ul16_15k_sorrel``
     - pass
     - 39
     - 2
     - 0
     - 387 s
   * - ``soak_ul16_15k_teasel``
     - pass
     - 43
     - 2
     - 0
     - 563 s
   * - ``soak_ul16_15k_yarrow``
     - pass
     - 41
     - 2
     - 1
     - 453 s
   * - ``soak_ul16_15k_vetch``
     - pass
     - 38
     - 0
     - 1
     - 453 s

The seeds yarrow, vetch and hornbeam also skip occasions for want of a bank. Hornbeam first failed with a model
error, because a bank release fell inside the 2,000-cycle window in which the model then placed the bank take of
occasion 28. It passes with the bank take placed at the first drain beat. Quince, hornbeam and
``sound_no_bank_ul16`` ran with that final model. The other seeds ran just before it and were not run again. The
new window lies inside the old one, so none of their skip decisions can change, but that is reasoning, not a run.

Limits
------

A frame wrap of the 10-bit frame number and a wrap of the 16-bit absolute slot number need more slots than the soak
runs and are not run here. The soak places no occasion or commit across a realignment.

Status
------

Every test of the table above passes in the simulator (``make test``, one test at a time), and so do the UL16
sounding tests and ``sound_accuracy_ul64`` with the floor and the report timing. Under Verilator, the UL16 builds
of ``commit_live_near``, ``commit_gap``, ``commit_before``, ``err_short_symbol`` and ``zero_weights`` pass and hit
the ``near``, ``far``, ``last_taken``, ``idle``, ``ul_sound`` and ``short_symbol`` bins. Under Verilator the 32
UL16 top-level and seven UL16 sounding runs of the full coverage set passed in its last recorded run, and with the
TRX16 and unit runs they hit every bin of the seven covergroups. The 26 runs of ``make coverage`` hit every bin as
well. The soak seeds were run one at a time with the rules of
``make test`` and ``make soak``, at most two together on a shared machine, with the results given under Soak. Every
beam beat of a passing run matched the model bit for bit. After the soak's stimulus fix and the changes to the
sounding model, every UL16 sounding test of ``make test``, ``sound_no_bank_ul16``, ``sound_accuracy_ul64``,
``sound_every_slot_ul64``, ``top_full_load_ul16``, ``trx_r5_single_ue`` and ``trx_r3_d4_alternate`` were run again
and pass. The other UL64 sounding tests, uplink tests and TRX64 tests, which also use the sounding model, were not
run again.

With the sounding model fed by the ingress model, the elastic buffer rule taken from the ingress section and the
drain-register wait of the MAC section, these runs pass: every UL16 sounding test of ``make test`` and
``sound_soak_ul16_short``, ``sound_accuracy_ul64``, ``sound_ant_change_ul64``, ``sound_ingress_errors_ul16`` and
``sound_ingress_errors_ul64``, ``sound_accuracy_trx64``, ``top_full_load``, ``top_full_load_ul16``,
``top_err_overrun``, ``top_err_missing_beat``, ``top_err_short_symbol``, ``top_err_tag_mismatch``,
``top_reset_soft_traffic``, ``top_full_load_trx64``, ``top_err_tag_mismatch_trx64``, ``top_err_overrun_trx64`` and
``top_reset_hw_traffic_trx64``. The two ingress error runs took 17 and about 125 to 170 s of CPU time. The other
UL64 sounding tests were not run again.

TRX64 downlink
--------------

The TRX testbench (``dv/top_trx``) drives the TRX64 build (64 antennas, 16 layers, 4 subbands) through its ports
only. It reuses the stimulus, monitors and models of the uplink and sounding testbenches and adds a DL layer
driver, a monitor of the four DL output ports and a DL model (``dv/model/cm_dl_pkg.sv``). The DL weights are never
taken from the design. Every test first runs a real sounding occasion, the sounding model predicts the weight set
and its go-live slot, and DL traffic starts once that set is live, so the precoded outputs are not zero.

The DL model follows the beat taken on ``s_dl`` in the cycle of its take. It places the beat on the DL timeline
(the UL timeline advanced by ``dl_advance`` normal symbols), runs the DL tag checks and the short-symbol timer,
drops a vector of a symbol whose type is not ``SYM_DL``, and otherwise computes every antenna of
``x = C conj(W) s`` bit for bit: the column sums over the first ``n_beam`` layers, rounding by ``12 + dl_shift``
and saturation, then the Q2.14 calibration factor of the vector's epoch with its own rounding and saturation. The
vector is due ``L_DL`` cycles after its take. The model's arithmetic is checked against hand-worked answers at the
start of every test.

The model also replays the MAC array scheduler to find the cycle in which the array takes each DL vector. A DL
vector is offered 3 cycles after its take, one a cycle at most, and at every free operation boundary a UL vector
goes first. The UL operations come from the uplink model, whose take cycle stands in for the UL offer, so the
replay sees the same choice at each boundary as the array. From the array take the model places the vector's
arrival at DL egress, ``L_PRECODE`` cycles later, and marks it late when that arrival leaves fewer than 4 cycles to
its due cycle. The scoreboard drops a late vector at its arrival and counts it with ``dl_egress_drop``. In a test
that predicts the output buffer, an on-time vector that arrives while 130 earlier vectors are held is dropped and
counted as well.

The model makes a set live at the DL boundary of its go-live slot, which comes first in TRX64. The sounding model
judges deadlines at UL boundaries, and the TRX environment judges each set again at the DL boundary, as the weights
section states. A set that completes between the DL and the UL boundary of its go-live slot raises ``deadline``
after the DL boundary and goes live for UL in that slot and for DL in the next, so DL vectors of that slot keep the
old set. A test fails its own set-up when the completion window of a set holds a DL boundary, and when an occasion
closes while an earlier set still waits for its DL go-live, because the sounding model does not hold that set's
bank until then.

Scoreboard and port checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The DL output monitor drives ``m_dl_tready`` of each port by its own pattern (always, random, or rare stalls,
plus one directed stall per port). A vector counts as seen once every active port has taken its beat. The
scoreboard then checks that all active ports presented it in the same cycle with the same tag and ``tlast``,
compares all 64 antennas, and checks the presentation cycle against the later of the due cycle and the cycle
after the previous vector's last take. The monitor also checks that ``tvalid`` never falls and the payload holds
until each port's transfer, and that unused ports present nothing. A test fails when fewer than 100 DL vectors
were compared, or when fewer than half of them (40% in ``trx_reset_hw``) are non-zero. The UL beams of these
tests are compared bit for bit as in the uplink testbench, but many of them come before the set is live in UL, so
the uplink floor of live non-zero beams is not applied to them and the DL floor stands in its place.

On ``s_dl`` the testbench checks that ``tready`` is low in every cycle that follows a cycle of the hold around a
UL sounding symbol (128 cycles before it to 128 cycles after it), in reset, in the first cycle after a hardware
reset and while the block is disabled. At the end of every test the four DL alarm counters and ``STATUS`` bits 12
to 15 are compared with the model, beside the checks of the uplink testbench.

Symbol pattern
~~~~~~~~~~~~~~

Unless a test says otherwise, the symbol table repeats five slots and ``dl_advance`` is 2.

.. list-table::
   :header-rows: 1

   * - Slot (modulo 5)
     - Symbols
   * - 0
     - UL data, UL sounding in symbol 3
   * - 1
     - UL data
   * - 2
     - DL
   * - 3
     - special: DL in 0 to 9, idle 10, UL data 11 and 13, UL sounding 12
   * - 4
     - DL

With this advance the first DL symbols of slot 2 run beside the last UL symbols of slot 1, and DL symbol 0 of slot
4 lies under the UL sounding symbol of the special slot. The occasion in slot 0 goes live at slot 2 with ``D`` = 2,
4 sweeps and 24 PRBs.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Checks
   * - ``trx_dl_random_ready``
     - alder
     - six DL symbols of slot 2, each port with its own random ``tready``, UL data beside the first two
   * - ``trx_dl_port_stalls``
     - aspen
     - rare short stalls on every port and one stall of 324 cycles (the absorbed length) on each port in turn,
       no loss
   * - ``trx_dl_errors``
     - rowan
     - one error per DL symbol: wrong slot, wrong symbol, subcarrier order, subcarrier past the range, ``tlast``
       early, decreasing subband, a symbol that ends short, then DL vectors in an idle, a UL data and a UL
       sounding symbol (``dl_sched_drop``); the alarm counters are read after every symbol
   * - ``trx_dl_overflow``
     - hazel
     - port 2 stalled for 2,000 cycles with no UL traffic near: 130 vectors held, later ones dropped and
       counted with ``dl_egress_drop``, the backlog then leaves in order
   * - ``trx_dl_long_stall``
     - sequoia
     - DL traffic in symbols 2 to 7 of slot 2 and port 2 stalled for 40,000 cycles from symbol 2 into symbol 5,
       the other ports ready: 130 vectors
       held, every later vector of the stall dropped as the model predicts and counted with ``dl_egress_drop``,
       the 130 complete in the cycles right after the stall, one a cycle, and every vector after the backlog is
       presented ``L_DL`` cycles after its take
   * - ``trx_cal_commit``
     - willow
     - a full calibration table of random factors (magnitude 0.5 to 1.5) and ``dl_shift`` 3 written and committed
       in DL symbol 4 of slot 2 while DL traffic runs: the rest of slot 2 keeps the old table, slot 3 uses the new
       one, and ``COMMIT.REQUEST`` clears at the DL boundary
   * - ``trx_switch_hold``
     - poplar
     - UL data and DL side by side at both switch points with UL bursts, UL sounding in the special slot, and DL
       symbol 0 of slot 4 under it: its vectors wait for the hold, and those taken after their symbol fail the
       position check
   * - ``trx_reset_hw``
     - yew
     - hardware reset in DL symbol 1 of slot 2 with a DL beat waiting: not taken in the first cycle after the
       release nor while disabled, taken within 4 cycles of the enable and counted as a tag error, then DL on
       the new alignment with zero weights and a reset calibration table
   * - ``trx_reset_soft``
     - holly
     - soft reset in DL symbol 1 of slot 2 with UL traffic and a vector held on port 1 across it: that vector
       leaves, nothing else of the symbol does, the waiting DL beat is taken in the cycle UL ``tready`` rises,
       and the traffic after it runs on the same weights
   * - ``trx_r3_d4_alternate``
     - maple
     - design review R3: ``D`` = 4 with occasions in slots 0 and 2; DL symbols 0 and 1 and UL symbol 3 of slot 4
       must run on set 0 alone, which occasion 2 must not have written (set 2 goes live at slot 6 in the model,
       which the run does not reach)
   * - ``trx_r3_d_lowered``
     - lime
     - design review R3: ``D`` = 3 for the occasion in slot 0, ``D`` = 2 committed from slot 1 for the occasion in
       slot 1, so both are due at slot 3; the newer set waits for its bank, raises ``deadline`` and goes live at
       slot 4 after set 0, checked on DL symbols 0 and 1 of slots 3 and 4
   * - ``trx_r5_single_ue``
     - cherry
     - design review R5: one UE with ``h_a = j^a`` and one layer; besides the bit-exact comparison every DL vector
       is projected through the channel and the gain must be within 0.2 dB of ``8 x 2^15 / 2^S``, which
       ``conj(W)`` gives and ``W`` would not
   * - ``trx_r7_soft_reset_split``
     - elder
     - design review R7: soft reset between the DL and the UL activation of a set, which ends live in both
       directions (a UL vector of slot 1 taken after the reset already uses it, as the weights section states),
       then an occasion in slot 2 that goes live at slot 4 in both directions on time
   * - ``trx_realign_early_dl``
     - hawthorn
     - design review S6: ``DL_ADVANCE`` 0, UL sounding in symbol 0 of slot 0, and an early frame pulse at
       ``pulse_offset`` 2 that cuts DL symbol 5 of slot 2 while its source sends a burst of 22 vectors. The
       sounding symbol of the new frame arrives from its first cycle at one vector every 4 cycles without skew,
       so the DL vectors still in the DL ingress wait for the whole symbol. Every DL vector is checked, the late
       ones must be dropped and counted with ``dl_egress_drop`` (read after the sounding symbol and at the end),
       the cut symbol gives one ``dl_underrun``, and DL symbol 2 of the new slot 0 follows on time
   * - ``trx_realign_late_dl``
     - blackthorn
     - the same with a late pulse at ``pulse_offset`` 4 that cuts DL symbol 2 of slot 0 (zero weights), and
       whose restarted slot 0 sounds the set that DL symbols 0 and 1 of slot 2 use
   * - ``trx_dl_drain_wait``
     - rowan
     - the early realignment of ``trx_realign_early_dl``, with a sounding symbol that jumps from subcarrier 3 to
       subband 1 and after two vectors to subband 2. The first vector after each jump fails the UL tag check, so
       the run of subband 1 keeps one vector and the vector that ends it waits for the drain registers while DL
       vectors are offered. Every DL vector and ``dl_egress_drop`` is compared with the model, and the test fails
       unless the model idles the array in that wait with a DL vector offered and a vector held by it is late. A
       model that takes DL during the wait predicts the two held vectors on time and fails against the design
   * - ``trx_dl_drain_limit`` (TRX16)
     - rowan
     - the same realignment, with a sounding symbol in order whose subband tags give a run of 17 vectors of
       subband 0 and then one vector each of subbands 1, 2 and 3, so the last two wait for the drain registers
       right after a short dense stretch. A UL vector in the cut DL symbol costs the array a single cycle and
       moves the DL takes by one against the UL ones. One held DL vector is taken by the array 114 cycles after
       its beat, the last cycle still on time, and must be presented. The test fails unless the model has such a
       vector. With the drain registers freed one cycle later in the model the design presents the vectors that
       the model calls late, so the test tells the two apart
   * - ``trx_dl_drain_past`` (TRX16)
     - rowan
     - as ``trx_dl_drain_limit`` with a run of 21 vectors, one wait and no UL vector in the DL symbol. Two held
       vectors are taken 115 cycles after their beats, one cycle past the limit, and must be dropped and counted
       with ``dl_egress_drop``. The test fails unless the model has such a vector
   * - ``trx_long_disable_soft_reset``
     - linden
     - design review S12 and X3: DL symbol 3 of slot 2 ends in a burst of 22 vectors, and ``CTRL.ENABLE`` is
       cleared for 2^16 + 32 cycles right after it, with at least 4 DL vectors held in front of the array. The
       disable flushes them and every vector behind the array that is not yet presented, ``s_dl_tready`` must
       stay low, and ``CTRL`` must read 0 once the flush has ended. A soft reset written in the middle of the
       disable changes nothing. The block is then enabled on a new frame, DL symbols 8 and 9 of slot 0 run on
       the weights that stayed live, and no vector taken before the disable may be presented
   * - ``trx_long_disable_no_soft_reset``
     - linden
     - the same without the soft reset in the disable, which release 1.1 needed. Since the flush no held vector
       may leave, and the DL outputs must match the model with no DL alarm
   * - ``trx_track_deadline_advance7``
     - sloe
     - the deadline with tracking at ``DL_ADVANCE`` 7 (below). Every set goes live at ``n + 2`` in both directions
       and no ``deadline`` is raised
   * - ``trx_track_deadline_advance8``
     - sloe
     - the same stimulus at ``DL_ADVANCE`` 8. The four warm jobs miss the DL boundary of slot 6, so ``deadline``
       is raised once and that set goes live for UL at slot 6 and for DL at slot 7
   * - ``trx_cal_strobe``
     - aspen
     - every calibration entry written with ``apb_pstrb`` 0xF and random factors while disabled, then the
       entries of subband 0 written again with the strobes 0x0, 0x1, 0x3, 0x8 and 0xC on antennas 0 to 4 and
       random strobes on the rest. The model keeps the bytes of the low lanes (registers section, APB
       transfers). One subband sounds in slot 0 and goes live at slot 2, every DL vector of slot 2 and of
       symbols 0 to 2 of slot 3 is compared, and a second write with random strobes in DL symbol 4 of slot 2
       is committed from slot 3. The test fails unless some antenna of the build keeps a byte that the new
       value would change
   * - ``trx_disable_edge``
     - wren
     - ``sound_disable_edge`` on the TRX build with ``DL_ADVANCE`` 0, so the DL slot and symbol starts of the
       first frame start and of the natural boundary fall in the same cycle as the UL ones. DL symbols 2 and 3
       of slot 0 run before each natural boundary and after the last enable, ``s_dl_tready`` must stay low
       through each flush, and ``ABS_SLOT`` must show the same number in both halves

The uplink tests run unchanged on TRX64 through two thin top modules (``tb_ul_trx``, ``tb_sound_trx``) that
instantiate the TRX64 build with the DL ports idle and check that no DL beat is presented. Every ``dv/top``
entry and every ``dv/top_sound`` scenario has a ``_trx64`` entry in ``make test-trx-full``. ``make test`` runs
``top_full_load`` on TRX64, and ``make regress`` adds ``top_err_tag_mismatch``, ``sound_accuracy`` and
``top_reset_hw_traffic`` besides the whole of ``make test-trx-full``, because a TRX64 run of the simulator takes
two to three times as long as a UL64 run and the full set takes about two CPU hours (Uplink tests on TRX64, below).

Deadline with tracking at the DL limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At 64 antennas and 30 kHz a warm job of 3 sweeps (19,404 cycles) is longer than a cold job of 4 sweeps (16,947),
the only such pairing in the programmable ranges. A set of ``k`` warm and ``4 - k`` cold jobs then completes
``69,779 + 2,457 k`` cycles after the UL boundary into ``n + 1`` (selector section, Deadline with tracking), and
the DL boundary into ``n + 2`` comes ``184,320 - 13,152 DL_ADVANCE`` cycles after it. ``dv/scripts/dl_deadline_table.py``
recomputes both deadline tables of the selector section from the job counts and the hand-offs, compares them with
the rows printed there, fails on any difference, and lists the mixes:

.. list-table::
   :header-rows: 1

   * - Warm jobs
     - Set complete
     - ``DL_ADVANCE`` 7 (boundary at 92,256)
     - ``DL_ADVANCE`` 8 (boundary at 79,104)
   * - 3
     - 77,150
     - meets by 15,106
     - meets by 1,954
   * - 4
     - 79,607
     - meets by 12,649
     - misses by 503

The two tests run the same stimulus and differ only in ``DL_ADVANCE``. We sound the full band of 273 PRBs with
``k = 3``, ``D = 2``, 4 cold and 3 warm sweeps, in symbol 3 of slots 0, 2 and 4. Subband 3 is silent in the first
occasion, so its V valid flag stays clear, and the occasions run the jobs ``cccc``, ``wwwc`` and ``wwww``. DL
symbol 5 of slots 2 and 4 to 7 carries a full symbol of DL vectors, and UL data runs in the last symbol before and
the first two symbols of each go-live slot. ``CAPTURE_THR`` is 0, so that no job can lose track, because with the
angle test of release 1.1 the first warm job after a cold start of 4 sweeps lost track on subband 2 (seed sloe),
which turned the next job cold and changed the mix. The loss flags are still compared with the model. Both tests
pass with the captured-energy test.

Besides the checks of every TRX test, each run checks:

* the model's jobs and keep mask against the pattern above, and its go-live slots in both directions and its
  ``deadline`` against the table,
* that the weights of occasions 2 and 4 differ, so that a DL vector precoded with the wrong set fails,
* ``ALARM_COUNT`` of ``deadline`` 400 cycles before and 400 cycles after the DL boundary of slot 6, against the
  model's window,
* ``irq`` with only the ``deadline`` bit in ``IRQ_ENABLE``: it must stay low at ``DL_ADVANCE`` 7 and rise once,
  inside the model's window, at 8,
* the address phase of each set's last report against the model's completion window.

Both tests pass on commit 5580319, which adds them. We ran each on its own with
``make BUILD=<folder> <folder>/test/NAME.rc``, two at a time on a shared machine with a load average of about 65 on
its eight cores. Earlier runs of the same stimulus at a lower load took 147 and 142 CPU seconds.

.. list-table::
   :header-rows: 1

   * - Test
     - Last report of occasion 4
     - Go-live of occasion 4
     - ``deadline``
     - DL vectors compared
     - CPU s
   * - ``trx_track_deadline_advance7``
     - 79,609 cycles after the UL boundary into slot 5, model window 79,580 to 81,316
     - slot 6, both directions
     - none
     - 16,380
     - 200
   * - ``trx_track_deadline_advance8``
     - the same
     - slot 6 for UL, slot 7 for DL
     - once, ``irq`` 3 cycles after the DL boundary of slot 6
     - 16,380
     - 207

The address phase of the last report comes 79,609 cycles after the UL boundary. That is the set completion of
the selector section (79,607 cycles) and the two cycles from the last weight write to ``m_axi_awvalid`` (selector
section, Report and Job cycle count), so the set misses the DL boundary at ``DL_ADVANCE`` 8 by 503 cycles.

The DL comparison tells the two sets apart. With the model's DL delay removed, the run at ``DL_ADVANCE`` 8 fails
from the first DL vector of slot 6 (subcarrier 0 of subband 0, antenna 0 expected I -10802 Q -9819 from occasion
4, seen I -10935 Q -9774 from occasion 2). With both model changes the 13 UL16 tracking tests,
``sound_track_cycles_ul64``, ``sound_track_deadline_ul64``, ``trx_r3_d_lowered`` (whose late set now has its
alarm window at the DL boundary), ``trx_r3_d_lowered_trx16`` and ``trx_r7_soft_reset_split_trx16`` pass. The other TRX tests and the other UL64 and TRX64 tracking entries were not
run again.

Release 1.2 makes UL take a set only after DL has taken it, so a set late for DL only is late in both directions
(weights section, Deadline alarm). The TRX environment now moves such a set's go-live slot to its DL slot for both
directions, and ``trx_track_deadline_advance8`` expects occasion 4 live at slot 7 in both directions with one
``deadline`` pulse. On the release 1.1 weight store of this branch the run fails only on the 6,552 UL beams of slot
6, which that store builds from occasion 4, while the model, the DL comparison (16,380 vectors, no mismatch), the
report window and ``irq`` agree. Both tests pass on the release 1.2 weight store (CI and the regression).

Cover points
~~~~~~~~~~~~

``cg_symbol`` is sampled for every planned DL symbol as well, with the type of its table entry, so the TRX run
hits the DL bin (and the idle bin through ``trx_dl_errors``). ``cg_dl_error`` has a bin for every injected DL
error kind, and ``cg_dl_ready`` a bin for each DL port pattern, sampled for every active port at the end of each
test. They are collected in Verilator like the others.

``make coverage-full`` runs the twelve tests of the table on a 16-antenna TRX build (one DL port, four layers),
built with ``+define+CM_N_ANT=16``, because the 64-antenna build is too large to compile in Verilator within the
target, and ``make coverage`` runs six of them. At that size the stall tests stall the one port there is.

Results
~~~~~~~

We ran every TRX test once with ``make test-NAME`` on the TRX64 build, two at a time on a shared machine. Each
compared every DL vector that the model predicts, with its cycle, and every beam beat.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - DL vectors compared
     - DL alarms counted and matched
   * - ``trx_dl_random_ready``
     - pass
     - 1,728
     - none
   * - ``trx_dl_port_stalls``
     - pass
     - 1,728
     - none
   * - ``trx_dl_errors``
     - pass
     - 2,730
     - 9 ``dl_tag_error``, 5 ``dl_underrun``, 864 ``dl_sched_drop``
   * - ``trx_dl_overflow``
     - pass
     - 426
     - 150 ``dl_egress_drop``
   * - ``trx_dl_long_stall``
     - pass
     - 829
     - 899 ``dl_egress_drop``
   * - ``trx_cal_commit``
     - pass
     - 4,896
     - none
   * - ``trx_switch_hold``
     - pass
     - 1,752
     - 264 ``dl_tag_error`` (vectors held past their symbol)
   * - ``trx_reset_hw``
     - pass
     - 685
     - 1 ``dl_tag_error`` and 1 ``dl_underrun`` (the beat held through the reset, taken before the frame pulse)
   * - ``trx_reset_soft``
     - pass
     - 1,114
     - 1 ``dl_tag_error`` (the first beat after the reset is not subcarrier 0)
   * - ``trx_r3_d4_alternate``
     - pass
     - 576
     - none
   * - ``trx_r3_d_lowered``
     - pass
     - 1,152
     - none (one ``deadline``)
   * - ``trx_r5_single_ue``
     - pass, gain 16.000 against 16.000
     - 1,152
     - none
   * - ``trx_r7_soft_reset_split``
     - pass
     - 1,119
     - 1 ``dl_tag_error``
   * - ``trx_realign_early_dl``
     - pass
     - 735
     - 2 ``dl_egress_drop`` (vectors left behind the sounding vectors), 1 ``dl_underrun`` (the cut symbol)
   * - ``trx_realign_late_dl``
     - pass
     - 735
     - 1 ``dl_egress_drop``, 1 ``dl_underrun``
   * - ``trx_long_disable_soft_reset``
     - pass
     - 1,146 (6 vectors held and discarded by the soft reset)
     - none
   * - ``trx_long_disable_no_soft_reset``
     - pass
     - 1,152 (6 stale vectors presented 2^16 + 128 cycles after their take)
     - none
   * - ``trx_dl_drain_wait``
     - pass
     - 735
     - 2 ``dl_egress_drop`` (both held by a drain wait of 129 boundaries), 1 ``dl_underrun``

Every compared DL vector was non-zero except the 288 that ``trx_reset_hw`` sends after the hardware reset, when the
weights are zero again, and the 159 of the cut symbol of ``trx_realign_late_dl``, which come before the first set.
On the egress units that still compared 16-bit due cycles after a stall, ``trx_dl_long_stall`` and
``egress_long_stall`` on UL16 failed: nothing was presented for about 25,500 cycles after the stall while arriving
vectors were dropped. Before the late drop, the realignment tests failed because the vectors left behind the
sounding vectors were presented about 1,000 cycles after their due cycle without an alarm. Three runs ended at the
900-second limit of the regression while the
machine was short of memory, and the simulator reported an internal fault and restarted at a lower optimization
level in two of them. ``trx_cal_commit`` passed in 120 seconds when run again. ``trx_reset_soft``,
``trx_r7_soft_reset_split`` and ``trx_reset_hw`` were rerun with ``TEST_TIMEOUT=1800`` and took 56, 368 and 98
seconds.

Uplink tests on TRX64
~~~~~~~~~~~~~~~~~~~~~

``make regress`` ran every entry again on commit d273bcc, whose RTL has the egress due pointer, the late DL drop
and the alarm stretcher fix, and every entry passed. That run passed all 248 tests of the regression, 0 failed, in
2,032 s of wall time and 12,118 CPU seconds on eight cores, beside a coverage run for its first 22 minutes. The
table below is of the earlier run. We ran all 51 entries of ``make test-trx-full`` on live weights, on the RTL of
commit 7c5001e with the testbench fix of commit db671c8 described below. The uplink entries were run again after that fix, and the table gives those runs.
Every uplink entry but one had passed before the fix as well. Each entry was run by the rule that
``make test-trx-full`` runs for it, ``make BUILD=build/trx-full build/trx-full/test/NAME.rc``, with
``TEST_TIMEOUT=3600``, the simulator on one thread and at most three runs at a time. The egress units change after
this run (a long-stall fix), so these results hold for the egress of that commit. CPU time is the user and system
time of the run. The machine was shared, with a load average of 13 to 53 on its eight cores, so the wall time is
only a guide. ``sound_d_lowered_trx64`` was stopped for 130 s of its wall time while two reruns below ran.

==================================== ====== ====== ======
Entry                                Result  CPU s Wall s
==================================== ====== ====== ======
``top_full_load_trx64``              pass    104     80
``top_full_load_random_ready_trx64`` pass     56     51
``top_full_load_stalls_trx64``       pass     55     48
``top_ant32_trx64``                  pass    104    102
``top_prb24_trx64``                  pass     39     58
``top_scs15_trx64``                  pass     92     96
``top_full_scale_trx64``             pass    119     90
``top_random_config_trx64``          pass     88     63
``top_commit_before_trx64``          pass     94     95
``top_commit_late_trx64``            pass    106     68
``top_apb_rules_trx64``              pass    116     67
``top_err_subcarrier_trx64``         pass    112     65
``top_err_subband_trx64``            pass     97     58
``top_err_symbol_trx64``             pass    109     76
``top_err_slot_trx64``               pass     59     42
``top_err_missing_beat_trx64``       pass     98     46
``top_err_short_symbol_trx64``       pass     82     65
``top_err_overrun_trx64``            pass     94     60
``top_err_tag_mismatch_trx64``       pass    136     85
``top_pulse_late_trx64``             pass    208    145
``top_pulse_early_trx64``            pass    124     68
``top_reset_soft_idle_trx64``        pass     52     40
``top_reset_soft_traffic_trx64``     pass     88     41
``top_reset_hw_idle_trx64``          pass    119     57
``top_reset_hw_traffic_trx64``       pass     50     24
``top_egress_stall_trx64``           pass    153     52
``top_report_axi_error_trx64``       pass    132     54
``top_report_ring_full_trx64``       pass     55     44
``top_full_load_random_state_trx64`` pass     69     75
``sound_accuracy_trx64``             pass    151    300
``sound_symbol13_trx64``             pass    107    326
``sound_sweeps10_trx64``             pass    146    417
``sound_d4_alternate_trx64``         pass    304    531
``sound_d_lowered_trx64``            pass    210    497
``sound_every_slot_trx64``           pass    105    309
``sound_prb24_full_trx64``           pass    113    204
``sound_no_energy_trx64``            pass    190    369
``sound_keep_all_trx64``             pass    184    307
``sound_repeated_trx64``             pass    135    167
``sound_full_scale_trx64``           pass     51    110
``sound_reset_hw_avg_trx64``         pass    102    116
``sound_reset_hw_jacobi_trx64``      pass    112    113
``sound_reset_soft_avg_trx64``       pass     72    139
``sound_reset_soft_jacobi_trx64``    pass    197    133
``sound_pulse_late_trx64``           pass    196    184
``sound_pulse_early_trx64``          pass    203    151
``sound_pulse_missing_trx64``        pass    167    148
``sound_random_amber_trx64``         pass    505    517
``sound_random_damson_trx64``        pass    498    630
``sound_random_fig_trx64``           pass    370    549
``sound_ant_change_trx64``           pass    136     85
==================================== ====== ====== ======

Every entry passes, and together they took 7,063 CPU seconds (about two hours). Every uplink entry compared every
beam beat with the model without a mismatch (1,152 to 13,104 beats an entry). Every beat built from live weights was
non-zero, and only the beats after the hardware reset of ``top_reset_hw_idle_trx64`` and
``top_reset_hw_traffic_trx64`` came from the zero weights that the reset leaves. Every sounding entry made the same
checks as on UL64.

``top_full_load_random_state_trx64`` failed on its first run with the random start of seed 7. At the first clock
edge, with ``rst_n`` already low, the RAM check ``a_address_range`` of ``u_cov_store.g_kind[2].g_half[1].u_ram`` saw
an enabled access to address 318 of a 260-word RAM. The random start had left both flops of the reset synchronizer
at zero, so the internal reset was low from time zero and had no falling edge. Every flop behind it kept its random
state until the first clock edge cleared it, and the RAM enables and addresses of the covariance store were taken
from that state. In silicon the reset acts on its level, and the rule of the interface specification (Clock and
reset) that the assertion of ``rst_n`` takes effect at once holds, so the fault is the testbench's. ``tb_ul_trx``
now starts the synchronizer released, so that the fall of ``rst_n`` before the first edge reaches every flop at
once. The entry then passed (the table gives that run), and so did its UL64 twin ``top_full_load_random_state``
(55 s and 60 CPU seconds). The UL64 testbench now starts the synchronizer released in the same way. Its netlist
build (``CM_TB_NETLIST``, set in ``dv/gate/tb_top_gate.f``) leaves the synchronizer as the draw leaves it, because
the netlist has no flop of that name. Its Verilator build first did the same, but Verilator forces a flop by name
as well: in a small case with the same synchronizer and ``+verilator+rand+reset+2`` the forced start reset a
downstream register at the fall of the reset, where without it the register kept its random value up to the first
clock edge in four of six seeds. The Verilator build now forces the synchronizer too, and the coverage run
``top_ul16_full_load_larch_random_start`` passed with it (``make coverage-run-top_ul16_full_load_larch_random_start``).

``top_prb24_trx64`` had earlier run past a 2,400-second limit without a result. Here it passed twice, in 33 s and
58 s. Run alone with a monitor of the cycle count and of the beats at the ports, it advanced steadily through the
bring-up, the sounding occasion, the weights and the traffic, and ended a little after cycle 560,000. A run with the
simulator's default thread count, held to two cores, passed in 59 s. We found no hang in the design or the testbench
and could not reproduce the time-out. The earlier run used the default thread count on a machine short of memory,
where the simulator restarted other runs at a lower optimization level (above), but its cause is not established.

Limits
~~~~~~

Only ``trx_realign_early_dl``, ``trx_realign_late_dl``, ``trx_dl_drain_wait`` and the two TRX16 tests of the
late limit across a drain wait realign the frame with DL traffic. The array take of a DL vector is not visible at the ports, so the late drop rests on the model's replay of
the scheduler, which takes the UL run-closing cycle and the drain stall from the uplink model. The output-buffer drop is
predicted only in the tests that stall a port for long. The hold is checked as a window in which ``tready`` must be low, but a cycle
of ``tready`` low outside it (a full DL ingress) is only counted and reported.

Tracking unit and chain tests
-----------------------------

Below the top level, tracking is verified by unit benches and by a chain of the real job units, each against
expected values that never come from the design. The top-level tracking tests are listed with the sounding tests.

* ``tb_track`` (``dv/track``) drives ``cm_track`` alone, with the normalizer's beats in their order and a
  testbench array in place of the eigenvector array, with two cycles of read latency. The model
  (``cm_track_model``) computes ``A0`` exactly as the tracking section gives it, and ``track_model`` compares it
  with ``Vt^H Rn Vt`` in real arithmetic, within half an LSB of ``A0`` plus the rounding of ``T`` summed over the
  column of ``V``.
  ``tb_track`` also sums the model's ``A0`` diagonal over a random stored mask of up to 16 positions (none, and all
  16 at full scale, among them) and compares it with ``trk_sel_energy`` from the cycle after each warm start. The
  value must then hold through cold jobs and write-backs until the next warm job's first beat.
* The Jacobi benches run warm jobs from a ``V`` loaded by rows, bit-exact against the Jacobi model. The core bench
  applies the capture test at the reset ``CAPTURE_THR`` to the loaded ``A0`` and the model's final diagonal, with
  the mask of the cold job's ``L`` dominant positions.
* ``tb_subspace_sel`` (``dv/selector``) drives the selector alone. Its jobs take four kinds in turn: cold with an
  ``E_prev`` that would flag, warm exactly at the threshold, warm one LSB below it, and warm with any ``E_prev``
  and threshold. ``E_best`` is summed from the bench's own sort over a stored count that differs from the beam
  count. The count and threshold are random before the selector's start, so a value taken early shows.
* ``tb_job_chain`` (``dv/selector``) with ``+track`` runs the real covariance store, normalizer, sequencer and
  selector, with testbench arrays in place of the transform, the Jacobi array and the eigenvector array. The
  testbench keeps ``V`` at the identity, so a warm job loads the normalized matrix unchanged ``C_trk`` cycles after
  the normalizer's start, and its stand-in transform sums the loaded diagonal over ``seq_trk_mask``. Each subband's
  diagonal is large on a set of ``N_BEAM + N_BEAM/4 + 1`` positions within 2% of each other, and a replaced
  channel moves that set by ``N/2``. A model of the sequencer's tracking rules, written from the tracking section,
  keeps the V valid flags, the clear-pending bit, the counts and the stored mask and count from the sequencer's
  inputs and predicts every decision and every capture test. It takes the skip mark from the covariance section:
  a ``no_bank`` alarm marks the next occasion that the testbench sends, and a soft reset before it drops the
  mark.
* ``tb_track_chain`` (``dv/track_chain``) runs the real normalizer, transform, Jacobi array, eigenvector array and
  selector through chains of cold and warm jobs. Every job's weights are compared bit for bit with the Jacobi job
  model, and a NumPy script checks each job against ``numpy.linalg.eigh`` of its average and every stored ``V``
  against the unitarity bound.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
     - Checks
   * - ``track_ul64_random_alder``, ``track_ul64_random_birch``, ``track_ul16``, ``track_ul16_random_cedar``
     - random matrices and ``V``, UL64 and UL16
     - every ``A0`` beat (row, column group and value), exactly the beat count, one ``trk_jac_start`` with the warm
       sweep count and ``trk_jac_warm``, the ``N`` eigenvector load rows, the same cycle count for every matrix,
       cold jobs passed through in the same cycle, ``E_prev`` of every warm job and its hold
   * - ``track_ul64_directed``
     - identity, permutation and random unitary ``V``, full-scale and zero ``Rn``
     - as above
   * - ``track_ul64_extreme_v``
     - every ``V`` entry at (-2^31, -2^31) with ``Rn`` at both ends of the word
     - the phase 2 sum of 2^73 exact (design review, W10)
   * - ``track_ul64_active_32``
     - 32 antennas on the 64-antenna build, ``Rn`` zero outside its top-left 32 x 32 block
     - every ``A0`` beat as above
   * - ``track_ul64_subbands``, ``track_ul16_random_state``
     - four subbands interleaved, and the same from a random start state
     - V store addressing, a write-back read back by the next warm job of its subband
   * - ``track_ul64_soft_reset``
     - soft reset in phase 1, in phase 2 and in a write-back
     - no V store write after the reset, and the next job correct
   * - ``track_ul64_hardware_reset``
     - hardware reset in phase 2 of a warm job and in a write-back, each followed by a cold job in the first cycle
       after it
     - no output after the reset, the cold job passed through, and the next warm job correct from the stored ``V``
   * - ``sva_track_ul16``, ``sva_track_ul64``, ``sva_track_sound_ul16``
     - every ``tb_track`` case at UL16, the soft reset case at UL64, and ``sound_soft_reset_newest`` on UL16, where
       tracking stays off and every job writes its ``V`` back
     - the V store properties of the transform (``dv/formal/cm_track_store_sva.sv``) bound into the run: one
       access a cycle, writes only in a write-back and reads only in a warm job, each to the rows of its own
       subband, and no write after a soft reset
   * - ``selector_ul64``, ``selector_ul16``
     - ties, random and extreme diagonals, no energy, no beams, a held report, soft resets
     - ``sel_seq_loss`` and the header's ``track_loss`` against the exact compare, at and one LSB below the
       threshold, and ``sel_seq_mask`` against the positions of beams 0 to ``L - 1``, with the done
   * - ``jacobi_warm_ul16``, ``jacobi_warm_ul64``
     - a warm start from a ``V`` loaded by rows, every row read back, on the same average and on a replaced one
     - the warm sweeps against the model, and the capture test at the reset threshold kept on the same average
       and lost on the replaced one
   * - ``track_chain_sweep1_ul64``, ``track_chain_sweep3_ul64``, ``track_chain_ul16``
     - one cold job, then eight warm jobs at 64 antennas, at one sweep and 0.5 degrees a move on a flat floor or
       at three sweeps and 2 degrees on a sample floor, and 256 warm jobs at one sweep and 0.5 degrees on a sample
       floor at 16 antennas
     - bit-exact weights, the accuracy targets, the unitarity bound, ``E_prev`` from the transform, the
       selector's mask and loss against the test computed from the transform model's ``A0`` and the model's
       sorted eigenvalues, and no tracking loss
   * - ``track_chain_sweep1_flat_ul64``, ``track_chain_sweep1_sample_ul64``, ``track_chain_sweep3_flat_ul64``,
       ``track_chain_sweep3_sample_ul64``
     - the same over 256 warm jobs at 64 antennas and ``L = 16``, with a flat and a sample-covariance floor
       (regression only)
     - as above, which measures the warm accuracy targets
   * - ``track_chain_replaced_ul64``
     - the channel replaced by an unrelated one
     - loss flagged on the first warm job and the next job cold
   * - ``job_chain_track_ul16``, ``job_chain_track_ul64`` (regression only)
     - 72 jobs through every decision and clear event: warm jobs, ``TRACK_EN`` clear, AVG restart, V valid clear,
       the refresh count and ``REFRESH`` lowered below it, restarts after the decision, in the decision cycle and in
       the cycle of a write-back end, replaced channels, soft resets in an averaging pass, in a write-back and in
       the selection of a job on a replaced channel, a skipped occasion with warm jobs of the occasions before it
       and a cold first occasion after it, a hardware reset with V valid set, a warm job without energy, the beam
       count raised and lowered between warm jobs on a stationary channel and lowered with a replaced one, and a
       replacement at ``CAPTURE_THR`` 0
     - ``seq_trk_warm``, ``seq_trk_subband``, ``seq_trk_sweeps`` and ``seq_trk_mask`` in every cycle from the first
       beat to the Jacobi start, ``seq_sel_warm`` and ``seq_sel_sweeps`` with the selector's start,
       ``seq_sel_count`` and ``seq_sel_capture_thr`` from the start to the done, ``sel_seq_mask`` and
       ``sel_seq_loss`` with the done, the header's ``warm``, ``track_loss`` and ``sweeps``, one ``track_loss``
       alarm in the cycle after the done of each loss, ``seq_trk_wb_start`` two cycles after the last weight write
       of every job with energy and never otherwise, and at least one case of every decision and clear kind and of
       each beam count case
   * - ``track_study_sweep1_flat``, ``track_study_sweep1_sample``, ``track_study_sweep3_flat``,
       ``track_study_sweep3_sample``, and the same with ``_ul16_`` and ``_ant32_`` after ``track_study``
     - the job model alone over 256 warm jobs at 64 and 16 antennas and on 32 antennas of the 64-antenna build
       (regression only)
     - the ``A0`` error of the transform, the unitarity of every stored ``V`` and no tracking loss at the default
       ``CAPTURE_THR``
   * - ``track_study_sweep3_sample_2n`` and its ``_ul16_`` and ``_ant32_`` forms
     - as ``track_study_sweep3_sample`` on a floor of ``2N`` snapshots (regression only)
     - as above (design review, W13)
   * - ``track_capture_stationary_*``
     - the job model on a stationary channel drawn from ``2N`` snapshots an occasion at ``k = 0``, its weakest
       dominant eigenvalue at ``1 + sqrt(N/K)`` over the floor, 32 occasions
     - no tracking loss
   * - ``track_capture_replaced_k0_*``, ``track_capture_replaced_k1_*``, ``track_capture_replaced_k3_*``
     - the job model with the channel replaced at occasion 8, at ``k = 0``, 1 and 3, with named seeds and at
       three sizes
     - no loss before the replacement, the first loss on the warm job of the replacement at ``k = 0`` and 1 and
       none at ``k = 3``
   * - ``track_capture_stationary_equal_ul16``
     - as ``track_capture_stationary_ul16`` with four equal dominant eigenvalues 1.75 over the floor
     - no tracking loss, which fails as a known failure (design review, X5)

The ``track_study_*`` and ``track_capture_*`` runs print ``E_prev / E_best`` of every warm job, and
``dv/scripts/track_study.py --capture`` derives the default ``CAPTURE_THR`` from their logs (tracking section,
Default threshold). The UL16 forms of ``track_capture_*`` run in CI.

The sequencer's tracking rules are stated once, in ``dv/formal/cm_vvalid_sva.sv``. It holds the port model
``cm_job_seq_model`` and checks the decision, the counts, the V valid flags, the alarm, the stored mask and count
and the capture inputs of the selector in every cycle. ``rtl/cm_chk.f`` and the job chain bind it into every
simulation that holds the sequencer, and the proof ``cm_vvalid`` reads the same file and binds it into the
sequencer it proves.

The covergroup ``cg_track`` (``dv/coverage/cm_track_cov.sv``) is bound into the sequencer and sampled at each
decision, each clear event and each warm job's selector done. A cold decision counts under the first reason that
holds, in the order of the table.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
   * - ``cg_track``
     - the decision: ``warm``, and cold with ``TRACK_EN`` clear (``cold_disabled``), in the first occasion after a
       skip (``cold_marked``), after an AVG restart (``cold_avg_restart``), with V valid clear (``cold_no_v``) or
       at the refresh count (``cold_refresh``)
   * - ``cg_track``
     - the clear event: hardware reset with a V valid flag set (``hw_reset``), AVG valid clear (``avg_clear``),
       soft reset in a write-back, which interrupts it (``wback_soft_reset``), restart (``restart``) and tracking
       loss (``loss``)
   * - ``cg_track``
     - the capture test of a warm job, kept (``kept``) or lost (``lost``), and its beam count against the stored
       count: the same (``same``), raised (``raised``) or lowered (``lowered``)

CI and the regression
---------------------

``make regress`` runs every test of ``dv/tests.mk`` and every entry of ``make test-trx-full``, each once and in its
present form, with the batching and reports of ``make test``, in its own folder (``$(BUILD)/regress``). It runs
outside CI, and we run it once in full on the final RTL before a release.

For release 1.0, ``make regress`` ran on commit 3f0013b, whose RTL is the release RTL, and all 258 tests passed,
0 failed, every entry of ``make test-trx-full`` among them. It shared the machine with the release synthesis,
layout and gate-level runs. The first invocation, with three jobs, was stopped after 50 minutes and 13 passed
tests to free memory, and the run was resumed by its own ``test-groups`` step with six jobs in the same folder,
which kept the finished groups and ran the rest in 111 minutes of wall time and 25,530 CPU seconds. Those CPU
seconds are about twice what the same tests take on an idle machine, because every core was shared. Later
commits change the testbenches and checkers only: the BUILD register is compared at full width, the covariance
store's checker follows one guard per slot start, and the new sounding tests check exact counts. The CI list ran
with those changes in the release's ``make ci``, and ``sound_late_drain_ul64`` and ``sound_soft_reset_newest_ul64``
passed with them on their own. The other UL64 and TRX64 entries that only the regression runs were not run
again with them.

After the tracking change, which touched the job sequencer, the covariance store, control, timing and the
selector, we ran the eleven regression-only entries below on commit d9518df, whose checkers include the new
RESTART, AVG valid and loss-flag properties. They ran as ``make test-groups`` with ``TEST_LIST`` set to their
names and ``TEST_GROUP_SECONDS=100000``, so that each of their four builds compiled once, with two jobs on a
machine shared at a load of 5 to 26. All eleven passed, and the table gives that run. A wall time is that of the
test's row in its batch, and the first row of a batch includes the compile of its build. The same entries had
passed on commits 7a01a43 and aaa67a6, and passed again on ad5dfc8 with its sequencer and transform checkers. On 7a01a43 the three entries with a check after the run first failed that
check, because the batch runner left a dump written by an absolute path inside its own folder. The runner now
copies such files back. The other entries that only the regression runs were not part of these runs.

======================================== ======= ======
Entry                                    Result  Wall s
======================================== ======= ======
``sound_symbol13_ul64``                  pass    136
``sound_prb24_full_ul64``                pass    138
``sound_every_slot_ul64``                pass    335
``sound_soft_reset_newest_ul64``         pass    153
``sound_late_drain_ul64``                pass    113
``sound_ingress_errors_ul64``            pass    221
``sound_accuracy_trx64``                 pass    232
``top_err_tag_mismatch_trx64``           pass    107
``top_reset_hw_traffic_trx64``           pass    146
``timing_trx_seed_one``                  pass    184
``timing_trx_seed_seven``                pass     96
======================================== ======= ======

After the TRX environment began to judge a set's deadline at the DL boundary, we ran the twelve TRX64 entries
``trx_dl_errors``, ``trx_switch_hold``, ``trx_reset_hw``, ``trx_r3_d4_alternate``, ``trx_cal_commit``,
``trx_dl_overflow``, ``trx_reset_soft``, ``trx_dl_port_stalls``, ``trx_r7_soft_reset_split``, ``trx_dl_drain_wait``,
``trx_long_disable_soft_reset`` and ``trx_long_disable_no_soft_reset`` on commit 66c00fb, each by its
``$(BUILD)/test/<name>.rc`` target with three jobs beside a ``make ci``. All twelve passed.

The release 1.2 tests of the flush on disable and of superseded sets were written against the specification
before the RTL of either change was on this branch, whose RTL is that of release 1.1. We ran each by its
``make test-NAME`` target, one or two at a time on a shared machine. On this branch the three UL16 CI tests
``sound_flush_cov_ul16``, ``sound_supersede_stall_ul16`` and ``sound_late_pulse_ul16`` (11 to 29 CPU seconds),
the TRX16 twins of both long-disable tests, ``sound_flush_ant_change_ul64`` (212 s),
``trx_track_deadline_advance8`` (224 s), ``sound_ant_change_ul64`` (250 s), ``sound_track_ant_change_ul64`` (211
s) and ``sound_track_ant_pending_ul64`` (142 s) fail as ``dv/known_failures.txt`` describes, with no model error.
The other 55 UL16 sounding and tracking tests and TRX16 tests of the CI list pass on this branch with the changed
models, among them ``sound_track_ant_change_ul16``, ``sound_track_restart_disabled_ul16`` and
``sound_track_restart_settings_ul16``, which disable through the flush. To check the tests against the design they
are written for, we merged the units of each change into a scratch copy of this branch and ran the tests there:

* with the flush on disable of commit 592ca51, ``sound_flush_cov_ul16`` (10 CPU seconds), the TRX16 twins of
  ``trx_long_disable_no_soft_reset`` (11 s) and ``trx_long_disable_soft_reset`` (15 s) and
  ``sound_track_ant_pending_ul64`` (138 s) pass,
* with the supersede, the DL-before-UL order and the retire of commit 06a0552, ``sound_supersede_stall_ul16`` (20
  s), ``sound_late_pulse_ul16`` (25 s), ``sound_supersede_stall_ul64`` (246 s), ``sound_supersede_stall_trx64``
  (167 s), ``sound_late_pulse_ul64`` (158 s), ``sound_late_pulse_trx64`` (154 s), ``sound_ant_change_ul64`` (261
  s), ``sound_track_ant_change_ul64`` (242 s), ``trx_track_deadline_advance8`` (150 s) and the eleven other TRX16
  twins of the CI list, which judge the DL deadline by the new rule, pass.

The two changes both edit the control unit, and their merge does not resolve without reading its RTL. Commit
d79c112 carries both, with the other release 1.2 work, and this branch merges with it with conflicts in four
documents only. On that scratch merge all 70 UL16 sounding and tracking tests and TRX16 tests of the CI list pass,
the three new UL16 tests among them (12 to 16 CPU seconds), and so do:

* ``sound_flush_ant_change_ul64`` (171 s) and ``sound_flush_ant_change_trx64`` (166 s),
* ``sound_track_ant_pending_ul64`` (127 s) and ``sound_track_ant_pending_trx64`` (151 s),
* ``sound_ant_change_ul64`` (166 s), ``trx_long_disable_no_soft_reset`` (97 s) and
  ``trx_long_disable_soft_reset`` (97 s),
* ``sound_supersede_stall_trx64`` (178 s), ``sound_late_pulse_trx64`` (182 s), ``sound_track_ant_change_trx64``
  (257 s), ``trx_track_deadline_advance7`` (177 s) and ``trx_track_deadline_advance8`` (180 s).

``sound_late_pulse`` passes there without the realignment call that the sounding model gained with that commit,
which the test should use in place of its own removal of the open occasion. The TRX64 tests of the CI list were
not run with the new models.

On the RTL of the disable, report port and calibration mends (commit b74d68d, whose later commits change only
documents), the clean-clone ``make ci`` passed all 246 tests of the CI list, and these regression-only entries
passed by their own targets: ``trx_disable_edge`` and ``trx_cal_strobe`` (before the final test commits of their
branch), ``trx_long_disable_soft_reset``, ``trx_long_disable_no_soft_reset`` and ``sound_flush_ant_change_trx64``.
The other UL64 and TRX64 entries were not run on it.

``make test``, and so ``make ci``, runs the CI list (``CI_TESTS`` in ``dv/tests.mk``). That is every test of
``dv/tests.mk`` except the ones in the table below, which only ``make regress`` runs, and a test added to the
regression joins it. The CI list keeps at least one self-checking top-level test for every feature, error, reset
and backpressure case, and it measures every target of the requirements at the size they give. So ``top_full_load``
and ``top_full_load_stalls`` (the UL64 acceptance), ``top_ant32``, ``sound_accuracy_ul64``, ``sound_sweeps10_ul64``,
``sound_ant_change_ul64``, ``jacobi_core_ul64``, ``mac_ul64``, ``trx_dl_random_ready``, ``trx_r5_single_ue`` and
``top_full_load_trx64`` stay in it at full size. The tracking targets are the exception. The one-sweep target of
16,000 cycles at 64 antennas is checked only by ``sound_track_cycles_ul64``, and the warm accuracy targets over 256
warm jobs at 64 antennas only by the four ``TRACK_CHAIN_LONG`` runs, all in the regression. In CI,
``track_chain_sweep1_ul64`` and ``track_chain_sweep3_ul64`` check the accuracy targets over eight warm jobs.

Most other top-level tests run in CI as a twin on 16 antennas. A twin gives the same stimulus and checks to the
UL16 build, or to the 16-antenna TRX build with its one DL port, through ``+define+CM_N_ANT=16``, and it takes
about a tenth of the CPU time of its UL64 or TRX64 entry. It is named after its entry with ``_ul16`` or ``_trx16``
appended, and it belongs to the regression as well.

The clean-clone ``make ci`` of the README (``.ci/run``) on commit 96d9a0f passed all 152 tests of the CI list,
the ``test`` jobs ending 380 s after the start on eight cores. Before the long-stall, realignment and sounding-error tests joined
it, one run of ``make test`` with three jobs on a shared machine passed its 136 tests in 1,832 CPU seconds (1,624
user and 208 system). Every twin also passed once on its own. Alone, the five UL64 ``dv/top`` tests we timed took
85 to 124 CPU seconds, the UL16 twins 5 to 23, the TRX16 twins 8 to 14 and the UL64 sounding tests 93 to 197.

.. list-table::
   :header-rows: 1

   * - Only in ``make regress``
     - In CI instead
   * - every ``dv/top`` entry except ``top_full_load``, ``top_full_load_stalls``, ``top_ant32`` and
       ``top_full_load_ul16`` (31 UL64 tests, ``TOP_UL16_TWINS``)
     - the UL16 twin of each, for example ``top_commit_live_near_ul16`` for ``top_commit_live_near``
   * - ``trx_dl_port_stalls``, ``trx_dl_errors``, ``trx_dl_overflow``, ``trx_cal_commit``, ``trx_switch_hold``,
       ``trx_reset_hw``, ``trx_reset_soft``, ``trx_r3_d4_alternate``, ``trx_r3_d_lowered``,
       ``trx_r7_soft_reset_split``, ``trx_long_disable_soft_reset``, ``trx_long_disable_no_soft_reset``,
       ``trx_dl_drain_wait``, ``trx_cal_strobe`` and ``trx_disable_edge`` (``TRX16_TWINS``)
     - the TRX16 twin of each. With one DL port, the stall of each port in turn in ``trx_dl_port_stalls_trx16``
       stalls that port alone, and ``trx_dl_random_ready`` keeps a ``tready`` pattern of its own on each of the four
       TRX64 ports
   * - ``sound_symbol13_ul64``, ``sound_prb24_full_ul64``, ``sound_every_slot_ul64``,
       ``sound_soft_reset_newest_ul64``, ``sound_late_drain_ul64``, ``sound_ingress_errors_ul64``
     - the UL16 entries of the same scenarios
   * - ``top_err_tag_mismatch_trx64``, ``top_reset_hw_traffic_trx64``, ``sound_accuracy_trx64``
     - ``top_err_tag_mismatch_ul16``, ``top_reset_hw_traffic_ul16`` and ``sound_accuracy_ul64``, with
       ``top_full_load_trx64`` and the TRX tests on the TRX64 build
   * - ``timing_trx_seed_one``
     - ``sva_timing``, which runs the same seed and stimulus with the bound properties
   * - ``timing_trx_seed_seven``
     - ``sva_timing`` (a second seed)
   * - the UL64 and TRX64 entries of the top-level tracking tests (``TRACK_UL64_CASES`` and
       ``TRACK_TRX64_CASES``, for example ``sound_track_loss_trx64``)
     - the UL16 entry of each case. The one-sweep target of 16,000 cycles has none
   * - ``sound_track_ant_pending_ul64`` and ``sound_track_ant_pending_trx64``
     - none at the top level, because UL16 ignores ``ANT64``. The antenna change case of ``covariance_ul64`` checks
       the abandon in the covariance store
   * - ``sound_track_ant32_ul64`` and ``sound_track_ant32_trx64``
     - none, because UL16 has no 32-antenna run
   * - ``track_chain_sweep1_flat_ul64``, ``track_chain_sweep1_sample_ul64``, ``track_chain_sweep3_flat_ul64`` and
       ``track_chain_sweep3_sample_ul64`` (``TRACK_CHAIN_LONG``)
     - ``track_chain_sweep1_ul64`` and ``track_chain_sweep3_ul64``, at one and three sweeps over eight warm jobs,
       and ``track_chain_ul16`` over 256 at 16 antennas
   * - the 15 ``track_study_*`` runs (``TRACK_STUDY``)
     - none, because the study runs the job model alone. ``track_model`` checks the transform model against real
       arithmetic
   * - the ``track_capture_*`` runs at 64 antennas and on 32 antennas
     - their ``_ul16`` forms
   * - ``trx_track_deadline_advance7`` and ``trx_track_deadline_advance8``
     - none, because the DL deadline table is set at 64 antennas and 30 kHz and has no 16-antenna form. Each run
       took 142 to 207 CPU seconds, over the 90 that a new CI test may take
   * - ``sound_flush_ant_change_ul64`` and ``sound_flush_ant_change_trx64``
     - none at the top level, because UL16 ignores ``ANT64``. ``sound_flush_cov_ul16`` checks the flush itself
   * - ``sound_supersede_stall_ul64``, ``sound_supersede_stall_trx64``, ``sound_late_pulse_ul64`` and
       ``sound_late_pulse_trx64``
     - ``sound_supersede_stall_ul16`` and ``sound_late_pulse_ul16``
   * - the other 47 entries of ``make test-trx-full``
     - their UL64 and UL16 entries
