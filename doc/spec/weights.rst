Weight store
------------

The weight store (``cm_weight_store``) holds the combining and precoding weights. Every subband has two banks, 0
and 1, each of ``N_BEAM`` beams by ``N_ANT`` antennas of Q1.15 complex weights, in flops beside the array because
the array reads a whole half bank in every cycle. A pointer per subband and direction names the active bank. A new
weight set is written into the inactive banks by the subspace selector and becomes active on an exact slot
boundary of each direction, in band, so that no vector is ever combined or precoded with a mix of two sets. In
TRX64 the store also keeps the reciprocity calibration table.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``sel_ws_wr_valid``
     - in
     - 1
     - write one beam
   * - ``sel_ws_wr_subband``, ``sel_ws_wr_bank``, ``sel_ws_wr_beam``
     - in
     - 2, 1, 4
     - where it goes
   * - ``sel_ws_wr_weights``
     - in
     - ``N_ANT`` x 32
     - weight of antenna ``a`` at bits [32a+31:32a]
   * - ``ctl_ws_cal_wr_valid``, ``ctl_ws_cal_antenna``, ``ctl_ws_cal_subband``, ``ctl_ws_cal_data``
     - in
     - 1, 6, 2, 32
     - write one entry of the shadow calibration table (Q2.14, I in [15:0], Q in [31:16])
   * - ``ctl_ws_cal_strobe``
     - in
     - 4
     - byte lanes of the entry that the write updates, the ``apb_pstrb`` of the ``CAL_DATA`` write
   * - ``mac_ws_rd_valid``, ``mac_ws_rd_subband``, ``mac_ws_rd_abs_slot``, ``mac_ws_rd_half``
     - in
     - 1, 2, 16, 1
     - read request of the MAC array
   * - ``mac_ws_rd_dir``
     - in
     - ``cm_dir_e``
     - direction of the vector that reads (ignored in the UL builds)
   * - ``ws_mac_weight``
     - out
     - ``N_BEAM`` x ``N_ANT/2`` x 32
     - valid two cycles after the request: beam ``b``, column ``c`` is antenna ``half*N_ANT/2 + c``
   * - ``ws_mac_cal``
     - out
     - ``N_ANT/2`` x 32
     - calibration of the same columns, subband and epoch, with the same latency (1.0 in the UL builds)
   * - ``mac_ws_ul_idle``, ``mac_ws_dl_idle``
     - in
     - 1, 1
     - no vector of that direction is offered or in the array
   * - ``tim_ws_ul_slot_valid``, ``tim_ws_ul_abs_slot``
     - in
     - 1, 16
     - pulse in the first cycle of each UL slot, with that slot's absolute number
   * - ``tim_ws_dl_slot_start``, ``tim_ws_dl_abs_slot``
     - in
     - 1, 16
     - the same for the DL timeline
   * - ``tim_ws_epoch_commit``, ``tim_ws_epoch_retire``
     - in
     - 1, 1
     - pulse in the first cycle that shows the epoch registers loaded by a commit or by the retirement of cur
   * - ``tim_all_ul_epoch_next``
     - in
     - ``cm_epoch_t``
     - the next configuration epoch, for its ``first_slot``
   * - ``ctl_all_enable``
     - in
     - 1
     - enable bit of the block
   * - ``seq_ws_job_valid``, ``seq_ws_job_abs_slot``, ``seq_ws_job_d_delay``
     - in
     - 1, 16, 3
     - a job starts, with its occasion slot and the ``D`` of the occasion's epoch
   * - ``ws_seq_bank_free``, ``ws_seq_bank``
     - out
     - 4, 4
     - per subband: a job may write now, and the bank it must write
   * - ``seq_ws_set_valid``, ``seq_ws_set_abs_slot``, ``seq_ws_set_d_delay``
     - in
     - 1, 16, 3
     - the occasion's last job has written its last beam
   * - ``seq_ws_set_mask``, ``seq_ws_set_keep``
     - in
     - 4, 4
     - subbands that had a job, and those of them that keep their previous weights
   * - ``seq_ws_bank_wait``
     - in
     - 1
     - a job with energy is at its bank wait (sequencer in ``SEQ_BANK``)
   * - ``ctl_all_ant_change``
     - in
     - 1
     - ``ANT64`` changed, one cycle (UL64 and TRX64)
   * - ``ws_ctl_alarm``
     - out
     - ``cm_alarm_t``
     - ``deadline`` pulses once for a late set and once more if it is superseded
   * - ``ws_ctl_superseded``
     - out
     - 1
     - a late set was superseded, one cycle, counted in ``SUPERSEDED``
   * - ``ws_ctl_quiet``
     - out
     - 1
     - soft reset has taken effect

