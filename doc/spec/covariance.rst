Covariance store
----------------

The covariance store holds, for every subband, two accumulation banks (A and B) and the averaged matrix (AVG).
Each is the upper triangle of the ``N_ANT`` x ``N_ANT`` Hermitian covariance, ``N_ANT(N_ANT+1)/2`` entries
(2,080 at 64 antennas) of 48-bit two's complement real and imaginary parts. The imaginary part of a diagonal entry
is always zero in the store. An occasion (the sounding symbols of one slot) accumulates into one bank, and each
job of that occasion averages one subband's bank into AVG before the decomposition reads AVG.

Entry order and words
~~~~~~~~~~~~~~~~~~~~~

Entries are packed in row-major upper-triangle order. Entry ``(r, c)`` with ``c >= r`` has the index

``e(r, c) = r * N_ANT - r * (r - 1) / 2 + (c - r)``

so row ``r`` starts at ``e(r, r)`` and holds ``N_ANT - r`` entries. A word is 16 consecutive entries, word ``w``
holding entries ``16w`` to ``16w + 15``. A matrix is ``ceil(N_ANT(N_ANT+1)/32)`` words (130 at 64 antennas, 9 at
16 antennas), and lanes past the last entry are ignored. A lane is 96 bits with the real part in ``[47:0]`` and the
imaginary part in ``[95:48]``.

RAM organization
~~~~~~~~~~~~~~~~

Bank A, bank B and AVG each sit in two one-port RAMs, one for the even words and one for the odd words. Both RAMs
of a matrix kind hold every subband, subband ``s`` at addresses ``s * H`` to ``s * H + H - 1`` where ``H`` is half
the word count rounded up (65 at 64 antennas). A RAM word is one matrix word of 1,536 bits.

Every read-modify-write pass reads word ``w`` on one cycle and writes it back an odd number of cycles later, so
the write lands on the RAM of the other parity from the read issued on that cycle. Reads and writes therefore
never meet on one RAM as long as each pass issues its words on consecutive cycles (design review R10). The two
passes are the drain (write delay 3) and the averaging pass (write delay 5). A drain only touches the bank of the
open occasion, and an averaging pass only touches a closed bank and AVG, so the two never share a RAM.

Drain
~~~~~

The MAC array drains the accumulators of one run (one subband inside one symbol) as beats of 16 entries, one
word a beat, ``entry_base`` being the index of the first entry (a multiple of 16). The store adds each beat into
the word of the open occasion's bank with one cycle of read, one of register and one of 48-bit add, and writes the
sum back. A drain beat is issued to the RAMs only on a cycle whose parity (a free-running toggle) matches the
word's parity. A two-entry input queue absorbs the wait, so consecutive words at one beat a cycle run without a
stall. ``cov_mac_drain_ready`` falls for a cycle only after two beats of one parity arrive back to back.

Each bank word has a written flag. The flags of a bank are cleared when an occasion takes the bank, and a word
whose flag is clear reads as zero, both for the drain and for the averaging pass. No clearing pass is needed, and
a subband that had no sounding vectors in the occasion reads as an all-zero matrix.

Occasions
~~~~~~~~~

An occasion is identified by the absolute slot of its drain beats. The store keeps the slot of the newest occasion
it has seen, and it keeps it through a soft reset. It forgets that slot while the block is disabled, because the
absolute slot number restarts from 0 at the next enable and a remembered slot would make every occasion up to it
look old. It also forgets it when the slot is closed (below), so that a slot left from more than 2^15 slots ago
never makes a new slot look old. The closed slots then keep every beat of that slot or older out.

* A beat of a newer slot closes the open occasion, if any, and opens a new one. The occasion takes a free bank
  (A before B) and captures the settings of its slot's epoch (``cm_epoch_cfg_t``), using the next epoch when
  the slot is at or after its first slot and the current epoch otherwise. With no free bank
  the occasion is skipped: its beats are dropped and ``no_bank`` pulses once. The next occasion that opens is
  marked (below).
* A beat of the newest slot accumulates into its bank, or is dropped if that occasion was skipped or closed.
* A beat of an older slot is dropped.
* At each UL slot start the store notes the new slot. The open occasion closes ``CLOSE_GUARD`` cycles later
  (2,048) if it is older than that slot. This covers the vectors of the last sounding symbol that are still in
  the elastic buffer or the MAC array at the boundary.
* From that close on, every slot older than the new one is closed. A drain beat of a closed slot is dropped,
  whether or not its slot ever had an occasion, so a late beat never opens an occasion, joins a closed one or
  changes the newest slot. Nothing is counted and no alarm is raised for it. Under the ingress contract every
  beat arrives in time, because a run ends at the last vector of its symbol. A late beat comes only from a run
  that stayed open because the vector with the last flag of its symbol was lost, which ingress has already
  counted, and that was ended by the next UL vector more than ``CLOSE_GUARD`` cycles after the next slot start.
  A drain that straddles the close adds its beats before the close and loses the rest.
