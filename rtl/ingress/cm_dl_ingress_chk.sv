// Assertions for the DL ingress.
module cm_dl_ingress_chk
  import cm_pkg::*;
#(
    parameter  int unsigned BUFFER_DEPTH = 8,
    localparam int unsigned CREDIT_W     = $clog2(BUFFER_DEPTH + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ctl_all_enable,
    input logic                        ctl_all_soft_reset,
    input logic                        ctl_ing_soft_request,
    input logic                        soft_reset_s1,
    input logic                        tim_ing_dl_hold,
    input logic                        s_dl_tvalid,
    input logic                        s_dl_tready,
    input logic                        s_dl_tlast,
    input logic         [   TAG_W-1:0] s_dl_tuser,
    input logic                        take,
    input logic                        beat_valid_s1,
    input logic                        check_pass_s2,
    input logic                        check_fail_s2,
    input logic                        buffer_ready,
    input logic                        hand_off,
    input logic         [CREDIT_W-1:0] credits_used,
    input logic                        dl_mac_vec_valid,
    input logic                        mac_dl_vec_ready,
    input cm_vec_desc_t                dl_mac_vec_desc,
    input cm_alarm_t                   ing_ctl_dl_alarm
);

  // Vectors that passed the checks and have not been handed to the array
  logic [CREDIT_W:0] held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else if (ctl_all_soft_reset) held <= '0;
    else held <= held + (CREDIT_W + 1)'(check_pass_s2) - (CREDIT_W + 1)'(hand_off);
  end

  // PORT
  a_tready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_dl_tready));

  a_tready_low_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ctl_all_enable || ctl_all_soft_reset || ctl_ing_soft_request || tim_ing_dl_hold |=>
        !s_dl_tready);

  a_tready_has_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_dl_tready |-> credits_used < CREDIT_W'(BUFFER_DEPTH));

  // Upstream side of the AXI4-Stream rules
  a_source_holds_beat :
  assert property (@(posedge clk) disable iff (!rst_n) s_dl_tvalid && !s_dl_tready |=> s_dl_tvalid &&
      $stable(
      s_dl_tuser
  ) && $stable(
      s_dl_tlast
  ));

  // CREDITS AND BUFFER
  a_credits_cover_vectors :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    32'(credits_used) == 32'(held) + 32'(beat_valid_s1) + 32'(check_pass_s2) + 32'(check_fail_s2));

  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held) <= BUFFER_DEPTH);

  a_pass_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) check_pass_s2 |-> buffer_ready);

  a_check_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n) check_pass_s2 || check_fail_s2 |-> $past(
      beat_valid_s1
  ) && !(check_pass_s2 && check_fail_s2));

  a_beat_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_s1 |-> $past(take));

  // HAND-OFF
  a_offer_has_vector :
  assert property (@(posedge clk) disable iff (!rst_n) dl_mac_vec_valid |-> held != '0);

  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_all_soft_reset)
    dl_mac_vec_valid && !mac_dl_vec_ready |=> dl_mac_vec_valid && $stable(
      dl_mac_vec_desc
  ));

  a_offer_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dl_mac_vec_valid));

  a_no_offer_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_all_soft_reset |-> !dl_mac_vec_valid);

  // ALARMS
  a_own_alarm_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_ctl_dl_alarm & ~cm_alarm_t
'{dl_tag_error: 1'b1, dl_underrun: 1'b1, default: 1'b0}
  ) == '0);

  a_quiet_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_all_soft_reset && soft_reset_s1 |-> !s_dl_tready && !beat_valid_s1);

endmodule

bind cm_dl_ingress cm_dl_ingress_chk #(.BUFFER_DEPTH(BUFFER_DEPTH)) u_cm_dl_ingress_chk (.*);