The store also has ``clk``, ``rst_n`` and ``ctl_all_soft_reset``. The parameter ``TRX_EN`` builds the DL pointers
and the calibration tables. In the UL builds the DL inputs, the calibration writes, the epoch pulses and the enable
bit are unused, and every read gets the UL pointers. The control never pulses ``ctl_all_ant_change`` in UL16, which
ignores ``ANT64``.

Reset state and writes
~~~~~~~~~~~~~~~~~~~~~~

After hardware reset every pointer names bank 0 and every bank reads as zero, so every beam is zero until the first
set goes live. A bank reads as zero until its first write, so the weight flops themselves need no reset.

The selector writes one beam a cycle. A job writes every beam of its subband (beams at or past its beam count as
zero) into the bank that ``ws_seq_bank`` names. A write to the active bank of any direction, or to the bank of a
pending set, is an error that the checker reports. It cannot happen when the sequencer starts a job only while
``ws_seq_bank_free`` is high for its subband.

Reads
~~~~~

A request in cycle ``r`` gets its weights and calibration in cycle ``r + 2``. The outputs hold their values until
the next result. In cycle ``r`` the store registers the pointer of the request's direction, the go-live decision,
the comparisons of the request's slot with the boundary and the switch record, and the epoch choice for the
calibration. In cycle ``r + 1`` it forms the bank select from those flops and drives the multiplexer over the 16
half banks of the subbands (16,384 bits in UL64), whose result is registered into ``ws_mac_weight``, and reads the
calibration row. A request may be made in every cycle.

Everything the bank choice depends on is sampled in the request cycle, so a switch in a later cycle does not
affect it. The old bank of a switch is released only by a request that no longer reads it, or by an idle array, and its
next write comes from a job that is tens of thousands of cycles long, so the second stage never reads a bank
that is being written.

Weight sets
~~~~~~~~~~~

A weight set is the result of one sounding occasion, one job per subband. The store learns of a set when its first
job starts (``seq_ws_job_valid``) and the set is complete when the sequencer pulses ``seq_ws_set_valid`` after the
last beam of the last job. ``seq_ws_set_mask`` lists the subbands that had a job and ``seq_ws_set_keep`` those with
no sounding energy, which keep their previous weights. The set switches the subbands in ``mask & ~keep``. The
go-live slot of a set is its occasion slot plus ``D``, where ``D`` (2 to 4) is that of the occasion's epoch.

The sequencer must pulse ``seq_ws_set_valid`` for a set before it starts the first job of the next set. At most one
complete set waits to go live at any time. A set that keeps every subband switches nothing and is dropped at
completion. Its jobs wrote no bank, so it may complete while an older set is still waiting, and the older set is
not disturbed.

Activation
~~~~~~~~~~

Each direction has its own pointers, its own record of the last switch and its own release. Activation is decided
at each slot boundary of a direction, in the cycle of its pulse with the new slot ``s``. A complete set that is not
yet live in that direction goes live there if ``s - (occasion + D)`` is non-negative as a 16-bit signed number.
Going live flips the pointer of every switched subband of that direction and records the switch slot ``L = s`` and
the switched subbands. A set that completes in the cycle of a boundary pulse is seen at the next boundary of each
direction.

