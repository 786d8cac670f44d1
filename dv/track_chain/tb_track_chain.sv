// Chain of cold and warm jobs through the normalizer, transform, arrays and selector, checked against the job model.
module tb_track_chain;
  import cm_pkg::*;
  import cm_jacobi_model_pkg::*;
  import cm_track_chain_pkg::*;

  parameter int unsigned N_ANT = 64;
  parameter int unsigned N_BEAM = 16;

  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 2 * MAC_ACC_W;
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int Dominant = (N_ANT == 16) ? 4 : 16;
  localparam int ColdSweeps = 8;
  localparam int Refresh = 256;  // P, warm jobs between cold ones
  localparam int JobLimit = 200_000;  // cycles a job may take before the bench gives up

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  logic                                            clk;
  logic                                            rst_n;
  logic                                            ctl_all_enable;
  logic                                            ctl_all_soft_reset;
  logic                                            seq_nrm_start;
  logic              [ SUBBAND_W-1:0]              seq_nrm_subband;
  logic signed       [          54:0]              seq_nrm_trace;
  logic              [           3:0]              seq_nrm_sweeps;
  logic                                            nrm_cov_rd_valid;
  logic              [ SUBBAND_W-1:0]              nrm_cov_rd_subband;
  logic              [           7:0]              nrm_cov_rd_word;
  logic              [   2*LANES-1:0][ LANE_W-1:0] cov_nrm_rd_data;
  logic                                            nrm_jac_load_valid;
  cm_jac_load_t                                    nrm_jac_load;
  logic                                            nrm_jac_start;
  logic              [           3:0]              nrm_jac_sweeps;
  logic                                            nrm_seq_done;
  logic signed       [           6:0]              nrm_seq_shift;
  logic                                            nrm_seq_no_energy;
  logic                                            nrm_ctl_quiet;
  logic                                            trk_ctl_quiet;
  logic                                            seq_trk_warm;
  logic              [ SUBBAND_W-1:0]              seq_trk_subband;
  logic              [           1:0]              seq_trk_sweeps;
  logic              [     N_ANT-1:0]              seq_trk_mask;
  logic signed       [TRK_ENERGY_W-1:0]            trk_sel_energy;
  logic                                            trk_jac_load_valid;
  cm_jac_load_t                                    trk_jac_load;
  logic                                            trk_jac_start;
  logic              [           3:0]              trk_jac_sweeps;
  logic                                            trk_jac_warm;
  logic                                            trk_eig_load_valid;
  logic              [           5:0]              trk_eig_load_row;
  cm_jac_cpx_t       [     N_ANT-1:0]              trk_eig_load_data;
  logic                                            seq_trk_wb_start;
  logic              [           5:0]              trk_eig_rd_row;
  cm_jac_cpx_t       [     N_ANT-1:0]              eig_trk_row;
  logic                                            trk_seq_wb_done;
  logic                                            jac_ctl_quiet;
  logic                                            jac_busy;
  logic                                            jac_sel_done;
  logic              [     N_ANT-1:0][JAC_A_W-1:0] jac_sel_diag;
  logic                                            jac_eig_start;
  logic                                            jac_eig_warm;
  logic                                            jac_eig_rot_valid;
  cm_jac_rot_t       [   N_ANT/2-1:0]              jac_eig_rot;
  logic                                            eig_jac_step_done;
  logic                                            eig_ctl_quiet;
  logic                                            seq_sel_start;
  logic              [ SUBBAND_W-1:0]              seq_sel_subband;
  logic                                            seq_sel_bank;
  logic              [           4:0]              seq_sel_n_beam;
  logic                                            seq_sel_write;
  logic              [ABS_SLOT_W-1:0]              seq_sel_abs_slot;
  logic signed       [           6:0]              seq_sel_shift;
  logic              [           3:0]              seq_sel_sweeps;
  logic                                            seq_sel_no_energy;
  logic                                            seq_sel_restart;
  logic                                            seq_sel_warm;
  logic              [TRK_COUNT_W-1:0]             seq_sel_count;
  logic              [TRK_CAPTURE_W-1:0]           seq_sel_capture_thr;
  logic                                            sel_seq_loss;
  logic              [     N_ANT-1:0]              sel_seq_mask;
  logic                                            sel_seq_done;
  logic              [           5:0]              sel_eig_rd_col;
  cm_jac_cpx_t       [     N_ANT-1:0]              eig_sel_col;
  logic                                            sel_ws_wr_valid;
  logic              [ SUBBAND_W-1:0]              sel_ws_wr_subband;
  logic                                            sel_ws_wr_bank;
  logic              [           3:0]              sel_ws_wr_beam;
  logic              [     N_ANT-1:0][  CPX_W-1:0] sel_ws_wr_weights;
  logic                                            sel_ctl_rpt_valid;
  logic                                            ctl_sel_rpt_ready;
  cm_report_header_t                               sel_ctl_rpt_header;
  logic              [     N_ANT-1:0][JAC_A_W-1:0] sel_ctl_rpt_eigen;
  logic                                            sel_ctl_quiet;

  cm_normalizer #(.N_ANT(N_ANT)) u_nrm (.*);

  cm_track #(
      .N_ANT(N_ANT)
  ) u_trk (
      .*,
      .nrm_trk_load_valid(nrm_jac_load_valid),
      .nrm_trk_load      (nrm_jac_load),
      .nrm_trk_start     (nrm_jac_start),
      .nrm_trk_sweeps    (nrm_jac_sweeps)
  );

  cm_jacobi_array #(
      .N_ANT(N_ANT)
  ) u_jac (
      .*,
      .nrm_jac_load_valid(trk_jac_load_valid),
      .nrm_jac_load      (trk_jac_load),
      .nrm_jac_start     (trk_jac_start),
      .nrm_jac_sweeps    (trk_jac_sweeps)
  );

  cm_eigvec_array #(.N_ANT(N_ANT)) u_eig (.*);

  cm_subspace_sel #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM)
  ) u_sel (
      .*
  );

  // Reset falls before the first clock edge, so a random start state is cleared
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  longint cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // AVERAGE OF THE JOB, READ WITH THE STORE'S TWO-CYCLE LATENCY
  // ---------------------------------------------------------------------------
  longint avg_re[ENTRIES];
  longint avg_im[ENTRIES];
  logic read_valid_s1;
  logic [7:0] read_word_s1;

  always @(posedge clk) begin
    read_valid_s1 <= nrm_cov_rd_valid;
    read_word_s1  <= nrm_cov_rd_word;
    if (read_valid_s1) begin
      for (int lane = 0; lane < 2 * LANES; lane++) begin
        int e;
        e = 16 * read_word_s1 + lane;
        if (e < ENTRIES)
          cov_nrm_rd_data[lane] <= {avg_im[e][MAC_ACC_W-1:0], avg_re[e][MAC_ACC_W-1:0]};
        else cov_nrm_rd_data[lane] <= {$urandom, $urandom, $urandom};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MONITORS
  // ---------------------------------------------------------------------------
  int errors;
  bit job_open;  // from the normalizer start to the Jacobi done
  bit wb_open;  // from the write-back start to its done
  int eig_loads;
  int row_loads[N_ANT];
  cm_jac_cpx_t [N_ANT-1:0] loaded_rows[N_ANT];
  int jac_starts;
  bit start_warm;
  int start_sweeps;
  longint start_cycle;
  longint jac_start_cycle;
  longint done_cycle;
  logic [5:0] rd_row_s1;
  logic [5:0] rd_row_s2;
  bit wb_read_s1;
  bit wb_read_s2;
  int row_reads[N_ANT];
  cm_jac_cpx_t [N_ANT-1:0] read_rows[N_ANT];
  int wb_dones;
  int nrm_dones;
  int jac_dones;
  int sel_dones;
  bit sel_loss;  // the selector's capture test, as it shows with its done
  logic [N_ANT-1:0] sel_mask;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $error("%s", text);
  endfunction

  always @(posedge clk) begin
    if (trk_eig_load_valid) begin
      if (!job_open) fail("eigenvector row load outside a job");
      eig_loads++;
      row_loads[trk_eig_load_row]++;
      loaded_rows[trk_eig_load_row] = trk_eig_load_data;
    end
    if (trk_jac_start) begin
      jac_starts++;
      start_warm = trk_jac_warm;
      start_sweeps = trk_jac_sweeps;
      jac_start_cycle = cycle;
    end
    if (jac_sel_done) begin
      done_cycle = cycle;
      jac_dones++;
    end
    if (nrm_seq_done) nrm_dones++;
    if (sel_seq_done) begin
      sel_dones++;
      sel_loss = sel_seq_loss;
      sel_mask = sel_seq_mask;
    end

    // Rows the transform reads back, taken as the array gives them
    rd_row_s1  <= trk_eig_rd_row;
    rd_row_s2  <= rd_row_s1;
    wb_read_s1 <= wb_open;
    wb_read_s2 <= wb_read_s1;
    if (wb_read_s2 && wb_open) begin
      row_reads[rd_row_s2]++;
      read_rows[rd_row_s2] = eig_trk_row;
    end
    if (trk_seq_wb_done) begin
      if (!wb_open) fail("write-back done without a write-back");
      wb_dones++;
    end
  end

  // ---------------------------------------------------------------------------
  // SEQUENCER STAND-IN AND SCOREBOARD
  // ---------------------------------------------------------------------------
  cm_jacobi_job model[SUBBAND_MAX];
  longint store_re[SUBBAND_MAX][][];  // V of each subband as the store should hold it
  longint store_im[SUBBAND_MAX][][];
  bit vvalid[SUBBAND_MAX];
  int count[SUBBAND_MAX];
  logic [N_ANT-1:0] stored_mask[SUBBAND_MAX];  // capture mask and count of the last write-back
  int stored_count[SUBBAND_MAX];
  int threshold;
  real worst_ratio;  // smallest E_prev / E_best of a warm job that was not replaced
  int dump_fd;
  int jobs_checked;
  longint warm_cycles[int];  // start to done of a warm job, by sweep count

  task automatic tick();
    @(negedge clk);
  endtask

  // Pulses are counted by the monitors, so a wait cannot miss one that came early
  task automatic wait_count(ref int counter, input int target, input string what);
    for (int wait_cycles = 0; counter < target; wait_cycles++) begin
      if (wait_cycles >= JobLimit) $fatal(1, "no %s within %0d cycles", what, JobLimit);
      tick();
    end
  endtask

  // E_prev of a warm job: the A0 diagonal at the stored mask, with A0 formed from the job's normalized
  // average and the stored V by the transform model
  function automatic longint capture_prev(cm_jacobi_job job, int s);
    logic [63:0] rn[];
    logic [63:0] a0[];
    longint sum = 0;
    job.normalizer.normalize(N_ANT, job.average.avg_re, job.average.avg_im, job.trace, rn);
    cm_track_model::transform(N_ANT, rn, store_re[s], store_im[s], a0);
    for (int p = 0; p < N_ANT; p++) if (stored_mask[s][p]) sum += longint'($signed(a0[p*N_ANT+p][63:32]));
    return sum;
  endfunction

  // E_best: the stored count of the largest eigenvalues in the model's sorted order
  function automatic longint capture_best(cm_jacobi_job job, int m);
    longint sum = 0;
    for (int k = 0; k < m; k++) sum += longint'($signed(job.selector.eigenvalues[k]));
    return sum;
  endfunction

  // One job of subband s on the average acc. Returns the tracking loss the selector reported.
  task automatic run_job(int s, int sweeps, longint acc_re[], longint acc_im[], string name,
                         real move_deg, output bit loss);
    cm_jacobi_job job = model[s];
    bit warm = vvalid[s] && (count[s] < Refresh);
    longint trace = 0;
    logic [31:0] written[N_BEAM][N_ANT];
    bit beam_written[N_BEAM];
    int writes = 0;
    logic [31:0] diag_seen[];
    logic [63:0] v_seen[];
    logic [63:0] rn[];
    bit no_energy;
    int bad = 0;
    int nrm_target = nrm_dones + 1;
    int jac_target = jac_dones + 1;
    int sel_target;
    longint e_prev = 0;
    longint e_best = 0;
    bit expected_loss;
    logic [N_ANT-1:0] expected_mask;

    // Expected results, with the capture test computed here as well as by the job model
    if (warm) job.run_warm(acc_re, acc_im, 0, sweeps, Dominant, threshold, store_re[s], store_im[s]);
    else job.run(acc_re, acc_im, 0, ColdSweeps, Dominant);
    foreach (job.jacobi.errors[i]) fail($sformatf("%s: model: %s", name, job.jacobi.errors[i]));
    foreach (job.errors[i]) fail($sformatf("%s: model: %s", name, job.errors[i]));
    if (warm) begin
      e_prev = capture_prev(job, s);
      e_best = capture_best(job, stored_count[s]);
    end
    expected_loss = warm && !job.normalizer.no_energy && (e_prev * 256 < e_best * threshold);
    if (warm && (job.e_prev != e_prev || job.e_best != e_best || job.loss != expected_loss))
      fail($sformatf("%s: job model E_prev %0d, E_best %0d, loss %0d, bench %0d, %0d, %0d", name, job.e_prev,
                     job.e_best, job.loss, e_prev, e_best, expected_loss));
    expected_mask = '0;
    for (int b = 0; b < Dominant; b++) expected_mask[job.selector.order[b]] = 1'b1;

    for (int r = 0; r < N_ANT; r++) trace += acc_re[cm_jacobi_average::index(N_ANT, r, r)];
    foreach (avg_re[e]) begin
      avg_re[e] = acc_re[e];
      avg_im[e] = acc_im[e];
    end

    // Load and decomposition
    eig_loads = 0;
    foreach (row_loads[r]) row_loads[r] = 0;
    jac_starts = 0;
    done_cycle = -1;
    seq_trk_warm = warm;
    seq_trk_subband = SUBBAND_W'(s);
    seq_trk_sweeps = 2'(sweeps);
    seq_trk_mask = stored_mask[s];
    seq_nrm_subband = SUBBAND_W'(s);
    seq_nrm_trace = 55'(trace);
    seq_nrm_sweeps = 4'(ColdSweeps);
    seq_nrm_start = 1'b1;
    job_open = 1'b1;
    start_cycle = cycle + 1;
    tick();
    seq_nrm_start = 1'b0;
    wait_count(nrm_dones, nrm_target, "normalizer done");
    no_energy = nrm_seq_no_energy;
    seq_sel_shift = nrm_seq_shift;
    seq_sel_no_energy = nrm_seq_no_energy;
    wait_count(jac_dones, jac_target, "Jacobi done");
    job_open = 1'b0;
    seq_trk_warm = 1'b0;

    if (no_energy != job.normalizer.no_energy)
      fail($sformatf("%s: no-energy flag %0d", name, no_energy));
    if (jac_starts != 1 || start_warm != warm || start_sweeps != (warm ? sweeps : ColdSweeps))
      fail($sformatf(
           "%s: %0d Jacobi starts, warm %0d, %0d sweeps", name, jac_starts, start_warm, start_sweeps
           ));
    if (warm && longint'(trk_sel_energy) != e_prev)
      fail($sformatf("%s: E_prev %0d from the transform, expected %0d", name, trk_sel_energy, e_prev));
    if (warm) begin
      for (int r = 0; r < N_ANT; r++) begin
        if (row_loads[r] != 1)
          fail($sformatf("%s: V row %0d loaded %0d times", name, r, row_loads[r]));
        for (int c = 0; c < N_ANT; c++) begin
          if (loaded_rows[r][c].re != 32'(store_re[s][r][c]) ||
              loaded_rows[r][c].im != 32'(store_im[s][r][c])) begin
            bad++;
            if (bad <= 4)
              fail($sformatf("%s: loaded V[%0d][%0d] differs from the stored V", name, r, c));
          end
        end
      end
      if (warm_cycles.exists(sweeps) && warm_cycles[sweeps] != done_cycle - start_cycle)
        fail($sformatf(
             "%s: warm job took %0d cycles, an earlier one %0d",
             name,
             done_cycle - start_cycle,
             warm_cycles[sweeps]
             ));
      warm_cycles[sweeps] = done_cycle - start_cycle;
    end else if (eig_loads != 0)
      fail($sformatf("%s: %0d V rows loaded in a cold job", name, eig_loads));

    diag_seen = new[N_ANT];
    for (int p = 0; p < N_ANT; p++) begin
      diag_seen[p] = jac_sel_diag[p];
      if (jac_sel_diag[p] !== 32'(job.jacobi.diag_word(p))) begin
        bad++;
        if (bad <= 8)
          fail($sformatf(
               "%s: diagonal %0d is %08x, model %08x",
               name,
               p,
               jac_sel_diag[p],
               32'(job.jacobi.diag_word(
                   p
               ))
               ));
      end
    end

    // Selection
    seq_sel_subband = SUBBAND_W'(s);
    seq_sel_bank = 1'b0;
    seq_sel_n_beam = 5'(Dominant);
    seq_sel_write = !no_energy;
    seq_sel_abs_slot = 16'(jobs_checked);
    seq_sel_sweeps = 4'(warm ? sweeps : ColdSweeps);
    seq_sel_restart = job.restart;
    seq_sel_warm = warm;
    seq_sel_count = TRK_COUNT_W'(stored_count[s]);
    seq_sel_capture_thr = TRK_CAPTURE_W'(threshold);
    seq_sel_start = 1'b1;
    sel_target = sel_dones + 1;
    tick();
    seq_sel_start = 1'b0;
    foreach (beam_written[b]) beam_written[b] = 1'b0;
    while (!sel_ctl_rpt_valid) begin
      if (sel_ws_wr_valid) begin
        writes++;
        if (sel_ws_wr_subband != SUBBAND_W'(s))
          fail($sformatf("%s: weights of subband %0d", name, sel_ws_wr_subband));
        if (32'(sel_ws_wr_beam) < N_BEAM) begin
          beam_written[sel_ws_wr_beam] = 1'b1;
          for (int a = 0; a < N_ANT; a++) written[sel_ws_wr_beam][a] = sel_ws_wr_weights[a];
        end
      end
      tick();
    end
    for (int k = 0; k < N_ANT; k++) begin
      if (sel_ctl_rpt_eigen[k] !== job.selector.eigenvalues[k]) begin
        bad++;
        if (bad <= 12)
          fail($sformatf(
               "%s: eigenvalue %0d reported %08x, model %08x",
               name,
               k,
               sel_ctl_rpt_eigen[k],
               job.selector.eigenvalues[k]
               ));
      end
    end
    ctl_sel_rpt_ready = 1'b1;
    tick();
    ctl_sel_rpt_ready = 1'b0;
    wait_count(sel_dones, sel_target, "selector done");
    loss = sel_loss;
    if (loss != expected_loss)
      fail($sformatf("%s: loss %0d, expected %0d from E_prev %0d and E_best %0d", name, loss, expected_loss,
                     e_prev, e_best));
    if (sel_ctl_rpt_header.track_loss !== expected_loss)
      fail($sformatf("%s: report track_loss %0d, expected %0d", name, sel_ctl_rpt_header.track_loss, expected_loss));
    if (!no_energy && sel_mask !== expected_mask)
      fail($sformatf("%s: selector mask %h, expected %h", name, sel_mask, expected_mask));
    if (writes != (no_energy ? 0 : Dominant)) fail($sformatf("%s: %0d beam writes", name, writes));
    for (int b = 0; b < Dominant && !no_energy; b++) begin
      for (int a = 0; a < N_ANT; a++) begin
        if (!beam_written[b] || written[b][a] !== job.selector.weights[b][a]) begin
          bad++;
          if (bad <= 16)
            fail($sformatf(
                 "%s: beam %0d antenna %0d weight %08x, model %08x",
                 name,
                 b,
                 a,
                 written[b][a],
                 job.selector.weights[b][a]
                 ));
        end
      end
    end

    // Write-back of the whole V; a no-energy job writes nothing and keeps the flag
    v_seen = new[N_ANT * N_ANT];
    if (!no_energy) begin
      foreach (row_reads[r]) row_reads[r] = 0;
      wb_dones = 0;
      seq_trk_wb_start = 1'b1;
      wb_open = 1'b1;
      tick();
      seq_trk_wb_start = 1'b0;
      wait_count(wb_dones, 1, "write-back done");
      tick();
      wb_open = 1'b0;
      if (wb_dones != 1) fail($sformatf("%s: %0d write-back done pulses", name, wb_dones));
      for (int r = 0; r < N_ANT; r++) begin
        if (row_reads[r] == 0) fail($sformatf("%s: V row %0d never read back", name, r));
        for (int c = 0; c < N_ANT; c++) begin
          v_seen[r*N_ANT+c] = {read_rows[r][c].re, read_rows[r][c].im};
          if (v_seen[r*N_ANT+c] !== job.jacobi.v_word(r, c)) begin
            bad++;
            if (bad <= 20)
              fail($sformatf(
                   "%s: V[%0d][%0d] is %016x, model %016x",
                   name,
                   r,
                   c,
                   v_seen[r*N_ANT+c],
                   job.jacobi.v_word(
                       r, c
                   )
                   ));
          end
        end
      end
      store_re[s] = job.jacobi.v_re;
      store_im[s] = job.jacobi.v_im;
      stored_mask[s] = expected_mask;
      stored_count[s] = Dominant;
      vvalid[s]   = !loss;
    end
    count[s] = warm ? count[s] + 1 : 0;
    if (bad != 0) fail($sformatf("%s: %0d words differ from the model", name, bad));

    if (dump_fd != 0 && !no_energy) begin
      job.normalizer.normalize(N_ANT, job.average.avg_re, job.average.avg_im, job.trace, rn);
      dump_job(dump_fd, name, N_ANT, Dominant, warm ? sweeps : ColdSweeps, warm, loss, move_deg, rn,
               diag_seen, v_seen);
    end
    $display("%s: %s job of %0d sweeps, %0d cycles to the Jacobi start, %0d to its done, loss %0d, capture %.5f",
             name, warm ? "warm" : "cold", warm ? sweeps : ColdSweeps, jac_start_cycle - start_cycle,
             done_cycle - start_cycle, loss, (e_best != 0) ? real'(e_prev) / real'(e_best) : 1.0);
    if (warm && move_deg != 0.0 && e_best != 0 && real'(e_prev) / real'(e_best) < worst_ratio)
      worst_ratio = real'(e_prev) / real'(e_best);
    jobs_checked++;
    tick();
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    cm_track_channel channel;
    longint acc_re[];
    longint acc_im[];
    bit loss;
    automatic string seed = "chain_hazel";
    automatic string floor_kind = "flat";
    automatic string dump_path = "";
    automatic int occasions = 8;
    automatic int sweeps = 1;
    automatic int replace_at = 0;  // occasion whose channel is replaced, 0 for none
    automatic int subband = 1;
    automatic real move_deg = 0.5;
    automatic int snapshots = 0;  // of a sample floor, 8 N unless given
    int expected_jobs;

    void'($value$plusargs("seed=%s", seed));
    void'($value$plusargs("floor=%s", floor_kind));
    void'($value$plusargs("dump=%s", dump_path));
    void'($value$plusargs("occasions=%d", occasions));
    void'($value$plusargs("sweeps=%d", sweeps));
    void'($value$plusargs("replace=%d", replace_at));
    void'($value$plusargs("subband=%d", subband));
    void'($value$plusargs("move=%f", move_deg));
    void'($value$plusargs("snapshots=%d", snapshots));
    threshold = int'(TRK_CAPTURE_RESET);
    void'($value$plusargs("threshold=%d", threshold));
    if (floor_kind != "flat" && floor_kind != "sample") $fatal(1, "floor must be flat or sample");
    if (sweeps < 1 || sweeps > 3) $fatal(1, "warm sweeps must be 1 to 3");

    errors = 0;
    jobs_checked = 0;
    cycle = 0;
    job_open = 1'b0;
    wb_open = 1'b0;
    dump_fd = 0;
    if (dump_path != "") begin
      dump_fd = $fopen(dump_path, "w");
      if (dump_fd == 0) $fatal(1, "cannot open %s", dump_path);
    end
    foreach (model[s]) begin
      model[s]  = new(N_ANT, N_BEAM);
      vvalid[s] = 1'b0;
      count[s]  = 0;
      stored_mask[s] = '0;
      stored_count[s] = 0;
    end
    channel = new(N_ANT, Dominant, floor_kind == "sample", seed, 27.0, snapshots);

    rst_n   = 1'b1;
    #1;
    rst_n = 1'b0;
    ctl_all_enable = 1'b1;
    ctl_all_soft_reset = 1'b0;
    seq_nrm_start = 1'b0;
    seq_nrm_subband = '0;
    seq_nrm_trace = '0;
    seq_nrm_sweeps = '0;
    seq_trk_warm = 1'b0;
    seq_trk_subband = '0;
    seq_trk_sweeps = '0;
    seq_trk_wb_start = 1'b0;
    seq_trk_mask = '0;
    worst_ratio = 1.0;
    seq_sel_start = 1'b0;
    seq_sel_subband = '0;
    seq_sel_bank = 1'b0;
    seq_sel_n_beam = '0;
    seq_sel_write = 1'b0;
    seq_sel_abs_slot = '0;
    seq_sel_shift = '0;
    seq_sel_sweeps = '0;
    seq_sel_no_energy = 1'b0;
    seq_sel_restart = 1'b0;
    seq_sel_warm = 1'b0;
    seq_sel_count = '0;
    seq_sel_capture_thr = '0;
    ctl_sel_rpt_ready = 1'b0;
    repeat (4) tick();
    rst_n = 1'b1;
    repeat (2) tick();

    // One cold job, then a warm job on every move of the channel
    for (int occasion = 0; occasion <= occasions; occasion++) begin
      automatic string name = $sformatf("%s_%0d", seed, occasion);
      automatic bit replaced = (replace_at != 0 && occasion == replace_at);
      automatic bit expect_warm = vvalid[subband] && count[subband] < Refresh;
      if (occasion != 0) begin
        if (replaced) channel.replace();
        else channel.move(move_deg);
      end
      channel.average(acc_re, acc_im);
      run_job(subband, sweeps, acc_re, acc_im, name, replaced ? 0.0 : move_deg, loss);
      if (occasion == 0 && expect_warm) fail("first job was warm");
      if (occasion != 0 && !expect_warm && (replace_at == 0 || occasion != replace_at + 1))
        fail($sformatf("%s: cold job on a tracked channel", name));
      if (replace_at != 0 && occasion == replace_at + 1 && expect_warm)
        fail($sformatf("%s: warm job right after the tracking loss", name));
      if (replaced && !loss) fail($sformatf("%s: replaced channel not flagged", name));
      if (!replaced && loss)
        fail($sformatf("%s: tracking loss on a channel that moved by %.2f deg", name, move_deg));
    end

    // A job after the replacement must have been cold, and the one after it warm again
    if (replace_at != 0 && occasions > replace_at && vvalid[subband] != 1'b1)
      fail("V not valid after the cold job that followed the loss");

    $display("smallest capture ratio of a moved channel %.5f, threshold %0d/256", worst_ratio, threshold);
    expected_jobs = occasions + 1;
    if (dump_fd != 0) $fclose(dump_fd);
    foreach (warm_cycles[s])
    $display(
        "warm job of %0d sweeps: %0d cycles from the normalizer start to the Jacobi done",
        s,
        warm_cycles[s]
    );
    if (jobs_checked != expected_jobs)
      fail($sformatf("%0d jobs checked of %0d", jobs_checked, expected_jobs));
    if (errors != 0) begin
      $display("TEST FAILED tb_track_chain errors=%0d", errors);
      $fatal(1, "tb_track_chain FAILED: %0d errors", errors);
    end
    $display("TEST PASSED tb_track_chain checks=%0d", jobs_checked);
    $finish;
  end

endmodule
