Timing
------

The timing unit (``cm_timing``) keeps the air-interface position of the UL timeline and, in TRX64, of the DL
timeline. It is aligned to ``frame_pulse`` and otherwise free-running. It publishes the position to ingress,
counts absolute slots, commits the shadow configuration at slot boundaries into configuration epochs, and looks up
the symbol type that ingress stamps on each vector.

Counters
~~~~~~~~

A frame is 3,686,400 cycles. Each slot has 14 symbols. Symbol lengths in cycles are exact and come from the
package constants.

.. list-table::
   :header-rows: 1

   * - Spacing (``scs30``)
     - Normal symbol
     - Long symbol
     - Long symbols
     - Slot
     - Slots per frame
   * - 30 kHz (1)
     - 13,152
     - 13,344
     - 0
     - 184,320
     - 20
   * - 15 kHz (0)
     - 26,304
     - 26,496
     - 0 and 7
     - 368,640
     - 10

Each timeline has a cycle counter inside the symbol, a symbol counter, a slot counter and a 16-bit absolute slot
number. The absolute slot number counts every slot boundary, natural or forced, and wraps modulo 2^16. Units
compare absolute slot numbers modulo 2^16, so ``a`` is at or after ``b`` when ``(a - b) mod 2^16 < 2^15``. The UL
timeline also keeps a 10-bit frame number, which counts every entry into slot 0 that is a counted boundary.

The published UL position is the set of outputs below. All are registered and change together.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``tim_ing_ul_valid``
     - the counters run, the block is enabled and aligned to a first pulse
   * - ``tim_ing_ul_sym_start``
     - one-cycle pulse in the first cycle of every symbol
   * - ``tim_ing_ul_slot``, ``tim_ing_ul_symbol``
     - slot in the frame and symbol in the slot
   * - ``tim_ing_ul_abs_slot``
     - absolute slot number
   * - ``tim_ing_ul_sym_type``
     - symbol type of this symbol from the table of the epoch that this slot belongs to
   * - ``tim_ws_ul_slot_start``, ``tim_ws_ul_abs_slot``
     - one-cycle pulse at every counted UL slot boundary, with the new absolute slot number
   * - ``tim_all_realign``
     - one-cycle pulse with the first cycle of a realigned frame (early or late pulse)

The DL outputs (``tim_ing_dl_*`` and ``tim_ws_dl_*``) have the same meaning for the DL timeline. They are held at
zero in the UL builds.

Frame pulse alignment
~~~~~~~~~~~~~~~~~~~~~

A frame pulse in cycle ``t`` asks for a frame start in cycle ``F = t + pulse_offset + 5``. This means that if the
counters are realigned by that pulse, the published UL position shows slot 0, symbol 0 with
``tim_ing_ul_sym_start`` exactly in cycle ``F``. The extra 5 cycles are the input register, the offset counter and
the two output stages. A new pulse before the previous one has reached its frame start replaces it. A pulse
counts only if ``ctl_all_enable`` is high in every cycle from ``t`` to ``F - 3``, so the first pulse that counts
after an enable in access phase cycle ``a`` is in cycle ``a + 1``. A disable that lowers ``ctl_all_enable`` in one
of these cycles drops the pulse, and no alarm is raised for it.

The first pulse after the enable bit is set starts the counters. In cycle ``F`` the UL position is slot 0, symbol
0, frame 0 and absolute slot 0, and ``tim_ws_ul_slot_start`` is pulsed. No alarm is raised for it.

For every later pulse, let ``F0`` be the frame start that the running counters would publish on their own nearest
to ``F`` and ``W`` the tolerance window (``PULSE_WINDOW``, 0 to 4,095 cycles).

.. list-table::
   :header-rows: 1

   * - Case
     - Condition
     - Alarm
     - Action
   * - on time
     - ``|F - F0| <= W``
     - none
     - nothing changes
   * - late
     - otherwise, and the published position in cycle ``F - 1`` is in slot 0
     - ``pulse_late``
     - slot 0 restarts at ``F``, without a slot boundary
   * - early
     - otherwise, the published position in cycle ``F - 1`` is in any other slot
     - ``pulse_early``
     - forced slot boundary at ``F``, which counts
   * - missing
     - no pulse (on time, early, late or the one that started the counters) since the previous check, checked
       where slot 0 ends
     - ``pulse_missing``
     - counters keep running

A late pulse leaves the absolute slot number and the frame number alone, because the natural boundary into slot 0
was already counted. ``tim_ing_ul_sym_start`` is pulsed at ``F`` and ``tim_ws_ul_slot_start`` is not. Vectors
tagged in the restarted part of slot 0 then fail the ingress tag check.

An early pulse cuts the current slot short. At ``F`` the position is slot 0, symbol 0, the absolute slot number
and the frame number are incremented, and ``tim_ws_ul_slot_start`` is pulsed. It is a boundary like any other, so a
pending commit can be taken there.

The missing check is made at every natural boundary out of slot 0 into slot 1, and then the record of seen pulses
is cleared. The early window of the next frame lies after that check, so an on-time pulse that comes a little early
counts for its own frame.

