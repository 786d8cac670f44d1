// Testbench of the Jacobi update array and the eigenvector array.

module tb;
  import cm_pkg::*;
  import cm_jacobi_model_pkg::*;
  import cm_jacobi_tb_pkg::*;

  parameter int unsigned N_ANT = 64;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  cm_jacobi_if #(.N_ANT(N_ANT)) bus (.clk(clk));

  // DEVICES UNDER TEST
  cm_jacobi_array #(
      .N_ANT(N_ANT)
  ) u_jacobi_array (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .ctl_all_enable    (bus.ctl_all_enable),
      .ctl_all_soft_reset(bus.ctl_all_soft_reset),
      .jac_ctl_quiet     (bus.jac_ctl_quiet),
      .nrm_jac_load_valid(bus.nrm_jac_load_valid),
      .nrm_jac_load      (bus.nrm_jac_load),
      .nrm_jac_start     (bus.nrm_jac_start),
      .nrm_jac_sweeps    (bus.nrm_jac_sweeps),
      .trk_jac_warm      (bus.trk_jac_warm),
      .jac_busy          (bus.jac_busy),
      .jac_sel_done      (bus.jac_sel_done),
      .jac_sel_diag      (bus.jac_sel_diag),
      .jac_eig_start     (bus.jac_eig_start),
      .jac_eig_warm      (bus.jac_eig_warm),
      .jac_eig_rot_valid (bus.jac_eig_rot_valid),
      .jac_eig_rot       (bus.jac_eig_rot),
      .eig_jac_step_done (bus.eig_jac_step_done)
  );

  cm_eigvec_array #(
      .N_ANT(N_ANT)
  ) u_eigvec_array (
      .clk               (clk),
      .rst_n             (bus.rst_n),
      .ctl_all_soft_reset(bus.ctl_all_soft_reset),
      .eig_ctl_quiet     (bus.eig_ctl_quiet),
      .jac_eig_start     (bus.jac_eig_start),
      .jac_eig_warm      (bus.jac_eig_warm),
      .jac_eig_rot_valid (bus.jac_eig_rot_valid),
      .jac_eig_rot       (bus.jac_eig_rot),
      .eig_jac_step_done (bus.eig_jac_step_done),
      .sel_eig_rd_col    (bus.sel_eig_rd_col),
      .eig_sel_col       (bus.eig_sel_col),
      .trk_eig_load_valid(bus.trk_eig_load_valid),
      .trk_eig_load_row  (bus.trk_eig_load_row),
      .trk_eig_load_data (bus.trk_eig_load_data),
      .trk_eig_rd_row    (bus.trk_eig_rd_row),
      .eig_trk_row       (bus.eig_trk_row)
  );

  // TEST SEQUENCE
  initial begin : main
    cm_jacobi_env #(N_ANT) env;
    cm_jacobi_case cases[$];
    int sweep_list[$];
    automatic string case_dir = "dv/tests/cases";
    automatic string only = "";
    automatic string sweep_text = "4,8,10";
    automatic string dump_path = "";
    string name;
    int list_fd, n, dominant, value;
    automatic int stress_count = 2;
    automatic
    string
    cover_names[] = '{
        "a below d",
        "a equal d",
        "a above d",
        "b zero",
        "small operands",
        "b folded",
        "b at minus full scale",
        "a minus d beyond full scale"
    };
    logic [63:0] words[N_ANT*N_ANT];

    void'($value$plusargs("cases=%s", case_dir));
    void'($value$plusargs("only=%s", only));
    void'($value$plusargs("sweeps=%s", sweep_text));
    void'($value$plusargs("dump=%s", dump_path));
    void'($value$plusargs("stress=%d", stress_count));

    // Sweep counts, comma separated
    value = 0;
    for (int i = 0; i <= sweep_text.len(); i++) begin
      if (i == sweep_text.len() || sweep_text[i] == ",") begin
        sweep_list.push_back(value);
        value = 0;
      end else value = value * 10 + (sweep_text[i] - "0");
    end

    // Cases of this size
    list_fd = $fopen({case_dir, "/jacobi_cases.txt"}, "r");
    if (list_fd == 0) $fatal(1, "cannot open %s/jacobi_cases.txt", case_dir);
    while (!$feof(
        list_fd
    )) begin
      string line;
      cm_jacobi_case job;
      if ($fgets(line, list_fd) == 0) break;
      if (line.len() <= 1 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %d", name, n, dominant) != 3) $fatal(1, "bad case line: %s", line);
      if (n != N_ANT) continue;
      if (only != "" && (name.len() < only.len() || name.substr(0, only.len() - 1) != only))
        continue;
      job = new(name, n, dominant);
      $readmemh({case_dir, "/", name, ".hex"}, words);
      foreach (words[i]) job.words[i] = words[i];
      cases.push_back(job);
    end
    $fclose(list_fd);
    if (cases.size() == 0) $fatal(1, "no case of %0d antennas matches '%s'", N_ANT, only);

    env = new(bus);
    env.follow_dut = $test$plusargs("follow");
    if (dump_path != "") begin
      env.dump_fd = $fopen(dump_path, "w");
      if (env.dump_fd == 0) $fatal(1, "cannot open %s", dump_path);
    end

    env.reset();
    fork
      env.monitor();
    join_none

    env.start_while_disabled();

    // WARM JOBS
    // Each case runs cold, and its V then starts warm jobs on the same average
    // and on the next case's average (a replaced channel). The capture test at the
    // reset threshold, from the loaded A0 and the model's final diagonal, must pass
    // the first and flag the second, with the mask of the cold job's L dominant positions.
    if ($test$plusargs("warm")) begin
      if (cases.size() < 2) $fatal(1, "warm jobs need two cases, one to replace the other");
      foreach (cases[c]) begin
        logic [63:0] v[];
        logic [63:0] mask;
        int m;
        cm_jacobi_case same;
        cm_jacobi_case replaced;
        env.run_job(cases[c], 8);
        env.v_words(v);
        m = (cases[c].dominant > 0) ? cases[c].dominant : 1;
        mask = env.dominant_mask(m);
        same = env.rotated_case({"warm_", cases[c].name}, cases[c], v);
        replaced = env.rotated_case({"replaced_", cases[c].name}, cases[(c+1)%cases.size()], v);
        env.run_warm_job(same, v, 1, mask, m);
        if (env.capture_loss) env.fail({same.name, ": capture test flags the same average"});
        env.run_warm_job(same, v, 3, mask, m);
        if (env.capture_loss) env.fail({same.name, ": capture test flags the same average after three sweeps"});
        env.run_warm_job(replaced, v, 1, mask, m);
        if (!env.capture_loss) env.fail({replaced.name, ": capture test misses a replaced average"});
        env.run_warm_job(replaced, v, 2, mask, m);
        if (!env.capture_loss) env.fail({replaced.name, ": capture test misses a replaced average after two sweeps"});
      end
      env.run_job(cases[0], sweep_list[0]);
      $display("warm jobs %0d, loss flagged %0d", env.warm_jobs, env.loss_flagged);
      if (env.warm_jobs != 4 * cases.size()) env.fail("warm jobs missing");
      if (env.loss_flagged != 2 * cases.size())
        env.fail("loss not flagged on exactly the replaced averages");
      stress_count = 0;
      cases = cases[0:0];
    end else begin
      foreach (cases[c]) begin
        foreach (sweep_list[s]) env.run_job(cases[c], sweep_list[s]);
      end
    end

    // A second job on the held entries, without a load
    begin
      automatic cm_jacobi_case held = new({"held_", cases[$].name}, N_ANT, 0);
      env.run_job(held, sweep_list[0], 1'b0);
    end

    // Stress matrices with full-range entries
    for (int i = 0; i < stress_count; i++) begin
      automatic cm_jacobi_case job = new($sformatf("stress_%0d", i), N_ANT, 0);
      job.stress = 1'b1;
      job.randomize_stress();
      env.run_job(job, 4);
    end

    // Soft reset right after the start, part way in and three cycles before
    // the done, then a clean job on the same matrix
    env.soft_reset_mid_job(cases[0], 4, 0);
    env.soft_reset_mid_job(cases[0], 8, 1000 + $urandom_range(2000));
    env.soft_reset_mid_job(cases[0], 4, 4 * (N_ANT - 1) * StepCycles + DoneOffset - 4);
    env.run_job(cases[0], sweep_list[0]);

    // Reset part way into a job, then a clean job
    env.hard_reset_mid_job(cases[cases.size()-1], 8, 500 + $urandom_range(2000));
    env.run_job(cases[cases.size()-1], sweep_list[0]);

    // Rotation cases reached by the whole run
    foreach (cover_names[i]) begin
      automatic
      int
      hits = env.model.rotator.hits.exists(
          cover_names[i]
      ) ? env.model.rotator.hits[cover_names[i]] : 0;
      $display("cover %s: %0d", cover_names[i], hits);
      if (hits == 0 && only == "" && stress_count > 0)
        env.fail({"rotation case never reached: ", cover_names[i]});
    end

    if (env.dump_fd != 0) $fclose(env.dump_fd);
    $display("jobs checked %0d, errors %0d", env.jobs_checked, env.errors);
    if (env.errors != 0 || env.jobs_checked == 0) begin
      $display("TEST FAILED jacobi_core errors=%0d", env.errors);
      $fatal(1, "Jacobi core test failed with %0d errors", env.errors);
    end
    $display("TEST PASSED jacobi_core checks=%0d", env.jobs_checked);
    $finish;
  end

endmodule
