// Holding register between the selector's report pulse and the report writer's handshake.
module cm_report_hold
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                                sel_rpt_valid,
    input logic         [      ABS_SLOT_W-1:0] sel_rpt_abs_slot,
    input logic         [       SUBBAND_W-1:0] sel_rpt_subband,
    input logic signed  [                 6:0] sel_rpt_shift,
    input logic         [                 3:0] sel_rpt_sweeps,
    input logic                                sel_rpt_no_energy,
    input logic                                sel_rpt_restart,
    input logic         [           N_ANT-1:0][JAC_A_W-1:0] sel_rpt_eigenvalues,

    output logic                                   hold_rpt_valid,
    input  logic                                   rpt_hold_ready,
    output logic [                           63:0] hold_rpt_header,
    output logic [                      N_ANT-1:0][JAC_A_W-1:0] hold_rpt_eigen,

    output cm_alarm_t hold_ctl_alarm
);

  // REPORT HEADER
  typedef struct packed {
    logic [7:0]            reserved_top;
    logic [5:0]            flags_spare;
    logic                  avg_replaced;
    logic                  no_energy;
    logic signed [7:0]     exponent;
    logic [3:0]            sweeps;
    logic [1:0]            reserved_sweeps;
    logic [SUBBAND_W-1:0]  subband;
    logic [15:0]           reserved_slot;
    logic [ABS_SLOT_W-1:0] abs_slot;
  } report_header_t;

  report_header_t header_next;
  logic           take_record;
  logic           drop_record;

  always_comb begin
    header_next              = '0;
    header_next.abs_slot     = sel_rpt_abs_slot;
    header_next.subband      = sel_rpt_subband;
    header_next.sweeps       = sel_rpt_sweeps;
    header_next.exponent     = 8'(sel_rpt_shift);
    header_next.no_energy    = sel_rpt_no_energy;
    header_next.avg_replaced = sel_rpt_restart;
  end

  // A record that arrives while the previous one still waits is dropped, so the held one never changes under a
  // burst that is being written.
  assign take_record = sel_rpt_valid && (!hold_rpt_valid || rpt_hold_ready);
  assign drop_record = sel_rpt_valid && hold_rpt_valid && !rpt_hold_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_rpt_valid <= 1'b0;
    end else if (take_record) begin
      hold_rpt_valid <= 1'b1;
    end else if (rpt_hold_ready) begin
      hold_rpt_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take_record) begin
      hold_rpt_header <= header_next;
      hold_rpt_eigen  <= sel_rpt_eigenvalues;
    end
  end

  always_comb begin
    hold_ctl_alarm             = '0;
    hold_ctl_alarm.report_drop = drop_record;
  end

endmodule
