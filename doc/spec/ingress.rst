Ingress
-------

The ingress unit (``cm_ingress``) takes the UL resource elements from ``N_PORT`` AXI4-Stream ports, lines up
the beats that belong to one subcarrier, checks their tags and writes each complete vector into an elastic
buffer. The MAC array takes vectors from the buffer head. Every vector carries three stamps: the arrival cycle
of its port 0 beat, the absolute slot and the symbol type. The arrival stamp is what makes the UL latency
fixed, because egress plays every beam beat out at its arrival plus ``L_UL``.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_ul_tvalid``
     - in
     - ``N_PORT``
     - beat offered
   * - ``s_ul_tready``
     - out
     - ``N_PORT``
     - beat taken when high together with ``tvalid``
   * - ``s_ul_tdata``
     - in
     - ``N_PORT`` x 512
     - antenna ``16p+i`` of port ``p`` at bits [32i+31:32i], I in [15:0], Q in [31:16]
   * - ``s_ul_tuser``
     - in
     - ``N_PORT`` x ``TAG_W``
     - ``cm_tag_t``: slot, symbol, subband, subcarrier
   * - ``s_ul_tlast``
     - in
     - ``N_PORT``
     - last subcarrier of the symbol
   * - ``tim_ing_ul_valid``
     - in
     - 1
     - the timing unit publishes a UL position
   * - ``tim_ing_ul_sym_start``
     - in
     - 1
     - first cycle of a UL symbol
   * - ``tim_ing_ul_slot``, ``tim_ing_ul_symbol``
     - in
     - ``SLOT_W``, ``SYMBOL_W``
     - expected UL slot and symbol
   * - ``tim_ing_ul_abs_slot``
     - in
     - ``ABS_SLOT_W``
     - absolute slot number
   * - ``tim_ing_ul_sym_type``
     - in
     - ``cm_sym_type_e``
     - symbol type of the published symbol
   * - ``tim_all_ul_epoch_cur``, ``tim_all_ul_epoch_next``
     - in
     - ``cm_epoch_t``
     - current and next UL epoch, for ``n_subband``
   * - ``tim_all_realign``
     - in
     - 1
     - the UL timeline was realigned to a frame pulse (one-cycle pulse)
   * - ``ing_mac_vec_valid``
     - out
     - 1
     - a vector is offered to the MAC array
   * - ``mac_ing_vec_ready``
     - in
     - 1
     - the MAC array takes the vector in this cycle
   * - ``ing_mac_vec_desc``
     - out
     - ``cm_vec_desc_t``
     - descriptor of the offered vector
   * - ``ing_mac_vec_data``
     - out
     - ``N_ANT`` x 32
     - antenna ``a`` at bits [32a+31:32a]
   * - ``ing_ctl_alarm``
     - out
     - ``cm_alarm_t``
     - one-cycle pulses on ``tag_error``, ``underrun`` and ``overrun``, other bits zero
   * - ``ing_ctl_quiet``
     - out
     - 1
     - soft reset seen and nothing left in flight

The unit also has ``clk``, ``rst_n``, ``ctl_all_enable``, ``ctl_all_soft_reset``, ``ctl_ing_soft_request`` and
``ctl_all_static``. ``ctl_ing_soft_request`` is high in the access phase cycle of the ``CTRL.SOFT_RESET`` write that
starts a soft reset, the cycle before ``ctl_all_soft_reset`` rises.

Port handshake
~~~~~~~~~~~~~~

``s_ul_tready`` is a flop. It is high in every cycle that follows a cycle with ``ctl_all_enable`` high and
``ctl_all_soft_reset`` and ``ctl_ing_soft_request`` low, and it is low during and in the first cycle after a
hardware reset. It is therefore low from the first cycle of a soft reset to the first cycle after it, and no
beat is taken while the unit is in reset. A ``CTRL`` write that clears ``CTRL.ENABLE`` starts a soft reset and
raises ``ctl_ing_soft_request`` in its access phase, so ``s_ul_tready`` is low from the next cycle and stays low
while the block is disabled. After an enable written in access phase cycle ``a`` it is high from cycle ``a + 2``,
or from the second cycle after the soft reset ends if the flush of the disable is still running. The upstream is
never stalled, so a source that sees ``tready`` low must treat the beat as lost. Every beat taken on every active
port goes into that port's own deskew FIFO.