* A frame realignment abandons the open occasion and frees its bank.

In cycles, with the UL slot start pulse of slot ``n + 1`` in cycle ``S``, the open occasion of slot ``n`` or older
still accumulates a beat taken in cycle ``S + CLOSE_GUARD`` and is closed from the next cycle. A beat of slot
``n`` or older taken in cycle ``S + CLOSE_GUARD + 1`` or later is dropped. A beat of an older slot that had no
occasion and is taken in cycle ``S + CLOSE_GUARD`` opens one, which closes in the next cycle. Every slot start has
a guard of its own, so a forced boundary inside the guard of the slot before it (an early frame pulse) delays
neither close. The guards count through a soft reset. While the block is disabled they stop, and the closed
slots are forgotten with the newest slot.

Only vectors that pass the ingress checks and reach the MAC array in a sounding symbol are accumulated, so a
dropped vector adds nothing to its occasion. A slot whose sounding vectors are all dropped (for example, vectors
that arrive after their symbol and fail the position check) gives no drain beat. It therefore opens no occasion
and gives no job, report or weight set, and the covariance store raises no alarm for it.

A closed occasion is offered to the job sequencer once none of its beats is left in the drain pipeline. When both
banks are closed the older occasion is offered first. The sequencer takes the occasion, and the bank is released
after the averaging pass of the last subband (``n_subband - 1``) has read it.

Skip mark
~~~~~~~~~

A skipped occasion leaves a gap in the channel history that the tracking jobs must not bridge. The store
therefore keeps a pending mark, which a skip sets, and hands it to the next occasion it opens, whose bank keeps it
until another occasion opens in that bank. The mark is offered with the occasion on ``cov_seq_occ_cold``, and every job of a
marked occasion is cold (tracking section, Cold or warm). Occasions opened before the skip are not marked.

* A soft reset drops the pending mark, as it drops the occasions.
* The mark of an occasion that is abandoned (soft reset, frame realignment, change of ``ANT64``) is lost with it.
  The pending mark is not restored.
* A second skip before the next open leaves one pending mark.

Jobs and averaging
~~~~~~~~~~~~~~~~~~

A job is one subband of one occasion. Jobs run in occasion order and, inside an occasion, in subband order. The
first pass of a job reads the bank words and the AVG words of its subband on consecutive cycles and writes every
entry (real and imaginary part alike) back as

``AVG' = AVG + ((ACC - AVG + R) >>> k)``, with ``R = 2^(k-1)`` for ``k >= 1`` and ``R = 0`` for ``k = 0``

where ``>>>`` is an arithmetic shift (rounding toward minus infinity after the offset, so halves round up) and
``k`` is the occasion's ``k_forget`` (0 to 15). The difference is formed at 50 bits and the result always lies
between ``AVG`` and ``ACC``, so it fits 48 bits without saturation. ``k = 0`` gives ``AVG' = ACC``. The pass also
sums the real parts of the new diagonal entries, the trace ``T``, at 55 bits, and hands it to the normalizer
through the sequencer.

AVG valid flag
~~~~~~~~~~~~~~

Each subband's AVG has a valid flag. When the flag is clear the pass writes ``AVG' = ACC`` and the job's report
marks the average as restarted. The flag is cleared by:

* hardware reset,
* a soft reset that lands inside that subband's averaging pass,
* every change of the static antenna count setting ``ant64`` in UL64 and TRX64 (all subbands), so that a change
  from 32 to 64 antennas never averages stale or power-up contents into the new matrix (Antenna count change).
  UL16 has one antenna count and ignores the setting.

The flag is cleared when the pass starts and set after its last write, unless a soft reset or an antenna count
change happened in between. A change in the start cycle of a pass also makes that pass a replace.

The second and third kind are announced to the job sequencer on ``cov_seq_avg_clear``, one bit per subband,
in the cycle of the cause:

* the bit of the running pass is high in the first cycle of a soft reset that comes after the cycle of the pass
  start and before ``cov_seq_avg_done``,
* every bit is high in each cycle in which ``ant64`` differs from its value in the previous cycle (UL64 and
  TRX64 only).

The clear at the start of each pass is not announced. The sequencer treats the stored eigenvectors of a subband
whose bit it sees as invalid, so that subband's next job is cold.

Soft reset
~~~~~~~~~~