In TRX64 the UL direction takes a set only after DL has taken it, at an earlier DL boundary or at a DL boundary
pulse in the same cycle. A set on time therefore goes live at the DL boundary of slot ``occasion + D`` and at the
UL boundary of the same slot, ``dl_advance`` symbols later, and no set is ever live for UL and not for DL. The
pointers differ only between the DL and the UL boundary of one slot, which is less than a slot apart. A late set
follows the same order (Deadline alarm).

The switch is applied in band. A read request of direction ``d`` for subband ``sb`` and absolute slot ``n`` gets
the bank

* named by the pointer of ``d``, if ``sb`` was not switched at the last boundary of ``d`` or ``n - L`` is
  non-negative;
* the other bank (the previous set), if ``sb`` was switched and ``n - L`` is negative.

A read in the cycle of the boundary pulse already sees that boundary's switch. So every vector of slot ``L`` and
later uses the new set on every subband, and a vector of an older slot still in the ingress buffer or the array
uses the old one. The record of the last switch is dropped at the next slot boundary of the direction.

The old bank stays owned until every older-slot vector of the direction has left the array. The store releases it
at the first cycle after the boundary in which a read request of that direction with ``n - L`` non-negative is seen
or the direction's idle input is high. It never waits for a new vector, so sounding in every slot with ``D = 2``
keeps up. Note that a job writes its first beam tens of thousands of cycles after it starts, long after the last
older-slot vector has read the released bank.

A realignment can pulse ``tim_ws_dl_slot_start`` with a number that the DL timeline has already entered, one lower
after a late frame pulse and then the same number again. The store takes a DL pulse as a boundary only when its
number is after the last DL number taken (``n - last`` between 1 and 2^15 - 1), or when it is the first pulse
since the enable bit was set. A repeated number is ignored. It decides no activation, keeps the switch record, so
DL vectors stamped with the older number still get the old set, and releases nothing. The old bank is still owned
in that window, because the set is not yet live for UL, whose boundary into that slot comes later.

Bank ownership
~~~~~~~~~~~~~~

A set owns its banks from its first write until it is live in every direction and the old banks are released in
every direction. ``ws_seq_bank_free`` is high for subband ``sb`` when no complete set is waiting, the old bank of
``sb`` is released in every direction and the directions agree on the pointer of ``sb``. ``ws_seq_bank`` is the
bank that no pointer names. Both are decoded from flops and change in the cycle after a set completion, a switch or
a release.

Because a complete set blocks every later job until it is live everywhere or superseded, sets go live in occasion
order whatever ``D`` was programmed. With ``D = 4`` and an occasion every two slots, occasion ``n+2`` waits for set ``n`` to go live
at the UL boundary of slot ``n+4`` before it writes. With ``D`` lowered between occasions, the newer set waits
behind the older one.

Deadline alarm
~~~~~~~~~~~~~~

The deadline is judged at the go-live boundary of the leading direction, DL in TRX64 and UL otherwise. A set that
is not complete there is late and pulses ``deadline`` once, in the cycle after that boundary's pulse. If the set's
first job starts after its go-live slot has begun on the leading timeline, the alarm pulses in the cycle after that
job start instead. The store keeps a late flag with the set.

A late set goes live at the first leading boundary after it completes, and in TRX64 at the UL boundary of the same
slot. A set that completes between the DL and the UL boundary of its go-live slot ``n + D`` is late for DL only.
It is late like any other: it does not go live for UL at ``n + D``, although it is complete by then, and it goes
live in both directions in slot ``n + D + 1``, unless it is superseded before the DL boundary of that slot. The
UL vectors of slot ``n + D`` therefore still use the previous set. This keeps the two directions in order, which
the argument below needs.

Superseding a late set
~~~~~~~~~~~~~~~~~~~~~~

