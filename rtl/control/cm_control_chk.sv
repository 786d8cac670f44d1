// Assertions for cm_control, bound into every instance.
module cm_control_chk
  import cm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               apb_psel,
    input logic               apb_penable,
    input logic               apb_pwrite,
    input logic [       11:0] apb_paddr,
    input logic [       31:0] apb_pwdata,
    input logic [        3:0] apb_pstrb,
    input logic               apb_pready,
    input logic               apb_pslverr,
    input logic [       31:0] apb_prdata,
    input logic               ctl_all_enable,
    input logic               ctl_all_soft_reset,
    input logic               ctl_ing_soft_request,
    input logic               ctl_tim_commit_req,
    input logic               tim_ctl_commit_done,
    input logic               wr_commit,
    input cm_epoch_cfg_t      ctl_tim_epoch_cfg,
    input logic               irq,
    input logic [ALARM_N-1:0] alarm_in,
    input logic [ALARM_N-1:0] status_q,
    input logic [ALARM_N-1:0] irq_enable_q,
    input logic               ctl_ws_cal_wr_valid,
    input logic [       31:0] ctl_ws_cal_data,
    input logic [        3:0] ctl_ws_cal_strobe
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

  // DISABLE FLUSH
  // Reference decode of a CTRL write from the APB port. A write that clears ENABLE starts a soft reset
  // unless one is running, and no beat is taken from the cycle after it.
  localparam logic [11:0] CTRL_ADDRESS = 12'h008;

  logic ctrl_written;
  logic disable_written;
  logic soft_written;

  assign ctrl_written = apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == CTRL_ADDRESS;
  assign disable_written = ctrl_written && apb_pstrb[0] && !apb_pwdata[0] && ctl_all_enable;
  assign soft_written = ctrl_written && apb_pstrb[0] && apb_pwdata[1];

  a_disable_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    disable_written && !ctl_all_soft_reset |-> ctl_ing_soft_request)
  else $error("disable without a soft reset request");

  a_disable_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    disable_written && !ctl_all_soft_reset |=> ctl_all_soft_reset && !ctl_all_enable);

  a_request_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_ing_soft_request |-> (disable_written || soft_written) && !ctl_all_soft_reset);

  a_disabled_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) disable_written |=> !ctl_all_enable);

  c_disable_flush :
  cover property (@(posedge clk) disable iff (!rst_n) disable_written && !soft_written && !ctl_all_soft_reset);

  c_disable_in_soft_reset :
  cover property (@(posedge clk) disable iff (!rst_n) disable_written && ctl_all_soft_reset);

  // RESTART
  // Reference copy of SHADOW2.RESTART from the APB port and the commit handshake. Every completed
  // commit, enabled or not, clears the bit in its done cycle unless a 1 was written then or one cycle
  // earlier, which missed the commit.
  localparam logic [11:0] SHADOW2_ADDRESS = 12'h02C;

  logic restart_written;
  logic restart_set;
  logic restart_set_last;
  logic restart_model;

  assign restart_written = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
      apb_paddr == SHADOW2_ADDRESS && apb_pstrb[0];
  assign restart_set = restart_written && apb_pwdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_model    <= 1'b0;
      restart_set_last <= 1'b0;
    end else begin
      restart_set_last <= restart_set;
      if (restart_written) restart_model <= apb_pwdata[1];
      else if (tim_ctl_commit_done && !restart_set_last) restart_model <= 1'b0;
    end
  end

  a_restart_offered :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_tim_epoch_cfg.restart == restart_model)
  else $error("RESTART offered to the timing unit is %0b, expected %0b", $sampled(ctl_tim_epoch_cfg.restart),
              $sampled(restart_model));

  c_restart_cleared_while_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) tim_ctl_commit_done && !ctl_all_enable && restart_model);

  a_restart_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && !apb_pwrite && apb_paddr == SHADOW2_ADDRESS
      |-> apb_prdata[1] == restart_model)
  else $error("SHADOW2.RESTART reads %0b, expected %0b", $sampled(apb_prdata[1]), $sampled(restart_model));

  // SHADOW RANGES
  a_shadow2_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_tim_epoch_cfg.warm_sweeps != '0 && ctl_tim_epoch_cfg.refresh != '0 &&
        ctl_tim_epoch_cfg.refresh <= TRK_REFRESH_W'(256));

  // CALIBRATION WRITES
  // Reference decode of a CAL_DATA write. The write that leaves carries the strobes of the access and the bytes
  // of its strobed lanes.
  localparam logic [11:0] CAL_DATA_ADDRESS = 12'h084;

  logic        cal_written;
  logic [31:0] cal_lanes;

  assign cal_written = apb_psel && apb_penable && apb_pready && apb_pwrite && apb_paddr == CAL_DATA_ADDRESS;
  assign cal_lanes = {{8{ctl_ws_cal_strobe[3]}}, {8{ctl_ws_cal_strobe[2]}}, {8{ctl_ws_cal_strobe[1]}},
                      {8{ctl_ws_cal_strobe[0]}}};

  a_cal_write_cause :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_ws_cal_wr_valid |-> $past(cal_written));

  a_cal_write_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctl_ws_cal_wr_valid |-> ctl_ws_cal_strobe == $past(apb_pstrb) &&
        ((ctl_ws_cal_data ^ $past(apb_pwdata)) & cal_lanes) == '0)
  else $error("calibration write %08x with strobes %04b, from %08x with %04b", $sampled(ctl_ws_cal_data),
              $sampled(ctl_ws_cal_strobe), $past(apb_pwdata), $past(apb_pstrb));

  a_commit_clears_on_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ctl_commit_done && !wr_commit |=> !ctl_tim_commit_req);

endmodule

bind cm_control cm_control_chk u_cm_control_chk (.*);
