// Assertions for cm_track, bound into every instance.
module cm_track_chk
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 64,
    parameter int unsigned BEAT_INDEX_W = 9,
    localparam int unsigned ROW_ADDR_W = $clog2(N_ANT),
    localparam int unsigned STORE_ADDR_W = SUBBAND_W + ROW_ADDR_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            ctl_all_soft_reset,
    input logic                            seq_trk_warm,
    input logic         [   SUBBAND_W-1:0] seq_trk_subband,
    input logic                            seq_trk_wb_start,
    input logic                            nrm_trk_load_valid,
    input cm_jac_load_t                    nrm_trk_load,
    input logic                            nrm_trk_start,
    input logic         [             3:0] nrm_trk_sweeps,
    input logic                            trk_jac_load_valid,
    input cm_jac_load_t                    trk_jac_load,
    input logic                            trk_jac_start,
    input logic         [             3:0] trk_jac_sweeps,
    input logic                            trk_jac_warm,
    input logic                            trk_seq_wb_done,
    input logic                            trk_idle,
    input logic                            wb_active,
    input logic                            issue,
    input logic                            store_en,
    input logic                            store_we,
    input logic         [STORE_ADDR_W-1:0] store_addr,
    input logic                            capture_beat,
    input logic         [BEAT_INDEX_W-1:0] capture_count,
    input logic         [       N_ANT-1:0] seq_trk_mask,
    input logic signed  [TRK_ENERGY_W-1:0] trk_sel_energy,
    input logic         [  ROW_ADDR_W-1:0] inner,
    input logic         [             5:0] trk_eig_rd_row
);

  localparam int unsigned P = N_ANT / JAC_BLOCK;
  localparam int unsigned BEATS = JAC_LOAD_LANES * P * (P + 1) / 2;
  localparam int unsigned PASS_ROWS = N_ANT / JAC_LOAD_LANES;
  localparam int unsigned PASSES = (P * (P + 1) / 2) * (JAC_LOAD_LANES / PASS_ROWS);
  localparam int unsigned START_DELAY = N_ANT * N_ANT + PASSES * N_ANT + PASS_ROWS + 18;
  localparam int unsigned COUNT_W = 16;

  // Beat index of (row, col_group) in the normalizer's order
  function automatic int unsigned beat_index(input int unsigned row, input int unsigned group);
    int unsigned index;
    index = 0;
    for (int unsigned r = 0; r < N_ANT; r++) begin
      if (r < row) index += P - r / JAC_BLOCK;
    end
    return index + group - row / JAC_BLOCK;
  endfunction

  // ---------------------------------------------------------------------------
  // JOB BOOKKEEPING
  // ---------------------------------------------------------------------------
  logic               job_open;  // warm beats taken, no Jacobi start yet
  logic               transform;  // between the normalizer's start and ours
  logic [COUNT_W-1:0] absorbed;
  logic [COUNT_W-1:0] emitted;
  logic [COUNT_W-1:0] since_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open    <= 1'b0;
      transform   <= 1'b0;
      absorbed    <= '0;
      emitted     <= '0;
      since_start <= '0;
    end else if (ctl_all_soft_reset) begin
      job_open    <= 1'b0;
      transform   <= 1'b0;
      absorbed    <= '0;
      emitted     <= '0;
      since_start <= '0;
    end else if (seq_trk_warm && trk_jac_start) begin
      job_open    <= 1'b0;
      transform   <= 1'b0;
      absorbed    <= '0;
      emitted     <= '0;
      since_start <= '0;
    end else begin
      if (seq_trk_warm && nrm_trk_load_valid) begin
        job_open <= 1'b1;
        absorbed <= absorbed + COUNT_W'(1);
      end
      if (seq_trk_warm && trk_jac_load_valid) emitted <= emitted + COUNT_W'(1);
      if (seq_trk_warm && nrm_trk_start) begin
        transform   <= 1'b1;
        since_start <= COUNT_W'(1);
      end else if (transform) begin
        since_start <= since_start + COUNT_W'(1);
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || ctl_all_soft_reset);

  // ---------------------------------------------------------------------------
  // V STORE
  // ---------------------------------------------------------------------------
  // The windows come from the ports: a warm job from its first beat to its Jacobi start, a write-back from
  // seq_trk_wb_start to trk_seq_wb_done. A soft reset closes both at the end of its first cycle, so these
  // checks stay enabled through the soft reset.
  logic                  store_read;
  logic                  store_write;
  logic [ SUBBAND_W-1:0] store_subband;
  logic [ROW_ADDR_W-1:0] store_row;
  logic                  read_window;
  logic                  write_window;
  logic [ SUBBAND_W-1:0] read_subband;
  logic [ SUBBAND_W-1:0] write_subband;
  logic [   COUNT_W-1:0] rows_written;
  logic                  quiet;  // soft reset seen, no write-back since

  assign store_read = store_en && !store_we;
  assign store_write = store_en && store_we;
  assign {store_subband, store_row} = store_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_window   <= 1'b0;
      write_window  <= 1'b0;
      read_subband  <= '0;
      write_subband <= '0;
      rows_written  <= '0;
      quiet         <= 1'b0;
    end else if (ctl_all_soft_reset) begin
      read_window  <= 1'b0;
      write_window <= 1'b0;
      quiet        <= 1'b1;
    end else begin
      if (seq_trk_warm && nrm_trk_load_valid && !read_window) begin
        read_window  <= 1'b1;
        read_subband <= seq_trk_subband;
      end else if (seq_trk_warm && trk_jac_start) begin
        read_window <= 1'b0;
      end

      if (seq_trk_wb_start) begin
        write_window  <= 1'b1;
        write_subband <= seq_trk_subband;
        rows_written  <= '0;
        quiet         <= 1'b0;
      end else if (trk_seq_wb_done) begin
        write_window <= 1'b0;
      end
      if (store_write) rows_written <= rows_written + COUNT_W'(1);
    end
  end

  a_read_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_read |-> read_window && store_subband == read_subband)
  else $error("V store read of subband %0d outside a warm job of that subband", store_subband);

  a_write_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_write |-> write_window && store_subband == write_subband)
  else $error("V store write of subband %0d outside a write-back of that subband", store_subband);

  a_write_after_soft_reset :
  assert property (@(posedge clk) disable iff (!rst_n) store_write |-> !quiet)
  else $error("V store written after a soft reset and before the next write-back");

  a_windows_apart :
  assert property (!(read_window && write_window))
  else $error("warm job and write-back overlap");

  a_store_one_access :
  assert property (!(issue && store_en && store_we))
  else $error("V store written while a transform phase reads it");

  a_wb_row_order :
  assert property (store_write |-> 32'(store_row) == 32'(rows_written))
  else $error("write-back wrote row %0d as write %0d", store_row, $sampled(rows_written));

  a_wb_done_after_rows :
  assert property (trk_seq_wb_done |-> write_window && rows_written == COUNT_W'(N_ANT) && $past(store_write))
  else $error("write-back done after %0d rows", $sampled(rows_written));

  a_wb_start_idle :
  assert property (seq_trk_wb_start |-> trk_idle)
  else $error("write-back requested while the transform is busy");

  a_wb_done_pulse :
  assert property (trk_seq_wb_done |=> !trk_seq_wb_done)
  else $error("write-back done longer than one cycle");

  // ---------------------------------------------------------------------------
  // WARM JOB
  // ---------------------------------------------------------------------------
  a_beat_order :
  assert property (capture_beat |-> 32'(capture_count) == beat_index(
      32'(nrm_trk_load.row), 32'(nrm_trk_load.col_group)
  ))
  else $error("normalizer beat (%0d, %0d) out of order", nrm_trk_load.row, nrm_trk_load.col_group);

  a_beats_per_job :
  assert property (seq_trk_warm && nrm_trk_start |-> absorbed == COUNT_W'(BEATS))
  else $error("warm job took %0d beats instead of %0d", $sampled(absorbed), BEATS);

  a_beats_given :
  assert property (seq_trk_warm && trk_jac_start |-> emitted == COUNT_W'(BEATS))
  else $error("warm job gave %0d beats instead of %0d", $sampled(emitted), BEATS);

  a_start_once :
  assert property (seq_trk_warm && trk_jac_start |-> job_open && transform)
  else $error("Jacobi start outside a warm job or given twice");

  a_start_fixed :
  assert property (seq_trk_warm && trk_jac_start |-> since_start == COUNT_W'(START_DELAY))
  else
    $error(
        "Jacobi start %0d cycles after the normalizer's, not %0d",
        $sampled(
            since_start
        ),
        START_DELAY
    );

  a_start_due :
  assert property (transform |-> since_start <= COUNT_W'(START_DELAY))
  else $error("warm job gave no Jacobi start");

  a_warm_held :
  assert property (!trk_idle && !wb_active |-> seq_trk_warm)
  else $error("warm level dropped during a warm job");

  a_start_after_beats :
  assert property (seq_trk_warm && trk_jac_start |-> !trk_jac_load_valid && $past(
      trk_jac_load_valid
  ))
  else $error("Jacobi start not right after the last beat");

  a_start_fields :
  assert property (seq_trk_warm && trk_jac_start |->
      trk_jac_warm && trk_jac_sweeps >= 4'd1 && trk_jac_sweeps <= 4'd3)
  else $error("warm start with sweep count %0d", trk_jac_sweeps);

  // ---------------------------------------------------------------------------
  // COLD JOB
  // ---------------------------------------------------------------------------
  // A cold job runs from a normalizer beat taken with seq_trk_warm low to the normalizer's start. The cold
  // path is wires only, so its check compares the outputs with the inputs cycle by cycle.
  logic cold_job;
  logic cold_window;

  assign cold_window = cold_job || (!seq_trk_warm && (nrm_trk_load_valid || nrm_trk_start));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cold_job <= 1'b0;
    else if (ctl_all_soft_reset) cold_job <= 1'b0;
    else if (cold_window) cold_job <= !nrm_trk_start;
  end

  a_cold_not_warm :
  assert property (cold_job |-> !seq_trk_warm)
  else $error("warm level raised during a cold job");

  a_cold_as_normalizer :
  assert property (cold_window |->
      trk_jac_load_valid == nrm_trk_load_valid && trk_jac_start == nrm_trk_start &&
      trk_jac_sweeps == nrm_trk_sweeps && !trk_jac_warm &&
      (!nrm_trk_load_valid || trk_jac_load == nrm_trk_load))
  else $error("cold job's Jacobi load differs from the normalizer's");

  // ---------------------------------------------------------------------------
  // CAPTURED ENERGY
  // ---------------------------------------------------------------------------
  // Own sum of the masked diagonal lanes of the warm beats. It must be shown from the cycle after the Jacobi
  // start and held until the next warm beat.
  function automatic longint masked_diagonal(input cm_jac_load_t beat, input logic [N_ANT-1:0] mask);
    longint sum;
    sum = 0;
    for (int unsigned lane = 0; lane < JAC_LOAD_LANES; lane++) begin
      int unsigned column;
      column = JAC_LOAD_LANES * int'(beat.col_group) + lane;
      if (column == int'(beat.row) && column < N_ANT && mask[column]) sum += longint'(beat.entry[lane].re);
    end
    return sum;
  endfunction

  logic   energy_open;
  logic   energy_shown;
  longint energy_sum;
  longint energy_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_open  <= 1'b0;
      energy_shown <= 1'b0;
      energy_sum   <= 0;
      energy_final <= 0;
    end else begin
      if (ctl_all_soft_reset) begin
        energy_open <= 1'b0;
      end else if (trk_jac_load_valid && trk_jac_warm) begin
        energy_open  <= 1'b1;
        energy_shown <= 1'b0;
        energy_sum   <= (energy_open ? energy_sum : 0) + masked_diagonal(trk_jac_load, seq_trk_mask);
      end else if (trk_jac_start) begin
        energy_open <= 1'b0;
        if (trk_jac_warm && energy_open) begin
          energy_shown <= 1'b1;
          energy_final <= energy_sum;
        end
      end
    end
  end

  a_energy_shown :
  assert property (energy_shown |-> longint'(trk_sel_energy) == energy_final)
  else $error("captured energy %0d, expected %0d", $sampled(trk_sel_energy), $sampled(energy_final));

  a_mask_held :
  assert property (seq_trk_warm && $past(seq_trk_warm) |-> $stable(seq_trk_mask))
  else $error("capture mask changed in a warm job");

  // ---------------------------------------------------------------------------
  // ROW ADDRESS
  // ---------------------------------------------------------------------------
  a_rd_row_is_inner :
  assert property (trk_eig_rd_row == 6'(inner))
  else $error("row address port %0d differs from the row counter %0d", trk_eig_rd_row, inner);

endmodule

bind cm_track cm_track_chk #(
    .N_ANT       (N_ANT),
    .BEAT_INDEX_W(BEAT_INDEX_W)
) u_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_all_soft_reset(ctl_all_soft_reset),
    .seq_trk_warm      (seq_trk_warm),
    .seq_trk_subband   (seq_trk_subband),
    .seq_trk_wb_start  (seq_trk_wb_start),
    .nrm_trk_load_valid(nrm_trk_load_valid),
    .nrm_trk_load      (nrm_trk_load),
    .nrm_trk_start     (nrm_trk_start),
    .nrm_trk_sweeps    (nrm_trk_sweeps),
    .trk_jac_load_valid(trk_jac_load_valid),
    .trk_jac_load      (trk_jac_load),
    .trk_jac_start     (trk_jac_start),
    .trk_jac_sweeps    (trk_jac_sweeps),
    .trk_jac_warm      (trk_jac_warm),
    .trk_seq_wb_done   (trk_seq_wb_done),
    .trk_idle          (trk_idle),
    .wb_active         (wb_active),
    .issue             (issue),
    .store_en          (store_en),
    .store_we          (store_we),
    .store_addr        (store_addr),
    .capture_beat      (capture_beat),
    .capture_count     (capture_count),
    .seq_trk_mask      (seq_trk_mask),
    .trk_sel_energy    (trk_sel_energy),
    .inner             (inner),
    .trk_eig_rd_row    (trk_eig_rd_row)
);
