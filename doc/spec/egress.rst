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

Stall rule
~~~~~~~~~~

Beats leave in the order they arrived. A beat is presented in the later of its due cycle and the cycle after the
previous beat was taken. A downstream stall therefore delays only the hand-off, and every later beat keeps its own
due cycle. Once the stall ends the buffer presents one beat per cycle until it has caught up. ``m_beam_tvalid``
never falls without a transfer, and ``tdata``, ``tuser`` and ``tlast`` hold while ``tvalid`` is high.

Playout buffer
~~~~~~~~~~~~~~

The buffer holds 128 beats in a one-read one-write RAM. The next beat is fetched from it ahead of its due cycle
and the presented beat sits in the output register, so egress holds 130 beats in all.

A beat that arrives from the MAC array in cycle ``e`` is written in cycle ``e + 1``. It is dropped, with one
``egress_drop`` pulse in cycle ``e + 2``, when the RAM is full in cycle ``e + 1``, and the beats already held
keep their place. A beat taken on the port in cycle ``e`` makes room in time and a beat taken in cycle ``e + 1``
does not. With the RAM full a beat is always fetched and one presented, so the limit is 130 held beats. The only
exception is a fetched head that is not yet due with nothing presented, which needs more than 128 beats that are
not yet due and is outside the upstream contract.

The beats held during a stall that starts in cycle ``s`` are those whose port 0 beats were taken from cycle
``s - L_UL`` on. Under the contract of the ingress section a stall of ``T`` cycles therefore leaves at most
``(T + L_UL) / 4 + B + 1`` beats held, and a stall of up to ``4 * (130 - B - 1) - L_UL = 340`` cycles is
absorbed without loss. Without a stall egress holds at most ``L_UL / 4 + B + 1 = 45`` beats.

A beat that arrives after its due cycle, because the upstream broke the contract, is not dropped. It is presented
as early as the buffer allows, 4 cycles after it arrived at the earliest, and the fixed latency is lost for it.

Soft reset
~~~~~~~~~~

While ``ctl_all_soft_reset`` is high the buffer is emptied and arriving beats are discarded without alarms. A beat
already presented stays on the port until it is taken. ``egr_ctl_quiet`` rises in the cycle after that and
stays high until the soft reset ends. ``ctl_all_enable`` does not stop the playout.
