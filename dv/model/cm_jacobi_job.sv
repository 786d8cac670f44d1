// ---------------------------------------------------------------------------
// ONE JOB, AVERAGING TO WEIGHTS
// ---------------------------------------------------------------------------
// One subband's chain: averaging pass, normalizer, Jacobi sweeps and selector.
class cm_jacobi_job;

  int n;
  int n_beam_max;
  cm_jacobi_average average;  // keeps AVG and its valid flag across occasions
  cm_jacobi_normalize normalizer;
  cm_jacobi_model jacobi;
  cm_jacobi_select selector;

  // Report fields of the last job
  longint trace;
  bit restart;
  bit warm;
  bit loss;  // tracking loss, warm jobs only

  function new(int n, int n_beam_max);
    this.n = n;
    this.n_beam_max = n_beam_max;
    average = new(n);
    normalizer = new();
    jacobi = new(n);
    selector = new();
  endfunction

  // Accumulation bank in packed upper-triangle order. The weights of a
  // no-energy job are still computed, but the weight store keeps the old ones.
  function void run(longint acc_re[], longint acc_im[], int k_forget, int sweeps, int beams);
    logic [63:0] words[];
    trace = average.average(acc_re, acc_im, k_forget, restart);
    normalizer.normalize(n, average.avg_re, average.avg_im, trace, words);
    jacobi.load(words);
    jacobi.run(sweeps == 0 ? 16 : sweeps);
    selector.select(jacobi, beams, n_beam_max);
    warm = 1'b0;
    loss = 1'b0;
  endfunction

  // Warm job from the stored V of the subband (Q2.30, V[row][col]). The final
  // V is left in jacobi.v_re and jacobi.v_im, as after a cold run. A job with
  // normalizer.no_energy set writes no V back, so the caller keeps the old one.
  function void run_warm(longint acc_re[], longint acc_im[], int k_forget, int warm_sweeps,
                         int beams, int threshold, longint v_re[][], longint v_im[][]);
    logic [63:0] words[];
    logic [63:0] a0_words[];
    trace = average.average(acc_re, acc_im, k_forget, restart);
    normalizer.normalize(n, average.avg_re, average.avg_im, trace, words);
    cm_track_model::transform(n, words, v_re, v_im, a0_words);
    jacobi.load(a0_words);
    jacobi.load_v(v_re, v_im);
    jacobi.threshold = threshold;
    jacobi.run(warm_sweeps);
    selector.select(jacobi, beams, n_beam_max);
    warm = 1'b1;
    loss = jacobi.loss;
  endfunction

endclass
