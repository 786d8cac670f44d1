Coleraine-MIMO interface specification
======================================

Coleraine-MIMO reduces the frequency-domain resource elements of up to 64 antennas to up to 16 beams on each of up
to four subbands. In sounding symbols it accumulates each subband's covariance, averages it across occasions, and
finds the dominant subspace by two-sided cyclic Jacobi on a folded Brent-Luk array. The selected eigenvectors become
the combining weights of a later slot, switched in band on an exact slot boundary. With tracking enabled, a job can
instead refine the subband's previous eigenvectors with one to three sweeps (see Tracking). Everything at the ports
and registers that a user or a testbench can observe is specified here and in the sections included below. Where
this document and a unit's behaviour disagree, this document decides.

Builds
------

One RTL source gives every build through three top-level parameters.

.. list-table::
   :header-rows: 1

   * - Build
     - ``N_ANT``
     - ``N_BEAM``
     - ``TRX_EN``
     - UL ports
     - Jacobi array
     - Use
   * - UL64
     - 64
     - 16
     - 0
     - 4
     - 8 x 8 processors
     - product
   * - TRX64
     - 64
     - 16
     - 1
     - 4
     - 8 x 8 processors
     - product with downlink
   * - UL16
     - 16
     - 4
     - 0
     - 1
     - 2 x 2 processors
     - fast tests and layout

``N_BEAM`` is always ``N_ANT/4``. The MAC array has ``N_BEAM`` rows and ``N_ANT/2`` columns of complex
multiply-accumulators. TRX64 adds the DL layer port, the precode mode of the MAC array, the DL direction of the
weight store with the calibration table, and the four DL antenna ports (see Downlink). Software reads the build
parameters from the ``BUILD`` register (offset 0x004: ``N_ANT``, ``N_BEAM`` and ``TRX_EN``) and the identity from
the ``ID`` register (offset 0x000, 0x434D_0102 for version 1.2), as the register map gives them (Registers).

We process a 32-antenna run on a 64-antenna build (static setting ``ant64`` cleared) exactly as a 64-antenna run
whose antennas 32 to 63 are zero. Ports 2 and 3 are then ignored: their ``tready`` stays high while the block is
enabled and their data and tags are not checked. Every cycle count in this document is therefore the same for 32
and 64 antennas.

Clock and reset
---------------

There is one clock, ``clk``, at 368.64 MHz (2.713 ns), three times the 122.88 Msps sample rate of a 100 MHz
carrier. All ports are synchronous to its rising edge. ``rst_n`` is an asynchronous active-low reset. Its
assertion takes effect at once and its release is synchronized inside the block over two clock edges. Every
output is at its reset value while the internal reset is asserted. No port accepts a transfer while the logic
behind it is in reset: every ``tready``, ``pready`` and ``m_axi_bready`` is low during reset (APB accesses wait).
The soft reset in the control register is the other reset, and clearing the enable bit starts one as well. Both are
described with the registers and keep the register contents. Every ``s_ul_tready`` and ``s_dl_tready`` is low from the cycle after the access phase of the write that
starts it until the first cycle after it ends.

A hardware reset abandons a report burst in flight. The memory system behind the AXI4 port need not be reset with
the block, and a write response that it still owes is taken after the reset and ignored. A burst whose W beats the
reset cut cannot be ended, because AXI4 cannot abandon a burst, so the memory port must be reset with the block
whenever the reset can fall inside a burst (registers section, Report ring).

Top-level ports
---------------

