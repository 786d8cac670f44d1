// Assertions for the UL ingress.
module cm_ingress_chk
  import cm_pkg::*;
#(
    parameter int unsigned N_PORT = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ctl_all_soft_reset,
    input logic                   soft_reset_s1,
    input logic      [N_PORT-1:0] s_ul_tready,
    input logic      [N_PORT-1:0] head_valid,
    input logic      [N_PORT-1:0] head_pop,
    input logic      [N_PORT-1:0] fifo_ready,
    input logic                   position_valid,
    input logic                   position_ready,
    input logic                   vector_form,
    input logic                   vector_valid_s2,
    input cm_alarm_t              ing_ctl_alarm
);

  // PORTS
  a_tready_low_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_all_soft_reset && soft_reset_s1 |-> s_ul_tready == '0);

  // DESKEW
  a_position_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    position_valid == head_valid[0] && position_ready == fifo_ready[0]);

  a_pop_only_heads :
  assert property (@(posedge clk) disable iff (!rst_n) (head_pop & ~head_valid) == '0);

  a_no_vector_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_all_soft_reset |=> !vector_valid_s2);

  a_fifo_flags_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({fifo_ready, head_valid}));

  a_form_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(vector_form));

  // ALARMS
  a_own_alarm_bits :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_ctl_alarm & ~cm_alarm_t
'{tag_error: 1'b1, underrun: 1'b1, overrun: 1'b1, default: 1'b0}
  ) == '0);

endmodule

bind cm_ingress cm_ingress_chk #(.N_PORT(N_PORT)) u_cm_ingress_chk (.*);