A job that has finished its decomposition waits in ``SEQ_BANK`` until ``ws_seq_bank_free`` is high for its
subband, and the sequencer shows this wait on ``seq_ws_bank_wait`` (a job with no energy writes no bank and does
not raise it). Because a complete set blocks the writes of every subband until it is live everywhere, a waiting
job needs a bank that the pending set holds whichever subbands that set switches.

The store supersedes the pending set in a cycle ``t`` in which all of these hold:

* ``seq_ws_bank_wait`` is high,
* a complete set is pending, is live in no direction and carries the late flag,
* no boundary pulse of ``t`` makes that set live in any direction,
* ``ctl_all_soft_reset`` and ``ctl_all_ant_change`` are low.

The whole set is abandoned at the end of cycle ``t``, every subband of it, and no pointer moves. In cycle
``t + 1`` the store pulses ``deadline`` once more and ``ws_ctl_superseded`` once, and the control counts the
second in ``SUPERSEDED`` (registers section). A superseded set has therefore given two ``deadline`` pulses, one
when it was late and one when it was abandoned. ``ws_seq_bank_free`` rises in cycle ``t + 1`` when the old banks
of the previous switch are released in every direction, otherwise at their release, and ``ws_seq_bank`` then names
the bank that the abandoned set had written, so the job overwrites it. The supersede pulse never falls in the same
cycle as another ``deadline`` pulse, because the building set's job start is not late in the cycle of a bank wait
and a leading boundary that would judge it makes the pending set live instead.

A set that is live in one direction is never superseded, so no set is ever torn across the directions. In TRX64
this can only be a set live for DL between the DL and the UL boundary of one slot, and the job then waits for that
UL boundary. A set that is not late is never superseded either, and the job waits for it to go live, as before.
Subbands that the next set keeps (no sounding energy) keep the weights of the last set that went live, not those
of the superseded one.

Sounding every slot cannot lock into lateness
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Take sounding in every slot at ``D`` = 2, with a configuration inside the deadline table of the selector section,
so that a set whose jobs start when its occasion closes and never wait is complete before the leading boundary of
its go-live slot. Let ``T`` be the cycles from the close of an occasion to the end of the last write-back of its
jobs when they neither start late nor wait. The set is complete ``C_wb`` cycles before that end, so inside the
table ``T`` is less than a slot minus 2,048 cycles plus ``C_wb`` in the UL builds, and the same minus
``DL_ADVANCE`` symbols in TRX64.

Lateness can pass from set ``k`` to set ``k + 1`` only through a bank wait of a job of ``k + 1`` or through the
sequencer, which starts the jobs of ``k + 1`` only after the last write-back of ``k``. The first job of occasion
``k + 1`` starts after its occasion closes, which is after the UL boundary of slot ``k + 2``, so set ``k`` has by
then either gone live everywhere or missed its go-live slot. The bank waits are therefore short:

* a set live everywhere leaves only the release of its old banks, which the first read of the new slot or an idle
  array gives within the ingress latency,
* a late set live nowhere is superseded in the first cycle of the wait,
* in TRX64 a set live for DL only is live for UL at the next UL boundary, at most ``DL_ADVANCE`` symbols later.
  Without the order rule a set late for DL only would be live for UL and not for DL, the job would wait for the
  next DL boundary, its own set would then be late for DL in turn, and so on in every slot.

Only the first job of an occasion can wait, because the set it waits for is live everywhere or gone by the end
of the wait. Let ``E`` be the cycles by which the jobs of an occasion start later than they would without a
backlog. The next occasion closes one slot later, so its ``E`` is at most ``E + T`` plus the wait, less a slot, or
zero. With the bounds above ``E`` falls in every slot by at least 2,048 cycles less ``C_wb`` and the release, in
the UL builds and in TRX64, until it is zero, however large a disturbance (an early frame pulse, a long report
stall) made it. From then on every set is complete on time and goes live in its go-live slot in both
directions. Each set in between is on time, late or superseded, and a superseded set costs
no wait. Neither direction can therefore lock into lateness, and the deadline alarm stops once the backlog is
gone. With sounding every other slot or less often the next occasion closes a slot later still, and the argument
holds with more margin. Outside the table it does not hold, and the selector section (Activation deadline) gives
the outcome.

