// Runs the job model alone over a cold job and a chain of warm jobs on a moving, stationary or replaced channel.
module tb_track_study;
  import cm_jacobi_model_pkg::*;
  import cm_track_chain_pkg::*;

  parameter int unsigned N_ANT = 64;

  localparam int ColdSweeps = 8;
  localparam int CaptureReset = 218;  // cm_pkg::TRK_CAPTURE_RESET

  initial begin
    cm_track_channel channel;
    cm_jacobi_job job;
    longint acc_re[];
    longint acc_im[];
    longint wide_re[];
    longint wide_im[];
    longint store_re[][];
    longint store_im[][];
    logic [63:0] matrix[];
    logic [31:0] diag[];
    logic [63:0] v_words[];
    logic [63:0] a0[];
    longint start_re[][];
    longint start_im[][];
    real norm_error, coupling, norm_worst, coupling_worst;
    real ratio, ratio_low, ratio_after[$];
    int fd, failures, ratio_low_job, first_loss, losses, warm_jobs;
    bit warm, lost;
    automatic string seed = "study_rowan";
    automatic string floor_kind = "flat";
    automatic string dump_path = "";
    automatic int occasions = 256;
    automatic int sweeps = 1;
    automatic int capture_thr = CaptureReset;
    automatic real move_deg = 0.5;
    automatic int snapshots = 0;  // of a sample floor, 8 N unless given
    automatic int a0_jobs = 0;  // warm jobs whose A0 goes into the dump
    automatic int antennas = N_ANT;  // of the channel, on antennas 0 up
    automatic int dominant = 0;  // N / 4 unless given
    automatic int k_forget = 0;
    automatic int replace_at = -1;  // occasion whose channel is replaced
    automatic int flag_after = -1;  // warm jobs from the replacement to the expected first loss, 0 for none
    automatic int draw = 0;  // snapshots of a stationary channel drawn each occasion
    automatic real lowest = 0.0;  // its smallest dominant eigenvalue over the floor, 1 + sqrt(N / K) unless given
    automatic real spread = 27.0;

    void'($value$plusargs("seed=%s", seed));
    void'($value$plusargs("floor=%s", floor_kind));
    void'($value$plusargs("dump=%s", dump_path));
    void'($value$plusargs("occasions=%d", occasions));
    void'($value$plusargs("sweeps=%d", sweeps));
    void'($value$plusargs("capture=%d", capture_thr));
    void'($value$plusargs("move=%f", move_deg));
    void'($value$plusargs("snapshots=%d", snapshots));
    void'($value$plusargs("a0=%d", a0_jobs));
    void'($value$plusargs("antennas=%d", antennas));
    void'($value$plusargs("dominant=%d", dominant));
    void'($value$plusargs("k=%d", k_forget));
    void'($value$plusargs("replace=%d", replace_at));
    void'($value$plusargs("flag_after=%d", flag_after));
    void'($value$plusargs("draw=%d", draw));
    void'($value$plusargs("lowest=%f", lowest));
    void'($value$plusargs("spread=%f", spread));
    if (floor_kind != "flat" && floor_kind != "sample") $fatal(1, "floor must be flat or sample");
    if (antennas > N_ANT || antennas % 8 != 0) $fatal(1, "antennas %0d on a %0d-antenna build", antennas, N_ANT);
    if (dominant == 0) dominant = antennas / 4;
    if ((flag_after >= 0) != (replace_at >= 1)) $fatal(1, "+replace and +flag_after go together");

    fd = 0;
    if (dump_path != "") begin
      fd = $fopen(dump_path, "w");
      if (fd == 0) $fatal(1, "cannot open %s", dump_path);
    end
    channel = new(antennas, dominant, floor_kind == "sample", seed, spread, snapshots);
    if (draw > 0) begin
      if (lowest == 0.0) lowest = 1.0 + $sqrt(real'(antennas) / real'(draw));
      channel.set_over_floor(lowest, spread);
    end
    job = new(N_ANT, N_ANT / 4);
    failures = 0;
    norm_worst = 0.0;
    coupling_worst = 0.0;
    ratio_low = 2.0;
    ratio_low_job = -1;
    first_loss = -1;
    losses = 0;
    warm_jobs = 0;
    lost = 1'b0;
    diag = new[N_ANT];
    v_words = new[N_ANT * N_ANT];

    for (int occasion = 0; occasion <= occasions; occasion++) begin
      // A lost job makes the subband's next job cold
      warm = (occasion != 0) && !lost;
      if (occasion != 0 && draw == 0 && move_deg > 0.0) channel.move(move_deg);
      if (occasion == replace_at) channel.replace();
      if (draw > 0) channel.draw(draw, acc_re, acc_im);
      else channel.average(acc_re, acc_im);
      embed(antennas, N_ANT, acc_re, acc_im, wide_re, wide_im);
      if (warm) job.run_warm(wide_re, wide_im, k_forget, sweeps, dominant, capture_thr, store_re, store_im);
      else job.run(wide_re, wide_im, k_forget, ColdSweeps, dominant);
      start_re = store_re;
      start_im = store_im;
      store_re = job.jacobi.v_re;
      store_im = job.jacobi.v_im;
      lost = job.loss;

      unitarity(N_ANT, store_re, store_im, norm_error, coupling);
      if (norm_error > norm_worst) norm_worst = norm_error;
      if (coupling > coupling_worst) coupling_worst = coupling;
      ratio = (warm && job.e_best != 0) ? real'(job.e_prev) / real'(job.e_best) : 1.0;
      if (warm) warm_jobs++;
      if (warm && (replace_at < 0 || occasion < replace_at) && ratio < ratio_low) begin
        ratio_low = ratio;
        ratio_low_job = occasion;
      end
      if (warm && replace_at >= 0 && occasion >= replace_at && first_loss < 0) ratio_after.push_back(ratio);
      if (job.loss) begin
        losses++;
        if (first_loss < 0) first_loss = occasion;
      end
      $display("job %0d %s: |norm - 1| %.3e, off-diagonal %.3e, E_prev %0d, E_best %0d, ratio %.4f, loss %0d",
               occasion, warm ? "warm" : "cold", norm_error, coupling, job.e_prev, job.e_best, ratio, job.loss);
      foreach (job.jacobi.errors[i]) begin
        $error("job %0d: %s", occasion, job.jacobi.errors[i]);
        failures++;
      end
      foreach (job.errors[i]) begin
        $error("job %0d: %s", occasion, job.errors[i]);
        failures++;
      end
      job.errors.delete();

      if (fd != 0) begin
        job.normalizer.normalize(N_ANT, job.average.avg_re, job.average.avg_im, job.trace, matrix);
        for (int p = 0; p < N_ANT; p++) diag[p] = 32'(job.jacobi.diag_word(p));
        for (int r = 0; r < N_ANT; r++) begin
          for (int c = 0; c < N_ANT; c++) v_words[r*N_ANT+c] = job.jacobi.v_word(r, c);
        end
        a0.delete();
        if (warm && occasion <= a0_jobs) cm_track_model::transform(N_ANT, matrix, start_re, start_im, a0);
        dump_job(fd, $sformatf("%s_%0d", seed, occasion), N_ANT, dominant, warm ? sweeps : ColdSweeps, warm, job.loss,
                 warm ? move_deg : 0.0, matrix, diag, v_words, a0);
      end
    end
    if (fd != 0) $fclose(fd);

    // RESULTS
    $display(
        "%s %s floor, %0d of %0d antennas, L %0d, k %0d, %0d warm jobs of %0d sweeps at %.2f deg: |norm - 1| %.3e, off-diagonal %.3e",
        seed, floor_kind, antennas, N_ANT, dominant, k_forget, warm_jobs, sweeps, move_deg, norm_worst, coupling_worst);
    if (draw > 0)
      $display(
          "stationary channel of %0d snapshots an occasion, smallest dominant eigenvalue %.3f over the floor, spread %.1f dB",
          draw,
          lowest,
          spread
      );
    $display("capture %s: lowest ratio %.4f at job %0d, CAPTURE_THR %0d (%.4f), %0d losses, first at job %0d", seed,
             ratio_low, ratio_low_job, capture_thr, real'(capture_thr) / 256.0, losses, first_loss);
    if (replace_at >= 0) begin
      automatic string line = "";
      foreach (ratio_after[i]) line = {line, $sformatf(" %.4f", ratio_after[i])};
      $display("capture %s: ratios from the replacement at job %0d up to the first loss:%s", seed, replace_at, line);
    end

    // A loss before the replacement, or on a channel that is never replaced, fails
    if (first_loss >= 0 && (replace_at < 0 || first_loss < replace_at)) begin
      $error("tracking loss at job %0d before any replacement", first_loss);
      failures++;
    end
    if (flag_after > 0 && first_loss != replace_at + flag_after - 1) begin
      $error("first loss at job %0d, expected at job %0d", first_loss, replace_at + flag_after - 1);
      failures++;
    end
    if (flag_after == 0 && first_loss >= 0) begin
      $error("loss at job %0d after the replacement, expected none", first_loss);
      failures++;
    end
    if (failures != 0) $fatal(1, "tb_track_study: %0d failures", failures);
    $display("TEST PASSED tb_track_study jobs=%0d", occasions + 1);
    $finish;
  end

endmodule
