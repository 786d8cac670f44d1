// Runs the job model alone over a cold job and a chain of warm jobs on a moving channel.
module tb_track_study;
  import cm_jacobi_model_pkg::*;
  import cm_track_chain_pkg::*;

  parameter int unsigned N_ANT = 64;

  localparam int Dominant = (N_ANT == 16) ? 4 : 16;
  localparam int ColdSweeps = 8;

  initial begin
    cm_track_channel channel;
    cm_jacobi_job job;
    longint acc_re[];
    longint acc_im[];
    longint store_re[][];
    longint store_im[][];
    logic [63:0] matrix[];
    logic [31:0] diag[];
    logic [63:0] v_words[];
    logic [63:0] a0[];
    longint start_re[][];
    longint start_im[][];
    real norm_error, coupling, norm_worst, coupling_worst;
    int fd, failures, gated_worst;
    automatic string seed = "study_rowan";
    automatic string floor_kind = "flat";
    automatic string dump_path = "";
    automatic int occasions = 256;
    automatic int sweeps = 1;
    automatic int threshold = 715;
    automatic real move_deg = 0.5;
    automatic int snapshots = 0;  // of a sample floor, 8 N unless given
    automatic int a0_jobs = 0;  // warm jobs whose A0 goes into the dump

    void'($value$plusargs("seed=%s", seed));
    void'($value$plusargs("floor=%s", floor_kind));
    void'($value$plusargs("dump=%s", dump_path));
    void'($value$plusargs("occasions=%d", occasions));
    void'($value$plusargs("sweeps=%d", sweeps));
    void'($value$plusargs("threshold=%d", threshold));
    void'($value$plusargs("move=%f", move_deg));
    void'($value$plusargs("snapshots=%d", snapshots));
    void'($value$plusargs("a0=%d", a0_jobs));
    if (floor_kind != "flat" && floor_kind != "sample") $fatal(1, "floor must be flat or sample");

    fd = 0;
    if (dump_path != "") begin
      fd = $fopen(dump_path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", dump_path);
    end
    channel = new(N_ANT, Dominant, floor_kind == "sample", seed, 27.0, snapshots);
    job = new(N_ANT, Dominant);
    failures = 0;
    norm_worst = 0.0;
    coupling_worst = 0.0;
    gated_worst = 0;
    diag = new[N_ANT];
    v_words = new[N_ANT * N_ANT];

    for (int occasion = 0; occasion <= occasions; occasion++) begin
      automatic bit warm = (occasion != 0);
      if (warm) channel.move(move_deg);
      channel.average(acc_re, acc_im);
      if (warm) job.run_warm(acc_re, acc_im, 0, sweeps, Dominant, threshold, store_re, store_im);
      else job.run(acc_re, acc_im, 0, ColdSweeps, Dominant);
      start_re = store_re;
      start_im = store_im;
      store_re = job.jacobi.v_re;
      store_im = job.jacobi.v_im;

      unitarity(N_ANT, store_re, store_im, norm_error, coupling);
      if (norm_error > norm_worst) norm_worst = norm_error;
      if (coupling > coupling_worst) coupling_worst = coupling;
      if (warm && job.jacobi.gated_theta_max > gated_worst)
        gated_worst = job.jacobi.gated_theta_max;
      $display(
          "job %0d %s: |norm - 1| %.3e, off-diagonal %.3e, gated |theta| %.3f deg (step %0d, a %0d, d %0d), loss %0d",
          occasion, warm ? "warm" : "cold", norm_error, coupling,
          real'(job.jacobi.gated_theta_max) / 2.0 ** 22 * 180.0 / Pi, job.jacobi.gated_theta_step,
          job.jacobi.gated_theta_a, job.jacobi.gated_theta_d, job.loss);
      foreach (job.jacobi.errors[i]) begin
        $error("job %0d: %s", occasion, job.jacobi.errors[i]);
        failures++;
      end
      if (job.loss) begin
        $error("job %0d: tracking loss on a moving channel", occasion);
        failures++;
      end

      if (fd != 0) begin
        job.normalizer.normalize(N_ANT, job.average.avg_re, job.average.avg_im, job.trace, matrix);
        for (int p = 0; p < N_ANT; p++) diag[p] = 32'(job.jacobi.diag_word(p));
        for (int r = 0; r < N_ANT; r++) begin
          for (int c = 0; c < N_ANT; c++) v_words[r*N_ANT+c] = job.jacobi.v_word(r, c);
        end
        a0.delete();
        if (warm && occasion <= a0_jobs)
          cm_track_model::transform(N_ANT, matrix, start_re, start_im, a0);
        dump_job(fd, $sformatf("%s_%0d", seed, occasion), N_ANT, Dominant,
                 warm ? sweeps : ColdSweeps, warm, job.loss, warm ? move_deg : 0.0, matrix, diag,
                 v_words, a0);
      end
    end

    if (fd != 0) $fclose(fd);
    $display(
        "%s %s floor, %0d warm jobs of %0d sweeps at %.2f deg: |norm - 1| %.3e, off-diagonal %.3e, gated |theta| %.3f deg",
        seed, floor_kind, occasions, sweeps, move_deg, norm_worst, coupling_worst,
        real'(gated_worst) / 2.0 ** 22 * 180.0 / Pi);
    if (failures != 0) $fatal(1, "tb_track_study: %0d failures", failures);
    $display("TEST PASSED tb_track_study jobs=%0d", occasions + 1);
    $finish;
  end

endmodule
