Registers
---------

Software sees the block through an APB4 subordinate with a 12-bit byte address and 32-bit registers
(``cm_control``). Every register is 32 bits wide and word aligned. Bits not listed read 0 and ignore writes.

APB transfers
~~~~~~~~~~~~~

``apb_pready`` is low during reset and in the first cycle after it, which can only hold a setup phase, and high
from then on. Every transfer therefore takes exactly a setup and an access phase, and an access phase in the second
cycle after reset completes normally. Read data is driven in the access phase and is 0 outside a read access phase.
A write takes effect at the end of its access phase and is visible to a read whose access phase is in the next
cycle. Byte lanes whose ``apb_pstrb`` bit is low keep their value. ``apb_pprot`` is ignored.

``apb_pslverr`` is asserted in the access phase, and the whole write is ignored, in these cases:

* the address is unmapped or not word aligned (reads return 0 as well),
* a static register (``STATIC0``, ``STATIC1``, ``RING_BASE``, ``RING_SIZE``) is written while ``CTRL.ENABLE`` is
  1,
* ``RING_BASE`` or ``RING_SIZE`` is written while the report manager is busy, that is while a record is offered to
  it (``sel_ctl_rpt_valid``), while it is writing or dropping a record, or while a burst has no response yet,
* a written field is outside its range as listed below, or a ``RING_RD_PTR`` value is not below ``RING_SIZE``
  (the check is made on the value after byte-lane merging).

Writes to read-only registers are ignored without an error, except that any write to ``ALARM_COUNT[i]`` or
``SUPERSEDED`` clears the counter, whatever ``apb_pstrb`` holds.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x434D_0102 (``CM``, version 1.2)
   * - 0x004
     - ``BUILD``
     - RO
     - [7:0] ``N_ANT``, [12:8] ``N_BEAM``, [16] ``TRX_EN``
   * - 0x008
     - ``CTRL``
     - RW
     - enable and soft reset
   * - 0x00C
     - ``STATIC0``
     - RW, static
     - PRB count, antennas, spacing, DL advance
   * - 0x010
     - ``STATIC1``
     - RW, static
     - frame pulse offset and tolerance window
   * - 0x014
     - ``SHADOW0``
     - RW, shadow
     - beams, subbands, sweeps, forgetting factor
   * - 0x018
     - ``SHADOW1``
     - RW, shadow
     - activation delay, output shift, DL output shift
   * - 0x01C
     - ``COMMIT``
     - W1S
     - [0] ``REQUEST``
   * - 0x020
     - ``STATUS``
     - W1C
     - [16:0] sticky alarms
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - [16:0] interrupt enable per alarm, reset 0
   * - 0x028
     - ``IRQ_STATUS``
     - RO
     - [16:0] ``STATUS & IRQ_ENABLE``
   * - 0x02C
     - ``SHADOW2``
     - RW, shadow
     - tracking enable, restart request, warm sweeps, refresh period, capture threshold, reset 0xDA01_0010
   * - 0x030
     - ``POSITION``
     - RO
     - [4:0] UL slot, [11:8] UL symbol, [25:16] frame, [31] running, as published in the access phase cycle
   * - 0x034
     - ``ABS_SLOT``
     - RO
     - [15:0] UL absolute slot, [31:16] DL absolute slot (0 in UL builds), as published in the access phase cycle
   * - 0x040 + 4i
     - ``ALARM_COUNT[i]``
     - RO, clear on write
     - [15:0] saturating count of alarm ``i`` (i = 0 to 15), reset 0
   * - 0x080
     - ``CAL_INDEX``
     - RW
     - [5:0] antenna, [9:8] subband, reset 0
   * - 0x084
     - ``CAL_DATA``
     - WO
     - [15:0] I, [31:16] Q of a calibration entry in Q2.14, reads 0
   * - 0x090
     - ``RING_BASE``
     - RW, static
     - [31:9] report ring base address, [8:0] read 0, reset 0
   * - 0x094
     - ``RING_SIZE``
     - RW, static
     - [15:0] number of report slots, reset 0
   * - 0x098
     - ``RING_WR_PTR``
     - RO
     - [15:0] hardware write pointer, reset 0
   * - 0x09C
     - ``RING_RD_PTR``
     - RW
     - [15:0] software read pointer, reset 0, must be below ``RING_SIZE``
   * - 0x0A0
     - ``ALARM_COUNT[16]``
     - RO, clear on write
     - [15:0] saturating count of alarm 16, reset 0
   * - 0x0A4
     - ``SUPERSEDED``
     - RO, clear on write
     - [15:0] saturating count of superseded weight sets, reset 0
   * - 0x100 + 4s
     - ``SYMTAB[s]``
     - RW, shadow
     - symbol types of slot ``s`` (s = 0 to 19), bits [2j+1:2j] for symbol ``j``, reset 0