Soft reset
~~~~~~~~~~

The first cycle of a soft reset is handled in two steps, in this order:

#. A boundary pulse in that cycle decides activation as in any other cycle. A set that goes live there flips the
   pointers of that direction and records the switch.
#. A set that is now live in one direction only is made live in the other, with no switch record. A set that is
   live in no direction, whether it is still being written or complete, is abandoned and its banks become free.

The two directions therefore never stay on different sets, and no job waits for a bank that no set will release.
A set due at the DL boundary pulse that falls in the first cycle of a soft reset goes live in both directions in
that cycle, as it would have done had the pulse come one cycle earlier. Vectors of a caught-up direction that are
stamped with an older slot and arrive after the soft reset use the new set. From the second cycle of the soft reset
no set is pending, so a later boundary pulse switches nothing. Pointers, bank contents and the loaded state of every
bank are kept. The store raises ``ws_ctl_quiet`` in the cycle after soft reset is seen. Clearing ``CTRL.ENABLE``
starts a soft reset (registers section, Enable and disable), so a disable abandons sets in the same way.

Antenna count change
~~~~~~~~~~~~~~~~~~~~

A change of ``ANT64`` retires the active weights. The control pulses ``ctl_all_ant_change`` for one cycle ``c``, the
first cycle that shows the new value, and only while the block is disabled (registers section, Enable and
disable). At the end of cycle ``c`` the store marks every bank of every subband as not loaded, so a read requested
in cycle ``c + 1`` or later gets zero weights, and it handles its sets as in the first cycle of a soft reset. The
flush of the disable has normally abandoned them already. Pointers, the switch records and the calibration tables
are kept.

A bank is loaded again by its first write, so a subband stays at zero until a set that switches it goes live,
and only vectors stamped with that set's slot or later use it. In UL64 the beams are zero, and in TRX64 also the
DL antenna outputs, until the first set of the new count is live. A subband that this set keeps for want of
sounding energy stays at zero until a later set switches it.

Calibration table
~~~~~~~~~~~~~~~~~

In TRX64 the store keeps one Q2.14 complex coefficient per antenna and subband in three tables: the shadow table,
which takes the register writes, and the tables of the next and the current configuration epoch. Every entry of
all three resets to 1.0 (``0x0000_4000``). A write updates the byte lanes of the entry whose bit of
``ctl_ws_cal_strobe`` is set, and the other lanes keep their value. A write to an antenna at or above ``N_ANT`` is
ignored.

.. list-table::
   :header-rows: 1

   * - Condition in cycle ``t``
     - Next table at ``t + 1``
     - Current table at ``t + 1``
   * - enable bit clear
     - shadow
     - shadow
   * - ``tim_ws_epoch_commit``
     - shadow
     - next
   * - ``tim_ws_epoch_retire``
     - unchanged
     - next
   * - otherwise
     - unchanged
     - unchanged

The tables read the shadow as it was before a write in the same cycle, so a calibration write that reaches the
store in the cycle of the commit pulse goes into the following epoch. Because the control unit registers each
write once, this matches the commit timing of the timing section.

The pulses come in the first cycle that shows the new epoch registers, and the tables load at the end of that
cycle, one cycle after the epoch registers. A read takes the next table if its slot is at or after
``tim_all_ul_epoch_next.first_slot`` in the request cycle, and the current one otherwise, and reads the row one
cycle later, when the tables have caught up. A vector therefore gets the whole table of its own epoch even when a
commit falls between its request and its result, and no DL vector ever sees half a table.