We define cycle numbers by a 16-bit free-running counter that hardware reset clears. A beat is taken in cycle
``c`` when ``tvalid`` and ``tready`` are high in that cycle. The arrival stamp of a vector is the counter value
in the cycle in which its port 0 beat was taken. Egress keeps an identical counter.

Upstream contract
~~~~~~~~~~~~~~~~~

The upstream must keep to the following rules. Under them no vector is dropped and every beam beat meets its
due cycle.

* Rate: in any window of ``4n`` cycles at most ``n + B`` vectors are taken on port 0, with ``B = 16``. At 273
  PRBs a symbol of 3,276 vectors at one vector every 4 cycles uses 13,104 cycles.
* Skew: every beat of a vector is taken within ``W = 4`` cycles of that vector's port 0 beat, before or after it.
* Order: on every port the beats follow subcarrier order, and all ports carry the same sequence of tags.
* Subband size: in a UL sounding symbol every subband that carries vectors carries at least 6 PRBs (72 vectors),
  so that each covariance run outlasts the drain of the run before it (MAC array section, Covariance).

Deskew and vector assembly
~~~~~~~~~~~~~~~~~~~~~~~~~~

A vector is the set of one beat from every active port with equal ``tuser`` and ``tlast``. Each port has a
deskew FIFO that holds ``2W + 2 = 10`` beats. A beat is visible at its FIFO head from two cycles after it was
taken. The age of a head beat is the current cycle minus the cycle in which it was taken.

In every cycle the heads are examined once, in this order:

#. If port 0 has a head and every active port has a head equal to it, the vector is formed and all heads are
   removed.
#. Otherwise, if port 0 has a head and other ports have heads behind it (same slot and symbol, lower
   subcarrier), those heads are removed at once with one ``underrun`` alarm, because their port 0 beat can no
   longer come.
#. Otherwise, if any head is stale, the stale head of the lowest port is taken as the reference. A port 0
   head is stale from an age of ``W + 3`` and a head of another port from ``2W + 3``, because such a beat may
   lead its port 0 beat by ``W``. It is removed together with every other head that is not ahead of it. A head
   is ahead of the reference when it has the reference's slot and symbol and a higher subcarrier, or another
   slot or symbol and a lower subcarrier, as the start of a later symbol has. One alarm is raised:
   ``tag_error`` if every active port lost a head and at least one of them differs from the reference in tag
   or ``tlast``, because the ports then disagree on one position, and ``underrun`` otherwise.
#. Otherwise nothing is removed.

A head that is ahead of the reference belongs to a later vector, which is the case of a beat that went missing
on that port, so it is kept and the lost vector counts as an underrun. A head with the reference's subcarrier
and another slot or symbol is not ahead. A beat whose slot, symbol, subband or ``tlast`` is corrupted on one
port therefore leaves with the other beats of its vector and raises ``tag_error``.

A beat taken in cycle ``c`` is dropped with ``overrun`` when 10 beats of its port taken before it are still in
the FIFO at the end of cycle ``c``. Under the contract this never happens. A beat that leads its port 0 beat by
``W`` can wait ``2W + 1`` cycles for a partner on another port that trails by ``W``, and a burst adds one beat a
cycle to its FIFO meanwhile.

A vector formed from beats that arrive with zero skew is offered to the MAC array 6 cycles after its port 0 beat
was taken, and with the full skew ``W`` after 10 cycles, when the buffer is empty and the MAC array is ready.

32-antenna operation
~~~~~~~~~~~~~~~~~~~~

With ``ant64`` clear on a 64-antenna build only ports 0 and 1 are active. Ports 2 and 3 keep ``tready`` high
while enabled, their beats are discarded unchecked, and antennas 32 to 63 of every vector read as zero. The
UL16 build has one port, which is port 0.

Tag checks
~~~~~~~~~~

Every formed vector is checked against the tag of the previous vector that reached the check, whether that one
passed or not. A vector starts a new symbol when its slot or symbol differs from the previous vector's, when
it is the first vector after reset or soft reset, or when it carries a realignment mark.

