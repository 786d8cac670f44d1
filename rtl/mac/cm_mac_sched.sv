// Vector scheduler of the MAC array: one operation at a time, atomic over its cycles.
module cm_mac_sched
  import cm_pkg::*;
#(
    parameter bit TRX_EN = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ctl_all_enable,
    input  logic                          ctl_all_soft_reset,
    input  logic                          ing_mac_vec_valid,
    output logic                          mac_ing_vec_ready,
    input  cm_sym_type_e                  head_sym_type,
    input  logic         [ SUBBAND_W-1:0] head_subband,
    input  logic         [  SYMBOL_W-1:0] head_symbol,
    input  logic         [ABS_SLOT_W-1:0] head_abs_slot,
    input  logic                          head_last,
    input  logic                          dl_mac_vec_valid,
    output logic                          mac_dl_vec_ready,
    input  cm_sym_type_e                  dl_head_sym_type,
    // ISSUE
    output logic                          accept,
    output logic                          accept_dl,
    output logic                          issue_dl_s0,         // precode, else UL
    output logic                          issue_valid_s0,
    output logic                          issue_cov_s0,
    output logic         [           1:0] issue_step_s0,
    output logic                          issue_first_s0,
    // DRAIN
    output logic                          swap,
    output logic         [ SUBBAND_W-1:0] swap_subband,
    output logic         [ABS_SLOT_W-1:0] swap_abs_slot,
    input  logic                          drain_busy,
    input  logic                          drain_done,          // last beat of a run taken
    output logic                          drop_pulse,
    output logic                          dl_drop_pulse,
    output logic                          sched_busy
);

  localparam int unsigned SWAP_PIPE_N = 7;
  localparam int unsigned SWAP_AFTER_CLOSE = 4;  // copy 3 cycles after the closing cycle
  localparam int unsigned SWAP_AFTER_LAST = 0;  // copy 7 cycles after the last vector is taken

  // HEAD CLASSIFICATION
  logic                   head_sound;
  logic                   head_data;
  logic                   continues;
  logic                   need_close;
  logic                   self_close;
  logic                   sched_free;
  logic                   close_alone;
  logic                   close_prev;

  logic [            1:0] busy_count;
  logic                   run_open;
  logic [  SUBBAND_W-1:0] run_subband;
  logic [   SYMBOL_W-1:0] run_symbol;
  logic [ ABS_SLOT_W-1:0] run_abs_slot;
  logic                   reserved;  // drain registers promised to a run
  logic [SWAP_PIPE_N-1:0] swap_pipe;
  logic [            1:0] issue_last_step;

  assign head_sound = (head_sym_type == SYM_UL_SOUND);
  assign head_data = (head_sym_type == SYM_UL_DATA);
  assign continues  = run_open && head_sound
      && head_subband == run_subband
      && head_symbol == run_symbol
      && head_abs_slot == run_abs_slot;
  assign need_close = run_open && !continues;
  assign self_close = head_sound && head_last;
  assign sched_free = ctl_all_enable && !ctl_all_soft_reset && (busy_count == '0);

  // A vector that does not continue the open run closes it as it is taken. One that would also close
  // its own run needs the drain registers twice, so the open run is closed alone first.
  assign mac_ing_vec_ready = sched_free && !(need_close && self_close)
      && !((need_close || self_close) && reserved);
  assign accept = ing_mac_vec_valid && mac_ing_vec_ready;
  assign close_alone = sched_free && ing_mac_vec_valid && need_close && self_close && !reserved;
  assign close_prev = close_alone || (accept && need_close);

  // DL VECTORS
  // A DL vector is taken only at a boundary where no UL vector is offered. It neither opens nor
  // closes a covariance run.
  logic dl_precode;

  assign dl_precode = (dl_head_sym_type == SYM_DL);

  if (TRX_EN) begin : g_dl
    assign mac_dl_vec_ready = sched_free && !ing_mac_vec_valid;
  end else begin : g_ul
    assign mac_dl_vec_ready = 1'b0;
  end

  assign accept_dl = dl_mac_vec_valid && mac_dl_vec_ready;

  // OPERATION LENGTH
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count <= '0;
    end else if (accept) begin
      busy_count <= head_sound ? 2'd3 : head_data ? 2'd1 : 2'd0;
    end else if (accept_dl) begin
      busy_count <= dl_precode ? 2'd1 : 2'd0;
    end else if (busy_count != '0) begin
      busy_count <= busy_count - 2'd1;
    end
  end

  // RUN TRACKING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open     <= 1'b0;
      run_subband  <= '0;
      run_symbol   <= '0;
      run_abs_slot <= '0;
    end else if (ctl_all_soft_reset) begin
      run_open <= 1'b0;
    end else if (accept && head_sound) begin
      run_open     <= !self_close;
      run_subband  <= head_subband;
      run_symbol   <= head_symbol;
      run_abs_slot <= head_abs_slot;
    end else if (close_prev) begin
      run_open <= 1'b0;
    end
  end

  // DRAIN RESERVATION AND COPY TIMING
  logic swap_last;

  assign swap_last = accept && self_close;
  assign swap      = swap_pipe[SWAP_PIPE_N-1] && !ctl_all_soft_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_pipe <= '0;
    end else if (ctl_all_soft_reset) begin
      swap_pipe <= '0;
    end else begin
      swap_pipe <= {swap_pipe[SWAP_PIPE_N-2:0], 1'b0};
      if (close_prev) swap_pipe[SWAP_AFTER_CLOSE] <= 1'b1;
      if (swap_last) swap_pipe[SWAP_AFTER_LAST] <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= 1'b0;
    end else if (close_prev || swap_last) begin
      reserved <= 1'b1;
    end else if (drain_done || (ctl_all_soft_reset && !drain_busy)) begin
      reserved <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_subband  <= '0;
      swap_abs_slot <= '0;
    end else if (close_prev) begin
      swap_subband  <= run_subband;
      swap_abs_slot <= run_abs_slot;
    end else if (swap_last) begin
      swap_subband  <= head_subband;
      swap_abs_slot <= head_abs_slot;
    end
  end

  // ISSUE STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s0  <= 1'b0;
      issue_cov_s0    <= 1'b0;
      issue_dl_s0     <= 1'b0;
      issue_step_s0   <= '0;
      issue_last_step <= '0;
      issue_first_s0  <= 1'b0;
    end else if (accept && (head_sound || head_data)) begin
      issue_valid_s0  <= 1'b1;
      issue_cov_s0    <= head_sound;
      issue_dl_s0     <= 1'b0;
      issue_step_s0   <= '0;
      issue_last_step <= head_sound ? 2'd3 : 2'd1;
      issue_first_s0  <= !continues;
    end else if (accept_dl && dl_precode) begin
      issue_valid_s0  <= 1'b1;
      issue_cov_s0    <= 1'b0;
      issue_dl_s0     <= 1'b1;
      issue_step_s0   <= '0;
      issue_last_step <= 2'd1;
      issue_first_s0  <= 1'b0;
    end else if (issue_valid_s0 && issue_step_s0 != issue_last_step) begin
      issue_step_s0 <= issue_step_s0 + 2'd1;
    end else begin
      issue_valid_s0 <= 1'b0;
    end
  end

  // DROP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pulse    <= 1'b0;
      dl_drop_pulse <= 1'b0;
    end else begin
      drop_pulse    <= accept && !head_sound && !head_data;
      dl_drop_pulse <= accept_dl && !dl_precode;
    end
  end

  assign sched_busy = (busy_count != '0) || issue_valid_s0 || (swap_pipe != '0);

endmodule