``N_PORT`` is ``N_ANT/16``. ``TAG_W`` is the width of the stream tag, 23 bits. Tracking adds no port (see
Tracking).

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``frame_pulse``
     - in
     - 1
     - one-cycle pulse at each 10 ms frame start (see Timing)
   * - ``s_ul_tvalid``, ``s_ul_tready``, ``s_ul_tlast``
     - in, out, in
     - ``N_PORT`` each
     - UL AXI4-Stream handshake and last subcarrier of a symbol, one per port
   * - ``s_ul_tdata``
     - in
     - ``N_PORT`` x 512
     - 16 antennas a beat, antenna ``16p+i`` of port ``p`` at bits ``[32i+31:32i]``, I in the low half and Q in the
       high half, two's complement Q1.15
   * - ``s_ul_tuser``
     - in
     - ``N_PORT`` x ``TAG_W``
     - stream tag of the beat
   * - ``m_beam_tvalid``, ``m_beam_tready``, ``m_beam_tlast``
     - out, in, out
     - 1 each
     - beam AXI4-Stream handshake and ``tlast`` of the vector
   * - ``m_beam_tdata``
     - out
     - ``N_BEAM`` x 32
     - beam ``b`` at bits ``[32b+31:32b]``, I low, Q high
   * - ``m_beam_tuser``
     - out
     - ``TAG_W``
     - tag of the vector that the beams were formed from
   * - ``s_dl_tvalid``, ``s_dl_tready``, ``s_dl_tlast``
     - in, out, in
     - 1 each
     - DL layer AXI4-Stream handshake and last subcarrier of a symbol
   * - ``s_dl_tdata``
     - in
     - ``N_BEAM`` x 32
     - one DL vector, layer ``l`` at bits ``[32l+31:32l]``, I low, Q high, Q1.15
   * - ``s_dl_tuser``
     - in
     - ``TAG_W``
     - stream tag of the DL vector
   * - ``m_dl_tvalid``, ``m_dl_tready``, ``m_dl_tlast``
     - out, in, out
     - ``N_PORT`` each
     - DL antenna AXI4-Stream handshake and ``tlast`` of the DL vector, one per port
   * - ``m_dl_tdata``
     - out
     - ``N_PORT`` x 512
     - antenna ``16p+i`` of port ``p`` at bits ``[32i+31:32i]``, in the UL beat format
   * - ``m_dl_tuser``
     - out
     - ``N_PORT`` x ``TAG_W``
     - tag of the DL vector
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr[11:0]``, ``apb_pwdata[31:0]``,
       ``apb_pstrb[3:0]``, ``apb_pprot[2:0]``
     - in
     -
     - APB4 subordinate
   * - ``apb_pready``, ``apb_prdata[31:0]``, ``apb_pslverr``
     - out
     -
     - APB4 subordinate
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out and in
     -
     - AXI4 manager, write channels only, 32-bit address, 64-bit data, 4-bit ID, for eigenvalue reports
   * - ``irq``
     - out
     - 1
     - level interrupt, the OR of the enabled sticky alarms

Stream tag
----------

Every UL, DL and beam beat carries the tag below in ``tuser``, most significant field first.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``slot``
     - [22:18]
     - slot in the frame, 0 to 19 at 30 kHz and 0 to 9 at 15 kHz
   * - ``symbol``
     - [17:14]
     - symbol in the slot, 0 to 13
   * - ``subband``
     - [13:12]
     - subband, below the configured subband count
   * - ``subcarrier``
     - [11:0]
     - subcarrier index in the symbol, from 0 to ``12 * n_prb - 1``

Downlink (TRX64)
----------------

In TRX64 the block also precodes downlink layers onto the antennas with the same weights. A DL vector holds the
``N_BEAM`` layers of one subcarrier. It enters on ``s_dl``, is checked against the DL position of the timing unit,
is precoded by the MAC array with the conjugate of the weights that are live for DL in its subband, is scaled and
multiplied by the reciprocity calibration factor of each antenna, and leaves on the ``m_dl`` ports a fixed number
of cycles after it was taken. In the UL builds ``s_dl_tready`` and every ``m_dl`` output are held at 0 and the DL
inputs are ignored.

We keep DL in step with UL through the air-interface position. The DL timeline is the UL timeline advanced by
``DL_ADVANCE`` normal symbols, with the same absolute slot numbers (see Timing). The symbol type of a DL symbol is
the table entry of its DL slot and symbol in the epoch of its DL absolute slot, and a DL vector is precoded only in
a symbol of type ``SYM_DL``.

Normal operation
~~~~~~~~~~~~~~~~

* ``s_dl`` is an ordinary back-pressured AXI4-Stream port, so a beat waits at the source until it is taken. Its
  handshake, the DL upstream contract and the hold around UL sounding symbols are given in the ingress section (DL
  input). The hold window itself is given in the timing section.
* A DL vector taken in cycle ``t`` is presented on every active ``m_dl`` port in cycle ``t + L_DL`` (modulo 2^16)
  when no port stalls. A vector that reaches DL egress too late for that cycle is dropped with ``dl_egress_drop``,
  so no DL vector leaves late unless a port stalled. ``L_DL``, the stall rule, the late rule and the stall that the
  output buffer absorbs are given in the egress section (DL output).
* A 32-antenna run (``ANT64`` clear) uses ports 0 and 1. Ports 2 and 3 then present nothing. A beat already
  presented when ``ANT64`` changes is held until it is taken, and the egress section (DL output) gives the cycle
  from which the new setting applies.
* ``m_dl_tuser`` and ``m_dl_tlast`` of every port are the tag and last flag of the DL vector.

Precoding
~~~~~~~~~