A realignment of the UL timeline (``tim_all_realign`` high) marks the first port 0 beat taken in that cycle or
later. The mark goes with the vector of that beat. If that vector is removed at deskew, or the beat is lost to
a full FIFO, the mark passes to the next vector that is formed. An upstream that follows the frame pulse
restarts at subcarrier 0 after a realignment, so the restarted symbol passes the order check even when its slot
and symbol equal those of the symbol that was cut off. With ``S = 12 * n_prb - 1`` the checks are:

.. list-table::
   :header-rows: 1

   * - Check
     - Passes when
   * - position
     - ``tim_ing_ul_valid`` was high and the tag's slot and symbol equal ``tim_ing_ul_slot`` and
       ``tim_ing_ul_symbol``, all taken in the cycle of the port 0 beat
   * - subcarrier order
     - the subcarrier is 0 in a new symbol and the previous subcarrier plus one otherwise
   * - subcarrier range
     - the subcarrier is at most ``S``
   * - last flag
     - ``tlast`` is high exactly when the subcarrier is ``S``
   * - subband
     - the subband is below ``n_subband`` of the vector's epoch, and in the same symbol at least the previous
       vector's subband

The vector's epoch is ``tim_all_ul_epoch_next`` when its absolute slot is at or after that epoch's
``first_slot`` (modulo 2^16), and ``tim_all_ul_epoch_cur`` otherwise. A vector that fails any check is dropped
with one ``tag_error`` pulse. Note that a missing vector inside a symbol costs its successor as well, because the
successor fails the subcarrier order check.

Short symbols
~~~~~~~~~~~~~

A symbol is open from its first vector that reaches the check until a vector with ``tlast`` does. A symbol that
is still open when it ends has ended short and raises one ``underrun`` pulse. It has ended when a vector that
starts a new symbol reaches the check, or 16 cycles after ``tim_ing_ul_sym_start`` if its slot and symbol then
differ from the published position, whichever comes first. A vector that reaches the check in the cycle of the
16-cycle check decides alone.
Nothing is dropped for a short symbol.

Elastic buffer
~~~~~~~~~~~~~~

Vectors that pass are written, with their descriptors, into a 32-entry buffer of ``N_ANT`` x 32 bits plus the
descriptor width, and offered to the MAC array in order. The buffer holds 32 vectors besides the one offered.
The offered vector stays on ``ing_mac_vec_*`` until the MAC array takes it, and the next one can be offered in
the following cycle.

A vector formed in cycle ``f`` finds the buffer full when, in cycle ``f + 1``, 32 vectors besides the offered
one are held, counting the vector formed in cycle ``f - 1`` if it passes its checks. A take in cycle ``f`` makes
room for it and a take in cycle ``f + 1`` does not. A vector that passes its checks and finds the buffer full is
dropped with one ``overrun`` pulse. A vector that fails a check raises only ``tag_error``.

.. list-table::
   :header-rows: 1

   * - Descriptor field
     - Value
   * - ``tag``, ``last``
     - ``tuser`` and ``tlast`` of the beats
   * - ``sym_type``
     - ``tim_ing_ul_sym_type`` in the cycle of the port 0 beat
   * - ``abs_slot``
     - ``tim_ing_ul_abs_slot`` in the cycle of the port 0 beat
   * - ``arrival``
     - counter value in the cycle of the port 0 beat

Under the contract the buffer holds at most ``B + 3`` vectors while the MAC array spends 4 cycles on every vector,
so a vector waits at most ``4 * (B + 3)`` cycles at the head.

Alarms
~~~~~~

Each dropped vector and each short symbol gives exactly one pulse on its alarm bit. When two events of the same
kind fall in one cycle the second pulse follows one cycle later, so the counters in the control unit count every
event. Besides the event being pulsed, up to 127 events of one kind can wait for their pulse (63 in the UL16
build). Only a flood of more than one event of a kind per cycle, sustained for over a hundred cycles, can exceed
that, and the excess is then not counted. This needs traffic far outside the upstream contract.

.. list-table::
   :header-rows: 1

   * - Bit
     - Event
   * - ``tag_error``
     - vector dropped by a tag check, or ports that disagree at deskew
   * - ``underrun``
     - beat missing past the skew window, or a symbol that ended short
   * - ``overrun``
     - elastic buffer or a deskew FIFO full

