Egress
------

The egress unit (``cm_egress``) takes the beam beats of the MAC array, holds each one in a playout buffer until
its due cycle and presents it on the ``m_beam`` AXI4-Stream port. The due cycle is the arrival stamp of the
vector plus ``L_UL``, so the UL latency from the port 0 beat to the beam beat is one constant. The path in front
of egress is work-conserving and its delay varies, and the playout buffer absorbs that variation.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``mac_egr_beam_valid``
     - in
     - 1
     - a beam beat arrives, every cycle accepted
   * - ``mac_egr_beam_desc``
     - in
     - ``cm_vec_desc_t``
     - descriptor of the vector the beat belongs to
   * - ``mac_egr_beam_data``
     - in
     - ``N_BEAM`` x 32
     - beam ``b`` at bits [32b+31:32b]
   * - ``m_beam_tvalid``
     - out
     - 1
     - beat presented
   * - ``m_beam_tready``
     - in
     - 1
     - beat taken when high together with ``tvalid``
   * - ``m_beam_tdata``
     - out
     - ``N_BEAM`` x 32
     - beam ``b`` at bits [32b+31:32b], I in the low half, Q in the high half
   * - ``m_beam_tuser``
     - out
     - ``TAG_W``
     - ``desc.tag`` of the vector
   * - ``m_beam_tlast``
     - out
     - 1
     - ``desc.last`` of the vector
   * - ``egr_ctl_alarm``
     - out
     - ``cm_alarm_t``
     - one-cycle pulse on ``egress_drop``, other bits zero
   * - ``egr_ctl_quiet``
     - out
     - 1
     - soft reset seen, no beat presented and the buffer empty

The unit also has ``clk``, ``rst_n``, ``ctl_all_enable`` and ``ctl_all_soft_reset``.

Fixed latency
~~~~~~~~~~~~~

Egress keeps the same 16-bit cycle counter as ingress. A beat whose vector has arrival stamp ``a`` is due in
cycle ``a + L_UL`` (modulo 2^16), with ``L_UL = 112``. With no downstream stall every beam beat is presented
(``m_beam_tvalid`` rises) exactly in its due cycle, which is ``L_UL`` cycles after the cycle in which the port 0
beat of its vector was taken.

``L_UL`` is the sum of the worst delays in front of the playout buffer under the upstream contract of the
ingress section, with a margin:

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - ingress, port 0 beat to offered vector, with full skew ``W = 4``
     - 10
   * - wait at the ingress head, ``B + 3`` vectors at 4 cycles (``B = 16``)
     - 76
   * - one downlink precode operation ahead of it (TRX)
     - 2
   * - MAC array, vector taken to beam beat (``L_MAC``)
     - 9
   * - egress, beam beat to earliest presentation
     - 4
   * - margin
     - 11
   * - ``L_UL``
     - 112

Due pointer
~~~~~~~~~~~

Egress judges the due cycle of a beat once, when the beat arrives, and compares no cycle numbers after that. A beat
that arrives from the MAC array in cycle ``e`` (``mac_egr_beam_valid`` high) with arrival stamp ``a`` has the age
``g = (e - a) mod 2^16``.

* With ``g <= L_UL - 4`` the beat is on time. It is due in cycle ``e + L_UL - g``, at least 4 cycles after it
  arrived.
* With ``g >= L_UL - 3`` the beat is late and due in cycle ``e + 4``, the earliest cycle in which the buffer can
  present it. The fixed latency is lost for it. Only a broken contract makes a beat late.

A due pointer in the playout buffer passes each beat in time for its presentation in its due cycle. A beat behind
the pointer stays due however long it is held, so no stall can make a held beat look not yet due. The pointer
passes the beats in arrival order, at most one a cycle, and never passes a beat before the cycle after it passed
the beat written ahead of it. Under the contracts the due cycles rise in arrival order, so this never holds back a
beat.

Egress sees only the 16-bit stamp, so a beat that reaches it ``2^16`` or more cycles after its port 0 beat is
judged by its age modulo ``2^16``. No path in front of egress is that slow. A disable flushes the ingress
units, the MAC array and the playout buffers as a soft reset does, and no beat is taken while the block is
disabled (registers section, Enable and disable), so no vector waits across a disable however long it lasts.
Should a stale beat still arrive, the pointer rule keeps the order and presents nothing before its due cycle. A
stale UL beat is then presented as on time or late by its wrapped age, and the beats behind it wait for it. A
stale DL vector whose wrapped age lets it meet its due cycle (the DL playout buffer below) is presented in the
cycle that age gives, without an alarm, and one whose wrapped age is too large is dropped as late with a
``dl_egress_drop`` pulse.