``CTRL``

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - [0]
     - ``ENABLE``
     - RW
     - 0
     - block enabled, and clearing it flushes the datapath (Enable and disable)
   * - [1]
     - ``SOFT_RESET``
     - W1S
     - 0
     - writing 1 starts a soft reset, reads 1 until it has completed, writing 0 has no effect

A write of 0 to ``ENABLE`` while it reads 1 starts a soft reset, and ``SOFT_RESET`` reads 1 until it has
completed (Enable and disable). The absolute slot number restarts from 0 at the next enable.

``STATIC0`` and ``STATIC1`` hold ``cm_static_cfg_t`` and the tolerance window. ``dl_advance`` is stored in every
build and used only by TRX64. ``ant64`` is ignored by UL16.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Range
   * - ``STATIC0``
     - [8:0]
     - ``N_PRB``
     - 273
     - 24 to 273
   * - ``STATIC0``
     - [12]
     - ``ANT64``
     - 1
     -
   * - ``STATIC0``
     - [16]
     - ``SCS30``
     - 1
     -
   * - ``STATIC0``
     - [27:24]
     - ``DL_ADVANCE``
     - 0
     - 0 to 13 at 30 kHz, 0 to 6 at 15 kHz
   * - ``STATIC1``
     - [15:0]
     - ``PULSE_OFFSET``
     - 0
     - cycles from frame pulse to frame start
   * - ``STATIC1``
     - [27:16]
     - ``PULSE_WINDOW``
     - 64
     - tolerance window in cycles

``SHADOW0``, ``SHADOW1`` and ``SHADOW2`` hold ``cm_epoch_cfg_t``. They are read back as written, not as
committed. The ``SHADOW2`` fields control warm-started tracking and are used in every build. ``SHADOW2`` bits
[23:20], which held the low bits of the angle threshold of release 1.1, read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Reset
     - Range
   * - ``SHADOW0``
     - [4:0]
     - ``N_BEAM``
     - ``N_BEAM`` of the build
     - 1 to ``N_BEAM``
   * - ``SHADOW0``
     - [10:8]
     - ``N_SUBBAND``
     - 4
     - 1 to 4
   * - ``SHADOW0``
     - [19:16]
     - ``SWEEPS``
     - 8
     - 4 to 10
   * - ``SHADOW0``
     - [27:24]
     - ``K_FORGET``
     - 0
     - 0 to 15, 0 replaces
   * - ``SHADOW1``
     - [2:0]
     - ``D_DELAY``
     - 2
     - 2 to 4
   * - ``SHADOW1``
     - [10:8]
     - ``OUT_SHIFT``
     - 0
     - 0 to 7
   * - ``SHADOW1``
     - [18:16]
     - ``DL_SHIFT``
     - 0
     - 0 to 7, used by TRX64 only
   * - ``SHADOW2``
     - [0]
     - ``TRACK_EN``
     - 0
     - warm jobs allowed
   * - ``SHADOW2``
     - [1]
     - ``RESTART``
     - 0
     - restart request, cleared by the commit that carries it (see Commit)
   * - ``SHADOW2``
     - [5:4]
     - ``WARM_SWEEPS``
     - 1
     - 1 to 3, sweeps of a warm job
   * - ``SHADOW2``
     - [16:8]
     - ``REFRESH``
     - 256
     - 1 to 256, warm jobs a subband may run after its last cold write-back. Only the end of a cold job's
       write-back restarts the count, and a cold job with no energy or one abandoned by a soft reset leaves it
       (tracking section, Cold or warm)
   * - ``SHADOW2``
     - [31:24]
     - ``CAPTURE_THR``
     - 218
     - 0 to 255, tracking-loss threshold on the captured energy in units of 1/256 (tracking section, Tracking
       loss). The reset value is ``cm_pkg::TRK_CAPTURE_RESET``

Alarms
~~~~~~