When no earlier event of its kind is waiting, the pulse of an event leaves in the cycle below. A vector is formed
in cycle ``f`` when its heads are removed together, at the earliest in cycle ``c + 2`` for a port 0 beat taken in
cycle ``c``.

.. list-table::
   :header-rows: 1

   * - Event
     - Pulse
   * - beat taken in cycle ``c`` that finds its deskew FIFO full (``overrun``)
     - ``c + 2``
   * - heads removed at deskew in cycle ``d`` without forming a vector (``tag_error`` or ``underrun``)
     - ``d + 2``
   * - vector that fails a tag check (``tag_error``)
     - ``f + 3``
   * - short symbol found by the vector that starts the next symbol (``underrun``)
     - ``f + 3`` of that vector
   * - short symbol found by the timer 16 cycles after ``tim_ing_ul_sym_start`` in cycle ``s`` (``underrun``)
     - ``s + 18``
   * - vector that finds the elastic buffer full (``overrun``)
     - ``f + 4``

Soft reset and hardware reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``ctl_all_soft_reset`` is high ``tready`` is low on every port, the deskew FIFOs, the check state and the
elastic buffer are emptied, and ``ing_mac_vec_valid`` is low. ``ing_ctl_quiet`` rises in the second cycle of the
soft reset and stays high until it ends. Vectors in flight are lost without alarms. A pulse due in the first
cycle of the soft reset still leaves, and every later one is lost with the events still waiting. The first beat
taken after a soft reset or a hardware reset starts a new symbol at the check.

DL input (TRX64)
~~~~~~~~~~~~~~~~

The DL ingress unit (``cm_dl_ingress``) takes one DL vector a beat on the ``s_dl`` port, checks its tag against
the DL position with the tag checks of the UL path and keeps up to 8 vectors for the MAC array. A DL vector holds
the ``N_BEAM`` layers of one subcarrier. Unlike the UL ports, ``s_dl`` is an ordinary back-pressured AXI4-Stream
port, so a beat waits at the source until it is taken. The arrival stamp comes from a 16-bit cycle counter that
is cleared by hardware reset, so it equals the UL stamp of the same cycle and egress can keep one time base.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_dl_tvalid``, ``s_dl_tready``, ``s_dl_tlast``
     - in, out, in
     - 1 each
     - handshake and last subcarrier of the symbol
   * - ``s_dl_tdata``
     - in
     - ``N_BEAM`` x 32
     - layer ``l`` at bits [32l+31:32l], I in [15:0], Q in [31:16], Q1.15
   * - ``s_dl_tuser``
     - in
     - ``TAG_W``
     - ``cm_tag_t`` of the vector
   * - ``tim_ing_dl_valid``, ``tim_ing_dl_sym_start``, ``tim_ing_dl_slot``, ``tim_ing_dl_symbol``,
       ``tim_ing_dl_abs_slot``, ``tim_ing_dl_sym_type``
     - in
     -
     - published DL position, with the meaning of the UL signals of the timing section
   * - ``tim_ing_dl_hold``
     - in
     - 1
     - DL input held around a UL sounding symbol
   * - ``tim_all_ul_epoch_cur``, ``tim_all_ul_epoch_next``, ``tim_all_realign``
     - in
     -
     - as for UL
   * - ``dl_mac_vec_valid``
     - out
     - 1
     - a DL vector is offered to the MAC array
   * - ``mac_dl_vec_ready``
     - in
     - 1
     - the MAC array takes it in this cycle
   * - ``dl_mac_vec_desc``
     - out
     - ``cm_vec_desc_t``
     - descriptor of the offered vector
   * - ``dl_mac_vec_data``
     - out
     - ``N_BEAM`` x 32
     - layer ``l`` at bits [32l+31:32l]
   * - ``ing_ctl_dl_alarm``
     - out
     - ``cm_alarm_t``
     - one-cycle pulses on ``dl_tag_error`` and ``dl_underrun``, other bits zero
   * - ``ing_ctl_dl_quiet``
     - out
     - 1
     - soft reset seen and nothing left in flight

The unit also has ``clk``, ``rst_n``, ``ctl_all_enable``, ``ctl_all_soft_reset``, ``ctl_ing_soft_request`` and
``ctl_all_static``. ``ctl_ing_soft_request`` is high in the access phase cycle of the ``CTRL.SOFT_RESET`` write that
starts a soft reset, the cycle before ``ctl_all_soft_reset`` rises.

