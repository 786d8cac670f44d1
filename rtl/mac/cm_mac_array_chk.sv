// Assertions of the MAC array and its scheduler.
module cm_mac_array_chk
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    localparam int unsigned COV_LANES = 16
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          ctl_all_soft_reset,
    input logic                                          ing_mac_vec_valid,
    input logic                                          mac_ing_vec_ready,
    input cm_vec_desc_t                                  ing_mac_vec_desc,
    input logic                                          dl_mac_vec_valid,
    input logic                                          mac_dl_vec_ready,
    input cm_vec_desc_t                                  dl_mac_vec_desc,
    input logic                                          mac_ws_rd_valid,
    input logic                                          mac_ws_rd_half,
    input cm_dir_e                                       mac_ws_rd_dir,
    input logic                                          mac_egr_beam_valid,
    input cm_vec_desc_t                                  mac_egr_beam_desc,
    input logic                                          mac_egr_dl_valid,
    input cm_vec_desc_t                                  mac_egr_dl_desc,
    input logic                                          mac_cov_drain_valid,
    input logic                                          cov_mac_drain_ready,
    input logic         [         11:0]                  mac_cov_drain_entry_base,
    input logic         [COV_LANES-1:0][2*MAC_ACC_W-1:0] mac_cov_drain_entry,
    input logic                                          mac_cov_drain_last,
    input logic                                          mac_cov_run_end,
    input logic                                          sched_drop,
    input logic                                          dl_sched_drop,
    input logic                                          mul_valid_s1,
    input logic                                          mul_cov_s1,
    input logic         [          1:0]                  mul_step_s1
);

  localparam int unsigned L_MAC = 9;
  localparam int unsigned L_MAC_DL = 10;
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned LAST_BASE = ((ENTRIES + COV_LANES - 1) / COV_LANES - 1) * COV_LANES;

  logic accept;
  logic take_data;
  logic take_sound;
  logic take_other;

  assign accept     = ing_mac_vec_valid && mac_ing_vec_ready;
  assign take_data  = accept && ing_mac_vec_desc.sym_type == SYM_UL_DATA;
  assign take_sound = accept && ing_mac_vec_desc.sym_type == SYM_UL_SOUND;
  assign take_other = accept && !take_data && !take_sound;

  logic accept_dl;
  logic take_precode;
  logic take_dl_other;

  assign accept_dl     = dl_mac_vec_valid && mac_dl_vec_ready;
  assign take_precode  = accept_dl && dl_mac_vec_desc.sym_type == SYM_DL;
  assign take_dl_other = accept_dl && !take_precode;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // INGRESS HANDSHAKE
  a_offer_held :
  assert property (disable iff (!rst_n || ctl_all_soft_reset)
      ing_mac_vec_valid && !mac_ing_vec_ready |=> ing_mac_vec_valid && $stable(
      ing_mac_vec_desc
  ));

  a_no_take_in_soft_reset :
  assert property (ctl_all_soft_reset |-> !mac_ing_vec_ready && !mac_dl_vec_ready);

  a_dl_offer_held :
  assert property (disable iff (!rst_n || ctl_all_soft_reset)
      dl_mac_vec_valid && !mac_dl_vec_ready |=> dl_mac_vec_valid && $stable(
      dl_mac_vec_desc
  ));

  // UL AHEAD OF DL
  a_ul_first :
  assert property (mac_dl_vec_ready |-> !ing_mac_vec_valid);

  a_one_take :
  assert property (!(accept && accept_dl));

  // ONE OPERATION AT A TIME
  a_combine_atomic :
  assert property (take_data |=> !mac_ing_vec_ready && !mac_dl_vec_ready);

  a_cov_atomic :
  assert property (take_sound |=> (!mac_ing_vec_ready && !mac_dl_vec_ready) [* 3]);

  a_precode_atomic :
  assert property (take_precode |=> !mac_ing_vec_ready && !mac_dl_vec_ready);

  // NO DROP, REPEAT OR REORDER
  a_beam_follows :
  assert property (take_data |-> ##L_MAC mac_egr_beam_valid && mac_egr_beam_desc == $past(
      ing_mac_vec_desc, L_MAC
  ));

  a_beam_has_source :
  assert property (mac_egr_beam_valid |-> $past(take_data, L_MAC));

  a_dl_follows :
  assert property (take_precode |-> ##L_MAC_DL mac_egr_dl_valid && mac_egr_dl_desc == $past(
      dl_mac_vec_desc, L_MAC_DL
  ));

  a_dl_has_source :
  assert property (mac_egr_dl_valid |-> $past(take_precode, L_MAC_DL));

  // WEIGHT READS
  // Two cycles of read latency: the first half is requested as the vector is taken.
  a_weight_reads :
  assert property (take_data |-> mac_ws_rd_valid && !mac_ws_rd_half && mac_ws_rd_dir == DIR_UL
      ##1 mac_ws_rd_valid && mac_ws_rd_half && mac_ws_rd_dir == DIR_UL);

  a_dl_weight_reads :
  assert property (take_precode |-> mac_ws_rd_valid && !mac_ws_rd_half && mac_ws_rd_dir == DIR_DL
      ##1 mac_ws_rd_valid && mac_ws_rd_half && mac_ws_rd_dir == DIR_DL);

  a_read_has_source :
  assert property (mac_ws_rd_valid && !mac_ws_rd_half |-> take_data || take_precode);

  a_cov_steps :
  assert property (take_sound |-> ##2
      mul_valid_s1 && mul_cov_s1 && mul_step_s1 == 2'd0 ##1
      mul_valid_s1 && mul_cov_s1 && mul_step_s1 == 2'd1 ##1
      mul_valid_s1 && mul_cov_s1 && mul_step_s1 == 2'd2 ##1
      mul_valid_s1 && mul_cov_s1 && mul_step_s1 == 2'd3);

  a_cov_has_source :
  assert property (mul_valid_s1 && mul_cov_s1 && mul_step_s1 == 2'd0 |-> $past(take_sound, 2));

  // DROPS
  a_drop_counted :
  assert property (take_other |=> sched_drop);

  a_drop_has_source :
  assert property (sched_drop |-> $past(take_other));

  a_dl_drop_counted :
  assert property (take_dl_other |=> dl_sched_drop);

  a_dl_drop_has_source :
  assert property (dl_sched_drop |-> $past(take_dl_other));

  // DRAIN
  a_copy_into_empty :
  assert property (mac_cov_run_end |-> !mac_cov_drain_valid);

  a_drain_held :
  assert property (mac_cov_drain_valid && !cov_mac_drain_ready |=> mac_cov_drain_valid && $stable(
      mac_cov_drain_entry_base
  ) && $stable(
      mac_cov_drain_entry
  ));

  a_drain_last :
  assert property (mac_cov_drain_valid && mac_cov_drain_last |-> mac_cov_drain_entry_base == 12'(LAST_BASE));

  a_drain_order :
  assert property (disable iff (!rst_n || ctl_all_soft_reset)
      mac_cov_drain_valid && cov_mac_drain_ready && !mac_cov_drain_last |=>
      mac_cov_drain_valid && mac_cov_drain_entry_base == $past(
      mac_cov_drain_entry_base
  ) + 12'(COV_LANES));

endmodule

bind cm_mac_array cm_mac_array_chk #(
    .N_ANT(N_ANT)
) u_cm_mac_array_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctl_all_soft_reset      (ctl_all_soft_reset),
    .ing_mac_vec_valid       (ing_mac_vec_valid),
    .mac_ing_vec_ready       (mac_ing_vec_ready),
    .ing_mac_vec_desc        (ing_mac_vec_desc),
    .dl_mac_vec_valid        (dl_mac_vec_valid),
    .mac_dl_vec_ready        (mac_dl_vec_ready),
    .dl_mac_vec_desc         (dl_mac_vec_desc),
    .mac_ws_rd_valid         (mac_ws_rd_valid),
    .mac_ws_rd_half          (mac_ws_rd_half),
    .mac_ws_rd_dir           (mac_ws_rd_dir),
    .mac_egr_beam_valid      (mac_egr_beam_valid),
    .mac_egr_beam_desc       (mac_egr_beam_desc),
    .mac_egr_dl_valid        (mac_egr_dl_valid),
    .mac_egr_dl_desc         (mac_egr_dl_desc),
    .mac_cov_drain_valid     (mac_cov_drain_valid),
    .cov_mac_drain_ready     (cov_mac_drain_ready),
    .mac_cov_drain_entry_base(mac_cov_drain_entry_base),
    .mac_cov_drain_entry     (mac_cov_drain_entry),
    .mac_cov_drain_last      (mac_cov_drain_last),
    .mac_cov_run_end         (mac_cov_run_end),
    .sched_drop              (mac_ctl_alarm.sched_drop),
    .dl_sched_drop           (mac_ctl_alarm.dl_sched_drop),
    .mul_valid_s1            (mul_valid_s1),
    .mul_cov_s1              (mul_cov_s1),
    .mul_step_s1             (mul_step_s1)
);
