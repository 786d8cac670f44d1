// Register side of the shadow commit, bound into the control unit for simulation.
module cm_shadow_write_sva
  import cm_pkg::*;
(
    input logic                                                               clk,
    input logic                                                               rst_n,
    input logic                                                               apb_psel,
    input logic                                                               apb_penable,
    input logic                                                               apb_pwrite,
    input logic          [                   11:0]                            apb_paddr,
    input logic          [                   31:0]                            apb_pwdata,
    input logic          [                    3:0]                            apb_pstrb,
    input logic                                                               apb_pready,
    input logic                                                               apb_pslverr,
    input cm_epoch_cfg_t                                                      ctl_tim_epoch_cfg,
    input logic          [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] ctl_tim_sym_table,
    input logic                                                               ctl_tim_commit_req,
    input logic                                                               tim_ctl_commit_done
);

  localparam logic [11:0] ADDR_SHADOW0 = 12'h014;
  localparam logic [11:0] ADDR_SHADOW1 = 12'h018;
  localparam logic [11:0] ADDR_COMMIT = 12'h01C;
  localparam logic [11:0] ADDR_SHADOW2 = 12'h02C;
  localparam logic [11:0] ADDR_SYMTAB = 12'h100;
  localparam logic [11:0] ADDR_SYMTAB_END = 12'h150;  // 20 slots

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic          write;
  logic          write_shadow2;
  logic          restart_write;
  cm_epoch_cfg_t restart_cleared;

  assign write = apb_psel && apb_penable && apb_pwrite && apb_pready;
  assign write_shadow2 = write && (apb_paddr == ADDR_SHADOW2);
  assign restart_write = write_shadow2 && !apb_pslverr && apb_pstrb[0] && apb_pwdata[1];

  always_comb begin
    restart_cleared = ctl_tim_epoch_cfg;
    restart_cleared.restart = 1'b0;
  end

  // Beside the writes, only the commit of a restart changes the shadow, and only its restart bit
  a_shadow_after_write :
  assert property (!$stable(
      ctl_tim_epoch_cfg
  ) |-> $past(
      write && ((apb_paddr == ADDR_SHADOW0) || (apb_paddr == ADDR_SHADOW1) || (apb_paddr == ADDR_SHADOW2))
  ) || ($past(
      tim_ctl_commit_done
  ) && (ctl_tim_epoch_cfg == $past(
      restart_cleared
  ))));

  // Every completed commit clears the restart bit, whether it was taken while enabled or not
  a_restart_cleared_by_take :
  assert property (tim_ctl_commit_done && !write_shadow2 && !$past(
      restart_write
  ) |=> !ctl_tim_epoch_cfg.restart);

  a_table_after_write :
  assert property (!$stable(
      ctl_tim_sym_table
  ) |-> $past(
      write && (apb_paddr >= ADDR_SYMTAB) && (apb_paddr < ADDR_SYMTAB_END)
  ));

  a_request_after_write :
  assert property ($rose(ctl_tim_commit_req) |-> $past(write && (apb_paddr == ADDR_COMMIT)));

  a_request_clears_on_done :
  assert property ($fell(ctl_tim_commit_req) |-> $past(tim_ctl_commit_done));

endmodule

bind cm_control cm_shadow_write_sva u_cm_shadow_write_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_psel           (apb_psel),
    .apb_penable        (apb_penable),
    .apb_pwrite         (apb_pwrite),
    .apb_paddr          (apb_paddr),
    .apb_pwdata         (apb_pwdata),
    .apb_pstrb          (apb_pstrb),
    .apb_pready         (apb_pready),
    .apb_pslverr        (apb_pslverr),
    .ctl_tim_epoch_cfg  (ctl_tim_epoch_cfg),
    .ctl_tim_sym_table  (ctl_tim_sym_table),
    .ctl_tim_commit_req (ctl_tim_commit_req),
    .tim_ctl_commit_done(tim_ctl_commit_done)
);