DL handshake
~~~~~~~~~~~~

The unit has 8 places. A vector takes a place in the cycle its beat is taken and gives it back in the cycle the
MAC array takes it, or, if it fails a tag check, in the second cycle after its beat was taken. ``s_dl_tready`` is
a flop. It is high in cycle ``c + 1`` exactly when, in cycle ``c``, the hardware reset was released,
``ctl_all_enable`` was high, ``ctl_all_soft_reset``, ``ctl_ing_soft_request`` and ``tim_ing_dl_hold`` were low,
and fewer than 8 places were taken at the end of that cycle. It is therefore low during hardware reset and in the
first cycle after it, while the block is disabled, from the first cycle of a soft reset to the first cycle after
it, and in every cycle that follows a cycle of the hold. A disable raises ``ctl_ing_soft_request`` in the access
phase of its ``CTRL`` write, so ``s_dl_tready`` is low from the next cycle, as for ``s_ul_tready``.

The hold window around a UL sounding symbol is given in the timing section. A DL vector that was taken before the
hold reaches the array long before the first sounding vector, and the last sounding operation ends before DL input
resumes (see the ``L_DL`` budget in the egress section), so no taken DL vector ever waits behind a covariance
update. DL input stops for the whole window, a little over one symbol.

DL symbols under a sounding hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A beat of a DL symbol can only be taken while the DL timeline is in that symbol, so the hold takes input cycles
from the DL symbols it overlaps. ``s_dl_tready`` is low from cycle ``S - 127`` to cycle ``E + 128`` of a UL
sounding symbol ``k`` that runs from ``S`` to ``E``. The DL symbol that it hits hardest is ``j = k +
DL_ADVANCE``, counted on into the next slot as ``j - 14`` when ``j`` is 14 or more. DL symbol ``j`` starts
together with UL symbol ``k``, or 192 cycles after it when a long symbol lies among UL symbols ``k`` to ``k +
DL_ADVANCE - 1``.

.. list-table::
   :header-rows: 1

   * - Start of DL symbol ``j``
     - Lengths
     - DL symbol before ``j``
     - DL symbol ``j``
     - DL symbol after ``j``
   * - with UL symbol ``k``
     - ``j`` no longer than ``k``
     - last 127 cycles lost
     - no input
     - first 129 cycles lost
   * - with UL symbol ``k``
     - ``j`` long, ``k`` normal
     - last 127 cycles lost
     - 63 cycles left
     - untouched
   * - 192 cycles after UL symbol ``k``
     - ``k`` long, ``j`` normal
     - last 319 cycles lost
     - no input
     - first 129 cycles lost
   * - 192 cycles after UL symbol ``k``
     - both normal
     - last 319 cycles lost
     - 63 cycles left
     - untouched

Under the DL upstream contract a symbol with ``L`` input cycles can carry at most ``ceil(L / 4) + 16`` vectors, and
``12 n_prb`` vectors are needed. A 273-PRB symbol needs 13,040 input cycles. This gives the limits below.

.. list-table::
   :header-rows: 1

   * - Input lost
     - 30 kHz normal symbol
     - 30 kHz long symbol
     - 15 kHz symbol
   * - last 127 cycles
     - 13,025 cycles, 272 PRBs
     - 13,217 cycles, 273 PRBs
     - 273 PRBs
   * - first 129 cycles
     - 13,023 cycles, 272 PRBs
     - 13,215 cycles, 273 PRBs
     - 273 PRBs
   * - last 319 cycles
     - 12,833 cycles, 268 PRBs
     - 13,025 cycles, 272 PRBs
     - 273 PRBs
   * - all but 63 cycles, or all
     - no vectors
     - no vectors
     - no vectors

Software must therefore type DL symbol ``j`` as ``SYM_IDLE`` (or send nothing in it) in every slot with UL sounding
in symbol ``k``, and at 30 kHz it must keep the PRB count of the two neighbours within the limits above. Two
sounding symbols in a row give one window, in which each takes its own DL symbol ``j`` and only the outer
neighbours lose cycles. For example, at 30 kHz with ``DL_ADVANCE`` 2 and sounding in symbol 13 of slot ``m``,
DL symbol 1 of slot ``m + 1`` keeps 63 cycles and must carry nothing, and DL symbol 0 of slot ``m + 1`` can carry
at most 272 PRBs. A symbol that carries more loses vectors with ``dl_tag_error`` and ``dl_underrun``, because the
source can no longer finish it inside the DL symbol.

