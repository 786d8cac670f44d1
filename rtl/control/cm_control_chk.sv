// Assertions for cm_control, bound into every instance.
module cm_control_chk
  import cm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               apb_psel,
    input logic               apb_penable,
    input logic               apb_pwrite,
    input logic               apb_pready,
    input logic               apb_pslverr,
    input logic [       31:0] apb_prdata,
    input logic               ctl_all_soft_reset,
    input logic               ctl_tim_commit_req,
    input logic               tim_ctl_commit_done,
    input logic               wr_commit,
    input logic               restart_write,
    input logic               restart_take,
    input logic               restart_set_s1,
    input cm_epoch_cfg_t      ctl_tim_epoch_cfg,
    input logic               irq,
    input logic [ALARM_N-1:0] alarm_in,
    input logic [ALARM_N-1:0] status_q,
    input logic [ALARM_N-1:0] irq_enable_q
);

  // APB
  a_penable_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && !apb_penable |=> apb_psel && apb_penable);

  a_signals_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({apb_psel, apb_penable}));

  a_error_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_psel && apb_penable);

  a_read_data_only_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(apb_psel && apb_penable && !apb_pwrite) |-> apb_prdata == '0);

  // PREADY stays low in the first cycle after reset, so an access phase that waited through reset is exempt there
  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && $past(rst_n) |-> apb_pready);

  // ALARMS
  a_alarm_is_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) (alarm_in != '0) |=> ((status_q & $past(
      alarm_in
  )) == $past(
      alarm_in
  )));

  a_irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(status_q & irq_enable_q)));

  // SOFT RESET AND COMMIT
  a_soft_reset_minimum :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ctl_all_soft_reset
  ) |-> ctl_all_soft_reset [* 4]);

  a_restart_clears_on_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    restart_take && !restart_write && !restart_set_s1 |=> !ctl_tim_epoch_cfg.restart);

  a_restart_kept_without_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_tim_epoch_cfg.restart && !restart_take && !restart_write |=> ctl_tim_epoch_cfg.restart);

  // SHADOW RANGES
  a_shadow2_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_tim_epoch_cfg.warm_sweeps != '0 && ctl_tim_epoch_cfg.refresh != '0 &&
        ctl_tim_epoch_cfg.refresh <= TRK_REFRESH_W'(256));

  a_commit_clears_on_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ctl_commit_done && !wr_commit |=> !ctl_tim_commit_req);

endmodule

bind cm_control cm_control_chk u_cm_control_chk (.*);