The ``pulse_early`` and ``pulse_late`` alarms leave the timing unit in cycle ``F - 2``. The ``pulse_missing``
alarm leaves it two cycles before ``tim_ing_ul_slot`` shows slot 1. ``tim_all_realign`` is pulsed in cycle ``F``
for early and late pulses.

DL timeline
~~~~~~~~~~~

In TRX64 the DL timeline runs ahead of the UL timeline by ``A = dl_advance * N`` cycles, where ``N`` is the normal
symbol length. The DL timeline has the same symbol lengths as the UL timeline, so a DL slot boundary comes exactly
``A`` cycles before the UL boundary of the same slot, when the UL timeline reaches symbol ``14 - dl_advance``,
cycle 0. ``dl_advance`` must be 0 to 13 at 30 kHz and 0 to 6 at 15 kHz, so that the last ``dl_advance`` symbols
of a slot are all normal.

A slot has one absolute number in both directions, so the DL absolute slot number is never counted on its own. At
every natural DL boundary it becomes the UL absolute number of that moment plus one, and the DL slot in the frame
likewise. With ``dl_advance`` of 0 the two boundaries coincide and both directions show the same number from the
same cycle.

Whenever the UL counters are started or realigned in cycle ``F``, the DL timeline is set in the same cycle to the
position ``A`` cycles into slot 0, with the same absolute slot number as UL. With ``dl_advance`` of 2 or more
that is symbol ``dl_advance - 1``, cycle ``N - 192``. With ``dl_advance`` of 1 it is symbol 0, cycle ``N``.
``tim_ing_dl_sym_start`` is pulsed at ``F`` only when ``dl_advance`` is 0, because the DL timeline otherwise lands
inside a symbol. ``tim_ws_dl_slot_start`` is pulsed at ``F`` when the counters are first started, and at a realignment only if it
changes the DL absolute slot number. Note that after a late pulse the DL number can go back by one (the DL
timeline had already entered slot 1), and after an early pulse the DL timeline can enter a slot number it had
already entered. The weight store must treat a boundary to a number it has already seen as harmless.

DL hold around UL sounding
~~~~~~~~~~~~~~~~~~~~~~~~~~

A UL sounding symbol uses the whole MAC array, so in TRX64 the timing unit tells the DL ingress to hold its input
around it. ``tim_ing_dl_hold`` is a register. By the published UL position it is high in cycle ``c`` when the UL
symbol of cycle ``c``, of cycle ``c + DL_HOLD_LEAD`` or of cycle ``c - DL_HOLD_TAIL`` has type ``SYM_UL_SOUND``,
with ``DL_HOLD_LEAD = DL_HOLD_TAIL = 128``. For a sounding symbol whose ``tim_ing_ul_sym_start`` is in cycle ``S``
and whose successor starts in cycle ``E``, the hold is therefore high from cycle ``S - 128`` to cycle ``E + 127``.
Two sounding symbols in a row give one window. It is low while ``tim_ing_ul_valid`` is low and in the UL builds.

A sounding symbol must never meet DL input inside its window, so the lead must be whole even when the type of the
coming symbol is not yet known as the lead begins. The type is looked up 128 cycles ahead with the epochs that
stand at that time, and two events can change it later. The hold therefore also covers them, whatever type the
symbol turns out to have:

- With ``dl_advance`` 0 the DL and UL boundaries coincide, so a commit taken at the boundary into the next slot
  can make symbol 0 of that slot a sounding symbol. The hold is high in cycle ``c`` when ``dl_advance`` is 0, the
  UL symbol of cycle ``c + 128`` lies in the next slot, and a commit can be taken at the boundary into it (the 8th
  or a later counted leading boundary after the previous commit). With ``dl_advance`` of 1 or more the commit is
  taken at least one symbol ahead of the UL boundary, and the lookup already sees it.
- A pulse can realign the counters into slot 0, symbol 0. For a frame pulse in cycle ``t`` with frame start ``F``
  the hold is high from cycle ``max(t + 4, F - 128)`` to cycle ``F - 1``, whether the pulse turns out on time or
  not. A pulse in cycle ``t`` that replaces a pending one ends the term of the old frame start after cycle
  ``t + 3``.

The first term costs at most 128 cycles of DL input a slot, and the second 128 cycles a frame. A pulse is seen only
``pulse_offset + 5`` cycles before its frame start, so the lead of a realigned sounding symbol is whole only with a
``pulse_offset`` of 127 or more. With a smaller offset it is ``pulse_offset + 1`` cycles, and a DL vector that is
delayed by the sounding vectors until it cannot leave in its due cycle is dropped by DL egress with
``dl_egress_drop`` (egress section, DL fixed latency and stall rule). The first start of the
counters has no lead, because the hold is low while ``tim_ing_ul_valid`` is low, but a DL vector taken before it
fails the tag check and never reaches the array. The tail follows the symbols that were published, whatever
happened after them, except after a disable. The hold falls with ``tim_ing_ul_valid``, tail
included, and the flush leaves nothing of the symbol.