Take a DL vector ``s`` (layers ``l`` = 0 to 15) of subband ``sb`` with absolute slot ``n``, stamped when it was
taken. Its epoch ``E`` is the next epoch when ``n`` is at or after ``next.first_slot`` and the current one
otherwise, as for UL. ``W`` is the weight set that is live for DL in subband ``sb`` at slot ``n`` (see the weights
section), and ``C`` the calibration table of epoch ``E``. For every antenna ``a`` the outputs are exact to the bit:

* ``acc_a`` is the sum over ``l < E.n_beam`` of ``conj(w_(l,a)) s_l``, computed exactly, so
  ``accI = sum(wI sI + wQ sQ)`` and ``accQ = sum(wI sQ - wQ sI)``. Layers at or above ``n_beam`` add nothing.
* ``p_a = sat16((acc_a + 2^(S-1)) >>> S)`` for I and Q separately, with ``S = 12 + E.dl_shift`` and ``dl_shift``
  from ``SHADOW1.DL_SHIFT``.
* ``x_a = sat16((p_a c_(a,sb) + 2^13) >>> 14)``, with ``c`` in Q2.14 and the complex product exact
  (``xI = pI cI - pQ cQ``, ``xQ = pI cQ + pQ cI``), then rounded and saturated for I and Q separately.

``sat16`` saturates to the 16-bit two's complement range. The calibration table resets to 1.0 (I = 0x4000, Q = 0)
in every entry, so an unwritten table passes ``p_a`` unchanged. Antennas 32 to 63 of a 32-antenna run are 0. The
conjugate is what reciprocity requires: a single user with channel ``h`` and weights ``w = h / |h|`` gets the full
array gain on the uplink (``w^H h``) and on the downlink (``h^T conj(w)``).

Weights and calibration in DL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

DL has its own active bank pointer per subband. A set goes live for DL at the DL boundary of slot ``n + D`` and
for UL at the UL boundary of the same slot, ``DL_ADVANCE`` symbols later, each applied in band by the absolute slot
stamp of the vectors. The deadline alarm is judged at the DL boundary, and a set that misses it is late in both
directions. A late set still pending when the next occasion's first job needs a bank is superseded and never goes
live (``SUPERSEDED``). The weights section gives the rules.

The calibration table is shadowed like ``SHADOW0``, ``SHADOW1`` and ``SYMTAB``. A commit copies the whole table
into the new epoch, and each DL vector uses the table of its own epoch, so no DL vector sees half a table. While
the enable bit is clear the table in use follows the shadow table.

DL errors
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Condition
     - Unit
     - Action
     - Alarm
   * - tag out of position, subcarrier out of order or range, wrong last flag, subband out of range or
       decreasing
     - DL ingress
     - vector dropped
     - ``dl_tag_error``
   * - DL symbol ended short
     - DL ingress
     - nothing dropped
     - ``dl_underrun``
   * - DL vector in a symbol whose DL type is not ``SYM_DL``
     - MAC array
     - vector dropped
     - ``dl_sched_drop``
   * - DL output buffer full under a long stall
     - DL egress
     - antenna vector dropped, held vectors keep their place
     - ``dl_egress_drop``
   * - DL vector that reaches DL egress fewer than 4 cycles before its due cycle
     - DL egress
     - antenna vector dropped, held vectors keep their place
     - ``dl_egress_drop``

Each event gives one alarm pulse and one count. The checks follow the UL tag-check rules with one port and no
deskew, as the ingress section (DL tag checks) states.

Tracking
--------

Every build can run a job warm. A warm job transforms the new average into the basis of the subband's stored
eigenvectors and starts the Jacobi array from them, with one to three sweeps instead of the occasion's sweep count.
Software enables tracking and sets its sweep count, refresh period and loss threshold in ``SHADOW2``, and forces
cold jobs with ``SHADOW2.RESTART`` (registers section). The report header of each job shows whether the job was warm
and whether it lost track, and a lost track also raises the ``track_loss`` alarm. The tracking section (Warm-started
tracking) gives the cold or warm rule, the V valid flags, the tracking-loss test, the cycle counts and the accuracy
targets.

Unit sections
-------------

.. include:: spec/timing.rst
.. include:: spec/registers.rst
.. include:: spec/ingress.rst
.. include:: spec/mac.rst
.. include:: spec/weights.rst
.. include:: spec/egress.rst
.. include:: spec/covariance.rst
.. include:: spec/normalizer.rst
.. include:: spec/tracking.rst
.. include:: spec/jacobi_rotation.rst
.. include:: spec/jacobi_array.rst
.. include:: spec/selector.rst
.. include:: spec/fixed_point.rst
