Weight store
------------

The weight store (``cm_weight_store``) holds the combining weights. Every subband has two banks, 0 and 1, each of
``N_BEAM`` beams by ``N_ANT`` antennas of Q1.15 complex weights, in flops beside the array because the array reads
a whole half bank in every cycle. A pointer per subband and direction names the active bank. A new weight set is
written into the inactive banks by the subspace selector and becomes active on an exact slot boundary, in band, so
that no vector is ever combined with a mix of two sets.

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
   * - ``mac_ws_rd_valid``, ``mac_ws_rd_subband``, ``mac_ws_rd_abs_slot``, ``mac_ws_rd_half``
     - in
     - 1, 2, 16, 1
     - read request of the MAC array
   * - ``ws_mac_weight``
     - out
     - ``N_BEAM`` x ``N_ANT/2`` x 32
     - registered, one cycle after the request: beam ``b``, column ``c`` is antenna ``half*N_ANT/2 + c``
   * - ``mac_ws_ul_idle``
     - in
     - 1
     - no UL vector is offered or in the array
   * - ``tim_ws_ul_slot_valid``, ``tim_ws_ul_abs_slot``
     - in
     - 1, 16
     - pulse in the first cycle of each UL slot, with that slot's absolute number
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
   * - ``ws_ctl_alarm``
     - out
     - ``cm_alarm_t``
     - ``deadline`` pulses once for a late set
   * - ``ws_ctl_quiet``
     - out
     - 1
     - soft reset has taken effect

The store also has ``clk``, ``rst_n`` and ``ctl_all_soft_reset``. The TRX build will add a DL slot pulse and a
direction bit on the read request, with the same rules per direction. It is not built yet, so the UL builds
have one direction.

Reset state and writes
~~~~~~~~~~~~~~~~~~~~~~

After hardware reset every pointer names bank 0 and every bank reads as zero, so every beam is zero until the first
set goes live. A bank reads as zero until its first write, so the weight flops themselves need no reset.

The selector writes one beam a cycle. A job writes every beam of its subband (beams at or past its beam count as
zero) into the bank that ``ws_seq_bank`` names. A write to the active bank of any direction, or to the bank of a
pending set, is an error that the checker reports. It cannot happen when the sequencer starts a job only while
``ws_seq_bank_free`` is high for its subband.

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

Activation is decided at each slot boundary of a direction, in the cycle of ``tim_ws_ul_slot_valid`` with the new
slot ``s``. A complete set goes live in that direction if ``s - (occasion + D)`` is non-negative as a 16-bit signed
number. Going live flips the pointer of every switched subband and records the switch slot ``L = s`` and the
switched subbands. A set that completes in the cycle of a boundary pulse is seen at the next boundary.

The switch is applied in band. A read request for subband ``sb`` and absolute slot ``n`` gets the bank

* named by the pointer, if ``sb`` was not switched at the last boundary or ``n - L`` is non-negative;
* the other bank (the previous set), if ``sb`` was switched and ``n - L`` is negative.

A read in the cycle of the boundary pulse already sees that boundary's switch. So every vector of slot ``L`` and
later uses the new set on every subband, and a vector of an older slot still in the ingress buffer or the array
uses the old one. The record of the last switch is dropped at the next slot boundary of the direction.

The old bank stays owned until every older-slot vector of the direction has left the array: the store releases it
at the first cycle after the boundary in which a read request with ``n - L`` non-negative is seen or
``mac_ws_ul_idle`` is high. It never waits for a new vector, so sounding in every slot with ``D = 2`` keeps up.
Note that a job writes its first beam tens of thousands of cycles after it starts, long after the last
older-slot vector has read the released bank.

Bank ownership
~~~~~~~~~~~~~~

A set owns its banks from its first write until it is live in every direction and the old banks are released.
``ws_seq_bank_free`` is high for subband ``sb`` when no complete set is waiting, the old bank of ``sb`` is
released in every direction and the directions agree on the pointer of ``sb``. ``ws_seq_bank`` is the bank that
no pointer names. Both come from flops and change in the cycle after a set completion, a switch or a release.

Because a complete set blocks every later job until it is live, sets go live in occasion order whatever ``D`` was
programmed. With ``D = 4`` and an occasion every two slots, occasion ``n+2`` waits for set ``n`` to go live at slot
``n+4`` before it writes. With ``D`` lowered between occasions, the newer set waits behind the older one.

Deadline alarm
~~~~~~~~~~~~~~

A set that is not complete at its go-live boundary pulses ``deadline`` once, in the cycle after that boundary's
pulse. If the set's first job starts after its go-live slot has begun, the alarm pulses in the cycle after that
job start instead. A late set goes live at the first boundary after it completes.

Soft reset
~~~~~~~~~~

A soft reset abandons a set that has not gone live in any direction, whether it is still being written or complete,
and its banks become free. In the TRX build, a set that is live in one direction only will be made live in the
other at once, so the two directions never stay on different sets. Pointers, bank contents and the loaded state of every bank are kept. The
store raises ``ws_ctl_quiet`` in the cycle after soft reset is seen.

Calibration table (TRX build, not built)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The TRX build will keep a per-antenna, per-subband complex calibration factor, written through the control
registers and shadowed like the other configuration, which egress applies after the precode column sums.