On soft reset the store keeps ``cov_mac_drain_ready`` high and discards every beat it takes, so that the MAC array
can complete a beat it has already offered. It drops queued and in-flight drain beats, abandons the open occasion
and every closed or running occasion (both banks become free), and stops an averaging pass at once.
AVG keeps its contents and valid flags except as stated above. The store keeps the newest slot and the closed
slots. A beat of the slot whose occasion the soft reset abandoned, or of an older slot, is therefore dropped
after the soft reset ends, and that slot gives no job. The first beat of a newer slot opens an occasion as
usual. A slot none of whose beats had reached the store before the soft reset is such a newer slot, so its runs
that drain after the soft reset open an occasion. The runs that the soft reset abandoned in the elastic buffer and
the MAC array are missing from that occasion, as dropped vectors would be. While ``ctl_all_enable`` is low the store
takes drain beats and discards them in the same way. ``cov_ctl_quiet`` is asserted from the cycle after
the soft reset is seen until it ends.

Clearing ``CTRL.ENABLE`` starts a soft reset (registers section, Enable and disable), so a disable abandons the
open occasion, every closed occasion and a taken one with its remaining passes. The disable also clears the
newest slot and the closed slots, so the first beat after the next enable opens an occasion whatever its slot
number. No occasion is open, closed or taken while the block is disabled.

Antenna count change
~~~~~~~~~~~~~~~~~~~~

In UL64 and TRX64 a cycle in which ``ant64`` differs from its value in the previous cycle abandons the open
occasion and every closed occasion that the sequencer has not taken, as a soft reset does. Their queued and
in-flight drain beats are dropped, no RAM write of theirs happens from that cycle on, and their banks are free in
the next cycle. A drain beat taken in the cycle of the change is discarded, and no occasion is offered in that
cycle. An occasion that the sequencer has already taken keeps its bank and its averaging passes. The newest slot,
the closed slots, the guards and the pending mark are kept, as are the occasions of a UL16 build, which ignores
``ant64``.

The control accepts a change of ``ant64`` only while the block is disabled, and the disable has already
abandoned every occasion, taken or not. The abandon at the change therefore finds nothing in normal operation,
and it is kept so that the store never holds work of two antenna counts. The first occasion opened after the
enable is accumulated at the new count, and with the clear of AVG valid and of every V valid flag no job is
decomposed from an accumulation of the old count (tracking section, 32 antennas on the 64-antenna build).

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mac_cov_drain_valid``, ``cov_mac_drain_ready``
     - in, out
     - 1
     - drain beat handshake
   * - ``mac_cov_drain_subband``, ``mac_cov_drain_abs_slot``, ``mac_cov_drain_entry_base``
     - in
     - 2, 16, 12
     - subband, occasion slot and first entry index of the beat
   * - ``mac_cov_drain_entry``
     - in
     - 16 x 96
     - lane ``i`` is entry ``entry_base + i``, real part low
   * - ``tim_ws_ul_slot_start``, ``tim_ws_ul_abs_slot``
     - in
     - 1, 16
     - UL slot start pulse and the new absolute slot
   * - ``tim_all_realign``
     - in
     - 1
     - frame realignment pulse
   * - ``tim_all_ul_epoch_cur``, ``tim_all_ul_epoch_next``
     - in
     - ``cm_epoch_t``
     - current and next UL epoch
   * - ``cov_seq_occ_valid``, ``seq_cov_occ_take``
     - out, in
     - 1
     - a closed occasion is offered, and taken by the sequencer
   * - ``cov_seq_occ_bank``, ``cov_seq_occ_abs_slot``, ``cov_seq_occ_cfg``
     - out
     - 1, 16, ``cm_epoch_cfg_t``
     - bank, slot and captured epoch settings of the offered occasion
   * - ``cov_seq_occ_cold``
     - out
     - 1
     - the offered occasion carries the skip mark
   * - ``seq_cov_avg_start``, ``seq_cov_avg_bank``, ``seq_cov_avg_subband``, ``seq_cov_avg_k``,
       ``seq_cov_avg_release``
     - in
     - 1, 1, 2, 4, 1
     - start an averaging pass, and release the bank after it
   * - ``cov_seq_avg_done``, ``cov_seq_avg_restart``, ``cov_seq_trace``
     - out
     - 1, 1, 55
     - pass done pulse, AVG was invalid, trace of the new AVG
   * - ``cov_seq_avg_clear``
     - out
     - 4
     - AVG valid of subband ``s`` cleared by a soft reset or an antenna count change, one pulse per cause
   * - ``nrm_cov_rd_valid``, ``nrm_cov_rd_subband``, ``nrm_cov_rd_word``
     - in
     - 1, 2, 8
     - AVG read of words ``w`` and ``w + 1``
   * - ``cov_nrm_rd_data``
     - out
     - 32 x 96
     - entries ``16w`` to ``16w + 31``, two cycles after the read
   * - ``cov_ctl_alarm``, ``cov_ctl_quiet``
     - out
     - ``cm_alarm_t``, 1
     - ``no_bank`` pulse, quiet in soft reset