Bit ``i`` of ``STATUS``, ``IRQ_ENABLE`` and ``IRQ_STATUS`` and counter ``ALARM_COUNT[i]`` belong to the alarm at
bit ``i`` of ``cm_alarm_t``. The counters of alarms 0 to 15 are at 0x040 + 4i, and the counter of alarm 16 is at
0x0A0.

.. list-table::
   :header-rows: 1

   * - Bit
     - Alarm
     - Bit
     - Alarm
   * - 0
     - ``tag_error``
     - 6
     - ``deadline``
   * - 1
     - ``underrun``
     - 7
     - ``pulse_early``
   * - 2
     - ``overrun``
     - 8
     - ``pulse_late``
   * - 3
     - ``sched_drop``
     - 9
     - ``pulse_missing``
   * - 4
     - ``egress_drop``
     - 10
     - ``report_drop``
   * - 5
     - ``no_bank``
     - 11
     - ``axi_error``
   * - 12
     - ``dl_tag_error``
     - 14
     - ``dl_sched_drop``
   * - 13
     - ``dl_underrun``
     - 15
     - ``dl_egress_drop``
   * - 16
     - ``track_loss``
     -
     -

Bits 12 to 15 are the DL alarms of TRX64 and never set in the UL builds. Bit 16 is raised in every build by a
warm job that loses track (tracking section, Tracking loss). The unit sections give the condition behind each
alarm.

``SUPERSEDED`` counts the late weight sets that the weight store abandoned for a job that needed their bank
(weights section, Superseding a late set). Each of them also pulses ``deadline`` twice, once when it misses its
go-live slot and once when it is superseded, so ``ALARM_COUNT[6]`` less ``SUPERSEDED`` is the number of late sets
that went live. The counter follows the alarm counters: a ``ws_ctl_superseded`` pulse in cycle ``t`` is visible
from cycle ``t + 1``, it saturates at 0xFFFF, any write clears it, and a write in the cycle of a new pulse leaves
it at 1. It has no ``STATUS`` bit and no interrupt of its own.

An alarm pulse at the control unit's input in cycle ``t`` sets its ``STATUS`` bit and adds one to its counter, both
visible from cycle ``t + 1``. Counters saturate at 0xFFFF. ``irq`` is the OR of ``IRQ_STATUS`` delayed by one
register, so it follows ``STATUS`` and ``IRQ_ENABLE`` one cycle later.

Where an APB write meets a hardware update of the same bit in the same cycle, the outcome is as follows:

* a ``STATUS`` write of 1 (clear) in the cycle of a new pulse of that alarm leaves the bit set,
* a write to ``ALARM_COUNT[i]`` in the cycle of a new pulse leaves the counter at 1,
* a ``COMMIT`` write of 1 in the cycle in which the timing unit completes the previous request leaves
  ``REQUEST`` set, so the request is taken again at a later boundary,
* a ``SHADOW2`` write of ``RESTART`` = 1 in the cycle in which the timing unit completes a commit request
  leaves the bit set, and so does such a write one cycle earlier (see Commit),
* a ``CTRL.SOFT_RESET`` write of 1 while a soft reset is in progress has no effect.

Commit
~~~~~~

Writing 1 to ``COMMIT.REQUEST`` asks for the shadow registers (``SHADOW0``, ``SHADOW1``, ``SHADOW2``, ``SYMTAB``
and, in TRX64, the calibration table) to be committed at a slot boundary. The bit reads 1 until the timing unit
has taken the request. A write of 1 while it reads 1 adds no request, except in the cycle in which the timing unit
completes the request (see Alarms). The section on timing gives the boundary and the cycles.

``SHADOW2.RESTART`` makes the next job of every subband cold. It is committed like the other shadow fields, and
the commit that carries it clears it, so a later commit does not restart again. This holds for a commit taken at a
boundary while ``CTRL.ENABLE`` is set and for a request that completes at once while it is clear (timing section,
Configuration epochs). Let ``D`` be the cycle in which the timing unit completes the request. That is cycle
``B - 1`` for a commit taken at boundary ``B``. While ``CTRL.ENABLE`` is clear it is the second cycle after the
access phase of the ``COMMIT`` write, or of the ``CTRL`` write that clears ``ENABLE`` while a request is pending.
Then:

* the commit carries ``RESTART`` as it stands in cycle ``D - 1``, which holds every ``SHADOW2`` write whose
  access phase is in cycle ``D - 2`` or earlier,