Configuration epochs
~~~~~~~~~~~~~~~~~~~~

The shadow configuration (``cm_epoch_cfg_t`` and the symbol-type table) is written by software and committed by a
commit request. The commit is taken at a slot boundary of the leading direction, which is DL in TRX64 and UL
otherwise. All shadow values are copied at once into a new epoch, whose ``first_slot`` is the absolute number of the
slot that starts at that boundary. The timing unit keeps two epochs, published as ``tim_all_ul_epoch_cur`` and
``tim_all_ul_epoch_next``. A commit moves next into cur and the new epoch into next. Work tagged with absolute
slot ``s`` uses next when ``s`` is at or after ``next.first_slot`` and cur otherwise. The same pair serves DL,
because the two directions agree on slot numbers.

Because only two epochs are kept, a commit is taken only at a leading boundary that is at least 8 counted leading
boundaries after the previous commit. A request that comes earlier waits. While the enable bit is clear the count
stands as if 8 boundaries had passed, so the first boundary after an enable, which is the start of the counters in
cycle ``F``, can already take a commit, and its epoch has ``first_slot`` 0. From the 8th boundary after a commit
on, every leading boundary without a new commit sets cur equal to next, so a stale epoch can never be chosen after
the absolute number wraps.
Units must therefore finish all work of a slot within 8 slots.

Let ``B`` be the cycle in which ``tim_ws_<dir>_slot_start`` of the leading direction is pulsed for a boundary.

* A commit request or shadow write whose APB access phase is in cycle ``B - 3`` or earlier is part of the epoch
  committed at ``B``.
* One whose access phase is in cycle ``B - 2``, ``B - 1`` or ``B`` is not. A request made then is taken at the
  next eligible boundary, but a ``COMMIT`` write in cycle ``B - 2`` while a request is pending adds none
  (registers section, Commit). A shadow write made after the request was taken is committed only by a later
  request.
* The epoch outputs change in cycle ``B - 1``. ``COMMIT.REQUEST`` reads 0 from cycle ``B``.

Units that keep their own copies of shadowed tables follow the epochs through two one-cycle pulses, both high in
the first cycle in which the epoch outputs show the change (cycle ``B - 1``). ``tim_ws_epoch_commit`` marks a
commit (next moved into cur and the shadow values into next) and ``tim_ws_epoch_retire`` a boundary without a
commit that sets cur equal to next. They are never high together. The weight store copies its shadow calibration
table on ``tim_ws_epoch_commit`` at the end of that cycle, so a ``CAL_DATA`` write follows the same cycle rule as
the other shadow writes above. Only a boundary taken while the enable bit is set gives a pulse.

A commit whose epoch has ``restart`` set also gives a pulse of ``tim_seq_restart`` to the job sequencer in cycle
``B - 1``, which then clears every V valid flag of tracking (registers section, Commit, and tracking section).

While the enable bit is clear, both epochs follow the shadow registers every cycle with ``first_slot`` 0, and a
commit request completes at once. ``tim_ctl_commit_done`` is pulsed in the second cycle after the access phase of
the ``COMMIT`` write, and ``COMMIT.REQUEST`` reads 0 from the third. A request that is pending when the enable bit
is cleared completes in the same way, counted from the access phase of the ``CTRL`` write. The configuration written
before enabling is therefore in force from the first slot. Such a completion gives no ``tim_ws_epoch_commit``, but
it does give ``tim_seq_restart`` in the cycle of ``tim_ctl_commit_done`` when ``restart`` was set in the shadow
configuration of the cycle before, which the epochs then show. The V valid flags do not depend on the timeline, so
a restart committed before the enable is not held back for the first commit after it.

Symbol-type lookup
~~~~~~~~~~~~~~~~~~

The table has 20 slots of 14 symbols, 2 bits each (``cm_sym_type_e``). Rows 10 to 19 are unused at 15 kHz. The
published ``tim_ing_ul_sym_type`` is the entry of the published slot and symbol in the table of the epoch that the
published absolute slot belongs to, so it already reflects a commit at the boundary into that slot. The DL
position uses the same tables with the DL slot, symbol and absolute slot, so ``tim_ing_dl_sym_type`` is the DL
symbol type of the interface specification.

Enable, soft reset and hardware reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While the enable bit is clear, the counters are held at slot 0, symbol 0, frame 0, absolute slot 0,
``tim_ing_ul_valid`` is low, frame pulses are ignored and the offset counter is idle. After a disable whose access
phase is in cycle ``a``, every published position output shows the held counters from cycle ``a + 3``, with the
valid flags low, so no symbol start, slot start or realignment is published from then on. Setting the enable bit makes
the unit wait for the first pulse. Clearing the enable bit also starts a soft reset in the control unit
(registers section, Enable and disable), and a commit request pending at that write completes in the second
cycle after its access phase, inside the flush. A soft reset does not touch the counters, the alignment, the
epochs or a pending commit, and ``tim_ctl_quiet`` is always high because the unit holds no work in flight. A hardware reset clears the
counters. The epochs then follow the shadow registers from the second cycle after reset, because the enable bit is
clear.