Stall rule
~~~~~~~~~~

Beats leave in the order they arrived. A beat is presented in the later of its due cycle and the cycle after the
previous beat was taken. A downstream stall therefore delays only the hand-off, and every later beat keeps its own
due cycle. The rule holds after a stall of any length. The backlog leaves one beat a cycle, in arrival order, from
the first cycle in which ``m_beam_tready`` is high again, and this goes on while ``tready`` stays high until a beat
that is not yet due is reached. ``m_beam_tvalid`` never falls without a transfer, and ``tdata``, ``tuser`` and
``tlast`` hold while ``tvalid`` is high.

Playout buffer
~~~~~~~~~~~~~~

The buffer holds 128 beats in a one-read one-write RAM. The next beat is fetched from it ahead of its due cycle
and the presented beat sits in the output register, so egress holds 130 beats in all.

A beat that arrives from the MAC array in cycle ``e`` is written in cycle ``e + 1``, unless 130 earlier beats,
none of them dropped, are still held at the end of cycle ``e`` (after the take of that cycle). It is then dropped,
with one ``egress_drop`` pulse in cycle ``e + 2``, and the beats already held keep their place. At most
``L_UL - 2`` held beats are not yet due, so with the RAM full the fetched head is due and presented, and 130 held
beats are exactly a full RAM.

During a stall longer than the buffer absorbs the port holds one beat, the buffer fills, and from then on every
arriving beat is dropped until the port takes again. Each dropped beat gives one ``egress_drop`` pulse and one
count of ``ALARM_COUNT[4]``. When the stall ends the backlog leaves one beat a cycle, and while ``tready`` stays
high no later beat is dropped, because at most one beat arrives a cycle.

The beats held during a stall that starts in cycle ``s`` are those whose port 0 beats were taken from cycle
``s - L_UL`` on. Under the contract of the ingress section a stall of ``T`` cycles therefore leaves at most
``(T + L_UL) / 4 + B + 1`` beats held, and a stall of up to ``4 * (130 - B - 1) - L_UL = 340`` cycles is
absorbed without loss. Without a stall egress holds at most ``L_UL / 4 + B + 1 = 45`` beats.

Soft reset
~~~~~~~~~~

While ``ctl_all_soft_reset`` is high the buffer is emptied and arriving beats are discarded without alarms. A beat
that arrived in the cycle before the first soft reset cycle is judged in that cycle, so it is discarded in the same
way, with no drop pulse even when it is late or finds the buffer full. A beat
already presented stays on the port until it is taken. ``egr_ctl_quiet`` rises in the cycle after that and
stays high until the soft reset ends. ``ctl_all_enable`` does not stop the playout, but clearing ``CTRL.ENABLE``
starts a soft reset, which empties the buffer.

DL output (TRX64)
~~~~~~~~~~~~~~~~~

The DL egress unit (``cm_dl_egress``) takes the calibrated antenna vectors of the MAC array, holds each one until
its due cycle and presents it on the four ``m_dl`` AXI4-Stream ports, 16 antennas a port in the UL beat format.
The due cycle is the arrival stamp of the DL vector plus ``L_DL``, so the DL latency from the take on ``s_dl`` to
the antenna beats is one constant. The unit keeps the same 16-bit cycle counter as the two ingress units.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``mac_egr_dl_valid``
     - in
     - 1
     - an antenna vector arrives, every cycle accepted
   * - ``mac_egr_dl_desc``
     - in
     - ``cm_vec_desc_t``
     - descriptor of the DL vector
   * - ``mac_egr_dl_data``
     - in
     - ``N_ANT`` x 32
     - antenna ``a`` at bits [32a+31:32a]
   * - ``m_dl_tvalid[p]``, ``m_dl_tready[p]``
     - out, in
     - 1 each
     - handshake of port ``p``, ``p`` = 0 to 3
   * - ``m_dl_tdata[p]``
     - out
     - 512
     - antenna ``16p+i`` at bits [32i+31:32i], I in the low half, Q in the high half
   * - ``m_dl_tuser[p]``, ``m_dl_tlast[p]``
     - out
     - ``TAG_W``, 1
     - ``desc.tag`` and ``desc.last`` of the DL vector
   * - ``egr_ctl_dl_alarm``
     - out
     - ``cm_alarm_t``
     - one-cycle pulse on ``dl_egress_drop``, other bits zero
   * - ``egr_ctl_dl_quiet``
     - out
     - 1
     - soft reset seen, no beat presented on any port and the buffer empty