Checks and results
~~~~~~~~~~~~~~~~~~

The bound checker ``cm_weight_store_chk`` asserts in every direction that no write goes to an active bank, a
pending bank or an old bank not yet released, that a pointer changes only at a boundary of its direction or at a
soft reset and only by the pending set, that a repeated DL number changes nothing, and that the two pointers agree
whenever no set is pending. In TRX64 it asserts that UL never holds a set that DL has not taken. A job that waits
while a late set is pending and live nowhere must see that set abandoned, with ``ws_seq_bank_free`` low no longer
than the release, ``ws_ctl_superseded`` and a ``deadline`` pulse in the next cycle and no pointer moved, and
``ws_ctl_superseded`` must have no other cause. After ``ctl_all_ant_change`` no bank is loaded and no set is
pending. It also bounds the wait for a bank: ``ws_seq_bank_free`` of a subband is low across at most
``D_MAX + 1`` = 5 leading boundaries in the UL builds and 6 in TRX64, where the first DL pulse after the enable
bit is set counts as a boundary whatever its number.

``make formal`` checks bank ownership in three tasks of one harness. The harness lets the UL number count up by
one at each UL pulse and the DL number stay equal to the UL number or one above it, equal when both pulse in the
same cycle, so that late and early frame pulses are covered. The soft reset is a free input, so it can fall in the
cycle of either boundary pulse or of both. ``ctl_all_ant_change`` is free in every cycle in which no job runs or
waits, as the disable guarantees. ``seq_ws_bank_wait`` is high while the abstract job waits at its bank check, so a
late set can be superseded at any point of the wait. The harness has its own order rule for UL. The enable bit
stays set, and the calibration tables and the bank contents are not part of the check. The harness takes the slot
numbers the store keeps (the last numbers taken, the go-live slot and the switch slots) and the late flag of the
pending set from the store rather than from copies of its own, so their arithmetic is checked by the unit tests
and the SVA model only. With a late flag of its own, set at completion from the last leading boundary, pdr decided
neither the ``ul`` nor the ``trx`` task in 20 minutes.

.. list-table::
   :header-rows: 1

   * - Task
     - Method
     - Properties
   * - ``ul``
     - abc pdr, unbounded
     - the properties of the two TRX64 tasks for one direction, with a set live within 4 UL boundaries and a job's wait for a bank
       across at most 5
   * - ``trx``
     - abc pdr, unbounded
     - TRX64: no write reaches an active, pending or unreleased bank of either direction, a set or a catch-up at
       soft reset switches all its subbands at once and nothing else switches, UL takes a set only with or after
       DL, both pointers agree when no set is pending, the old banks are free in the cycle after their last
       release, and ``ws_ctl_superseded`` pulses exactly in the cycle after a job waits for a late set that is
       live nowhere
   * - ``trx_bounds``
     - bounded model check, depth 24 cycles
     - TRX64: the same, and the old banks are released by the next boundary of their direction, a set goes live
       everywhere within 5 DL boundaries (``D`` is at most 4, and the first DL pulse after enable can add one),
       and a job waits for its bank across at most 6 DL boundaries

With the supersede rule and the antenna count retire, ``ul`` and ``trx`` pass unbounded (34 s and 3 s of wall
time on a loaded machine) and ``trx_bounds`` passes to depth 24. A copy of the store that does not abandon the
late set fails ``ul`` within 8 steps. The bounds of ``trx_bounds`` are not proved for unbounded time, because pdr
did not finish them in 15 minutes.
Within 24 cycles every cycle can carry a boundary of either timeline, so the check reaches each bound several
times over. The same properties run as SVA in ``sva_weights`` and ``sva_weights_trx64``.