* when that value is 1, ``tim_seq_restart`` is pulsed once in cycle ``D`` (beside ``tim_ws_epoch_commit`` when
  the commit is taken while enabled),
* the commit clears ``RESTART`` at the end of cycle ``D``, so the bit reads 0 from cycle ``D + 1`` like
  ``COMMIT.REQUEST``,
* a ``SHADOW2`` write of ``RESTART`` = 1 whose access phase is in cycle ``D - 1`` or ``D`` is not part of that
  commit, so the bit is not cleared and goes with the next commit,
* a ``SHADOW2`` write with ``apb_pstrb[0]`` low does not write ``RESTART`` and does not keep it from being
  cleared.

Software can therefore set ``RESTART`` with the other settings before the enable and commit them while the block
is disabled. The restart pulse clears every V valid flag at once, so the next job of every subband is cold. No job
runs while the block is disabled, so that is its first job after the enable. A request that is pending when
``ENABLE`` is cleared completes in cycle ``a + 2`` of the disable (Enable and disable), inside the flush, and its
restart pulse finds the sequencer already idle.

Soft reset
~~~~~~~~~~

A write of 1 to ``CTRL.SOFT_RESET`` in access phase cycle ``a`` asserts ``ctl_all_soft_reset`` from cycle ``a + 1``.
Each unit then drops its work, holds its input ``tready`` low, completes what it has already offered on an output,
and raises its quiet signal. The ingress units also see the write itself in cycle ``a`` (``ctl_ing_soft_request``),
so ``s_ul_tready`` and ``s_dl_tready`` are already low in cycle ``a + 1`` and no beat is taken in any cycle of the
soft reset. ``ctl_all_soft_reset`` stays high for at least 4 cycles. It falls after the first
cycle ``c >= a + 4`` for which every quiet input was high in cycle ``c - 1``, so the earliest it reads 0 again is in
cycle ``a + 5``. The registers, the alarms, the counters and a pending commit request are kept, and APB accesses
complete normally during a soft reset. A ``CTRL`` write that clears ``ENABLE`` starts a soft reset in the same
way (Enable and disable).

Enable and disable
~~~~~~~~~~~~~~~~~~

Clearing ``ENABLE`` performs the soft reset's flush. A ``CTRL`` write in access phase cycle ``a`` that writes
``ENABLE`` = 0 while it reads 1 is a disable, and it starts a soft reset exactly as a write of ``SOFT_RESET``
does. Writing ``SOFT_RESET`` = 1 in the same write gives the same single soft reset. A ``CTRL`` write that leaves
``ENABLE`` at 0 starts nothing, unless it writes ``SOFT_RESET`` = 1, which starts a soft reset while the block is
disabled as well.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Disable in access phase cycle ``a``
   * - ``a``
     - ``ctl_ing_soft_request`` high. A beat that finds ``tready`` high in this cycle is taken and then flushed.
   * - ``a + 1``
     - ``ctl_all_enable`` low and ``ctl_all_soft_reset`` high. ``s_ul_tready`` and ``s_dl_tready`` are low from
       this cycle. The running job stops and the sequencer is idle. A pending set that a boundary pulse in this
       cycle makes live goes live, and every other pending set is abandoned (weights section, Soft reset).
   * - ``a + 2``
     - a commit request pending at the disable completes (``tim_ctl_commit_done``, with ``tim_seq_restart`` when
       it carries ``RESTART``)
   * - ``a + 5`` or later
     - ``ctl_all_soft_reset`` falls after every unit is quiet, and ``SOFT_RESET`` reads 0

The flush drops everything the soft reset drops, and nothing of it reaches a port after the disable:

* every vector in the UL and DL ingress, in the MAC array and in the UL and DL playout buffers,
* the open covariance run and every drain beat not yet offered to the store,
* the open occasion and every closed or taken occasion, with both banks and the pending skip mark,
* the running job and the jobs of a taken occasion not yet run, which give no report. A report record already
  held by the selector is discarded unless its burst has started, and a started burst completes,
* every pending weight set not made live in cycle ``a + 1``. The active weights stay live.

A beat already presented on the beam port or on a DL antenna port stays there until it is taken, as in every soft
reset, and the flush ends only after that. AVG valid and V valid follow the soft reset's rules (tracking section,
V valid). A disable during the averaging pass of a subband clears its AVG valid and V valid, a disable while
the sequencer is in ``SEQ_WBACK`` clears V valid of the subband written back, and every other flag and count is
kept.