The unit also has ``clk``, ``rst_n``, ``ctl_all_soft_reset`` and ``ctl_all_static`` (for ``ant64``). With
``ant64`` clear only ports 0 and 1 are active, and ports 2 and 3 present nothing.

The unit keeps a registered copy of ``ant64`` and fixes the ports of a vector when it presents it. A vector first
presented in cycle ``p`` uses ``ant64`` as ``ctl_all_static`` showed it in cycle ``p - 2``. A beat that is already
presented is completed on its port whatever ``ant64`` does afterwards, and the next vector waits for it as the
stall rule below says. So ``STATIC0.ANT64``, which only changes while the block is disabled, can be written while
vectors still drain. A write in access phase cycle ``a`` applies to every vector first presented in cycle ``a + 3``
or later.

DL fixed latency and stall rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A DL vector taken on ``s_dl`` in cycle ``t`` is due in cycle ``t + L_DL`` (modulo 2^16), with ``L_DL = 128``. With
no stall every active port presents its beat of the vector (``m_dl_tvalid[p]`` rises) exactly in the due cycle.

The active ports always present one vector together. A vector is presented, on every active port in the same
cycle, in the later of its due cycle and the cycle after the last active port took its beat of the previous
vector. Each port keeps ``tvalid`` high until its own beat is taken, and ``tdata``, ``tuser`` and ``tlast`` hold
meanwhile. A port that has handed over its beat shows ``tvalid`` low until the next vector. A stall on any port
therefore delays only the hand-off, and later vectors keep their due cycles. As in UL, the rule holds after a stall
of any length, and the backlog leaves one vector a cycle from the first cycle in which every active port that
holds a beat takes it.

Due-ness is judged on arrival with the due pointer of the UL egress, with ``L_DL`` in place of ``L_UL``, and a
stale vector is handled as stated there. A DL vector
that arrives from the array in cycle ``e`` with arrival stamp ``t`` (its take on ``s_dl``) is on time when
``(e - t) mod 2^16 <= L_DL - 4 = 124``, so that it can be presented in its due cycle. Otherwise it is late and is
dropped, with one ``dl_egress_drop`` pulse in cycle ``e + 2``, and the vectors already held keep their place. The
array delivers a precoded vector ``L_PRECODE`` cycles after it takes the precode operation (MAC section), so a DL
vector is dropped as late exactly when the array takes it in cycle ``t + 115`` or later. A late vector is never
written to the buffer and takes no place in it.

A DL vector is therefore presented in its due cycle unless a port held back the vector before it, and a vector
that could not be presented in time is dropped and counted. Under the DL and UL contracts no vector is late. A
realignment with a small ``pulse_offset`` (timing section, DL hold around UL sounding) shortens the hold lead, and
DL vectors taken just before it can then wait behind the sounding vectors in the array until they are late.

DL latency budget
~~~~~~~~~~~~~~~~~

``L_DL`` is the sum of the worst delays in front of the playout buffer under the DL contract of the ingress section
and the UL contract, with a margin. The MAC array serves UL ahead of DL at operation boundaries, so the wait of a
DL vector is a busy period of the array. Take the last cycle ``u`` before the vector is offered in which no UL
vector was offered or buffered. From ``u`` until the vector is taken the array is never idle, and in that time it
runs the UL vectors that reached the UL elastic buffer in the window, one operation that was running at ``u``, and
the DL vectors ahead of this one. Under the UL contract at most ``L/4 + 17`` UL vectors reach the elastic buffer in
any ``L`` cycles (16 for the burst and 1 for the 4-cycle spread of the formation delay), at 2 cycles each outside a
sounding symbol. At most 7 DL vectors are ahead, because the DL ingress has 8 places. The wait ``L`` therefore
obeys ``L <= 2 (L/4 + 17) + 2 + 7 x 2``, which gives ``L <= 100``. Solving for ``L`` doubles every term, and the
table lists the doubled terms.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - DL ingress, beat taken to vector offered
     - 3
   * - wait behind UL operations under UL priority and the UL contract (17 vectors of burst and spread at 2 cycles,
       doubled)
     - 68
   * - wait for the operation running at the start of the busy period (2 cycles, doubled)
     - 4
   * - wait behind the 7 DL vectors ahead in the ingress buffer (2 cycles each, doubled)
     - 28
   * - MAC array, DL vector taken to antenna vector (``L_PRECODE`` of the MAC section)
     - 10
   * - egress, antenna vector to earliest presentation
     - 4
   * - margin
     - 11
   * - ``L_DL``
     - 128