The unit tests compare every read, weights and calibration, against a model in the testbench that is written from
the rules above. In TRX64 each read takes a random direction, calibration entries are written at random in every
cycle class, a third of them with random byte strobes, and epochs are committed and retired under traffic.
Three copies of the store with a planted fault were run once against the benches: one that keeps the late set
fails ``weights_ul16`` with read mismatches and ``a_late_set_gives_way``, one that does not retire fails it with
read mismatches and ``a_retire_unloads``, and one that lets UL take a set before DL fails ``weights_trx64`` with
read mismatches and ``a_ul_after_dl``.

.. list-table::
   :header-rows: 1

   * - Test
     - Build
     - Covers
   * - ``weights_ul16``, ``weights_ul64``, ``weights_random_state``, ``sva_weights``
     - UL16, UL64
     - every slot at ``D = 2``, ``D = 4`` every two slots, ``D`` lowered, late sets, keep masks, soft reset, a
       soft reset whose first cycle carries the UL go-live pulse, a late set superseded by the next job in a run
       of sounding every slot (one ``SUPERSEDED`` pulse, two ``deadline`` pulses, every later set on time), a
       late set followed by a job without energy (not superseded), an ``ANT64`` change while disabled with a set
       pending (every read zero until the next set, a kept subband zero after it), slot number wrap, calibration
       writes with byte strobes (every read still 1.0)
   * - ``weights_trx64``, ``weights_trx64_random_state``, ``sva_weights_trx64``
     - TRX64
     - the same in both directions, a set completed on the DL go-live pulse (live in both directions one slot
       late), soft reset between the DL and UL activation, soft reset after the UL boundary of a set late for DL
       only (abandoned), a soft reset whose first cycle carries the DL go-live pulse or the UL go-live pulse of a
       set late for DL (abandoned), a set late for DL only superseded by the next job with the UL vectors of its
       slot on the previous set, the same set with no job after it (live in both directions one slot late), a job
       that waits while a late set is live for DL only (not superseded, its own set late), a DL pulse back to an
       entered slot and repeated, calibration commits while reads run, every entry written whole and then
       rewritten with the strobes 0x0, 0x1, 0x3, 0x8, 0xC or a random mask and read back after the commit
   * - ``weights_busy_ul16``, ``weights_busy_trx64``
     - UL16, TRX64
     - every slot at ``D = 2`` with a read in every cycle and both idle inputs low, so that only reads of the
       new slot release the old banks, and ``ws_seq_bank_free`` high in the cycle after each release

Synthesis of the unit alone at the slow corner gave the figures below, at UL64 sizes (the ``cm_weight_store`` rule
of ``make synth-ul64``) and in the TRX build with 64 antennas and 4 beams (the same rule with
``UNIT_PARAMS_cm_weight_store="N_ANT=64 N_BEAM=4 TRX_EN=1"``). TRX64 with 16 beams did not finish on our machines,
because the run ran out of memory twice. It differs from the reduced build only in the width of the banks and of the
read multiplexer. In both builds the worst path runs from a boundary's slot number through a slot comparison into
the pointer or deadline state, and every endpoint of the read multiplexer has more than 1.2 ns of slack in UL64.

.. list-table::
   :header-rows: 1

   * - Figure
     - UL64
     - TRX, 4 beams
   * - cells (registers)
     - 963,178 (278,629)
     - 328,380 (95,363)
   * - worst setup slack, without wires
     - +709.0 ps
     - +51.6 ps
   * - spare time by the synthesis estimate of the layout
     - 343 ps
     - 310 ps

The figures above predate the supersede rule and the antenna count retire. Of the changed store only the TRX16
form (16 antennas, 4 beams, ``make build/synth/trx16/cm_weight_store/sta.rpt``) was synthesized again. Its worst
setup slack without wires is +387.3 ps, from ``tim_ws_dl_abs_slot`` to ``read_live_s1``, where the UL go-live
decision of a read now waits for the DL one, and the synthesis estimate of the layout leaves 160 ps. Recovery at
the calibration-table reset pins misses by 17.3 ns on the ideal reset net of the netlist, which only the layout's
reset buffer tree can show. The store was not laid out again.
