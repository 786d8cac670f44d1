// Runs the reference model alone over the Jacobi cases for the fixed-point study.
module cm_jacobi_study;
  import cm_jacobi_model_pkg::*;

  string case_dir = "dv/tests/cases";
  string dump_path = "jacobi_study.dump";
  string only = "";
  int a_w = 32;
  int v_w = 32;
  int c_w = 24;
  int sweeps = 8;
  bit ideal = 1'b0;
  bit chain = 1'b0;

  // Normalizer round trip: the case scaled up by 2^j must come back exactly.
  // Selector: weights within 2 LSB of v * exp(-j angle(v0)) in real arithmetic.
  function automatic int check_chain(cm_jacobi_model model, logic [63:0] words[], int dominant);
    cm_jacobi_normalize normalizer = new();
    cm_jacobi_select selector = new();
    int n = model.n;
    int bad = 0;
    longint avg_re[] = new[n * (n + 1) / 2];
    longint avg_im[] = new[n * (n + 1) / 2];
    logic [63:0] loaded[];
    longint trace = 0;
    int up = $urandom_range(16);

    for (int r = 0; r < n; r++) begin
      for (int c = r; c < n; c++) begin
        int e = cm_jacobi_average::index(n, r, c);
        avg_re[e] = cm_jacobi_fixed::sign_extend(longint'(words[r*n+c][63:32]), 32) <<< up;
        avg_im[e] = cm_jacobi_fixed::sign_extend(longint'(words[r*n+c][31:0]), 32) <<< up;
        if (r == c) trace += avg_re[e];
      end
    end
    normalizer.normalize(n, avg_re, avg_im, trace, loaded);
    foreach (loaded[i]) begin
      if (loaded[i] !== words[i] && !normalizer.no_energy) begin
        bad++;
        if (bad < 4) $error("normalizer word %0d is %016x, case %016x", i, loaded[i], words[i]);
      end
    end

    // The chained job with k = 0 must give the same weights as the steps above
    begin
      cm_jacobi_job job = new(n, dominant);
      job.run(avg_re, avg_im, 0, model.step_total / (n - 1), dominant);
      selector.select(model, dominant, dominant);
      for (int b = 0; b < dominant; b++) begin
        for (int a = 0; a < n; a++) begin
          if (job.selector.weights[b][a] !== selector.weights[b][a]) begin
            bad++;
            if (bad < 8) $error("chained job weight %0d/%0d differs", b, a);
          end
        end
      end
    end

    for (int b = 0; b < dominant; b++) begin
      int col = selector.order[b];
      logic [63:0] v0 = model.v_word(0, col);
      real v0_re = real'(cm_jacobi_fixed::sign_extend(longint'(v0[63:32]), 32));
      real v0_im = real'(cm_jacobi_fixed::sign_extend(longint'(v0[31:0]), 32));
      real angle = (v0_re == 0.0 && v0_im == 0.0) ? 0.0 : $atan2(v0_im, v0_re);
      for (int a = 0; a < n; a++) begin
        logic [63:0] v = model.v_word(a, col);
        real x = real'(cm_jacobi_fixed::sign_extend(longint'(v[63:32]), 32)) / 2.0 ** 15;
        real y = real'(cm_jacobi_fixed::sign_extend(longint'(v[31:0]), 32)) / 2.0 ** 15;
        real ref_re = x * $cos(angle) + y * $sin(angle);
        real ref_im = y * $cos(angle) - x * $sin(angle);
        real got_re = real'($signed(selector.weights[b][a][15:0]));
        real got_im = real'($signed(selector.weights[b][a][31:16]));
        if (ref_re - got_re > 2.0 || got_re - ref_re > 2.0 || ref_im - got_im > 2.0
            || got_im - ref_im > 2.0) begin
          bad++;
          if (bad < 8)
            $error(
                "beam %0d antenna %0d weight (%0.0f, %0.0f), real arithmetic (%0.2f, %0.2f)",
                b,
                a,
                got_re,
                got_im,
                ref_re,
                ref_im
            );
        end
      end
    end
    $display("%0d normalizer words and %0d weights checked, %0d bad", loaded.size(), dominant * n,
             bad);
    return bad;
  endfunction

  initial begin
    int list_fd, dump_fd, n, dominant, failures;
    string name;

    void'($value$plusargs("cases=%s", case_dir));
    void'($value$plusargs("dump=%s", dump_path));
    void'($value$plusargs("only=%s", only));
    void'($value$plusargs("a_w=%d", a_w));
    void'($value$plusargs("v_w=%d", v_w));
    void'($value$plusargs("c_w=%d", c_w));
    void'($value$plusargs("sweeps=%d", sweeps));
    ideal   = $test$plusargs("ideal");
    chain   = $test$plusargs("chain");

    list_fd = $fopen({case_dir, "/jacobi_cases.txt"}, "r");
    dump_fd = $fopen(dump_path, "w");
    if (list_fd == 0 || dump_fd == 0) $fatal(1, "cannot open the case list or the dump file");
    failures = 0;

    while (!$feof(
        list_fd
    )) begin
      string line;
      logic [63:0] words[];
      cm_jacobi_model model;
      if ($fgets(line, list_fd) == 0) break;
      if (line.len() <= 1 || line[0] == "#") continue;
      if ($sscanf(line, "%s %d %d", name, n, dominant) != 3) $fatal(1, "bad case line: %s", line);
      if (only != "" && name.substr(0, only.len() - 1) != only) continue;

      words = new[n * n];
      $readmemh({case_dir, "/", name, ".hex"}, words);
      model = new(n, a_w, v_w, c_w, ideal);
      model.load(words);
      model.run(sweeps);
      model.dump(dump_fd, name, dominant, sweeps, words);
      if (chain) failures += check_chain(model, words, dominant);
      $display("%s W=%0d V=%0d C=%0d S=%0d unitary %e (bound %e) trace %e (bound %e) sat %0d",
               name, a_w, v_w, c_w, sweeps, model.unitary_worst, model.unitary_bound,
               model.trace_worst, model.trace_bound, model.saturations);
      foreach (model.errors[i]) begin
        $error("%s: %s", name, model.errors[i]);
        failures++;
      end
    end
    $fclose(list_fd);
    $fclose(dump_fd);
    if (failures != 0) $fatal(1, "%0d invariant failures", failures);
    $finish;
  end

endmodule