While ``ENABLE`` is clear no job starts and no data port accepts a transfer. The sequencer takes no occasion and
the covariance store opens none, the MAC scheduler takes no operation, ``s_ul_tready`` and ``s_dl_tready`` stay
low, and the timing counters are held (timing section). The APB port stays open, during the flush as well, and a
commit request completes at once (timing section, Configuration epochs).

A disable whose access phase falls in a cycle of a soft reset starts no second one. That soft reset already holds
every port and drops all work, and ``ctl_all_enable`` is low when it ends, so the result is the same.

A ``CTRL`` write in access phase cycle ``a`` that sets ``ENABLE`` raises ``ctl_all_enable`` in cycle ``a + 1``.
``s_ul_tready`` is high from cycle ``a + 2``, and so is ``s_dl_tready`` outside the DL hold. The timing unit then
waits for the first frame pulse, and the absolute slot number starts from 0. The enable flushes nothing, because
the disable has left nothing to flush. An enable written while the flush of a disable still runs is taken at once,
but every port stays closed until the soft reset ends (ingress section, Port handshake).

Software therefore owes no soft reset before an enable, however long the disable was and whatever it caught.
Static registers can be written as soon as ``ENABLE`` reads 0, while the flush still runs. Moving the report ring
waits until ``SOFT_RESET`` reads 0, because ring writes are refused while the report writer is busy.

A change of ``ANT64`` in UL64 and TRX64 is a ``STATIC0`` write in access phase cycle ``a`` that changes the bit,
which the control accepts only while ``ENABLE`` is clear. ``ctl_all_static.ant64`` shows the new value from cycle
``a + 1``. In that cycle the covariance store, which compares ``ant64`` with its value in the cycle before,
clears AVG valid of every subband and with it every V valid flag (covariance section, Antenna count change), and
the control pulses ``ctl_all_ant_change`` for one cycle. On that pulse the weight store retires the active weights
of every subband, so the beams are zero until the first set of the new count goes live (weights section). The
pulse can fall in any cycle of a disable, the flush included. UL16 ignores ``ANT64`` and never pulses it.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``ctl_all_ant_change``
     - 1
     - high for one cycle, the first in which ``ctl_all_static.ant64`` shows a new value (UL64 and TRX64 only)

Calibration table
~~~~~~~~~~~~~~~~~

A write to ``CAL_DATA`` writes the byte lanes selected by ``apb_pstrb`` into the shadow calibration entry of
antenna ``CAL_INDEX.ANTENNA`` on subband ``CAL_INDEX.SUBBAND`` and then increments the index, antenna first,
wrapping from antenna 63 of subband 3 to 0 of subband 0. The index steps on every ``CAL_DATA`` write, whatever
``apb_pstrb`` holds.
An entry is a complex factor in Q2.14 (I in [15:0], Q in [31:16]), and every entry resets to 1.0
(0x0000_4000). The weight store holds the shadow table and one table per epoch. A commit copies the shadow table
into the new epoch with the other shadow registers, and while ``CTRL.ENABLE`` is 0 the tables of both epochs follow
the shadow table. ``CAL_DATA`` reads 0, because the table is not readable over APB without wait states. In the UL
builds the writes are accepted and have no effect.

Report ring
~~~~~~~~~~~

After each job the report manager (``cm_report_axi``) writes a report into a ring of ``RING_SIZE`` slots of 512
bytes at ``RING_BASE``. Slot ``p`` starts at ``RING_BASE + 512 p``, so a report never crosses a 4 KB boundary.
The manager writes the report into slot ``RING_WR_PTR`` when that is possible and advances ``RING_WR_PTR`` (modulo
``RING_SIZE``) when the write response has arrived. Software reads reports from slot ``RING_RD_PTR`` and advances
``RING_RD_PTR``.

* The ring is full when advancing the slot being allocated would make it equal ``RING_RD_PTR``. A report that
  finds the ring full is dropped, with the ``report_drop`` alarm. A ring of 0 or 1 slots drops every report.
* A write response other than OKAY raises ``axi_error``. ``RING_WR_PTR`` still advances, and the slot contents are
  undefined.
* Writing ``RING_SIZE`` clears ``RING_WR_PTR`` and ``RING_RD_PTR``.

