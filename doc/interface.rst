Coleraine-MIMO interface specification
======================================

Coleraine-MIMO reduces the frequency-domain resource elements of up to 64 antennas to up to 16 beams on each of up
to four subbands. In sounding symbols it accumulates each subband's covariance, averages it across occasions, and
finds the dominant subspace by two-sided cyclic Jacobi on a folded Brent-Luk array. The selected eigenvectors become
the combining weights of a later slot, switched in band on an exact slot boundary. Everything at the ports and
registers that a user or a testbench can observe is specified here and in the sections included below. Where this
document and a unit's behaviour disagree, this document decides.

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
multiply-accumulators. The downlink ports and the precoder of TRX64 are not built yet (see the README's known
issues), so the TRX64 build is not offered.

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
behind it is in reset: every ``tready`` is low and ``pready`` is low during reset (APB accesses wait). The soft
reset in the control register is the other reset. It is described with the registers and keeps the register
contents.

Top-level ports
---------------

``N_PORT`` is ``N_ANT/16``. ``TAG_W`` is the width of the stream tag, 23 bits.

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
   * - ``s_dl_*``, ``m_dl_*``
     - in, out
     - see TRX64
     - downlink layer input and antenna outputs, present only when ``TRX_EN`` is set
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
.. include:: spec/jacobi_rotation.rst
.. include:: spec/jacobi_array.rst
.. include:: spec/selector.rst
.. include:: spec/fixed_point.rst
