// Proof harness for exclusive access to the V store of the tracking transform.
module cm_track_store_formal
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT = 16,
    parameter bit          JOBS  = 1'b1  // keep the inputs to the sequencer's job order
) (
    input logic                         clk,
    input logic                         ctl_all_soft_reset,
    input logic                         seq_trk_warm,
    input logic         [SUBBAND_W-1:0] seq_trk_subband,
    input logic         [          1:0] seq_trk_sweeps,
    input logic                         nrm_trk_load_valid,
    input cm_jac_load_t                 nrm_trk_load,
    input logic                         nrm_trk_start,
    input logic         [          3:0] nrm_trk_sweeps,
    input logic                         seq_trk_wb_start,
    input cm_jac_cpx_t  [    N_ANT-1:0] eig_trk_row
);

  localparam int unsigned ROW_ADDR_W = $clog2(N_ANT);

  // RESET IN THE FIRST CYCLE
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;

  assign rst_n = !init;

  // DESIGN UNDER PROOF
  // The three RAMs and the multiply-accumulators are cut points, so every read word and every
  // sum is free. The properties concern enables, write enables, addresses and state only.
  logic trk_jac_start;
  logic trk_seq_wb_done;

  cm_track #(
      .N_ANT(N_ANT)
  ) u_track (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .trk_ctl_quiet     (),
      .seq_trk_warm      (seq_trk_warm),
      .seq_trk_subband   (seq_trk_subband),
      .seq_trk_sweeps    (seq_trk_sweeps),
      .nrm_trk_load_valid(nrm_trk_load_valid),
      .nrm_trk_load      (nrm_trk_load),
      .nrm_trk_start     (nrm_trk_start),
      .nrm_trk_sweeps    (nrm_trk_sweeps),
      .trk_jac_load_valid(),
      .trk_jac_load      (),
      .trk_jac_start     (trk_jac_start),
      .trk_jac_sweeps    (),
      .trk_jac_warm      (),
      .trk_eig_load_valid(),
      .trk_eig_load_row  (),
      .trk_eig_load_data (),
      .seq_trk_wb_start  (seq_trk_wb_start),
      .trk_eig_rd_row    (),
      .eig_trk_row       (eig_trk_row),
      .trk_seq_wb_done   (trk_seq_wb_done),
      .seq_trk_mask      ('0),
      .trk_sel_energy    ()
  );

  logic                  store_read;
  logic                  store_write;
  logic [ SUBBAND_W-1:0] store_subband;
  logic [ROW_ADDR_W-1:0] store_row;

  assign store_read = u_track.store_en && !u_track.store_we;
  assign store_write = u_track.store_en && u_track.store_we;
  assign {store_subband, store_row} = u_track.store_addr;

  // JOB AND WRITE-BACK WINDOWS AT THE PORTS
  // A warm job runs from its first normalizer beat to its Jacobi start, and a write-back from its
  // start pulse to its done pulse. A soft reset ends either at the end of its cycle.
  logic                 job_open = 1'b0;
  logic                 job_loaded = 1'b0;  // the normalizer's start is in
  logic                 wb_open = 1'b0;
  logic [SUBBAND_W-1:0] window_subband;
  logic                 job_first_beat;

  assign job_first_beat = seq_trk_warm && nrm_trk_load_valid && !job_open && !wb_open;

  always_ff @(posedge clk) begin
    if (init || ctl_all_soft_reset) begin
      job_open   <= 1'b0;
      job_loaded <= 1'b0;
      wb_open    <= 1'b0;
    end else begin
      if (job_first_beat) begin
        job_open       <= 1'b1;
        window_subband <= seq_trk_subband;
      end else if (job_open && trk_jac_start) begin
        job_open   <= 1'b0;
        job_loaded <= 1'b0;
      end
      if (job_open && seq_trk_warm && nrm_trk_start) job_loaded <= 1'b1;
      if (seq_trk_wb_start && !job_open && !wb_open) begin
        wb_open        <= 1'b1;
        window_subband <= seq_trk_subband;
      end else if (trk_seq_wb_done) begin
        wb_open <= 1'b0;
      end
    end
  end

  // SEQUENCER ORDER
  // Jobs and write-backs are different sequencer states, so they never overlap. The warm level and
  // the subband are held through a job and the subband through a write-back. The normalizer gives
  // its beats and then one start, and nothing more until the Jacobi start.
  always_comb begin
    if (JOBS && !init) begin
      if (seq_trk_wb_start) assume (!job_open && !wb_open && !(seq_trk_warm && nrm_trk_load_valid));
      if (wb_open) assume (!(seq_trk_warm && (nrm_trk_load_valid || nrm_trk_start)));
      if (job_open) assume (seq_trk_warm && (seq_trk_subband == window_subband));
      if (wb_open) assume (seq_trk_subband == window_subband);
      if (job_loaded) assume (!nrm_trk_load_valid && !nrm_trk_start);
      if (!job_open) assume (!(seq_trk_warm && nrm_trk_start));
    end
  end

  // REACHABILITY UNDER THE ORDER
  // A write-back ends and a warm job then reads the store, so the assumptions block neither. A whole
  // warm job is over 500 cycles at 16 antennas, too deep for a cover run, and the simulation checks
  // the same assumptions over whole jobs.
  logic wb_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (init) wb_seen <= 1'b0;
    else if (wb_open && trk_seq_wb_done) wb_seen <= 1'b1;
  end

  always_comb begin
    if (JOBS && !init) begin
      c_write_back_done : cover (wb_open && trk_seq_wb_done);
      c_read_after_write_back : cover (wb_seen && job_open && store_read);
    end
  end

  // QUIET AFTER A SOFT RESET AND WRITE-BACK ROWS
  logic                quiet = 1'b0;
  logic [ROW_ADDR_W:0] rows_written = '0;
  logic                store_write_d1 = 1'b0;

  always_ff @(posedge clk) store_write_d1 <= store_write;

  always_ff @(posedge clk) begin
    if (init) begin
      quiet        <= 1'b0;
      rows_written <= '0;
    end else if (ctl_all_soft_reset) begin
      quiet <= 1'b1;
    end else begin
      if (seq_trk_wb_start) begin
        quiet        <= 1'b0;
        rows_written <= '0;
      end
      if (store_write) rows_written <= rows_written + 1'b1;
    end
  end

  // PROPERTIES OF THE UNIT, ANY INPUTS
  always_comb begin
    if (!init) begin
      // no phase read meets a write-back write
      a_store_one_access : assert (!(u_track.issue && store_write));

      // writes only in the write-back state
      a_store_write_in_wback : assert (!store_write || u_track.wb_active);

      // nothing is written from the cycle after a soft reset to the next write-back start
      a_write_after_soft_reset : assert (!(store_write && quiet));
    end
  end

  // PROPERTIES AT THE PORTS, SEQUENCER ORDER
  always_comb begin
    if (JOBS && !init) begin
      // no write from the first beat of a warm job to its Jacobi start
      a_no_write_in_job : assert (!(store_write && job_open));

      // every write belongs to a write-back and every read to a warm job, of their own subband
      a_write_in_window : assert (!store_write || (wb_open && store_subband == window_subband));
      a_read_in_window : assert (!store_read || (job_open && store_subband == window_subband));

      // rows 0 to N - 1 in order, and the done pulse one cycle after the last
      a_wb_row_order : assert (!store_write || ({1'b0, store_row} == rows_written));
      a_wb_done_after_rows :
      assert (!trk_seq_wb_done || (wb_open && store_write_d1 && rows_written == (ROW_ADDR_W + 1)'(N_ANT)));
    end
  end

endmodule
