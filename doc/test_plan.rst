Top-level test plan
===================

The top-level testbench drives ``cm_top`` through its ports only. A transaction-level model of the uplink chain,
written from the interface specification, predicts every beam beat bit for bit with the cycle in which it is
presented, and every alarm that the control unit must count. The scoreboard compares each beam beat in order
(tag, ``tlast``, all ``N_BEAM`` beams and the presentation cycle) and fails a test that compared none.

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
   * - frame pulse generator
     - pulses at chosen cycles (on time, early, late or none)
   * - scoreboard
     - in-order comparison of beam beats against the model, with the stall rule applied to the presentation cycle

Stimulus comes from the testbench's own generator, seeded from a readable seed name (``+SEED=amber``), so a seed
gives the same stimulus in both simulators. The model sits in ``dv/model`` and holds the air-interface timing
(frame start at pulse plus offset plus 5, symbol and slot lengths, absolute slots, epochs and the commit rule),
ingress deskew, tag checks, short symbols and the elastic buffer, the scheduler timing, the combine arithmetic and
the egress due cycle.

To keep a run short, every test starts its traffic from the first frame pulse after enable and runs a few symbols.
The default is symbols 12 and 13 of slot 0 and symbols 0 and 1 of slot 1, so that the traffic crosses a slot
boundary. ``+FIRST_SYMBOL=n`` and ``+SYMBOLS=n`` move and size the window.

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
   * - ``report_axi_error``
     - quill
     - sounding in symbol 12 of slot 0, one job and one report per subband, every write response SLVERR:
       ``axi_error`` once per report, the write pointer still advances, header fields
   * - ``report_ring_full``
     - quill
     - the same occasion with a ring of 2 slots: the first report is written, the others are dropped with
       ``report_drop``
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
     - a second pulse outside the window in slot 0 (late, slot 0 restarts, no boundary) and in slot 1 (early,
       forced boundary), ``ABS_SLOT``, ``POSITION``, the alarm counts, and traffic on the new alignment, whose
       first vector starts a new symbol at the tag check because it carries the realignment mark
   * - ``reset_hw_idle``, ``reset_hw_traffic``
     - juniper
     - hardware reset between symbols and in mid-symbol, an APB read and a UL beat in the first cycle after the
       release (the beat must not be taken, the read waits for ``pready``), reset values, clean traffic after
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

Cover points
------------

The cover points are covergroups of the environment, collected in Verilator.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
   * - ``cg_symbol``
     - symbol type of every planned symbol: idle, UL data, UL sounding, DL
   * - ``cg_error``
     - every injected error kind
   * - ``cg_backpressure``
     - beam ``tready`` always high, random, long stalls
   * - ``cg_commit``
     - commit access phase relative to the slot boundary: the last cycle still taken (3 before), the first cycle
       missed (2 before), within one cycle of it, further ahead
   * - ``cg_reset``
     - hardware and soft reset, each idle and in mid-traffic

Limits
------

The model of this testbench has no sounding path, and it never takes weights from the design. Every test here
therefore runs while all weights are zero, and a report test stops its UL traffic before the set of its occasion
can go live. In the report tests we check the number of reports, their ring addresses, the header fields that do
not depend on the decomposition (slot, frame, subband, sweeps and flags) and the alarm counts, but not the
exponent or the eigenvalues.

Live weights, their activation cycle and the reports in full are checked in the sounding testbench
(``dv/top_sound``), which predicts the weights with the sounding model:

* ``sound_accuracy`` and ``sound_symbol13`` check the first beam built from a new set on its predicted cycle and
  every later beam bit for bit, with the eigenvalues of every report.
* ``sound_every_slot``, ``sound_d4_alternate`` and ``sound_d_lowered`` check activation order and bank ownership.
* ``sound_random`` commits random output shifts, beam counts and delays while sets are live.
* ``sound_report_stall`` holds ``awready``, ``wready`` and ``bvalid`` low for two job lengths from the middle of
  the first job of an occasion. The first record waits in the selector, the second job holds its weights back
  until the writer has taken it, and the model delays the job timing by the same rule. Every report, every
  beam on the new weights and the set completion window are checked, and the test fails if no job waited.

No test commits a new output shift and beam count 3 cycles before a slot boundary with the last vectors of the
previous slot in flight and live weights. ``commit_before`` covers that boundary with the symbol table only.

The 8-slot commit spacing, a missing pulse, an on-time pulse and a frame wrap need more than a frame of
simulation and are not run here.
