Implementation
==============

We synthesize and lay out the block from one set of constraints, ``syn/cm_top.sdc``, for the top and for every
unit. It has one clock at 2.713 ns (368.64 MHz). Every port has a maximum delay of 30% of the period and a minimum
delay of 35 ps on inputs (the clock-to-q of a neighbouring flop at the fast corner) and -20 ps on outputs (its hold
time). The delays count from a virtual clock that the router aligns with the block's own clock tree, because the
neighbouring units hang on the same tree. The tool that runs each step is named in ``tools/README.rst``.

Synthesis
---------

``make synth`` synthesizes the UL64 build unit by unit at the slow corner (ASAP7 RVT SS), because the whole UL16
build is already a million cells. The MAC, Jacobi and eigenvector arrays are synthesized as their shell (scheduler,
drain, sequencer and exchange) with the repeated element as a black box, and each element on its own. The top is
synthesized as glue with the units as black boxes. A shell and the glue read the timing models of their black
boxes (Paths between units), so they are built after them. The same target builds the TRX64 set (``make
synth-trx64``), which holds the downlink units, the units whose logic changes with ``TRX_EN`` and the top glue, at
TRX64 parameters.

The figure of a unit is the worst slack of its written netlist, timed by OpenSTA with ideal clocks. The target
fails on a negative figure or on a clock that synthesis relaxed. Two groups of paths are left out of the figure:

- Recovery and removal at the reset pins, because the reset net gets its buffer tree only in layout. In netlist
  timing recovery fails in ``cm_timing`` (-2282.5 ps), ``cm_cov_store`` (-1633.2 ps) and ``cm_control``
  (-1221.7 ps), and in the TRX64 set in ``cm_timing`` (-2676.2 ps), ``cm_control`` (-1224.7 ps) and the weight
  store, whose 24,576 calibration-table registers reset to 1.0 from ``rst_n`` and miss it by 74 ns. The layouts
  below time recovery and removal after the reset tree is built.
- Paths through the black boxes of the array shells and the top glue, which the unit's own figure cannot time.
  ``make timing-assembled`` times them (Paths between units).

For the release, ``make synth`` ran as one target on commit 36df24a, whose RTL is that of this release (later
commits change only testbenches, checkers, documents and the layout flow). No unit relaxed the clock and every
unit meets it, so the target passed. The first invocation lost the UL64 ``cm_mac_array`` shell to the
out-of-memory killer, because it shared the machine with the layouts and needs about 8 GB. That unit was
synthesized again by its own target (``make build/synth/ul64/cm_mac_array/sta.rpt``, 21 minutes), and a second
``make synth`` in the same folder found every other unit current and printed the tables below with exit status 0.
The first invocation took 35 minutes of wall time with three units at a time.