A disable abandons the running job, and the record that the selector holds is discarded unless its burst has
started, so software that moves the ring waits for the flush to end. Ring writes are refused while the manager is
busy (see the ``PSLVERR`` list), so
a ring write never meets a burst or a write response, and every burst goes to the ring it was issued for. A
record offered in the cycle after the access phase of an accepted ``RING_SIZE`` write waits one cycle and is then
written into slot 0 of the new ring.

A hardware reset abandons a burst in flight and clears ``RING_WR_PTR`` with the other ring registers.
``m_axi_bready`` is low while the manager is in reset and in the first cycle after it. From then on the manager
takes every write response, but counts it only while a burst whose last W beat it has sent still waits for its
response. Any other response, such as the one the memory owed for a burst written before the reset, is ignored. It
does not advance ``RING_WR_PTR``, frees no place among the 2 outstanding bursts and raises no alarm. A response owed
across the reset must therefore arrive before the last W beat of the first burst after the reset. A burst whose W
beats the reset cut leaves the memory waiting for beats that never come, so the memory port must be reset with the
block if a hardware reset can fall between the address handshake of a burst and its last W beat.

The manager looks at an offered record in each cycle in which it is idle, and drops the record if the ring is full
in that cycle. It uses ``RING_RD_PTR`` as it was at the start of the cycle. A ``RING_RD_PTR`` write whose access
phase falls in that cycle therefore makes no room for the record, which is dropped with ``report_drop`` if the
ring was full by the old value. A write one cycle earlier does make room.

A report is one INCR burst of ``N_ANT / 2 + 1`` beats of 64 bits (``awsize`` 3, ``awlen`` ``N_ANT / 2``,
``awid`` 0, ``awcache`` 0b0011, ``awprot`` 0). Beat 0 is the header below. Beat ``k`` (from 1) holds eigenvalue
``2k - 2`` in bits [31:0] and eigenvalue ``2k - 1`` in bits [63:32]. Eigenvalues are in decreasing order as the
selector sorted them. All write strobes are set. At most 2 bursts are outstanding (address sent, response not yet
received), and W beats of a burst follow its address handshake.

.. list-table::
   :header-rows: 1

   * - Header bits
     - Field
   * - [15:0]
     - absolute slot of the occasion
   * - [20:16]
     - slot in the frame of the occasion
   * - [31:22]
     - frame number of the occasion
   * - [33:32]
     - subband
   * - [39:36]
     - sweeps, ``SWEEPS`` in a cold job and ``WARM_SWEEPS`` in a warm one
   * - [47:40]
     - exponent, the normalizer shift of the job, two's complement
   * - [48]
     - no sounding energy, the subband kept its weights
   * - [49]
     - the averaged matrix was invalid and was replaced by the accumulation
   * - [50]
     - frame and slot unknown, and read as 0
   * - [51]
     - the job was warm (started from the stored eigenvectors)
   * - [52]
     - the job lost track, so the next job of its subband is cold
   * - other bits
     - 0

The record names the occasion by its absolute slot only. The manager therefore keeps, for each value of the low
four bits of the absolute slot, the frame and slot that the UL position showed when it last entered such a slot.
It fills header bits [31:16] and [50] itself when it decides to write the report, and a report whose absolute
slot is not the one kept there has bit 50 set.

Records reach the manager over a valid/ready handshake, straight from the selector, which holds the record of its
last job until the manager has taken it. The selector raises valid in the cycle after the last weight write of a
job and keeps the record and valid stable until ready. The beam schedule of the next job starts only in a cycle
in which no record is held, so its weights and its record wait for the manager. A long stall of the AXI4 port
therefore delays the next job but never drops, overwrites or tears a report.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``sel_ctl_rpt_valid``
     - 1
     - record offered
   * - ``ctl_sel_rpt_ready``
     - 1
     - record taken in this cycle
   * - ``sel_ctl_rpt_header``
     - 64
     - header beat in the layout above, bits [31:16] and [50] ignored, bit 51 from the job sequencer and bit 52
       from the selector's capture test
   * - ``sel_ctl_rpt_eigen``
     - ``N_ANT`` x 32
     - sorted eigenvalues, element 0 the largest

The manager reads the record directly from these inputs while it writes the burst. It raises ready for one cycle
in the cycle after the last W beat has been accepted, or in the cycle after it decided to drop the record. During
a soft reset a record whose burst has not started is taken and discarded without an alarm. A burst that has
started is completed with its response, and the manager reports quiet only when it is idle and no burst is
outstanding.