No UL sounding operation appears in the budget. The hold stops DL input 128 cycles before a UL sounding symbol, so
a DL vector taken before it reaches the array at least 25 cycles before the first sounding vector can be offered.
The last sounding vector is offered at most 10 cycles after the symbol ends and waits at most 76 cycles (the UL
budget), so its 4-cycle update is over before DL input resumes 128 cycles after the end. A DL vector after the
hold is offered at least 123 cycles after the last sounding vector reached the elastic buffer. A busy period that
reaches back to sounding vectors charges 2 more cycles for each of them, but they share the UL rate limit with the
data vectors and lie that far back, so such a wait stays below 45 cycles. A covariance drain stall
of the array only follows a sounding run shortened by dropped vectors, which is outside the contract. The target of
96 cycles did not fit, because the wait alone can reach 100 cycles, so ``L_DL`` is 128.

DL playout buffer
~~~~~~~~~~~~~~~~~

The buffer holds 128 DL vectors of ``N_ANT x 32`` bits with their tag and last flag in a one-read
one-write RAM behind the RAM wrapper, which maps it to 33 register-file macros of 128 x 64 bits. The next vector is
fetched ahead of its due cycle and the presented vector sits in the four port registers, so egress holds 130
vectors in all.

An on-time vector is written or dropped by the overflow rule of the UL playout buffer, with the last port take of
the presented vector in place of the take and a ``dl_egress_drop`` pulse in place of ``egress_drop``. A vector
that is both late and finds the buffer full gives one pulse. Every ``dl_egress_drop`` pulse adds one to
``ALARM_COUNT[15]``.

The vectors held during a stall that starts in cycle ``s`` are those taken on ``s_dl`` from cycle ``s - L_DL`` on.
Under the DL contract a stall of ``T`` cycles therefore leaves at most ``(T + L_DL) / 4 + 17`` vectors held, and a
stall of up to ``4 x (130 - 17) - L_DL = 324`` cycles on any set of ports is absorbed without loss. Without a
stall egress holds at most ``L_DL / 4 + 17 = 49`` vectors.

DL soft reset
~~~~~~~~~~~~~

While ``ctl_all_soft_reset`` is high the buffer is emptied and arriving vectors are discarded without alarms. As
in UL, this includes a vector that arrived in the cycle before the first soft reset cycle, late or not. A beat
already presented stays on its port until that port takes it, and nothing else is presented.
``egr_ctl_dl_quiet`` rises in the second cycle of the soft reset or in the cycle after the last such beat is taken,
whichever is later, and stays high until the soft reset ends. The enable bit does not stop the playout, but its
clear starts a soft reset.

The unit test ``tb_dl_egress`` (``make test-dl_egress_ant64``, ``test-dl_egress_ant32`` and
``test-dl_egress_random_state``) checks every port in every cycle against a model of these rules, with random
``tready`` per port, a 324-cycle stall on one port and on two ports in turn at the contract's full rate (126 vectors
held at most, no loss), an overflow with ports that take one at a time, arrivals from 4 cycles before to 1 cycle
after the due cycle, on both sides of the late limit, soft and hardware resets in mid-traffic with a vector from the
array in the first cycle after each, and an ``ant64`` change while one port holds a beat. Each ``dl_egress_drop``
pulse is checked in the cycle the model predicts. ``test-dl_egress_long_stall_ant64`` and
``test-dl_egress_long_stall_ant32`` add a 40,000-cycle stall on one port under contract traffic. The UL unit test
``tb_egress`` covers the same rules on the beam port, and ``test-egress_long_stall`` adds the same long stall.