Synthesis with box models
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` passed on commit 23dbd34. Every unit was synthesized on the RTL of commit ab32441, which that commit
keeps, and the array shells and the top glue, at UL64 and TRX64, again on commit e99a793 with the timing models of
their black boxes. The script change of that commit reads the models only where a unit has black boxes. No unit
relaxed the clock and every unit meets it, the worst by +219.6 ps (``cm_jacobi_diag``). The table below holds the
shells and the glue, which this run built anew. The other figures are those that ``make synth`` prints, and the
tables of this section were not brought up to date with them. Slacks are in ps.

======================== ======= ========== ======================================================
Unit                     Cells   Slack (ps) Worst path
======================== ======= ========== ======================================================
``ul64/cm_mac_array``    620,595 +477.8     ``ing_mac_vec_desc[28]`` to ``mac_ws_rd_valid``
``ul64/cm_jacobi_array`` 8,443   +1375.7    ``ctl_all_soft_reset`` to ``sweep_q[2]``
``ul64/cm_eigvec_array`` 61,912  +1505.4    ``trk_eig_load_valid`` to ``load_data_q[1569]``
``ul64/cm_track``        73,272  +526.6     ``u_energy.term_first_s1`` to ``u_energy.trk_sel_energy[34]``
``ul64/cm_top``          2,169   +2583.8    ``u_reset_sync.stage[0]`` to ``u_reset_sync.stage[1]``
``trx64/cm_mac_array``   618,893 +300.5     ``ing_mac_vec_desc[16]`` to ``mac_ws_rd_abs_slot[13]``
``trx64/cm_top``         22      +2583.8    ``u_reset_sync.stage[0]`` to ``u_reset_sync.stage[1]``
======================== ======= ========== ======================================================

These figures time each shell and the glue alone, with their black boxes as empty cells, so they leave out the
paths into the boxes. Those are timed in Paths between units, where they fail.

UL64 build
~~~~~~~~~~

``cm_mac_col`` is built only in TRX64, with the same ``N_BEAM`` of 16 as the UL64 run.

================================ ======= ========== ======================================================================================================================
Unit                             Cells   Slack (ps) Worst path
================================ ======= ========== ======================================================================================================================
``cm_control``                   4,614   +320.3     apb_paddr[11] to apb_prdata[4]
``cm_timing``                    5,018   +726.9     ctl_tim_pulse_window[1] to u_ul_line.line_abs[15]$_DFFE_PN0P_/D
``cm_ingress``                   95,614  +850.3     ctl_all_soft_reset to ing_ctl_quiet
``cm_egress``                    3,990   +979.8     mac_egr_beam_desc[0] to u_playout.on_time_s1$_DFFE_PP_/D
``cm_report_axi``                3,380   +613.9     ctl_rpt_ring_size[1] to outstanding[1]$_DFFE_PN0P_/D
``cm_job_seq``                   440     +1019.6    ctl_all_soft_reset to seq_ctl_quiet
``cm_normalizer``                18,047  +1002.5    ctl_all_soft_reset to nrm_ctl_quiet
``cm_cov_store``                 137,669 +502.9     mac_cov_drain_abs_slot[0] to queue_data[0][1148]$_DFFE_PP_/D
``cm_subspace_sel``              249,919 +660.9     product_s2[3][1][56]$_DFFE_PP_/CLK to sel_ws_wr_weights[1385]$_DFFE_PP_/D
``cm_weight_store``              974,883 +1017.4    tim_ws_ul_abs_slot[0] to switch_slot[0]$_DFFE_PN0P_/D
``cm_mac_array`` (shell)         619,735 +298.8     ing_mac_vec_desc[50] to mac_ws_rd_valid
``cm_jacobi_array`` (shell)      8,567   +1405.9    nrm_jac_load_valid to load_q[101]$_DFFE_PP_/D
``cm_eigvec_array`` (shell)      24,874  +1615.2    jac_eig_rot_valid to count_q[2]$_DFFE_PN0P_/D
``cm_mac_cell`` (1 of 512)       4,078   +225.0     acc_step_s2[0] to acc_im[94]$_DFFE_PP_/D
``cm_mac_row`` (1 of 16)         20,633  +257.1     prod_s3[1281]$_DFFE_PP_/CLK to c4_re_s4[103]$_DFFE_PP_/D
``cm_mac_col`` (1 of 32, TRX64)  11,766  +312.5     cal_s6[17]$_DFFE_PP_/CLK to cal_prod_im_s7[31]$_DFFE_PP_/D
``cm_jacobi_diag`` (in a pair)   26,254  +219.6     g_angle[1].u_stage.out_y[26]$_DFFE_PP_/CLK to g_angle[2].u_stage.out_x[25]$_DFFE_PP_/D
``cm_jacobi_proc_pair`` (1 of 8) 27,803  +235.2     u_diag.g_angle[1].u_stage.out_x[4]$_DFFE_PP_/CLK to u_diag.g_angle[2].u_stage.out_y[26]$_DFFE_PP_/D
``cm_jacobi_proc`` (1 of 28)     119,041 +394.6     u_rot_block.g_col[0].u_rot.g_mul[3].u_mul.p_s3[1]$_DFFE_PP_/CLK to u_rot_block.g_col[0].u_rot.y1_im_s4[56]$_DFFE_PP_/D
``cm_eigvec_proc`` (1 of 64)     43,626  +438.8     u_rot.g_mul[10].u_mul.p_s3[22]$_DFFE_PP_/CLK to u_rot.y1_im_s4[56]$_DFFE_PP_/D
``cm_top`` (glue)                2,168   +2567.9    u_reset_sync.stage[0]$_DFF_PN0_/CLK to u_reset_sync.stage[1]$_DFF_PN0_/D
================================ ======= ========== ======================================================================================================================

TRX64 set
~~~~~~~~~

======================== ========= ========== ==========================================================
Unit                     Cells     Slack (ps) Worst path
======================== ========= ========== ==========================================================
``cm_dl_ingress``        19,010    +895.9     ctl_all_soft_reset to dl_mac_vec_valid
``cm_dl_egress``         13,455    +597.2     ctl_all_soft_reset to u_playout.count[7]$_DFF_PN0_/D
``cm_weight_store``      1,047,096 +643.1     tim_ws_dl_abs_slot[1] to deadline_pulse$_DFF_PN0_/D
``cm_timing``            6,948     +958.9     ctl_tim_pulse_window[0] to ul_frame[9]$_DFF_PN0_/D
``cm_control``           4,568     +415.7     apb_paddr[10] to apb_prdata[24]
``cm_mac_col`` (1 of 32) 11,766    +312.5     cal_s6[17]$_DFFE_PP_/CLK to cal_prod_im_s7[31]$_DFFE_PP_/D
======================== ========= ========== ==========================================================

Warm tracking units
~~~~~~~~~~~~~~~~~~~

The tracking transform is synthesized like the arrays. Its shell, ``cm_track``, holds the job sequence, the operand
selects, the A0 beats and the three RAMs, and its 64 multiply-accumulators (``cm_track_mac``) are black boxes. One
accumulator is synthesized on its own. At UL64 the RAM wrapper builds the V store from 16 fakeram7_256x256 and the
Rn and T buffers from 28 fakeram7_64x256.

We synthesized the two tracking units and the units that the tracking work changed, each by its own target
(``make build/synth/ul64/UNIT/sta.rpt``), on the RTL of commit d4b54be. The top glue was synthesized on commit
c077826, after the sequencer's tracking changes, and the sequencer and the control unit, which now takes ten alarm
sources and fifteen quiet inputs, on commit eb29ecb. The other units of the table read one changed constant there
(``TRK_ACC_W``), which only ``cm_track_mac`` uses and whose value it already had. ``make synth-report`` printed the table below for these
units and passed. No unit relaxed the clock. The estimate is the synthesis estimate of the layout after buffering.
That of the Jacobi shell lies on its exchange path from one processor's output pins to another processor's inputs.
In netlist timing recovery fails in ``cm_control`` (-1369.0 ps), ``cm_timing`` (-2437.0 ps) and ``cm_cov_store``
(-2588.4 ps), as in the release, and is left out of the figure. In the TRX64 set, also on commit eb29ecb, the
control unit met the clock by 305.2 ps (4,774 cells) and the timing unit by 863.4 ps (7,115 cells), with netlist
recovery at -1372.1 and -2830.6 ps. The remaining units and the rest of the TRX64 set were not run again.

================================ ======= ========== ============= =================================================================================================
Unit                             Cells   Slack (ps) Estimate (ps) Worst path
================================ ======= ========== ============= =================================================================================================
``cm_control``                   4,791   +296.4     37            apb_paddr[10] to apb_prdata[9]
``cm_timing``                    5,168   +656.7     258           ctl_all_enable to epoch_next[17]$_DFFE_PN0P_/D
``cm_cov_store``                 137,874 +596.8     45            mac_cov_drain_abs_slot[0] to queue_tag[1][0]$_DFFE_PN0P_/D
``cm_job_seq``                   750     +993.5     907           ctl_all_soft_reset to seq_ctl_quiet
``cm_subspace_sel``              249,867 +654.5     340           product_s2[0][1][16]$_DFFE_PP_/CLK to sel_ws_wr_weights[1028]$_DFFE_PP_/D
``cm_jacobi_array`` (shell)      8,599   +1338.9    0             ctl_all_soft_reset to sweep_q[3]$_DFFE_PN0P_/D
``cm_eigvec_array`` (shell)      62,036  +1566.2    386           trk_eig_load_valid to load_valid_q$_DFF_PN0_/D
``cm_track`` (shell)             54,069  +753.5     179           seq_trk_warm to trk_jac_load[100]
``cm_jacobi_diag`` (in a pair)   26,609  +261.3     55            g_trig[1].u_theta.out_z[2]$_DFFE_PP_/CLK to g_trig[2].u_theta.out_y[27]$_DFFE_PP_/D
``cm_jacobi_proc_pair`` (1 of 8) 28,183  +212.6     18            u_diag.g_trig[6].u_theta.out_z[9]$_DFFE_PP_/CLK to u_diag.g_trig[7].u_theta.out_x[27]$_DFFE_PP_/D
``cm_eigvec_proc`` (1 of 64)     51,020  +480.5     9             u_rot.g_mul[3].u_mul.p_s3[2]$_DFFE_PP_/CLK to u_rot.y1_im_s4[57]$_DFFE_PP_/D
``cm_track_mac`` (1 of 64)       13,346  +337.9     17            a_ii_s3[2]$_DFFE_PP_/CLK to g_mul[1].u_mul.low_cross_s4[32]$_DFFE_PP_/D
``cm_top`` (glue)                2,169   +2562.9    221           u_reset_sync.stage[0]$_DFF_PN0_/CLK to u_reset_sync.stage[1]$_DFF_PN0_/D
================================ ======= ========== ============= =================================================================================================

The black boxes hide the paths from the shell's operand selects into the accumulators. To time them we also
synthesized the whole UL64 transform once, by the same target with ``UNIT_BOXES_cm_track=`` on the make command
line and a build folder of its own. It has 899,285 cells and met the clock by 411.9 ps in netlist timing
(estimate 7 ps), on the worst path of an accumulator multiplier. That run used the RTL of commit 66299c9, which
differs from d4b54be only in the transform's beat row counter. It took 23 minutes of wall time and
5.2 GB.

Restart while disabled
~~~~~~~~~~~~~~~~~~~~~~

The change that lets a commit completed while the block is disabled give the restart pulse (design review, W9)
adds a select on the enable ahead of the restart register of ``cm_timing`` and removes one register from
``cm_control``. We synthesized both units by their own targets (``make build/synth/ul64/UNIT/sta.rpt``) on the RTL
of commit 88810bf, and ``make synth-report`` with ``SYNTH_UNITS="cm_timing cm_control"`` printed the table below
and passed. No unit relaxed the clock. Netlist recovery, left out of the figure, was -2437.0 ps in the timing unit
and -1366.0 ps in the control unit. The same two units of the TRX64 set, built by ``make
build/synth/trx64/UNIT/sta.rpt`` on the same commit and reported with ``SYNTH_BUILD=trx64``, met the clock by
869.2 ps (``cm_timing``, 7,119 cells) and 319.1 ps (``cm_control``, 4,754 cells), with netlist recovery at -2830.6
and -1369.0 ps. The other units of the TRX64 set were not run again.

================================ ======= ========== ============= ===========================================================
Unit                             Cells   Slack (ps) Estimate (ps) Worst path
================================ ======= ========== ============= ===========================================================
``cm_timing``                    5,171   +834.6     555           ctl_all_static[20] to u_ul_line.line_abs[15]$_DFFE_PN0P_/D
``cm_control``                   4,774   +313.4     94            apb_pstrb[0] to apb_pslverr
================================ ======= ========== ============= ===========================================================

Skip mark and antenna count change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The skip mark and the abandon on a change of ``ANT64`` changed the covariance store and the job sequencer. We
synthesized both again on the RTL of commit 5e867be, each by its own target
(``make build/synth/ul64/cm_cov_store/sta.rpt`` and ``make build/synth/ul64/cm_job_seq/sta.rpt``). Both meet the
clock and neither relaxed it. The store's worst path now ends at a bank state flop, whose next state also depends on
the antenna count change, and it has more slack than the old worst path had. Netlist recovery in the store is -2597.4 ps,
as before left out of the figure. The other units were not run again.

=================== ======= ========== ============= ============================================================
Unit                Cells   Slack (ps) Estimate (ps) Worst path
=================== ======= ========== ============= ============================================================
``cm_cov_store``    137,828 +670.1     288           mac_cov_drain_abs_slot[1] to bank_state[1][0]$_DFFE_PN0P_/D
``cm_job_seq``      759     +995.2     910           ctl_all_soft_reset to seq_ctl_quiet
=================== ======= ========== ============= ============================================================

Release 1.2 units
~~~~~~~~~~~~~~~~~

The captured-energy test changed the sequencer, the selector and the transform shell. Each was synthesized at UL64 by
its own target (``make build/synth/ul64/UNIT/sta.rpt``) on the RTL of that change alone, and met the clock:
``cm_job_seq`` by 998.6 ps, ``cm_subspace_sel`` by 286.8 ps on the capture product (it was 654.5 ps on the weight
path before), and the ``cm_track`` shell by 563.5 ps, with its worst path in the energy sum. Splitting the
selector's 36 x 8 threshold product in two timed worse (247.0 ps), so it stays whole. The accumulator groups of the
transform were synthesized on their own change (Accumulator groups). On the merged RTL of commit 8ea1efd the same
targets gave the table below, with recovery on the ideal reset nets left out as before (``cm_control`` -1404.0 ps,
``cm_cov_store`` -2573.2 ps). The UL64 and TRX64 weight stores, which the supersede rule and the retire changed,
were not synthesized again. The TRX16 weight store met the clock by 387.3 ps before layout (weights section).

==================== ======= ========== ============= ======================================================================
Unit                 Cells   Slack (ps) Estimate (ps) Worst path
==================== ======= ========== ============= ======================================================================
``cm_track`` (shell) 72,877  +522.8     187           u_energy.term_first_s1 to u_energy.trk_sel_energy[34]
``cm_control``       4,916   +281.8     44            apb_paddr[5] to ctl_ing_soft_request
``cm_cov_store``     137,812 +574.7     195           mac_cov_drain_abs_slot[1] to queue_tag[0][0]
``cm_job_seq``       1,919   +998.6     908           ctl_all_soft_reset to seq_ctl_quiet
``cm_subspace_sel``  251,690 +286.8     54            job_capture_thr[2] to best_scaled_s3[43]
==================== ======= ========== ============= ======================================================================

Release 1.2 layouts
~~~~~~~~~~~~~~~~~~~

The UL16 units that release 1.2 changed, and the TRX16 weight store, were laid out again on the RTL of commit 8ea1efd
by their own targets (``make pnr-UNIT``, ``make pnr-trx16-cm_weight_store``) with two cores each, and each routed
netlist was proved equal to its RTL (``make equivalence-UNIT``). The report of ``syn/layout_report.py`` gave:

============================ ========== ======== === ======== ======= =========== ========== ======== =======
Layout                       Instances  Unrouted DRC WC setup WC hold WC recovery WC removal BC setup BC hold
============================ ========== ======== === ======== ======= =========== ========== ======== =======
``ul16/cm_control``          14,233     0        0   +269.2   +41.7   +1519.7     +53.1      +659.5   +19.5
``ul16/cm_job_seq``          6,132      0        0   +874.9   +26.2   +1713.5     +42.0      +963.3   +21.8
``ul16/cm_subspace_sel``     180,641    0        0   +450.4   +56.3   +1473.8     +120.2     +751.9   +28.5
``ul16/cm_weight_store``     161,000    0        0   +957.5   +41.9   +1694.9     +57.6      +1350.5  +26.0
``ul16/cm_cov_store``        551,903    0        0   +234.2   +36.3   +1033.9     +93.1      +561.0   +15.4
``ul16/cm_jacobi_proc_pair`` 69,149     0        0   +235.1   +52.1   +1662.5     +52.1      +1490.5  +25.4
``ul16/cm_jacobi_proc``      362,463    0        0   +375.5   +48.4   +1409.4     +73.6      +1046.1  +26.2
``trx16/cm_weight_store``    222,331    0        0   +261.2   +27.6   +1222.9     +65.1      +1012.8  +26.9
============================ ========== ======== === ======== ======= =========== ========== ======== =======

Slacks are in ps. BC recovery and removal were positive in every layout, at least +1290.5 ps and +61.9 ps. The UL16
transform with both of its changes was not laid out again, and neither were the units that release 1.2 left alone.

Disable, report port and calibration mends
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three mends changed four units: the timing unit holds its published position from the third cycle after a
disable, the report writer drives ``m_axi_bready`` from a flop reset low and counts only responses that a burst
owes, and the control unit passes the ``CAL_DATA`` strobes to the weight store, which writes the entry per byte
lane. We synthesized the four units at UL64, and those of the TRX64 set at TRX64, each by its own target, and laid
out the UL16 units and the TRX16 weight store by ``make pnr-UNIT`` and ``make pnr-trx16-cm_weight_store`` with two
cores each. Every routed netlist was proved equal to its RTL (``make equivalence-UNIT``). The timing unit was built
on commit 20f6fb5 and the other three on commit 9337a73, whose RTL of those units is the same. No unit relaxed the
clock.

=========================== ========= ========== ============= ======================================================
Unit                        Cells     Slack (ps) Estimate (ps) Worst path
=========================== ========= ========== ============= ======================================================
``ul64/cm_timing``          5,159     +718.6     360           ``ctl_all_enable`` to ``epoch_next[0]``
``ul64/cm_control``         4,910     +268.5     9             ``apb_paddr[8]`` to ``ctl_ing_soft_request``
``ul64/cm_report_axi``      3,392     +695.8     471           ``ctl_rpt_ring_size[1]`` to ``outstanding[1]``
``ul64/cm_weight_store``    975,347   +965.5     211           ``tim_ws_ul_abs_slot[0]`` to ``pend_valid``
``trx64/cm_timing``         7,126     +831.6     614           ``ctl_tim_pulse_window[0]`` to ``line_cycle[14]``
``trx64/cm_control``        4,897     +313.3     28            ``apb_paddr[10]`` to ``ctl_ing_soft_request``
``trx64/cm_weight_store``   1,060,742 +367.4     54            ``tim_ws_dl_abs_slot[1]`` to ``pend_live[1]``
=========================== ========= ========== ============= ======================================================

Netlist recovery, left out of the figure as before, is -2412.7 ps (UL64) and -2806.4 ps (TRX64) in the timing
unit, -1416.1 and -1419.1 ps in the control unit, and -73,973.8 ps in the TRX64 weight store.

============================ ========== ======== === ======== ======= =========== ========== ======== =======
Layout                       Instances  Unrouted DRC WC setup WC hold WC recovery WC removal BC setup BC hold
============================ ========== ======== === ======== ======= =========== ========== ======== =======
``ul16/cm_timing``           16,140     0        0   +877.7   +27.5   +1655.9     +45.3      +1331.1  +22.5
``ul16/cm_control``          14,116     0        0   +229.3   +43.5   +1634.3     +63.4      +652.0   +20.2
``ul16/cm_report_axi``       8,471      0        0   +822.6   +31.7   +1571.4     +71.3      +971.0   +21.3
``ul16/cm_weight_store``     160,617    0        0   +925.2   +27.1   +1649.7     +72.8      +1330.9  +21.5
``trx16/cm_weight_store``    223,022    0        0   +436.9   +22.4   +1329.3     +54.0      +1101.2  +21.8
============================ ========== ======== === ======== ======= =========== ========== ======== =======

Slacks are in ps. BC recovery and removal were positive in every layout, at least +1518.8 ps and +71.2 ps. All
five routed netlists are equivalent to their RTL.

UL16 sequencer at its own size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Until commit 3310871 the synthesis of ``cm_job_seq`` took no parameter from its build, so every UL16 run above
built the sequencer at its default of 64 antennas, with 64-bit masks where the UL16 top has 16-bit nets. The UL64
figures were not affected. On commit e99a793 we synthesized and laid out the UL16 sequencer again (``make
pnr-cm_job_seq``, 1,089 cells) and proved the routed netlist equivalent to its RTL at UL16 (``make
equivalence-cm_job_seq``). The layout passed. Slacks are in ps.

============================ ========== ======== === ======== ======= =========== ========== ======== =======
Layout                       Instances  Unrouted DRC WC setup WC hold WC recovery WC removal BC setup BC hold
============================ ========== ======== === ======== ======= =========== ========== ======== =======
``ul16/cm_job_seq``          3,440      0        0   +898.5   +24.3   +1787.5     +44.6      +974.2   +21.1
============================ ========== ======== === ======== ======= =========== ========== ======== =======

BC recovery and removal were +1805.2 ps and +58.5 ps.

Large units
~~~~~~~~~~~

The UL64 weight store holds its banks in flip-flops. Of its 974,883 cells, 262,144 registers are the bank bits
(``bank_q``: 4 subbands, 2 banks, 16 beams, 64 antennas, 32 bits), each with an enable select and an output
inverter, which makes about 786,000 cells or 82% of the unit. The 16 beam reads, each choosing one of 16 half-rows
of 1,024 bits, take most of the rest. Its netlist timing takes about 14 minutes and 5.1 GB. Moving the banks into
SRAM macros would be a new design of the unit, because the macros would have to deliver 16,384 bits a cycle to the
MAC array and take a 2,048-bit row from the selector while the other bank is read.

The MAC array shell is large because of its drain registers. Of its 204,232 registers, 199,680 hold a finished
covariance run (2,080 entries of 96 bits) while the next run accumulates, and with a three-way select and an output
inverter on every bit they make over 95% of its cells. They are the second accumulator set of the specification
and cannot move to SRAM, because a run end copies all of them in one cycle. The UL64 shell is built with
``TRX_EN`` at 0 and so has no precode control. The TRX64 shell, synthesized by the same rule with the TRX64
parameters given as ``PARAMS_ul64`` on the make command line, met the clock by 318.5 ps (622,505 cells) when it
was last run, before this release, and was not run again for it.

The cell target builds cell (15, 31), which holds no diagonal pair. A diagonal cell (15, 0), synthesized by the
same rule with ``UNIT_LAST_COL_ul64=0``, met the clock by 218.2 ps (4,466 cells), also before this release.

Layout estimates
~~~~~~~~~~~~~~~~

Synthesis spends spare time on area, so its own estimates of the layout leave thin margins on the arithmetic
units, although their netlists meet the clock:

- The whole UL16 MAC array that ``make pnr`` lays out (``make build/synth/ul16/cm_mac_array/sta.rpt``, 198,619
  cells) meets the clock by 235.1 ps in netlist timing, but the estimate leaves only 4 ps, on the accumulator
  adders of the cells and the weight inputs of their multipliers. By the same estimate a build for speed would
  leave about 700 ps.
- The estimates for the Jacobi diagonal processor, the processor pair and ``cm_eigvec_proc`` leave 2, 18 and 4 ps,
  where their netlists meet the clock by 219.6 to 438.8 ps. The diagonal processor's worst paths are its
  two-iteration CORDIC stages.

Paths between units
~~~~~~~~~~~~~~~~~~~

A unit's port budgets of 30% of the period on either side leave 70% for the logic on each side of a boundary, so a
path from a register of one unit through logic of the next into its register can take 1.4 periods and pass the
timing of both units. The per-unit figures above therefore do not time paths between units. They are timed by
assembling the design from timing models of its units.

``make timing-assembled`` writes a timing model of every unit netlist (``syn/assemble.tcl``, OpenSTA's
``write_timing_model``). A model holds the setup and hold checks of the unit's inputs, the clock-to-output delays
of its outputs and the delays of its combinational paths from an input to an output, as the netlist gives them at
the slow corner. The array shells and the top glue are synthesized with the models of their black boxes read as
Liberty cells, so that their logic sees the pin loads and arcs of the elements and units. Each array shell is then
timed with its elements' models, and the top glue with the models of every unit, the shells' own models included.
A path from a register of one unit through any number of others into a register of the next is thus timed against
the period. The constraints are those of the units, ``syn/cm_top.sdc``, with ideal clocks.

- Every net that a unit's port drives or loads gets 271.3 ps of wire (10% of the period) from its driver to each
  load, for setup. A net that passes into an array element through a shell's port gets it twice, once in the
  shell and once at the top.
- ``syn/model_check.tcl`` times a wrapper that holds only the model from the same constraints and compares the
  worst setup slack through every port with that of the netlist. A model may show at most 50 ps more setup slack
  than its netlist, and a port must be timed in both or in neither. The model's own optimism is then covered by a
  margin: a path fails where its slack is below 50 ps for each unit model it passes.
- Hold is listed and not judged. A model keeps one clock-to-output delay per output, the longest, so its hold
  slack can exceed the netlist's by hundreds of picoseconds. Hold between units is judged in the whole UL16
  netlist below and by the layouts' port budgets.
- Recovery and removal are listed apart, as in unit timing.
- A unit or shell lists its paths with less than 1,000 ps of slack in its table of pairs, and the top lists
  every unit's worst path to each endpoint.
- The check is as good as the models. A shell's model is checked against the shell timed with its elements'
  models, so a path through a shell at the top carries the errors of the shell's and the elements' models and is
  given the margin of one unit. The check compares the worst path through each port, so an optimistic arc can
  hide behind a worse one at the same port. An element's model is written from one instance, synthesized at the
  last row and column, and stands for all of them.

``make timing-selftest``, in CI, runs small generated netlists of inverter chains through the same scripts:
units that each meet their own budgets but miss the period when assembled, the same with wire and with a
feedthrough unit between them, and a model that does not belong to its netlist. Each must give the outcome that
its chain lengths predict from the Liberty tables.

We ran ``make timing-assembled`` on commit 23dbd34, with every unit synthesized on the RTL of commit ab32441 (later
commits change only the flow, tests and documents). The leaf units' models were written by ``syn/assemble.tcl``
before its changes for designs that hold units, which do not touch a design without them. Every model passed its
check. Over all models the model's setup slack exceeded the netlist's by at most 25.1 ps (``trx64/cm_control``)
and fell below it by up to 1,502.2 ps (``ul64/cm_eigvec_array``), and the model's hold slack exceeded the
netlist's by up to 1,601.8 ps (``ul64/cm_jacobi_array``). Slacks are in ps, and the margin is the slack less 50 ps
for each unit model on the path.

======================== ===== ========== ========== ========== =========================================================
Design                   Units Setup      Margin     Hold       Worst setup path
======================== ===== ========== ========== ========== =========================================================
``ul64/cm_mac_array``    528   -124,495.3 -124,495.3 +32.7      ``mul_valid_s1`` to ``prod_valid_s2``
``ul64/cm_jacobi_array`` 44    -3,983.9   -3,983.9   +40.2      ``step_cycle_q[0]`` to ``jac_eig_rot_valid``
``ul64/cm_eigvec_array`` 64    -10,317.8  -10,317.8  +22.5      ``count_q[2]`` to ``step_done_q``
``ul64/cm_track``        64    +185.5     +135.5     +35.8      ``g_group[4].u_group.tag_s2[1]`` to an accumulator's ``a_s2``
``ul64/cm_top``          14    -6,992.2   -7,092.2   +48.0      ``u_jacobi_array`` to ``u_eigvec_array/jac_eig_rot_valid``
``trx64/cm_mac_array``   560   -131,305.7 -131,305.7 +39.7      ``mul_valid_s1`` to ``g_precode.dl_valid[2]``
``trx64/cm_top``         16    -6,992.2   -7,092.2   +48.0      ``u_jacobi_array`` to ``u_eigvec_array/jac_eig_rot_valid``
======================== ===== ========== ========== ========== =========================================================

So the assembled UL64 and TRX64 designs miss the clock, and only the transform shell meets it. Nearly every failing
path runs through a net that fans out from one driver to many unit or element pins and that no run has buffered:

- Inside the shells, the sequencers' broadcasts into the elements. ``jac_eig_rot_valid`` is an AND of sequencer
  state that drives the shell's port and 36 processor pins of 16.9 fF each (610 fF, a slew of 8.6 ns). In the MAC
  array ``mul_valid_s1`` reaches all 512 cells. Synthesis does not build trees for pins of black boxes, also when
  it reads their models, and a try on the Jacobi shell with fan-out and transition limits on the design removed
  half of its slew violations and none on that port net.
- Between units, outputs that drive heavy unit inputs. ``ctl_all_soft_reset`` drives 12 unit pins with 323.6 fF
  (2,179.7 ps from the control unit's clock), and ``trk_eig_rd_row`` drives the eigenvector shell's input, which
  fans out to its 64 processors, with 482.4 fF (3,169.7 ps). Each unit was built for a load of 2 fF per output.
- One path holds no such net: the APB read, from ``apb_paddr[8]`` through the control unit's decode to
  ``apb_prdata[8]``, misses by 215.3 ps, because the block's own port budgets of 30% on each side and the wire on
  both of its nets leave 543 ps for 1,029.2 ps of decode.

Of the rows of the top's table of pairs (``pairs.rpt``), 17 of 84 at UL64 and 19 of 99 at TRX64 have a failing
setup path. Apart from the APB read, each of them runs through the control unit's soft reset, the Jacobi array's
rotation broadcast, the transform's row address or the selector's column read into the eigenvector array. The
other pairs of units meet the clock with the wire, the worst by +463.4 ps at UL64 (normalizer to covariance store)
and by +186.5 ps at TRX64 (ingress to weight store). The slews of these nets lie far
outside the cells' tables, so the failing figures say that the nets need buffer trees, not what a buffered net
would take. A buffered figure needs a layout of the top and of the array shells with their elements, which we have
not made.

The whole UL16 netlist was also compared with its assembly from the UL16 unit models (``syn/compare_assembly.py``,
with no wire). Each model agrees with its own netlist, but the whole netlist is a different synthesis result:
flat synthesis optimizes across the units, joins equal registers of different units, and drives some nets
differently. Of the 59 pairs compared, 10 differ by more than the models' tolerance, by up to 325.7 ps (selector
to sequencer), and the comparison fails. The two timings therefore do not check each other path by path.

``make timing-ul16`` times the whole UL16 netlist of ``make synth-ul16`` as one design, from ``syn/cm_top.sdc`` at
the slow corner with ideal clocks and no wires (``syn/time_top.tcl``). Besides the worst paths it lists the worst
setup and hold path of every pair of launching and capturing unit, taking the unit from the first level of the
instance path. The target fails on a negative setup or hold slack on a data path. Recovery and removal are reported
apart, because the reset net has no buffer tree before layout. On commit b74d68d the netlist has 1,322,564 cells and
no data path fails: the worst setup slack is +217.5 ps, inside the Jacobi array's diagonal processors, and the worst
hold slack +41.6 ps, from an input port. Of the 70 pairs of units with a path between them, the worst setup is
+844.8 ps (weight store to MAC array) and the worst hold +52.8 ps (normalizer to transform). On a loaded machine
synthesis took about 25 minutes and the timing about 8, in under 7 GB each. Synthesis's own slack report of the same
netlist gives -380.3 ps on the diagonal processors' CORDIC stages, where OpenSTA gives +217.5 ps on the same stages,
and we have not found why the two differ. The figures here are those of OpenSTA, as for every unit. Flat synthesis
buffers the nets that the assembly leaves bare, which is why this netlist meets the clock.

We also tried budgets that add up: 30% on inputs and 80% on outputs, so that the driving unit has 20% from its
register to its port, the receiving unit 70% from its port to its register, and 10% is left for the wire. Every
UL16 layout unit and the TRX16 set were synthesized under them and their netlists timed. Every path that starts or
ends at a register of the unit met them. Twelve units fail, each only on combinational paths from an input to an
output, which such budgets cannot meet:

======================== ========== ================================================================================
Unit                     Slack (ps) Outputs reached combinationally from an input
======================== ========== ================================================================================
``ul16/cm_control``      -630.5     ``apb_prdata``, ``apb_pslverr``, ``ctl_ing_soft_request``
``ul16/cm_mac_array``    -544.4     ``mac_ws_rd_*``, ``mac_ws_ul_idle``, ``mac_ws_dl_idle``, ``mac_ing_vec_ready``,
                                    ``mac_cov_run_end``
``trx16/cm_mac_array``   -576.7     the same and ``mac_dl_vec_ready``
``ul16/cm_track``        -494.5     ``trk_jac_load``, ``trk_jac_load_valid``, ``trk_jac_start``, ``trk_jac_sweeps``,
                                    ``trk_jac_warm``, ``trk_ctl_quiet``
``ul16/cm_cov_store``    -366.1     ``cov_mac_drain_ready``, ``cov_seq_avg_clear``, ``cov_seq_occ_valid``,
                                    ``cov_ctl_quiet``
``trx16/cm_dl_ingress``  -314.4     ``ing_ctl_dl_quiet``, ``dl_mac_vec_valid``
``ul16/cm_report_axi``   -313.2     ``rpt_ctl_busy``
``ul16/cm_egress``       -312.0     ``egr_ctl_quiet``
``ul16/cm_subspace_sel`` -311.8     ``sel_ctl_quiet``
``ul16/cm_ingress``      -308.9     ``ing_ctl_quiet``
``ul16/cm_job_seq``      -308.9     ``seq_ctl_quiet``
``ul16/cm_normalizer``   -308.9     ``nrm_ctl_quiet``
``trx16/cm_dl_egress``   -308.9     ``egr_ctl_dl_quiet``
======================== ========== ================================================================================

Most are the quiet flags, which take the soft reset input through one gate, and the transform's select between the
normalizer's load and its own. The MAC array forms the weight read address from the ingress descriptor in the same
cycle, and the control unit decodes APB writes into the ingress soft request, so registering those would move a
specified cycle, and the quiet flags must fall with the soft reset (ingress, selector, egress and normalizer
sections). The survey ran on the RTL of commit afd3835. The mends since then changed none of these paths.

Every UL16 layout unit and the TRX16 set were also laid out under those budgets, with the DL ingress offer masked
by the registered soft request instead of the soft reset, a change that was not kept. All 19 layouts routed with
no DRC violation and were proved equivalent, but only ``cm_timing``, the UL16 weight store, ``cm_jacobi_proc_pair``
and ``cm_eigvec_proc`` met both corners. Besides the paths of the table, two further kinds failed where the output
comes straight from a register. The router aligns the virtual clock with the whole spread of the unit's clock tree,
66 to 271 ps, which comes out of the 543 ps left to the driving unit, so wide registered outputs of the large units
missed setup: ``cov_nrm_rd_data`` by up to 418 ps, ``trk_eig_load_data`` by 395 ps and the MAC array's drain and
beam outputs by 260 ps. The normalizer's ``nrm_cov_rd_word`` and the selector's ``sel_eig_rd_col``, which pass
through a little logic after their registers, missed by 25.7 and 34.7 ps. In ``cm_jacobi_proc`` and the TRX16 weight store, BC hold on output ports failed by up to
30.4 ps where WC setup had no room left for the hold buffers. ``make synth`` under the same budgets failed on the
feedthroughs of the table at UL64 and TRX64. The constraints therefore keep 30% on both sides, and paths between units are
timed by the assembly above.

Layout
------

``make pnr`` lays out the UL16 build (16 antennas, 4 beams) unit by unit under the stock OpenROAD flow, from
``syn/config.mk`` with the unit named by ``PNR_UNIT`` and its build by ``PNR_BUILD``, and four downlink units at
TRX16 sizes (16 antennas, 4 layers): ``cm_dl_ingress``, ``cm_dl_egress`` and the TRX forms of ``cm_weight_store``
and ``cm_mac_array``. The whole UL16 build is about a million cells, and its one whole layout ended with 306 router
violations, unrouted nets and hold failures of 624 ps on the input ports, so it is laid out unit by unit. The Jacobi
and eigenvector arrays are laid out as their processors. The array shells, the top glue and the TRX64 build are not
laid out.

Each layout runs to its end even where another fails, and ``syn/layout_report.py`` then prints one table and
fails on a flow that stopped, a router DRC violation, an unrouted net, a negative slack, a missing section or a
line it cannot parse. In layout the reset net gets its buffer tree, so the table also gives recovery and removal
at the reset pins, from the asynchronous path group of each corner (``syn/report_corners.tcl``). ``make
equivalence`` then proves each routed netlist equal to its RTL (``make equivalence-UNIT`` and ``make
equivalence-trx16-UNIT`` for one unit).

Hold repair
~~~~~~~~~~~

The processors have thousands of port bits, and their input paths miss hold by about 50 ps, because the port
budgets count from a neighbour on the same clock tree. The stock hold repair after the clock tree stops when its
buffers reach a fifth of the instance count, which left ``cm_eigvec_proc`` with -52.1 ps of hold at WC and
-47.5 ps at BC (about 9,000 failing endpoints). ``syn/hold_repair.tcl`` therefore runs the repair once more after
the clock tree with a limit of 60%, which inserted 31,317 further buffers in ``cm_eigvec_proc`` and 19,791 in
``cm_jacobi_proc``.

Macro placement
~~~~~~~~~~~~~~~

The macro placer turned some playout macros of the two egress units over, and the router then left several
hundred violations on M4 along their pin edges (347 in the UL egress). ``syn/macro_columns.tcl`` places them
unturned in columns, on a die with room for the columns (30% utilization for the DL egress and 18% for the UL
egress).

Release results
~~~~~~~~~~~~~~~

For the release, ``make pnr`` ran as one target on commit 1b0a64d, whose RTL is that of the release, with four
layouts at a time on two cores each, in 79 minutes of wall time and 184 minutes of CPU time. The unit netlists
came from a first invocation of the same target, in which every layout stopped after its floorplan, because the
flow ran its stages in parallel under the parallel make. The flow of each unit now runs its stages serially.
Seventeen layouts passed. The UL egress failed with 347 router violations at the macro pin edges. After the macro placement above
was added for it (commit c24623d, a change of ``syn/config.mk`` only), the unit was laid out again by ``make
pnr-cm_egress`` in the same folder while ``make pnr`` was still running, and the table that ``make pnr`` printed
at its end read that layout. All 18 layouts passed. ``make equivalence`` proved 17 routed netlists equivalent to
their RTL. The TRX16 ``cm_mac_array`` ended with no answer at the then default budget of 1,200 s, and a second
run of its own target with ``EQ_BUDGET_S=3000`` and ``EQ_THREADS=4`` proved it equivalent in 32 minutes. The
default budget is now 3,000 s. Slacks are the worst slack in ps after detailed route, at the slow (WC) and fast
(BC) corners, and no layout has a negative slack of any kind.

============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
Layout                       Instances DRC Unrouted WC setup WC hold WC recovery WC removal BC setup BC hold BC recovery BC removal
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
``ul16/cm_control``          13,798    0   0        +201.6   +38.4   +1691.0     +61.4      +636.1   +19.1   +1745.5     +73.1
``ul16/cm_timing``           15,329    0   0        +733.7   +25.7   +1667.2     +54.6      +1278.1  +20.2   +1725.2     +71.0
``ul16/cm_job_seq``          1,571     0   0        +903.9   +20.7   +1720.6     +49.1      +979.6   +20.0   +1775.8     +60.6
``ul16/cm_report_axi``       8,146     0   0        +811.8   +31.7   +1747.8     +70.6      +982.4   +20.5   +1783.0     +67.7
``ul16/cm_egress``           21,009    0   0        +881.6   +38.0   +1732.7     +71.2      +959.0   +18.4   +1771.2     +71.4
``ul16/cm_ingress``          21,589    0   0        +790.8   +30.9   +1678.5     +44.5      +908.0   +17.9   +1723.2     +67.3
``ul16/cm_normalizer``       47,804    0   0        +700.9   +40.0   +1545.3     +71.2      +866.4   +23.1   +1660.3     +85.2
``ul16/cm_weight_store``     158,438   0   0        +992.0   +36.8   +1538.0     +75.3      +1369.9  +24.7   +1628.7     +95.7
``ul16/cm_subspace_sel``     179,196   0   0        +639.4   +46.0   +1469.4     +90.0      +840.6   +24.4   +1597.2     +98.8
``ul16/cm_cov_store``        562,473   0   0        +89.7    +29.0   +1176.8     +61.5      +499.0   +13.2   +1369.5     +121.7
``ul16/cm_mac_array``        517,704   0   0        +131.1   +52.0   +1031.1     +115.1     +554.1   +24.9   +1322.2     +142.5
``ul16/cm_jacobi_proc_pair`` 69,149    0   0        +235.1   +52.1   +1662.5     +52.1      +1490.5  +25.4   +1711.8     +75.6
``ul16/cm_eigvec_proc``      163,995   0   0        +373.3   +35.1   +1751.6     +47.3      +1179.4  +30.8   +1722.8     +80.0
``ul16/cm_jacobi_proc``      362,463   0   0        +375.5   +48.4   +1409.4     +73.6      +1046.1  +26.2   +1518.0     +114.5
``trx16/cm_dl_ingress``      17,152    0   0        +825.0   +42.9   +1625.2     +60.9      +928.4   +20.9   +1703.3     +78.1
``trx16/cm_dl_egress``       36,360    0   0        +681.5   +39.1   +1710.8     +76.6      +843.7   +15.8   +1734.5     +89.3
``trx16/cm_weight_store``    222,180   0   0        +471.4   +27.2   +1114.8     +61.1      +1115.6  +27.6   +1421.0     +100.2
``trx16/cm_mac_array``       632,862   0   0        +58.5    +61.3   +1054.2     +94.1      +496.4   +28.6   +1318.5     +138.2
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========

Tracking transform
~~~~~~~~~~~~~~~~~~

``make pnr`` also lays out the UL16 transform whole, with its 16 accumulators. Its synthesis gives 228,383 cells,
which meet the clock by 358.2 ps in netlist timing (estimate 4 ps), and 32 macros. The V store (depth 64, 1,024
bits) takes four fakeram7_64x256, the Rn buffer (depth 24, 512 bits) two more, and the T buffer (depth 16, 1,152
bits) 26 fakeram_32x46, which ``syn/config.mk`` now lists. The stock macro placer and the default utilization of
45% served, on a die of 317.6 um square. The global router left 61 gcell edges one track over their adjusted
capacity, most of them in the upper fifth of the die, and the detailed router cleared them.

``make pnr-cm_track`` on commit d4b54be passed at its first attempt, in 24 minutes of wall time and 4.4 GB on three
cores. ``make equivalence-cm_track`` then proved the routed netlist equivalent to its RTL in 4.7 minutes, in
5.1 GB, and a second run on commit c077826 proved the same netlist equivalent to the RTL of that commit in 4.4
minutes. Later commits change only a comment in ``cm_track_mac`` and one in ``cm_control``, and the bound checker modules, which synthesis does not read. A check of the routed power grid with ``check_power_grid``,
outside the make targets, found every shape of VDD and VSS connected, although the macro placer had warned that
one piece of rows between macros might be out of reach of the straps.

============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
Layout                       Instances DRC Unrouted WC setup WC hold WC recovery WC removal BC setup BC hold BC recovery BC removal
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
``ul16/cm_track``            630,848   0   0        +150.6   +52.9   +1504.1     +106.3     +518.1   +17.1   +1569.1     +121.2
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========

The UL16 units that the tracking work changed were laid out again, each by ``make pnr-UNIT`` followed by ``make
equivalence-UNIT``. ``cm_control`` and ``cm_job_seq`` ran on commit eb29ecb and the others on commit c077826, whose
RTL for them is the same. Every layout passed and every routed netlist was proved equivalent to its RTL. The
covariance store's recovery margin at WC fell from +1176.8 ps in the release to +555.4 ps, for a reason we have
not looked into. The other UL16 layouts and the TRX16 set were not run again.

============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
Layout                       Instances DRC Unrouted WC setup WC hold WC recovery WC removal BC setup BC hold BC recovery BC removal
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
``ul16/cm_control``          14,259    0   0        +177.1   +43.3   +1634.1     +69.3      +623.3   +18.0   +1707.9     +82.0
``ul16/cm_timing``           15,940    0   0        +1054.5  +26.5   +1562.2     +46.4      +1428.6  +21.9   +1681.9     +67.6
``ul16/cm_job_seq``          2,377     0   0        +905.3   +26.9   +1702.2     +57.8      +979.4   +20.6   +1761.9     +69.0
``ul16/cm_subspace_sel``     176,788   0   0        +593.9   +51.1   +1526.7     +57.9      +829.1   +17.5   +1630.5     +90.4
``ul16/cm_cov_store``        563,271   0   0        +163.9   +39.4   +555.4      +111.7     +543.5   +16.3   +1074.0     +137.8
``ul16/cm_jacobi_proc_pair`` 69,562    0   0        +230.1   +58.4   +1633.4     +77.6      +1500.5  +27.9   +1692.2     +88.8
``ul16/cm_eigvec_proc``      177,348   0   0        +410.2   +33.1   +1745.3     +61.1      +1243.9  +25.1   +1734.7     +81.1
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========

After the skip mark and the antenna count change, the two changed UL16 units were laid out again on the RTL of
commit 5e867be, each by ``make pnr-UNIT`` on three cores of a heavily loaded machine. The sequencer took 11 minutes
of wall time and the covariance store 48, both with their synthesis. Both layouts passed, and
``make equivalence-cm_job_seq`` and ``make equivalence-cm_cov_store`` proved each routed netlist equivalent to its
RTL, in 14 s and 103 s. The store's WC setup slack moved from +163.9 to +113.2 ps and its WC recovery from +555.4
to +542.2 ps.

============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
Layout                       Instances DRC Unrouted WC setup WC hold WC recovery WC removal BC setup BC hold BC recovery BC removal
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
``ul16/cm_job_seq``          2,344     0   0        +902.5   +27.2   +1773.8     +49.5      +978.7   +21.5   +1799.0     +61.7
``ul16/cm_cov_store``        555,463   0   0        +113.2   +51.5   +542.2      +144.2     +497.0   +17.2   +1016.8     +170.4
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========

Timing and control units
~~~~~~~~~~~~~~~~~~~~~~~~

After the restart change of design review W9 we laid out the UL16 timing and control units again on commit
88810bf, each by ``make pnr-UNIT`` followed by ``make equivalence-UNIT``, with three cores for the layout on a
machine shared at a load of about 50. Synthesis gave 5,171 and 4,807 cells. Both layouts passed, and both routed
netlists were proved equivalent to their RTL. With its synthesis a layout took 11 minutes (``cm_timing``) and 8
minutes (``cm_control``) of wall time, and each equivalence check under a minute. The TRX16 set was not run again.

============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
Layout                       Instances DRC Unrouted WC setup WC hold WC recovery WC removal BC setup BC hold BC recovery BC removal
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
``ul16/cm_control``          14,055    0   0        +281.8   +43.2   +1489.0     +73.2      +657.5   +19.0   +1643.3     +81.6
``ul16/cm_timing``           16,061    0   0        +1014.7  +29.6   +1706.8     +39.2      +1407.9  +20.3   +1749.6     +65.3
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========

Broadcasts between the transform and the eigenvector array
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No layout holds the UL64 transform or the UL64 eigenvector array, so we checked their broadcasts against the port
budgets of the unit runs. ``make build/synth/BUILD/UNIT/fanout.rpt`` times each broadcast source of a unit netlist
(an input bus or a group of registers) and counts the register endpoints it reaches. ``make fanout-pnr-UNIT`` does
the same on a routed UL16 layout, with its wires and the layout's own constraints. Every unit input carries 813.9
ps of input delay for the wires and buffers in front of it, so the net from a source in another unit may take that
budget plus the slack of the input.

Row address
^^^^^^^^^^^

``trk_eig_rd_row`` comes straight from the transform's row counter ``inner`` and reaches the read selects of all 64
processors without a register. In each processor its three low bits select one of eight element rows for 512
row-read register bits, 32,768 select loads over the array. Each processor's synthesis builds the buffer tree to
its own 512 loads inside its input budget, so only the net from ``inner`` to the 64 processor pins depends on
distance. The table gives the processor inputs in the UL64 netlist of commit fb21832 (``make
build/synth/ul64/cm_eigvec_proc/fanout.rpt``). ``arr_proc_rd_block`` is the block row of the read, which the load
enable below added. On the parent commit 6577d03 the same measurement gave ``arr_proc_rd_row`` a slack of +1335.9
ps to the same 512 endpoints.

======================= ==== ======================== =============== ======================
Processor input         Bits Endpoints in a processor UL64 slack (ps) Routed UL16 slack (ps)
======================= ==== ======================== =============== ======================
``arr_proc_rd_row``     3    512                      +1326.4         +789.6
``arr_proc_rd_block``   3    512                      +1107.2         +763.6
``arr_proc_rd_col``     3    512                      +1302.7         +812.6
``arr_proc_exchange``   1    4,096                    +1080.3         +589.1
``arr_proc_start``      1    4,096                    +1166.9         +559.1
``arr_proc_load_valid`` 1    4,096                    +1345.5         +662.4
``arr_proc_upd_valid``  1    223                      +1256.1         +607.1
``arr_proc_upd_slot``   5    222                      +1301.0         +616.1
======================= ==== ======================== =============== ======================

The routed column comes from the UL16 processor of ``make pnr-cm_eigvec_proc`` on the same commit (``make
fanout-pnr-cm_eigvec_proc``). It includes the wires, the hold buffers on the input paths and the clock latency that
the router gave the port budgets, which is why every input loses 340 to 690 ps there. The block row is the tighter
of the two row-read inputs, so the net from ``inner`` to the farthest processor pin may take 1,577.5 ps (813.9 +
763.6) by the routed figure and 1,921.1 ps by the netlist, less the counter's clock-to-q. The UL64 array holds 64
processors of 7,410 square microns and a shell of 9,124 square microns of cells (areas of the UL64 synthesis),
about 1.04 mm square at the 45% utilization of our unit layouts. The farthest processor then lies about 1.6 mm from
the middle of the side where the transform sits, and the net meets its budget while its buffered route takes less
than about 0.95 ns a millimetre. The array's own sequencer drives ``arr_proc_exchange`` and ``arr_proc_start`` from
the shell to 4,096 registers in every processor, over the same distances and with less slack, so the row address is
not the tightest broadcast into the processors. We have not measured a buffered route of that length. The broadcast
trees of the UL16 transform (below) lost 0.5 to 1.1 ns in layout across 317.6 um, but each of them drives thousands
of registers, where the row address drives 64 pins.

Since release 1.2 the port comes from a register of its own. The transform keeps a second row counter,
``rd_row``, which resets, clears and steps in the same cycles as ``inner``, so ``trk_eig_rd_row`` gives every row
in the same cycle as before and no job's cycle count changes. The register drives only the port and its own
incrementer. It is marked to be kept, because synthesis would otherwise join it with ``inner``, and the transform's
checker asserts that the two counters agree in every cycle outside reset. A copy beside each processor would have
to load the row one cycle before ``trk_eig_rd_row`` gives it, which would need a new port on both units, so we did
not go further. The path back, from the processors' row-read registers through the shell's
block-row select into ``eig_trk_row``, runs from register to register in one cycle like the column read. The shell
run does not time it, because it starts inside the black boxes.

Transform shell registers
^^^^^^^^^^^^^^^^^^^^^^^^^

The shell's pipeline registers (``valid_pipe``, ``first_pipe``, ``end_pipe`` and the ``tag`` stages) enable and
steer all 64 accumulators, and the operand selects feed their A and B inputs. The UL64 accumulator netlist of
commit fb21832 (``make build/synth/ul64/cm_track_mac/fanout.rpt``) gives the room at each accumulator input.

======================================================== ==== ============================ ===============
Accumulator input                                        Bits Endpoints in an accumulator  Slack (ps)
======================================================== ==== ============================ ===============
``operand_en_s2``                                        1    201                          +1319.0
``neg_ii_s2``, ``neg_ri_s2``, ``neg_ir_s2``              1    32                           +1658.6 or more
``a_s2``                                                 64   129                          +603.3
``b_re_s2``, ``b_im_s2``                                 36   36                           +1834.9 or more
``mul_en_s3``                                            1    550                          +1396.8
``acc_en_s4``                                            1    296                          +1513.6
``acc_first_s4``                                         1    296                          +1194.1
``acc_phase2_s4``                                        1    16                           +1478.3
``low_en_s5``, ``high_en_s6``, ``saturate_en_s7``        1    72 to 168                    +1449.7 or more
``saturate_phase2_s7``                                   1    70                           +1261.8
======================================================== ==== ============================ ===============

Every enable and flag keeps at least 1,194.1 ps of slack at the accumulator, so a shell register has over 2.0 ns
for its tree to the 64 accumulators and its wires. The routed UL16 transform shows what layout takes from these
trees. ``make build/synth/ul16/cm_track/fanout.rpt`` times the broadcast registers in the UL16 netlist of the whole
transform, and ``make fanout-pnr-cm_track`` in its layout of ``make pnr-cm_track`` on commit 6577d03. The layout
passed with the figures of the Tracking transform table.

=================================== ================= ======================= ======================
Shell register (accumulator input)  Endpoints at UL16 UL16 netlist slack (ps) Routed UL16 slack (ps)
=================================== ================= ======================= ======================
``valid_pipe[1]`` (operand enable)  3,247             +2174.4                 +1288.8
``valid_pipe[2]`` (multiply enable) 8,847             +2254.9                 +1111.2
``valid_pipe[3]`` (accumulate)      4,750             +2167.6                 +1593.5
``valid_pipe[4]`` (resolve)         2,701             +2329.1                 +1442.2
``first_pipe[4]`` (first term)      4,737             +1919.8                 +1130.6
``end_pipe[1]`` (high half)         1,453             +2334.3                 +1671.7
``tag_s2`` (operand selects)        3,258             +1000.9                 +512.3
``v_row_s2`` (A operands)           4,128             +1244.4                 +674.1
``rn_entry_s2`` (B operands)        1,120             +2467.0                 +1703.3
=================================== ================= ======================= ======================

Layout took 490 to 1,140 ps from each of these sources on a die of 317.6 um, with the wires, the rebuilt trees,
the hold buffers and the clock tree together. At UL64 each source reaches four times the endpoints (about 35,000
for ``valid_pipe[2]``) on a die about 2.4 times as wide, with about 173,000 square microns of cells (the 43,852 of
the UL16 run, scaled by the cell count) and 88,262 square microns of RAM macros at 45%. If that loss grew only with
the width, the multiply enable would lose about 2.7 ns, more than its slack in the UL16 netlist, so the shell
registers remain a risk at UL64 that no figure of ours clears. The whole UL64 transform, synthesized once with its
accumulators (Warm tracking units), met the clock by 411.9 ps, but without wires.

Since release 1.2 these registers no longer drive the accumulators, as the next section describes.

Accumulator groups
^^^^^^^^^^^^^^^^^^

Each group of eight accumulators is a module of its own, ``cm_track_group``, which keeps its own copy of the shell
stages from stage 2 on:

- the valid stages ``valid_s2`` to ``valid_s5`` and the resolve enables ``end_s6`` and ``end_s7``, which reset and
  clear as the shell's ``valid_pipe`` and ``end_pipe`` do
- the first-term flag (s2 to s4), the phase and row-end flags (s2 to s5) and the phase flag of s6 and s7
- the triangle flag, chunk and column group of stage 2, from which the group forms its operand selects and signs
- the Rn operand of stage 2, loaded from the Rn buffer's lane select

Each copy loads from the shell's stage 1 (``valid_pipe[0]``, ``first_s1``, ``upper_s1``, ``tag_s1`` and the lane
select of ``rn_lane_s1``) with the same enable as the register it replaces, so it holds the same value in every
cycle once loaded. A stage-1 register therefore drives eight copies and the shell's own stage 2, and each copy
drives only the eight accumulators of its group. The copies carry the ``keep`` attribute, because synthesis joins
registers that are equal from reset, and so do the shell's own valid, end and tag stages, which still steer the T
buffer writes and the A0 beats. The UL64 netlists keep all eight copies of every stage. The operand rows
``v_row_s2`` and ``t_row_s2`` stay single, because each of their entries reaches at most nine accumulators (an
entry of ``v_row_s2``) or eight (an entry of ``t_row_s2``). A copy per accumulator was not needed, since a group
copy reaches about 4,400 endpoints (the multiply enable), half of what ``valid_pipe[2]`` reached in the whole UL16
transform.

We synthesized the shell, one group (``GROUP=1``) and the eigenvector array shell at UL64, each by its own target,
on the RTL of commit 9691c4a. ``make synth-report`` with ``SYNTH_UNITS="cm_track cm_track_group cm_eigvec_array"``
printed the first three rows of the table below and passed. With 18 GB free we also synthesized the whole UL64
transform as before (``make BUILD=build/whole UNIT_BOXES_cm_track= build/whole/synth/ul64/cm_track/sta.rpt``),
which took 3 minutes of synthesis and 5 of netlist timing. No run relaxed the clock.

================================ ======= ========== ============= ==============================================================
Unit                             Cells   Slack (ps) Estimate (ps) Make target
================================ ======= ========== ============= ==============================================================
``cm_track`` (shell)             72,767  +744.3     212           ``make build/synth/ul64/cm_track/sta.rpt``
``cm_track_group`` (1 of 8)      110,068 +360.9     4             ``make build/synth/ul64/cm_track_group/sta.rpt``
``cm_eigvec_array`` (shell)      62,041  +1491.4    386           ``make build/synth/ul64/cm_eigvec_array/sta.rpt``
``cm_track`` (whole)             927,350 +355.3     14            ``make BUILD=build/whole UNIT_BOXES_cm_track= ...``
================================ ======= ========== ============= ==============================================================

The shell grew from 54,069 cells (commit d4b54be) by the 64 copies of the control and Rn stages, their operand
selects and the stage-1 trees that feed them, and its worst path is still the cold pass-through from
``seq_trk_warm`` to ``trk_jac_sweeps``. The worst paths of the group and of the whole transform lie in an
accumulator's multiplier, as in the accumulator run of the Warm tracking units, and the whole transform grew from
899,285 cells. The eigenvector array shell gave the same cells and slack as on commit fb21832.

We laid out the group at UL64 with the flow of the unit layouts (``make pnr-ul64-cm_track_group``, three cores).
It took about 7 minutes of wall time on the shared machine. ``python3 syn/layout_report.py build/synth/pnr
ul64/cm_track_group`` printed the row below and passed it.

============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
Layout                       Instances DRC Unrouted WC setup WC hold WC recovery WC removal BC setup BC hold BC recovery BC removal
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
``ul64/cm_track_group``      289,938   0   0        +455.4   +44.1   +1686.0     +88.0      +1093.4  +25.7   +1681.2     +110.6
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========

``make equivalence-ul64-cm_track_group`` then proved the routed group equivalent to its RTL in 2 minutes.

``make build/synth/ul64/cm_track_group/fanout.rpt`` and ``make fanout-pnr-ul64-cm_track_group`` time the group's
inputs and its own copies in its UL64 netlist and in the routed layout above. Endpoints count the registers in the
group.

====================================== ====== ========== ============ ===========
Source                                 Bits   Endpoints  Netlist (ps) Routed (ps)
====================================== ====== ========== ============ ===========
``valid_s1`` (shell ``valid_pipe[0]``) 1      75         +1713.7      +830.3
other stage-1 inputs                   74     1 a bit    +1834.8      +1606.2
``v_row_s2`` (A operands)              4,096  1,040      +609.7       +420.0
``t_row_s2`` (B operands)              4,608  576        +1726.0      +1424.1
``valid_s2`` (operand enable)          1      1,620      +2104.9      +1242.1
``valid_s3`` (multiply enable)         1      4,420      +2176.5      +1332.5
``valid_s4`` (accumulate)              1      2,371      +2135.9      +1364.4
``first_s4`` (first term)              1      2,369      +1993.4      +1280.6
``tag_s2`` (operand selects)           2      1,620      +1216.4      +727.1
``end_s6`` (high half)                 1      722        +2220.1      +1593.9
``rn_entry_s2`` (B operands)           64     592        +2457.9      +1856.1
====================================== ====== ========== ============ ===========

Inside the group, layout took 490 to 860 ps from the copies on a die that holds eight accumulators, which leaves
each copy at least 727.1 ps. The net from a shell register of stage 1 to the farthest group may take the 813.9 ps
of the input budget plus the routed slack, 1,644.2 ps for ``valid_pipe[0]`` and about 2.4 ns for the others, and
it now reaches eight group inputs and the shell's own stage 2 rather than about 35,000 registers. We have not laid
out the whole transform, so that net is not measured. The A operand row ``v_row_s2``, which the change did not
touch, is the tightest input of the group. In the shell netlist (``make build/synth/ul64/cm_track/fanout.rpt``)
``rd_row`` reaches only its own six bits and the six port bits, and the eigenvector array shell meets the
``trk_eig_rd_row`` input by 1,869.6 ps to its 387 endpoints (``make build/synth/ul64/cm_eigvec_array/fanout.rpt``).

The unit tests of the transform (``track_model``, ``track_ul64_*``, ``track_ul16*``, twelve tests) and the UL16
top-level tests ``sound_track_cycles_ul16`` and ``sound_track_warm_ul16`` passed on the RTL of commit 9691c4a,
bit-exact and with the same cycle counts, as did ``track_chain_ul16``, ``job_chain_track_ul16``, ``sva_track_ul16``,
``sva_track_ul64`` and ``sva_track_sound_ul16``. At UL64 ``job_chain_track_ul64`` passed, and
``sound_track_cycles_ul64`` passed with the job cycles measured before (11,466 for a warm job of one sweep, 19,404
for three sweeps and 32,823 for a cold job). The transform's formal proofs (``cm_track_store``, tasks ``unit``,
``jobs`` and ``reach``) passed, and the mutants M46 to M49 were killed at their new lines. ``make lint``, which
reads the bound checkers as well since commit a99f947, and ``make elab`` passed on that commit. The whole UL64
transform and the eigenvector array are still not laid out.

We also laid out the UL16 transform again (``make pnr-cm_track``), whose synthesis now gives 229,776 cells (228,383
before). At the default utilization of 45% the global router stopped on congestion with 1,065 gcell edges over
capacity, in a corner beside the V store that holds the hold buffers and write-back registers behind the row-read
inputs ``eig_trk_row``, and no cell of the accumulator groups. The same target on the parent commit 5d310cb, run in
a scratch copy of the tree, passed again with the figures of the Tracking transform table, its global router leaving
76 edges over for the detailed router. The groups had moved the placement enough to crowd that corner, so
``syn/config.mk`` now gives the transform a utilization of 40%. The layout then passed in 7 minutes of wall time and
4.5 GB on three cores, and ``make equivalence-cm_track`` proved it equivalent to its RTL in 2 minutes. Its worst
setup path is the cold pass-through from ``seq_trk_warm`` to ``trk_jac_load``, from port to port, which the larger
die lengthens. The worst path between registers, in an accumulator multiplier, has +273.8 ps.

``make fanout-pnr-cm_track`` on that layout compares the copies of group 0 with the shell registers they replace
in the layout of commit 6577d03 (Transform shell registers). At UL16 a group copy reaches half the endpoints of
the old register, but the die is larger and the layouts differ, so the copies gain on the operand selects, the
multiply enable and the Rn operand and lose on the others.

=================================== ======================= ========= ======================= =========
Shell register before               Routed slack (ps)       Endpoints Group copy              Routed slack (ps)
=================================== ======================= ========= ======================= =========
``valid_pipe[1]`` (operand enable)  +1288.8                 1,620     ``valid_s2``            +1153.1
``valid_pipe[2]`` (multiply enable) +1111.2                 4,420     ``valid_s3``            +1342.4
``valid_pipe[3]`` (accumulate)      +1593.5                 2,371     ``valid_s4``            +1417.2
``first_pipe[4]`` (first term)      +1130.6                 2,369     ``first_s4``            +1075.6
``end_pipe[1]`` (high half)         +1671.7                 722       ``end_s6``              +1086.0
``tag_s2`` (operand selects)        +512.3                  1,620     ``tag_s2``              +775.2
``rn_entry_s2`` (B operands)        +1703.3                 592       ``rn_entry_s2``         +1820.7
=================================== ======================= ========= ======================= =========

Every copy keeps more than 1 ns of routed slack but the operand selects, which keep 775.2 ps. The stage-1 registers
that now feed the copies keep +1202.3 ps (``rn_lane_s1``) or more, and ``rd_row`` +2370.9 ps.

============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
Layout                       Instances DRC Unrouted WC setup WC hold WC recovery WC removal BC setup BC hold BC recovery BC removal
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
``ul16/cm_track`` at 40%     676,437   0   0        +80.0    +43.2   +1499.7     +89.9      +448.5   +14.3   +1558.7     +122.2
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========


Row-read load enable
^^^^^^^^^^^^^^^^^^^^

Every processor loaded its 512 row-read register bits in every cycle. The transform steps ``inner`` in both of its
phases as well as in the write-back, and V changes under a fixed address in every Jacobi step, so these 32,768 bits
took new values in most cycles of a job, although V is read only in the write-back. The array takes a row only from
the block row of its address (``rd_row_block_s1``), so since commit fb21832 a processor loads its row-read
registers only in a cycle whose address names its block row. At UL64 4,096 of the 32,768 bits load in a cycle and the
rest hold, and the array ports keep every cycle and bit. The synthesis script leaves out the clock-gate and scan
cells, so the enable is a hold select in front of each flip-flop. It saves the toggling of the held registers, of
their outputs and of the shell's block-row select, but not their clock power. Loading only while a read is in
progress would need a read strobe from the transform, which neither unit has at its ports.

The changed units were synthesized by their own targets, and the processor was laid out by ``make
pnr-cm_eigvec_proc`` and proved equivalent to its RTL by ``make equivalence-cm_eigvec_proc`` (about two minutes),
all on commit fb21832. The worst paths of both processor netlists lie in the rotation multipliers, so the lower
slack after the change is not on the row read. The transform did not change. Its layout above repeated the figures
of the Tracking transform table, and its proof was not run again.

================================ ================================ ================================ ==================================================
Item                             Before                           After (commit fb21832)           Make target
================================ ================================ ================================ ==================================================
``cm_eigvec_proc``, UL64         51,020 cells, +480.5 ps          51,387 cells, +413.2 ps          ``make build/synth/ul64/cm_eigvec_proc/sta.rpt``
``cm_eigvec_array`` shell, UL64  62,036 cells, +1566.2 ps         62,041 cells, +1491.4 ps         ``make build/synth/ul64/cm_eigvec_array/sta.rpt``
================================ ================================ ================================ ==================================================

The processor's figure before the change is that of commit 6577d03 and the shell's that of commit d4b54be (Warm
tracking units). The shell's worst path after the change runs from ``trk_eig_load_valid`` into the row load
register, which the change does not touch.

============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
Layout                       Instances DRC Unrouted WC setup WC hold WC recovery WC removal BC setup BC hold BC recovery BC removal
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========
``ul16/cm_eigvec_proc``      179,476   0   0        +433.6   +43.3   +1731.5     +58.2      +1164.0  +30.0   +1708.3     +91.9
============================ ========= === ======== ======== ======= =========== ========== ======== ======= =========== ==========

The unit tests of the transform (``track_model``, ``track_ul64_*``, ``track_ul16*``) and of the Jacobi and
eigenvector arrays (``jacobi_core_*``, ``jacobi_warm_*``, ``jacobi_array_*``), ``job_chain_track_ul16``,
``track_chain_ul16``, ``sound_track_warm_ul16``, ``sound_track_restart_ul16`` and ``sound_track_reset_wback_ul16``
passed on commit fb21832, and so did ``make lint`` and ``make elab``.

Run times
~~~~~~~~~

These times come from earlier runs of the same flow, before this release. On a shared machine a layout on two
cores took 17 minutes (``cm_eigvec_proc``, 163,995 instances with fill) to
27 minutes (``cm_jacobi_proc``, 362,463), and 24 and 46 minutes with the unit's synthesis (``cm_mac_array``,
517,704, and ``cm_cov_store``, 548,354), in at most 3.6 GB. With their synthesis, the five smaller units below
took 2 to 3 minutes each and the weight store 7 minutes, in at most 1.2 GB, at a load of 14 to 20 on 8 cores.

======================= ================= ===================== =========
Unit                    Synthesized cells Instances (with fill) Wall time
======================= ================= ===================== =========
``cm_egress``           1,204             6,540                 2:40
``cm_report_axi``       2,697             8,146                 2:14
``cm_control``          4,645             13,798                2:21
``cm_timing``           5,018             15,329                2:52
``cm_ingress``          5,691             21,255                3:00
``cm_weight_store``     60,720            158,438               7:08
======================= ================= ===================== =========

Gate level
----------

Two gate-level targets run outside CI on the whole UL16 netlist, which ``make gate-reset`` synthesizes first
(``make synth-ul16``). For the release both ran on the netlist of commit e83b77f, whose RTL is that of the
release, with 1,055,192 cells:

- ``make gate-reset`` starts the netlist from unknown register values, and it leaves reset with every control
  output known (2,182 checks). With the synthesis it took 22 minutes of wall time.
- ``make gate-test`` runs the 24-PRB top-level test over one symbol on the netlist, with the testbench of commit
  36df24a. It sounds in slot 0, and the model puts the set live at slot 2 (cycle 368,789). All 288 beam beats
  were built from live weights and matched the model bit for bit in their due cycle, with a latency of 112
  cycles. The run took 121 minutes of wall time and 70 minutes of CPU time on the shared machine.

Check run costs
---------------

Simulation
~~~~~~~~~~

``make test`` runs the tests of one testbench in groups of about ``TEST_GROUP_SECONDS`` of recorded duration, and
each group compiles every distinct build of its tests once. With groups of 240 s the 191 tests of the CI list
formed 53 groups with 95 builds, 71 of them distinct. A run stopped after its first time step took 0.1 to 0.7 CPU seconds on a unit
testbench, 1.3 to 2.4 s on the top-level, sounding and TRX testbenches at 16 antennas and 7 to 12 s at 64 antennas.
The compiles of ``make test`` therefore come to about 190 CPU seconds, of which about 110 s are the 24 builds that
a later group of the same testbench compiles again. The simulator's cache keeps no image of those testbenches
(``tools/README.rst``), so the groups cannot share one.

On the loaded machine the group of ``sound_random_ul16_damson`` and ``sound_random_ul16_fig`` took 177 CPU
seconds as one batch and 164 s as two batches of one, with the same logs, and two runs of the UL16 24-PRB test
took 82 s in one batch and 59 s in two. The CI group of ``sound_track_warm_ul16`` and four other UL16 sounding
tests took 192.5 CPU seconds as one batch and 170.2 s as five batches of one, run side by side at a load of about
18, with byte-identical logs. A top-level test therefore costs more as a later row of a batch than its extra
compile saves, so ``TEST_GROUP_SECONDS`` is 30 (it was 240). Every test of more than 30 s of recorded duration,
which takes in every top-level test, runs in a group of its own, and only the unit tests share their builds.

Most of the CPU time of a top-level test is the design itself. We measured parts of it on the loaded machine by
taking one away at a time in scratch copies of the tree. With every assertion dropped, ``sound_track_no_bank_ul16``
took 20% to 35% less CPU time and ``top_full_load`` (UL64) 24% less, and without the bound checkers of
``rtl/cm_chk.f`` the UL16 test took about as little. No single checker stood out. The reference model's classes
alone took 2.35 CPU seconds for four cold Jacobi jobs at 64 antennas, which is at most about 2% of the heaviest
UL64 sounding test (``sound_sweeps10_ul64``, 194.8 s). A testbench that only clocks ``cm_top`` took about 1.8 us
a cycle at UL16 while nothing read the design, and 11 to 14 us once its outputs or internal signals were read, so
the checkers cost through the signals they read rather than through the number of assertions.

A test on its own (``make test-NAME``, and so every mutant) runs as a batch of one row. On the loaded machine that
took 1.3 CPU seconds for ``mac_ul16`` against 2.9 s for a plain simulator run, 35 and 40 s for the UL16 24-PRB
test against 56 and 57 s, and about the same for ``timing_trx_hold_lead`` (15 to 17 s either way).

Coverage
~~~~~~~~

``make coverage`` builds testbenches of the regression again in Verilator with line, branch and cover-point
coverage, runs 26 of their tests there and merges the results (``dv/coverage/coverage.mk``). These runs
(``COV_RUNS``) are the top-level runs that hit the test plan's cover points, the TRX runs of the DL cover points and
the unit runs with the directed cases of the ingress, the job chain and the 64-antenna covariance store, and
together they reach every design file. ``make coverage-full`` runs the whole set of 76 runs on 24 builds
(``COV_FULL_RUNS``) with the same rules, outside CI.

The top-level, sounding and TRX testbenches run at 16 antennas in both sets. A 64-antenna TRX build takes
Verilator 12 minutes and gives 410 MB of C++ in 370 files, which we estimate at about two CPU hours to compile, so
the DL path is measured on a 16-antenna TRX build (one DL port, four layers) that the TRX testbench drives with
``+define+CM_N_ANT=16``.

Every build and every run has its own target (``coverage-build-NAME``, ``coverage-run-NAME``) under
``$(BUILD)/cov``, so a parallel make spreads them, and the C++ compile of a build takes its job slots from the
caller's make. Each target fails under 90% of the RTL's lines or branches, on a bin of the test plan's cover points
that no run hit, on a failed run, a missing coverage file, a design file with no data, an exclusion that matches
nothing, and on a line it cannot parse. Each also prints the CPU time of its builds and runs.

On the release RTL, ``make coverage`` on its own took 22.7 minutes of wall time and 3,077 CPU seconds with
``JOBS=3`` on the loaded machine, and every rule passed. Before the release the CI set cost about 2,210 CPU seconds
on the shared machine: 1,205 s for its six builds, each measured on its
own target, and 1,004 s for its 26 runs in one ``make coverage`` with ``JOBS=3`` (UL16 top-level runs of 31 to
155 s, TRX16 runs of 31 to 66 s, unit runs under a second), which took 490 s of wall time on the loaded machine.
The full set, then 75 runs, took about 7,400 CPU seconds in a clean-clone ``make ci``.

The two top-level builds are the long ones. The UL16 build takes 412 CPU seconds, of which Verilator takes about 20
and the C++ compile of 181 files the rest, and the TRX16 build takes 591 seconds for 232 files. With a serial
compile on the loaded machine they took 953 and 1,575 s of wall time, and under ``make ci`` the compile is spread
over the free job slots. Of the compile time, 146 small class files took about 1.2 s each, mostly to load the
precompiled header, so Verilator now writes the run-once code in groups (``COV_OUTPUT_GROUPS``, 16). In the UL16
build its 133 files become 13 groups and the 10 large files of the design, and the fast code keeps its 65 files.
Each group only includes the files that Verilator wrote before, which stay the same. On the loaded machine 26 of
those files took 48 CPU seconds one by one and 6.6 s as their three groups, and all 123 small files took about
270 s against 29 s for the 13 groups at a higher load, so the UL16 build saves about 200 s. The ``err_symbol``
run wrote byte-identical coverage data and the same log from the grouped and the ungrouped UL16 build. In the TRX16
build 159 run-once files become 13 groups, which compile, so it should save somewhat more. We did not build and
run the grouped TRX16 build whole. The unit builds of the CI set have too few files for Verilator to group, and
they compile as before. Compiling the fast code at ``-O0`` instead of ``-O1`` saved about a third on the files
compared (198 to 130 s on 58 files), so about 70 s a build. We did not take it, because unoptimized code slows
every run, by an amount we have not measured.

Mutants
~~~~~~~

``make mutants`` counts a mutant as killed only when its test fails. A copy that does not build, a run cut off by
the wall-clock guard and a run ended by a signal are reported as such, and fail the target unless the row is waived
or proved equivalent. A row may name a cheaper test than the one it was drawn with, once
``dv/mutants/run.sh try ID TEST`` has shown that test to kill it. M02 runs against ``commit_ul``, whose commit-gap
check fails within seconds, where ``timing_ul`` took about a minute of CPU time. M27 runs against
``jacobi_diag_seed_one``, in which the diagonal processor's assertions fail as they did in ``jacobi_core_ul16``.
With three mutants at a time on a loaded machine the 36 rows before M46 took 180 to 190 CPU seconds. M01 and M03
stay on ``timing_ul`` at about 65 CPU seconds each. No cheaper test kills M01 (``commit_ul``,
``timing_trx_hold_lead``, ``sound_pulse_early_ul16`` and ``top_pulse_early`` pass with it), and M03 is waived
against that test.

The ten rows drawn on the tracking lines, M46 to M55, were run on their own by ``make mutants`` with ``ONLY`` set,
two at a time, and every one was killed. M54 is killed in ``job_chain_ul16`` only by ``a_warm_decision`` of the
sequencer's checker, because that bench runs with ``TRACK_EN`` clear and its own checks pass with the mutant.

M56 was drawn on the lines of the W9 change in the timing unit and turns the restart register's AND into an OR.
Run on its own by ``dv/mutants/run.sh one M56`` on commit 928cd3a, it was killed in ``commit_ul`` by
``a_restart_is_commit`` and ``a_restart_single`` of the timing checker, in 112 s of wall time.

The skip mark and the antenna count change added three rows, drawn by ``dv/mutants/draw.py`` with ``--since`` on
the lines that the two changes touched in the covariance store and the sequencer. The store was drawn twice,
because its first row fell on a skip mark line, and the second fell on one as well, so no row lies on the antenna
count lines. Each was run by ``dv/mutants/run.sh one ID`` with ``ALL`` set against the test it was drawn with, and
killed: M57 and M59 (the pending mark set on an open or on a soft reset) by ``covariance_ul64``, and M58 (the
refresh term of the warm decision) by ``job_chain_track_ul16``. ``dv/mutants/run.sh try`` then showed
``covariance_ul16`` to kill M57 and M59 and ``job_chain_ul16`` to kill M58, so the rows name those tests and run in
CI. In ``job_chain_ul16`` M58 is killed by ``a_warm_decision`` and ``a_count_model`` of the sequencer's checker,
because the mutated line makes a job warm whenever its count is below ``REFRESH``, even with ``TRACK_EN`` clear. M54 follows the split ``warm_now`` line with the same operator and is still killed in
``job_chain_ul16`` by ``a_warm_decision``.

M03 and M07 are waived, with their reasons in ``dv/mutants/waived.txt``. M03's line is built only in the UL
builds, so no TRX test can reach it. M06, M20 and M25 are proved equivalent by ``make mutants-equivalence``.
M20's proof on the UL16 covariance store joins the bits of the RAM write data and of the drain sums into one
partition each. M25's proof drives the sequencer's soft reset from a register that resets low, as the control unit
does, because at the sequencer's own ports a soft reset held high through the hardware reset shows the mutant.

The release 1.2 changes added twelve rows, M60 to M71, drawn by ``dv/mutants/draw.py`` with ``--since 5d310cb`` on
the sequencer, the transform, the selector, the control, the covariance store and the weight store before any of
them was run. M61 fell on the sequencer checker's port-level model (``cm_job_seq_model.sv``), which the script then
took for design. It stays in the table, and later draws leave out such model files. Run by ``make mutants`` with
``ONLY`` set, M60, M61, M63, M64, M66 and M68 to M71 were killed. M67 (the antenna change pulse held at zero)
survived ``control_ul64`` until the control bench gained a check of ``ctl_all_ant_change`` against every
``STATIC0`` write, and is killed since. M62 (one accumulator group's stage-4 valid set at reset) and M65 (the
selector's loss flag raised at a job's start until the compare writes it) survive ``track_ul16``,
``track_ul16_random_state``, ``selector_ul16`` and ``job_chain_track_ul16``, and no port of the block shows either,
so both are listed in ``dv/mutants/known_survivors.txt``. No equivalence proof was attempted. M66 and M67 run
against ``control_ul64``, because ``control_ul16`` is not in the CI list.

The four mends since afd3835 (the timing unit's disable, the report writer's ``m_axi_bready``, the ``CAL_DATA``
strobes in the control unit and the weight store) added five rows, M72 to M76. They were drawn by
``dv/mutants/draw.py`` with ``--since afd3835``, two rows asked of each changed file, and committed before any
was run. The changed lines of ``cm_control.sv`` hold only the strobe register, to which no operator of the fixed
list applies, so that file has no row. Those of ``cm_weight_store.sv`` hold no control line, so it has its one
datapath row only. Each row was run by ``make build/mutants/MNN.result``:

- M72 (``ul_slot_start_s1`` set in the first disabled cycle) and M73 (the DL hold's tail test inverted) are
  killed by ``timing_trx_disable_edge``, by the timing checker and the bench's idle and hold checks.
- M74 (``m_axi_bready`` held low) and M75 (its reset branch inverted) are killed by ``report_ring_reset_in``.
- M76 (a fifth byte lane of the calibration shadow entry) survives ``weights_trx64``. It is killed by
  ``weights_trx64_random_state``, in which every calibration read after reset has a low byte of 11 where the reset
  value gives 00. The simulator flags the extra lane as a second writer of ``cal_shadow``, and from a random start
  state the reset of lane 0 is lost. The row names that test.

Note that the kill of M76 rests on how the simulator treats code outside the language rules. ``make lint``
refuses the mutant in its slang run, with out-of-range selects and two writers of one lane, while ``make elab``
only warns of the out-of-range indices.

M50 and M55 left the table because their lines are gone: the Jacobi array's loss flag went with the angle test, and
the sequencer's job loss register went because a loss is a clear event of the job's subband and already sets the
clear-pending bit. M40 and M41 left when the supersede rule rewrote their lines of the weight store.
M15 and M16 left the table because the weight store's DL rework rewrote their lines, M10 and M11 when the playout
buffer moved into its own module, and M42 and M43 when the due pointer rewrote their lines of the playout buffer.
Rows were drawn on the same files in their place.

Soak
~~~~

``make soak`` starts all eight seeds at once. We ran them seed by seed with the same rule, two at a time on a
shared machine, so the target has not been run as one. A 350-slot seed took 411 to 586 s and a 150-slot seed 387
to 563 s of wall time. The results are in the test plan (Soak).
