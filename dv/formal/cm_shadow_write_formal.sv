// Proof harness for the register side of the shadow commit: the values the timing unit samples.
module cm_shadow_write_formal
  import cm_pkg::*;
(
    input logic                       clk,
    input logic                       apb_psel,
    input logic                       apb_penable,
    input logic                       apb_pwrite,
    input logic      [          11:0] apb_paddr,
    input logic      [          31:0] apb_pwdata,
    input logic      [           3:0] apb_pstrb,
    input logic      [           2:0] apb_pprot,
    input logic      [           7:0] all_ctl_quiet,
    input cm_alarm_t [           7:0] all_ctl_alarm,
    input logic                       tim_ctl_commit_done,
    input logic                       tim_ctl_ul_valid,
    input logic      [    SLOT_W-1:0] tim_ctl_ul_slot,
    input logic      [  SYMBOL_W-1:0] tim_ctl_ul_symbol,
    input logic      [           9:0] tim_ctl_ul_frame,
    input logic      [ABS_SLOT_W-1:0] tim_ctl_ul_abs_slot,
    input logic      [ABS_SLOT_W-1:0] tim_ctl_dl_abs_slot,
    input logic      [          15:0] rpt_ctl_wr_ptr,
    input logic                       rpt_ctl_busy
);

  localparam logic [11:0] ADDR_SHADOW0 = 12'h014;
  localparam logic [11:0] ADDR_SHADOW1 = 12'h018;
  localparam logic [11:0] ADDR_COMMIT = 12'h01C;
  localparam logic [11:0] ADDR_SHADOW2 = 12'h02C;
  localparam logic [11:0] ADDR_SYMTAB = 12'h100;
  localparam logic [11:0] ADDR_SYMTAB_END = 12'h150;  // 20 slots

  typedef logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] sym_table_t;

  // RESET IN THE FIRST CYCLE
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;

  assign rst_n = !init;

  // DESIGN UNDER PROOF
  logic          pready;
  logic          pslverr;
  logic          enable;
  cm_epoch_cfg_t shadow;
  sym_table_t    table_out;
  logic          request;

  cm_control #(
      .N_ANT (16),
      .N_BEAM(4),
      .TRX_EN(1'b0)
  ) u_control (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (apb_psel),
      .apb_penable         (apb_penable),
      .apb_pwrite          (apb_pwrite),
      .apb_paddr           (apb_paddr),
      .apb_pwdata          (apb_pwdata),
      .apb_pstrb           (apb_pstrb),
      .apb_pprot           (apb_pprot),
      .apb_pready          (pready),
      .apb_prdata          (),
      .apb_pslverr         (pslverr),
      .ctl_all_enable      (enable),
      .ctl_all_soft_reset  (),
      .ctl_ing_soft_request(),
      .ctl_all_static      (),
      .all_ctl_quiet       (all_ctl_quiet),
      .all_ctl_alarm       (all_ctl_alarm),
      .irq                 (),
      .ctl_tim_pulse_window(),
      .ctl_tim_epoch_cfg   (shadow),
      .ctl_tim_sym_table   (table_out),
      .ctl_tim_commit_req  (request),
      .tim_ctl_commit_done (tim_ctl_commit_done),
      .tim_ctl_ul_valid    (tim_ctl_ul_valid),
      .tim_ctl_ul_slot     (tim_ctl_ul_slot),
      .tim_ctl_ul_symbol   (tim_ctl_ul_symbol),
      .tim_ctl_ul_frame    (tim_ctl_ul_frame),
      .tim_ctl_ul_abs_slot (tim_ctl_ul_abs_slot),
      .tim_ctl_dl_abs_slot (tim_ctl_dl_abs_slot),
      .ctl_ws_cal_wr_valid (),
      .ctl_ws_cal_antenna  (),
      .ctl_ws_cal_subband  (),
      .ctl_ws_cal_data     (),
      .ctl_ws_cal_strobe   (),
      .ctl_rpt_ring_base   (),
      .ctl_rpt_ring_size   (),
      .ctl_rpt_rd_ptr      (),
      .ctl_rpt_ring_clear  (),
      .rpt_ctl_wr_ptr      (rpt_ctl_wr_ptr),
      .rpt_ctl_busy        (rpt_ctl_busy)
  );

  // PREVIOUS CYCLE
  logic                 write_d1;
  logic          [11:0] address_d1;
  logic                 restart_write;
  logic                 restart_write_d1;
  logic                 restart_write_d2;
  cm_epoch_cfg_t        restart_cleared;
  logic                 done_d1;
  cm_epoch_cfg_t        shadow_d1;
  sym_table_t           table_d1;
  logic                 request_d1;

  assign restart_write = apb_psel && apb_penable && apb_pwrite && pready && !pslverr &&
      (apb_paddr == ADDR_SHADOW2) && apb_pstrb[0] && apb_pwdata[1];

  always_ff @(posedge clk) begin
    write_d1         <= apb_psel && apb_penable && apb_pwrite && pready;
    address_d1       <= apb_paddr;
    restart_write_d1 <= restart_write;
    restart_write_d2 <= restart_write_d1;
    done_d1          <= tim_ctl_commit_done;
    shadow_d1        <= shadow;
    table_d1         <= table_out;
    request_d1       <= request;
  end

  always_comb begin
    restart_cleared = shadow_d1;
    restart_cleared.restart = 1'b0;
  end

  // PROPERTIES
  // A value the timing unit samples in cycle B - 2 therefore holds every access up to B - 3 and
  // none after it. Beside the writes, only a taken restart changes the shadow, and only its restart bit.
  always_comb begin
    if (!init) begin
      if (shadow != shadow_d1) begin
        a_shadow_after_write :
        assert ((write_d1 && ((address_d1 == ADDR_SHADOW0) || (address_d1 == ADDR_SHADOW1) ||
                              (address_d1 == ADDR_SHADOW2))) || (done_d1 && (shadow == restart_cleared)));
      end
      // every completed commit, enabled or not, clears the restart bit, unless a 1 was written with
      // its acknowledgement or in the cycle before
      if (done_d1 && !(write_d1 && (address_d1 == ADDR_SHADOW2)) && !restart_write_d2) begin
        a_restart_cleared_by_take : assert (!shadow.restart);
      end
      if (shadow_d1.restart && !shadow.restart) begin
        a_restart_falls_on_take :
        assert ((done_d1 && !restart_write_d2) || (write_d1 && (address_d1 == ADDR_SHADOW2)));
      end
      // lemmas for the induction: the harness history is the unit's own
      a_restart_history : assert (u_control.restart_set_s1 == restart_write_d1);
      if (table_out != table_d1) begin
        a_table_after_write :
        assert (write_d1 && (address_d1 >= ADDR_SYMTAB) && (address_d1 < ADDR_SYMTAB_END));
      end
      if (request && !request_d1) begin
        a_request_after_write : assert (write_d1 && (address_d1 == ADDR_COMMIT));
      end
      if (!request && request_d1) begin
        a_request_clears_on_done : assert (done_d1);
      end
    end
  end

endmodule
