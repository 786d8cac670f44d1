// Top-level assertions on the path from the APB port to the sequencer's restart pulse.
module cm_top_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [ 3:0] apb_pstrb,
    input logic        apb_pready,
    input logic [31:0] apb_prdata,
    input logic        apb_pslverr,
    input logic        tim_ws_epoch_commit,
    input logic        tim_seq_restart
);

  localparam logic [11:0] SHADOW2_ADDRESS = 12'h02C;

  // RESTART REFERENCE
  // tim_ws_epoch_commit marks cycle B - 1 of a commit taken while enabled. Its epoch holds RESTART as
  // written up to cycle B - 3, and the commit clears the bit unless a 1 was written in B - 2 or B - 1.
  logic restart_written;
  logic restart_set;
  logic restart_set_last;
  logic restart_model;
  logic restart_in_epoch;

  assign restart_written = apb_psel && apb_penable && apb_pready && apb_pwrite && !apb_pslverr &&
      apb_paddr == SHADOW2_ADDRESS && apb_pstrb[0];
  assign restart_set = restart_written && apb_pwdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_model    <= 1'b0;
      restart_set_last <= 1'b0;
      restart_in_epoch <= 1'b0;
    end else begin
      restart_set_last <= restart_set;
      restart_in_epoch <= restart_model;
      if (restart_written) restart_model <= apb_pwdata[1];
      else if (tim_ws_epoch_commit && !restart_set_last) restart_model <= 1'b0;
    end
  end

  a_restart_pulse_given :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_ws_epoch_commit && restart_in_epoch |-> tim_seq_restart)
  else $error("commit of a RESTART written before it gave no restart pulse");

  a_restart_pulse_caused :
  assert property (@(posedge clk) disable iff (!rst_n)
    tim_seq_restart |-> tim_ws_epoch_commit && restart_in_epoch)
  else $error("restart pulse without a committed RESTART");

  a_restart_read_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && !apb_pwrite && apb_paddr == SHADOW2_ADDRESS
      |-> apb_prdata[1] == restart_model)
  else $error("SHADOW2.RESTART reads %0b, expected %0b", $sampled(apb_prdata[1]), $sampled(restart_model));

  c_restart_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) tim_seq_restart);

endmodule

bind cm_top cm_top_chk u_cm_top_chk (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pready         (apb_pready),
    .apb_prdata         (apb_prdata),
    .apb_pslverr        (apb_pslverr),
    .tim_ws_epoch_commit(tim_ws_epoch_commit),
    .tim_seq_restart    (tim_seq_restart)
);