DL upstream contract
~~~~~~~~~~~~~~~~~~~~

The DL upstream must keep the rate rule of the UL contract, so in any window of ``4n`` cycles at most ``n + 16``
DL vectors are taken. Beats that the port holds back do not count until they are taken. Outside the hold the array
sustains one DL vector every 4 cycles next to UL combining at full load, so a source at the contract rate is only
held back by a burst, by the hold and by a stalled array. The fixed DL latency of the egress section holds for
every vector taken under this rule and the UL contract.

DL tag checks
~~~~~~~~~~~~~

Every DL vector that is taken goes through the tag checks of the UL path, in the cycle after it was taken, with
these differences:

* The position check compares with ``tim_ing_dl_valid``, ``tim_ing_dl_slot`` and ``tim_ing_dl_symbol`` in the
  cycle the beat was taken.
* There is one port, so there is no deskew and no check across ports. A missing beat costs its successor, which
  fails the subcarrier order check.
* The realignment mark goes to the first DL beat taken in the cycle of ``tim_all_realign`` or later.
* The short-symbol rule runs on the DL position. Its timer starts at ``tim_ing_dl_sym_start``, and it compares with
  the DL slot and symbol 16 cycles later.
* The epoch for ``n_subband`` is chosen from ``tim_ing_dl_abs_slot`` in the cycle of the take, as for UL.

The symbol type is not checked here. It is stamped into the descriptor, and the MAC array drops a DL vector whose
type is not ``SYM_DL`` with ``dl_sched_drop``.

.. list-table::
   :header-rows: 1

   * - Descriptor field
     - Value
   * - ``tag``, ``last``
     - ``s_dl_tuser`` and ``s_dl_tlast``
   * - ``sym_type``
     - ``tim_ing_dl_sym_type`` in the cycle of the take
   * - ``abs_slot``
     - ``tim_ing_dl_abs_slot`` in the cycle of the take
   * - ``arrival``
     - counter value in the cycle of the take

DL buffer and hand-off
~~~~~~~~~~~~~~~~~~~~~~

A vector that passes is offered on ``dl_mac_vec_*`` 3 cycles after its beat was taken when nothing is ahead of it,
and later vectors follow in order, one per cycle at most. The offered vector stays until the array takes it. The
places make room for every vector that is taken, so the DL path never drops a vector for lack of room and has no
overrun alarm. The buffer is a flop FIFO of 8 entries of ``N_BEAM x 32`` bits plus the descriptor.

DL alarms
~~~~~~~~~

Each failing vector gives one ``dl_tag_error`` pulse 3 cycles after its beat was taken. A symbol that ended short
gives one ``dl_underrun`` pulse, 3 cycles after the take of the vector that starts the next symbol, or 18 cycles
after ``tim_ing_dl_sym_start`` when the timer decides. Nothing is dropped for a short symbol. At most one vector
reaches the check in a cycle, so two events of one kind never coincide.

DL soft reset and hardware reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``ctl_all_soft_reset`` is high the check state, the places and the buffer are emptied and
``dl_mac_vec_valid`` is low. No beat is taken during a soft reset. Every vector taken before it that has not
reached the array is lost, and so is every alarm pulse due after its first cycle. ``ing_ctl_dl_quiet`` rises in the second cycle of the soft reset and stays high until it ends. The first beat
taken after a soft reset or a hardware reset starts a new symbol at the check.

The unit test ``tb_dl_ingress`` (``make test-dl_ingress_seed_one`` and the other ``dl_ingress_*`` targets) checks
``s_dl_tready`` in every cycle, every offer and hand-off, and every alarm on its exact cycle against a model of
these rules. It covers every tag error kind, a range error, symbols that end short by vector and by timer, the
hold, a slow and a stalled array, a disabled window, a realignment, a soft and a hardware reset in mid-traffic,
a beat presented in the first cycle of the soft reset, and a beat presented in the first cycle after each reset.
