// Driver, scoreboard and test sequences of the Jacobi core testbench.
package cm_jacobi_tb_pkg;
  import cm_pkg::*;
  import cm_jacobi_model_pkg::*;

  // Cycle counts of the array section of the specification
  localparam int DiagLatency = 32;
  localparam int StepCycles = DiagLatency + 31;
  localparam int StepBudget = 72;
  localparam int JobBudget64 = 36_288;  // eight sweeps at 64 antennas
  localparam int DoneOffset = 14;
  localparam int FirstStrobe = 1 + DiagLatency + 5;
  localparam int ReadLatency = 2;
  localparam int CaptureReset = int'(TRK_CAPTURE_RESET);  // capture threshold over 256
  // Longer than the checker's idle window after the last eigenvector step
  localparam int RowLoadGap = 80;

  // ---------------------------------------------------------------------------
  // TEST CASE
  // ---------------------------------------------------------------------------
  class cm_jacobi_case;
    string name;
    int n;
    int dominant;
    bit stress;  // not a covariance: no accuracy check, no invariant bounds
    logic [63:0] words[];

    function new(string name, int n, int dominant);
      this.name = name;
      this.n = n;
      this.dominant = dominant;
      words = new[n * n];
    endfunction

    // Hermitian stress matrix: full-range and extreme entries, no normalization
    function void randomize_stress();
      for (int r = 0; r < n; r++) begin
        for (int c = r; c < n; c++) begin
          logic [31:0] re = pick();
          logic [31:0] im = (r == c) ? 32'd0 : pick();
          logic [31:0] neg_im = (im == 32'h8000_0000) ? 32'h7fff_ffff : -im;
          words[r*n+c] = {re, im};
          words[c*n+r] = {re, neg_im};
        end
      end
    endfunction

    static function logic [31:0] pick();
      case ($urandom_range(
          7
      ))
        0: return 32'h8000_0000;
        1: return 32'h7fff_ffff;
        2: return 32'd0;
        3: return 32'($urandom_range(255)) - 32'd128;
        default: return $urandom();
      endcase
    endfunction

    function logic [63:0] entry(int row, int col);
      return words[row*n+col];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  class cm_jacobi_env #(
      int unsigned N_ANT = 64
  );
    virtual cm_jacobi_if #(N_ANT) vif;
    cm_jacobi_model model;

    int errors;
    int error_prints;
    int jobs_checked;
    int dump_fd;
    bit follow_dut;  // adopt the array's rotations so that update faults show apart from the diagonal
    longint job_cycles[int];  // per sweep count, first job seen

    // Monitor state of the running job
    bit job_open;
    int job_sweeps;
    longint start_cycle;
    longint done_cycle;
    longint last_strobe;
    longint last_step_done;
    int strobes;
    int step_dones;
    int rotation_mismatches;
    bit soft_reset_seen;
    bit job_warm;
    int warm_jobs;

    // Capture test of the last warm job, from the loaded A0 and the model's final diagonal
    longint capture_prev;
    longint capture_best;
    bit capture_loss;
    int loss_flagged;

    function new(virtual cm_jacobi_if #(N_ANT) vif);
      this.vif = vif;
      model = new(N_ANT);
      dump_fd = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (error_prints < 40) begin
        error_prints++;
        $error("%s", text);
      end
    endfunction

    // -------------------------------------------------------------------------
    // PIN LEVEL
    // -------------------------------------------------------------------------
    task automatic tick();
      @(negedge vif.clk);
    endtask

    task automatic idle_inputs();
      vif.nrm_jac_load_valid = 1'b0;
      vif.nrm_jac_load = '0;
      vif.nrm_jac_start = 1'b0;
      vif.nrm_jac_sweeps = '0;
      vif.sel_eig_rd_col = '0;
      vif.trk_jac_warm = 1'b0;
      vif.trk_eig_load_valid = 1'b0;
      vif.trk_eig_load_row = '0;
      vif.trk_eig_load_data = '0;
      vif.trk_eig_rd_row = '0;
    endtask

    task automatic reset();
      vif.rst_n = 1'b0;
      vif.ctl_all_enable = 1'b0;
      vif.ctl_all_soft_reset = 1'b0;
      idle_inputs();
      repeat (5) tick();
      vif.rst_n = 1'b1;
      tick();
      vif.ctl_all_enable = 1'b1;
      tick();
    endtask

    function cm_jac_cpx_t random_cpx();
      cm_jac_cpx_t value;
      value.re = $urandom();
      value.im = $urandom();
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // LOAD
    // -------------------------------------------------------------------------
    // Decoy beats come first and are overwritten, lanes below the diagonal and
    // the diagonal imaginary parts carry noise, and the real beats arrive in a
    // random order with random gaps.
    task automatic load(cm_jacobi_case job);
      cm_jac_load_t beats[$];
      int groups = N_ANT / JAC_BLOCK;

      for (int decoy = 0; decoy < 8; decoy++) begin
        cm_jac_load_t beat;
        beat.row = 6'($urandom_range(N_ANT - 1));
        beat.col_group = 3'($urandom_range(groups - 1));
        foreach (beat.entry[l]) beat.entry[l] = random_cpx();
        drive_beat(beat);
      end

      for (int row = 0; row < N_ANT; row++) begin
        for (int group = row / JAC_BLOCK; group < groups; group++) begin
          cm_jac_load_t beat;
          beat.row = 6'(row);
          beat.col_group = 3'(group);
          for (int l = 0; l < JAC_LOAD_LANES; l++) begin
            int col = group * JAC_BLOCK + l;
            if (col < row) beat.entry[l] = random_cpx();
            else beat.entry[l] = job.entry(row, col);
            if (col == row) beat.entry[l].im = $urandom();
          end
          beats.push_back(beat);
        end
      end
      beats.shuffle();
      foreach (beats[i]) drive_beat(beats[i]);

      // Beats outside a 16-antenna matrix must not alias into it
      if (N_ANT == 16) begin
        cm_jac_load_t beat;
        foreach (beat.entry[l]) beat.entry[l] = random_cpx();
        beat.row = 6'(16 + $urandom_range(47));
        beat.col_group = 3'($urandom_range(1));
        drive_beat(beat);
        beat.row = 6'($urandom_range(15));
        beat.col_group = 3'(2 + $urandom_range(5));
        drive_beat(beat);
      end
    endtask

    task automatic drive_beat(cm_jac_load_t beat);
      vif.nrm_jac_load_valid = 1'b1;
      vif.nrm_jac_load = beat;
      tick();
      vif.nrm_jac_load_valid = 1'b0;
      vif.nrm_jac_load = '0;
      if ($urandom_range(3) == 0) repeat ($urandom_range(1, 3)) tick();
    endtask

    // -------------------------------------------------------------------------
    // JOB
    // -------------------------------------------------------------------------
    // With reload clear the job starts on the entries the array still holds
    task automatic run_job(cm_jacobi_case job, int sweeps, bit reload = 1'b1);
      logic [63:0] words[] = job.words;

      if (!reload) model.held_words(words);
      model.load(words);
      model.bounds_apply = !job.stress;
      begin_job(sweeps);
      if (reload) load(job);
      vif.nrm_jac_start = 1'b1;
      vif.nrm_jac_sweeps = 4'(sweeps);
      start_cycle = vif.cycle;
      job_open = 1'b1;
      tick();
      vif.nrm_jac_start  = 1'b0;
      vif.nrm_jac_sweeps = '0;

      // Beats and a second start while busy must be ignored. The inner fork
      // keeps the disable away from the monitor.
      fork
        begin
          fork
            disturb_busy_array(sweeps);
          join_none
          wait_done(sweeps);
          disable fork;
        end
      join
      idle_inputs();
      check_counts(job, sweeps);
      check_results(job, sweeps, reload && !job.stress);
      jobs_checked++;
    endtask

    function void begin_job(int sweeps);
      job_sweeps = sweeps;
      done_cycle = -1;
      last_strobe = -1;
      last_step_done = -1;
      strobes = 0;
      step_dones = 0;
      rotation_mismatches = 0;
      job_warm = 1'b0;
    endfunction

    task automatic disturb_busy_array(int sweeps);
      longint quiet_from = start_cycle + longint'(sweeps) * (N_ANT - 1) * StepCycles - 200;
      repeat (40) tick();
      while (vif.cycle < quiet_from) begin
        cm_jac_load_t beat;
        beat.row = 6'($urandom_range(N_ANT - 1));
        beat.col_group = 3'($urandom_range(N_ANT / JAC_BLOCK - 1));
        foreach (beat.entry[l]) beat.entry[l] = random_cpx();
        vif.nrm_jac_load_valid = 1'b1;
        vif.nrm_jac_load = beat;
        if ($urandom_range(7) == 0) begin
          vif.nrm_jac_start  = 1'b1;
          vif.nrm_jac_sweeps = 4'($urandom_range(4, 10));
        end
        tick();
        idle_inputs();
        for (int gap = $urandom_range(100, 3000); gap > 0 && vif.cycle < quiet_from; gap--) tick();
      end
    endtask

    task automatic wait_done(int sweeps);
      longint limit = vif.cycle + longint'(sweeps) * (N_ANT - 1) * StepBudget + 1000;
      while (done_cycle < 0 && vif.cycle < limit) tick();
      if (done_cycle < 0)
        fail($sformatf(
             "no done within %0d cycles of the start (%0d strobes, %0d eigenvector steps, busy %b)",
             limit - start_cycle,
             strobes,
             step_dones,
             vif.jac_busy
             ));
      tick();
    endtask

    // -------------------------------------------------------------------------
    // MONITOR
    // -------------------------------------------------------------------------
    // Samples on the rising edge, half a cycle after the inputs were driven,
    // and keeps the model in step with the array.
    task automatic monitor();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) continue;

        if (vif.jac_eig_rot_valid) on_strobe();
        if (vif.eig_jac_step_done) begin
          step_dones++;
          last_step_done = vif.cycle;
        end
        if (vif.jac_eig_start && !(job_open && vif.cycle == start_cycle + 1))
          fail($sformatf(
               "jac_eig_start in cycle %0d, start was in cycle %0d", vif.cycle, start_cycle));
        if (job_open && vif.cycle == start_cycle + 1 && !vif.jac_eig_start)
          fail("jac_eig_start missing in the cycle after the start");
        if (job_open && vif.cycle == start_cycle + 1 && vif.jac_eig_warm !== job_warm)
          fail($sformatf(
               "jac_eig_warm is %b with the start of a job of warm %b", vif.jac_eig_warm, job_warm
               ));

        if (job_open && vif.cycle > start_cycle && done_cycle < 0 && !vif.jac_busy)
          fail($sformatf("jac_busy low in cycle %0d before done", vif.cycle - start_cycle));
        if (vif.jac_sel_done) begin
          if (!job_open || done_cycle >= 0) fail("jac_sel_done without a running job");
          else if (!vif.jac_busy) fail("jac_busy low in the cycle of jac_sel_done");
          done_cycle = vif.cycle;
          job_open   = 1'b0;
        end else if (!job_open && vif.jac_busy && !soft_reset_seen)
          fail($sformatf("jac_busy high in cycle %0d without a job", vif.cycle));

        if (!vif.ctl_all_soft_reset && !soft_reset_seen && (vif.jac_ctl_quiet || vif.eig_ctl_quiet))
          fail($sformatf("quiet output high in cycle %0d without a soft reset", vif.cycle));

        // Outputs of the soft-reset cycle itself still belong to the job
        soft_reset_seen = vif.ctl_all_soft_reset;
        if (vif.ctl_all_soft_reset) job_open = 1'b0;
      end
    endtask

    function void on_strobe();
      int step_in_sweep;
      if (!job_open) begin
        fail("jac_eig_rot_valid without a running job");
        return;
      end
      if (strobes == 0 && vif.cycle - start_cycle != FirstStrobe)
        fail($sformatf(
             "first rotation strobe %0d cycles after the start, expected %0d",
             vif.cycle - start_cycle,
             FirstStrobe
             ));
      if (strobes > 0 && vif.cycle - last_strobe != StepCycles)
        fail($sformatf(
             "step %0d took %0d cycles, expected %0d", strobes, vif.cycle - last_strobe, StepCycles
             ));
      if (strobes >= job_sweeps * (N_ANT - 1)) begin
        fail("more rotation strobes than steps");
        return;
      end
      last_strobe   = vif.cycle;

      step_in_sweep = strobes % (N_ANT - 1);
      if (step_in_sweep == 0) model.begin_sweep();
      model.compute_rotations();
      for (int k = 0; k < N_ANT / 2; k++) begin
        cm_jac_rot_t seen = vif.jac_eig_rot[k];
        longint seen_c = cm_jacobi_fixed::sign_extend(longint'(seen.c), JAC_C_W);
        longint seen_g_re = cm_jacobi_fixed::sign_extend(longint'(seen.g_re), JAC_C_W);
        longint seen_g_im = cm_jacobi_fixed::sign_extend(longint'(seen.g_im), JAC_C_W);
        if (seen_c != model.rot_c[k] || seen_g_re != model.rot_g_re[k]
            || seen_g_im != model.rot_g_im[k]) begin
          rotation_mismatches++;
          if (rotation_mismatches <= 4)
            fail($sformatf(
                 "step %0d pair %0d: rotation (%0d, %0d, %0d), model (%0d, %0d, %0d) from a=%0d d=%0d b=(%0d, %0d)",
                 strobes,
                 k,
                 seen_c,
                 seen_g_re,
                 seen_g_im,
                 model.rot_c[k],
                 model.rot_g_re[k],
                 model.rot_g_im[k],
                 model.a_re[2*k][2*k],
                 model.a_re[2*k+1][2*k+1],
                 model.a_re[2*k][2*k+1],
                 model.a_im[2*k][2*k+1]
                 ));
          if (follow_dut) begin
            model.rot_c[k] = seen_c;
            model.rot_g_re[k] = seen_g_re;
            model.rot_g_im[k] = seen_g_im;
          end
        end
      end
      model.apply_step(step_in_sweep);
      if (step_in_sweep == N_ANT - 2) model.check_sweep(strobes / (N_ANT - 1));
      strobes++;
    endfunction

    // -------------------------------------------------------------------------
    // CHECKS
    // -------------------------------------------------------------------------
    function void check_counts(cm_jacobi_case job, int sweeps);
      longint expected = longint'(sweeps) * (N_ANT - 1) * StepCycles + DoneOffset;
      longint measured = done_cycle - start_cycle;
      if (done_cycle < 0) return;

      if (strobes != sweeps * (N_ANT - 1))
        fail($sformatf(
             "%s: %0d rotation strobes, expected %0d", job.name, strobes, sweeps * (N_ANT - 1)));
      if (step_dones != sweeps * (N_ANT - 1))
        fail($sformatf(
             "%s: %0d eigenvector step pulses, expected %0d",
             job.name,
             step_dones,
             sweeps * (N_ANT - 1)
             ));
      if (done_cycle != last_step_done + 1)
        fail($sformatf(
             "%s: done %0d cycles after the last eigenvector step",
             job.name,
             done_cycle - last_step_done
             ));
      if (measured != expected)
        fail($sformatf("%s: job took %0d cycles, expected %0d", job.name, measured, expected));
      if (StepCycles > StepBudget)
        fail($sformatf("step of %0d cycles over the budget", StepCycles));
      if (N_ANT == 64 && sweeps == 8 && measured > JobBudget64)
        fail($sformatf(
             "%s: eight sweeps took %0d cycles, budget %0d", job.name, measured, JobBudget64));
      if (job_cycles.exists(sweeps) && job_cycles[sweeps] != measured)
        fail($sformatf(
             "%s: job took %0d cycles, an earlier matrix took %0d",
             job.name,
             measured,
             job_cycles[sweeps]
             ));
      else job_cycles[sweeps] = measured;
      $display("%s S=%0d: job %0d cycles, step %0d cycles, %0d steps, %0d saturations", job.name,
               sweeps, measured, StepCycles, strobes, model.saturations);
    endfunction

    task automatic check_results(cm_jacobi_case job, int sweeps, bit dump_ok);
      logic [63:0] v_seen[];
      logic [63:0] v_rows[];
      int order[];
      int diag_bad = 0;
      int v_bad = 0;
      int row_bad = 0;

      foreach (model.errors[i]) fail($sformatf("%s: %s", job.name, model.errors[i]));
      if (rotation_mismatches != 0)
        fail($sformatf("%s S=%0d: %0d rotation mismatches", job.name, sweeps, rotation_mismatches));

      for (int p = 0; p < N_ANT; p++) begin
        logic [31:0] expected = 32'(model.diag_word(p));
        if (vif.jac_sel_diag[p] !== expected) begin
          diag_bad++;
          if (diag_bad <= 4)
            fail($sformatf(
                 "%s S=%0d: diagonal %0d is %08x, model %08x",
                 job.name,
                 sweeps,
                 p,
                 vif.jac_sel_diag[p],
                 expected
                 ));
        end
      end

      // Column reads in a random order, one a cycle, data two cycles later. The
      // rows are read at the same time, in order.
      v_seen = new[N_ANT * N_ANT];
      v_rows = new[N_ANT * N_ANT];
      order  = new[N_ANT];
      foreach (order[i]) order[i] = i;
      order.shuffle();
      for (int slot = 0; slot < N_ANT + ReadLatency; slot++) begin
        if (slot < N_ANT) begin
          vif.sel_eig_rd_col = 6'(order[slot]);
          vif.trk_eig_rd_row = 6'(slot);
        end
        tick();
        if (slot >= ReadLatency - 1 && slot - (ReadLatency - 1) < N_ANT) begin
          int read_col = order[slot-(ReadLatency-1)];
          int read_row = slot - (ReadLatency - 1);
          for (int r = 0; r < N_ANT; r++) v_seen[r*N_ANT+read_col] = vif.eig_sel_col[r];
          for (int c = 0; c < N_ANT; c++) v_rows[read_row*N_ANT+c] = vif.eig_trk_row[c];
        end
      end

      // The diagonal must still hold after the reads
      for (int p = 0; p < N_ANT; p++) begin
        if (vif.jac_sel_diag[p] !== 32'(model.diag_word(p))) begin
          fail($sformatf(
               "%s S=%0d: diagonal %0d changed during the column reads", job.name, sweeps, p));
          break;
        end
      end
      for (int r = 0; r < N_ANT; r++) begin
        for (int col = 0; col < N_ANT; col++) begin
          if (v_seen[r*N_ANT+col] !== model.v_word(r, col)) begin
            v_bad++;
            if (v_bad <= 4)
              fail($sformatf(
                   "%s S=%0d: V[%0d][%0d] is %016x, model %016x",
                   job.name,
                   sweeps,
                   r,
                   col,
                   v_seen[r*N_ANT+col],
                   model.v_word(
                       r, col
                   )
                   ));
          end
        end
      end
      if (diag_bad + v_bad != 0)
        fail($sformatf(
             "%s S=%0d: %0d diagonal and %0d V words differ", job.name, sweeps, diag_bad, v_bad));
      foreach (v_rows[i]) begin
        if (v_rows[i] !== model.v_word(i / N_ANT, i % N_ANT)) row_bad++;
      end
      if (row_bad != 0)
        fail($sformatf("%s S=%0d: %0d V words differ in the row read", job.name, sweeps, row_bad));

      if (dump_fd != 0 && dump_ok) dump(job, sweeps, v_seen);
    endtask

    // Positions of the m largest entries of the model's diagonal, larger first and lower position first
    function void largest_positions(int m, output int order[]);
      bit used[];
      used  = new[N_ANT];
      order = new[m];
      for (int k = 0; k < m; k++) begin
        int best = -1;
        for (int p = 0; p < N_ANT; p++) begin
          if (!used[p] && (best < 0 || model.a_re[p][p] > model.a_re[best][best])) best = p;
        end
        order[k]   = best;
        used[best] = 1'b1;
      end
    endfunction

    // Mask of the m dominant positions after a job, as the selector would store it
    function logic [63:0] dominant_mask(int m);
      int order[];
      logic [63:0] mask = '0;
      largest_positions(m, order);
      foreach (order[k]) mask[order[k]] = 1'b1;
      return mask;
    endfunction

    // E_prev from the A0 diagonal as loaded, E_best from the model's final diagonal
    function void capture_test(cm_jacobi_case job, int sweeps, logic [63:0] mask, int m);
      int order[];
      capture_prev = 0;
      for (int p = 0; p < N_ANT; p++) begin
        if (mask[p]) capture_prev += longint'($signed(job.words[p*N_ANT+p][63:32]));
      end
      largest_positions(m, order);
      capture_best = 0;
      foreach (order[k]) capture_best += model.a_re[order[k]][order[k]];
      capture_loss = capture_prev * 256 < capture_best * CaptureReset;
      if (capture_loss) loss_flagged++;
      $display("%s S=%0d warm: E_prev %0d, E_best %0d, ratio %.4f, loss at %0d/256 %b", job.name, sweeps,
               capture_prev, capture_best, real'(capture_prev) / real'(capture_best), CaptureReset,
               capture_loss);
    endfunction

    // Dump what the arrays presented, for the accuracy check
    function void dump(cm_jacobi_case job, int sweeps, logic [63:0] v_seen[]);
      $fdisplay(dump_fd, "case %s", job.name);
      $fdisplay(dump_fd, "n %0d", N_ANT);
      $fdisplay(dump_fd, "l %0d", job.dominant);
      $fdisplay(dump_fd, "sweeps %0d", sweeps);
      $fdisplay(dump_fd, "afrac 31");
      $fdisplay(dump_fd, "vfrac 30");
      $fdisplay(dump_fd, "matrix");
      foreach (job.words[i]) $fdisplay(dump_fd, "%016x", job.words[i]);
      $fdisplay(dump_fd, "diag");
      for (int p = 0; p < N_ANT; p++) $fdisplay(dump_fd, "%08x", vif.jac_sel_diag[p]);
      $fdisplay(dump_fd, "v");
      foreach (v_seen[i]) $fdisplay(dump_fd, "%016x", v_seen[i]);
      $fdisplay(dump_fd, "end");
    endfunction

    // -------------------------------------------------------------------------
    // DIRECTED SEQUENCES
    // -------------------------------------------------------------------------
    // A start with the block disabled must be ignored
    task automatic start_while_disabled();
      vif.ctl_all_enable = 1'b0;
      tick();
      vif.nrm_jac_start  = 1'b1;
      vif.nrm_jac_sweeps = 4'd4;
      tick();
      vif.nrm_jac_start = 1'b0;
      repeat (4) begin
        if (vif.jac_busy || vif.jac_eig_start) fail("start accepted while disabled");
        tick();
      end
      vif.ctl_all_enable = 1'b1;
      tick();
    endtask

    // Soft reset in the middle of a job drops it without a done
    task automatic soft_reset_mid_job(cm_jacobi_case job, int sweeps, int delay);
      load(job);
      vif.nrm_jac_start = 1'b1;
      vif.nrm_jac_sweeps = 4'(sweeps);
      start_cycle = vif.cycle;
      begin_job(sweeps);
      job_open = 1'b1;
      model.load(job.words);
      tick();
      idle_inputs();
      repeat (delay) tick();
      vif.ctl_all_soft_reset = 1'b1;
      tick();
      if (vif.jac_busy) fail("jac_busy still high in the cycle after the soft reset");
      tick();
      if (!vif.jac_ctl_quiet || !vif.eig_ctl_quiet)
        fail("quiet outputs low two cycles into the soft reset");
      vif.nrm_jac_start  = 1'b1;
      vif.nrm_jac_sweeps = 4'd4;
      tick();
      vif.nrm_jac_start = 1'b0;
      repeat (4) tick();
      if (vif.jac_busy) fail("start accepted during the soft reset");
      vif.ctl_all_soft_reset = 1'b0;
      repeat (200) tick();
      if (vif.jac_busy || done_cycle >= 0) fail("the dropped job came back after the soft reset");
    endtask

    // -------------------------------------------------------------------------
    // WARM JOBS
    // -------------------------------------------------------------------------
    // The model's current V as Q2.30 words, row-major
    function void v_words(output logic [63:0] words[]);
      words = new[N_ANT * N_ANT];
      foreach (words[i]) words[i] = model.v_word(i / N_ANT, i % N_ANT);
    endfunction

    // V^H A V of a case in float64, rounded to the load word, Hermitian with a
    // real diagonal, as the tracking transform delivers it
    function cm_jacobi_case rotated_case(string name, cm_jacobi_case job, logic [63:0] v[]);
      cm_jacobi_case result = new(name, N_ANT, job.dominant);
      real a_re[N_ANT][N_ANT], a_im[N_ANT][N_ANT];
      real v_re[N_ANT][N_ANT], v_im[N_ANT][N_ANT];
      real t_re[N_ANT][N_ANT], t_im[N_ANT][N_ANT];
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = 0; c < N_ANT; c++) begin
          a_re[r][c] = real'($signed(job.words[r*N_ANT+c][63:32])) / 2.0 ** 31;
          a_im[r][c] = real'($signed(job.words[r*N_ANT+c][31:0])) / 2.0 ** 31;
          v_re[r][c] = real'($signed(v[r*N_ANT+c][63:32])) / 2.0 ** 30;
          v_im[r][c] = real'($signed(v[r*N_ANT+c][31:0])) / 2.0 ** 30;
        end
      end
      // T = A V
      for (int r = 0; r < N_ANT; r++) begin
        for (int j = 0; j < N_ANT; j++) begin
          t_re[r][j] = 0.0;
          t_im[r][j] = 0.0;
          for (int c = 0; c < N_ANT; c++) begin
            t_re[r][j] += a_re[r][c] * v_re[c][j] - a_im[r][c] * v_im[c][j];
            t_im[r][j] += a_re[r][c] * v_im[c][j] + a_im[r][c] * v_re[c][j];
          end
        end
      end
      // A0 = V^H T, upper triangle mirrored
      for (int i = 0; i < N_ANT; i++) begin
        for (int j = i; j < N_ANT; j++) begin
          real sum_re = 0.0, sum_im = 0.0;
          logic [31:0] re, im, neg_im;
          for (int r = 0; r < N_ANT; r++) begin
            sum_re += v_re[r][i] * t_re[r][j] + v_im[r][i] * t_im[r][j];
            sum_im += v_re[r][i] * t_im[r][j] - v_im[r][i] * t_re[r][j];
          end
          re = to_word(sum_re);
          im = (i == j) ? 32'd0 : to_word(sum_im);
          neg_im = (im == 32'h8000_0000) ? 32'h7fff_ffff : -im;
          result.words[i*N_ANT+j] = {re, im};
          result.words[j*N_ANT+i] = {re, neg_im};
        end
      end
      return result;
    endfunction

    static function logic [31:0] to_word(real value);
      real scaled = $floor(value * 2.0 ** 31 + 0.5);
      if (scaled > 2147483647.0) return 32'h7fff_ffff;
      if (scaled < -2147483648.0) return 32'h8000_0000;
      return 32'($rtoi(scaled));
    endfunction

    // Rows of V in a random order, a decoy row first that the rows overwrite. At
    // 16 antennas a row beyond the matrix must not alias into it.
    task automatic load_rows(logic [63:0] v[]);
      int order[] = new[N_ANT];
      foreach (order[i]) order[i] = i;
      order.shuffle();
      drive_row(order[0], '1);
      foreach (order[i]) begin
        cm_jac_cpx_t [N_ANT-1:0] data;
        for (int c = 0; c < N_ANT; c++) data[c] = v[order[i]*N_ANT+c];
        drive_row(order[i], data);
      end
      if (N_ANT == 16) drive_row(16 + $urandom_range(47), '1);
    endtask

    task automatic drive_row(int row, cm_jac_cpx_t [N_ANT-1:0] data);
      vif.trk_eig_load_valid = 1'b1;
      vif.trk_eig_load_row   = 6'(row);
      vif.trk_eig_load_data  = data;
      tick();
      vif.trk_eig_load_valid = 1'b0;
      vif.trk_eig_load_data  = '0;
      if ($urandom_range(3) == 0) repeat ($urandom_range(1, 3)) tick();
    endtask

    // Every row read back before the start, last row first, against the words loaded
    task automatic check_rows(string name, logic [63:0] v[]);
      int bad = 0;
      for (int slot = 0; slot < N_ANT + ReadLatency; slot++) begin
        if (slot < N_ANT) vif.trk_eig_rd_row = 6'(N_ANT - 1 - slot);
        tick();
        if (slot >= ReadLatency - 1 && slot - (ReadLatency - 1) < N_ANT) begin
          int read_row = N_ANT - 1 - (slot - (ReadLatency - 1));
          for (int c = 0; c < N_ANT; c++) begin
            if (vif.eig_trk_row[c] !== v[read_row*N_ANT+c]) begin
              bad++;
              if (bad <= 4)
                fail($sformatf(
                     "%s: row %0d column %0d read back %016x, loaded %016x",
                     name,
                     read_row,
                     c,
                     vif.eig_trk_row[c],
                     v[read_row*N_ANT+c]
                     ));
            end
          end
        end
      end
      vif.trk_eig_rd_row = '0;
      if (bad != 0) fail($sformatf("%s: %0d words of the loaded V read back wrong", name, bad));
    endtask

    // Warm job: A0 beats and the rows of V, then a warm start. The model starts
    // from the same V, so every rotation and the final V are checked to the bit.
    task automatic run_warm_job(cm_jacobi_case job, logic [63:0] v[], int sweeps, logic [63:0] mask, int m);
      model.load(job.words);
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = 0; c < N_ANT; c++) begin
          model.v_re[r][c] = cm_jacobi_fixed::sign_extend(longint'(v[r*N_ANT+c][63:32]), 32);
          model.v_im[r][c] = cm_jacobi_fixed::sign_extend(longint'(v[r*N_ANT+c][31:0]), 32);
        end
      end
      model.bounds_apply = 1'b0;
      begin_job(sweeps);
      job_warm = 1'b1;

      repeat (RowLoadGap) tick();
      load(job);
      load_rows(v);
      check_rows(job.name, v);

      vif.nrm_jac_start = 1'b1;
      vif.nrm_jac_sweeps = 4'(sweeps);
      vif.trk_jac_warm = 1'b1;
      start_cycle = vif.cycle;
      job_open = 1'b1;
      tick();
      idle_inputs();
      wait_done(sweeps);
      check_counts(job, sweeps);
      check_results(job, sweeps, 1'b0);
      capture_test(job, sweeps, mask, m);
      jobs_checked++;
      warm_jobs++;
    endtask

    // Hardware reset in the middle of a job, then the outputs at rest
    task automatic hard_reset_mid_job(cm_jacobi_case job, int sweeps, int delay);
      load(job);
      vif.nrm_jac_start = 1'b1;
      vif.nrm_jac_sweeps = 4'(sweeps);
      start_cycle = vif.cycle;
      begin_job(sweeps);
      job_open = 1'b1;
      model.load(job.words);
      tick();
      idle_inputs();
      repeat (delay) tick();
      vif.rst_n = 1'b0;
      job_open  = 1'b0;
      #1;
      if (vif.jac_busy !== 1'b0 || vif.jac_sel_done !== 1'b0 || vif.jac_eig_rot_valid !== 1'b0
          || vif.eig_jac_step_done !== 1'b0 || vif.jac_eig_start !== 1'b0)
        fail("control outputs not at rest during the reset");
      repeat (3) tick();
      vif.rst_n = 1'b1;
      repeat (200) tick();
      if (vif.jac_busy || done_cycle >= 0) fail("the dropped job came back after the reset");
    endtask

  endclass

endpackage
