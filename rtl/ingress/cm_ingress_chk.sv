// Assertions for the UL ingress.
module cm_ingress_chk
  import cm_pkg::*;
#(
    parameter  int unsigned N_PORT      = 4,
    parameter  int unsigned AGE_MAX     = 11,
    localparam int unsigned AGE_W       = $clog2(AGE_MAX + 1),
    localparam int unsigned PORT_BEAT_W = BEAT_W + TAG_W + 1 + STAMP_W
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     ctl_all_enable,
    input logic                                     ctl_all_soft_reset,
    input logic                                     ctl_ing_soft_request,
    input logic                                     soft_reset_s1,
    input logic      [ N_PORT-1:0]                  s_ul_tready,
    input logic      [ N_PORT-1:0]                  head_valid,
    input logic      [ N_PORT-1:0][PORT_BEAT_W-1:0] head_beat,
    input logic      [ N_PORT-1:0][      AGE_W-1:0] head_age,
    input logic      [STAMP_W-1:0]                  cycle_count,
    input logic      [ N_PORT-1:0]                  fifo_valid,
    input logic      [ N_PORT-1:0]                  head_pop,
    input logic      [ N_PORT-1:0]                  fifo_ready,
    input logic                                     vector_form,
    input logic                                     vector_valid_s2,
    input cm_alarm_t                                ing_ctl_alarm
);

  // PORTS
  a_tready_low_in_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_all_soft_reset && soft_reset_s1 |-> s_ul_tready == '0);

  a_tready_low_from_soft_request :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ing_soft_request |=> s_ul_tready == '0);

  a_tready_low_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_all_enable |=> s_ul_tready == '0);

  // DESKEW
  // The carried age of every head equals its age from the stamp
  for (genvar port = 0; port < N_PORT; port++) begin : g_age
    logic [STAMP_W-1:0] stamp_age;

    assign stamp_age = cycle_count - head_beat[port][STAMP_W-1:0];

    a_head_age :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid[port] |->
      head_age[port] == ((stamp_age >= STAMP_W'(AGE_MAX)) ? AGE_W'(AGE_MAX) : AGE_W'(stamp_age)));
  end

  // A FIFO entry never waits behind an empty head register
  a_head_refilled :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_valid & ~head_valid) == '0);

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

bind cm_ingress cm_ingress_chk #(
    .N_PORT (N_PORT),
    .AGE_MAX(AGE_MAX)
) u_cm_ingress_chk (.*);
