// ---------------------------------------------------------------------------
// ONE JOB, AVERAGING TO WEIGHTS
// ---------------------------------------------------------------------------
// One subband's chain: averaging pass, normalizer, Jacobi sweeps and selector.
class cm_jacobi_job;

  localparam int EnergyW = 36;  // TRK_ENERGY_W

  int n;
  int n_beam_max;
  cm_jacobi_average average;  // keeps AVG and its valid flag across occasions
  cm_jacobi_normalize normalizer;
  cm_jacobi_model jacobi;
  cm_jacobi_select selector;
  longint load_diag[];  // A0 diagonal as the Jacobi array loaded it, Q1.31

  // Report fields of the last job
  longint trace;
  bit restart;
  bit warm;
  bit loss;  // tracking loss, warm jobs only

  // Capture test
  bit mask[];  // positions of the beams of the last job with energy
  int count;  // its beam count
  longint e_prev;
  longint e_best;
  string errors[$];

  function new(int n, int n_beam_max);
    this.n = n;
    this.n_beam_max = n_beam_max;
    average = new(n);
    normalizer = new();
    jacobi = new(n);
    selector = new();
    mask = new[n];
    count = 0;
  endfunction

  // Sequencer state, reset with the block
  function void clear_capture();
    foreach (mask[p]) mask[p] = 1'b0;
    count = 0;
  endfunction

  // The write-back of a job with energy keeps its beams' positions for the next warm job
  function void store_capture(int beams);
    if (normalizer.no_energy) return;
    foreach (mask[p]) mask[p] = 1'b0;
    for (int b = 0; b < beams; b++) mask[selector.order[b]] = 1'b1;
    count = beams;
  endfunction

  // E_prev from the loaded A0 diagonal, E_best from the sorted diagonal after the sweeps
  function void capture_test(int capture_thr);
    longint limit = 64'sd1 <<< (EnergyW - 1);
    e_prev = 0;
    e_best = 0;
    for (int p = 0; p < n; p++) if (mask[p]) e_prev += load_diag[p];
    for (int i = 0; i < count; i++) e_best += cm_jacobi_fixed::sign_extend(longint'(selector.eigenvalues[i]), 32);
    if (e_prev >= limit || e_prev < -limit || e_best >= limit || e_best < -limit)
      errors.push_back($sformatf("capture sums %0d and %0d exceed %0d bits", e_prev, e_best, EnergyW));
    loss = !normalizer.no_energy && ((e_prev * 256) < (e_best * longint'(capture_thr)));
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
    warm   = 1'b0;
    loss   = 1'b0;
    e_prev = 0;
    e_best = 0;
    store_capture(beams);
  endfunction

  // Warm job from the stored V of the subband (Q2.30, V[row][col]). The final
  // V is left in jacobi.v_re and jacobi.v_im, as after a cold run. A job with
  // normalizer.no_energy set writes no V back, so the caller keeps the old one.
  // capture_thr is CAPTURE_THR, a fraction over 256.
  function void run_warm(longint acc_re[], longint acc_im[], int k_forget, int warm_sweeps, int beams, int capture_thr,
                         longint v_re[][], longint v_im[][]);
    logic [63:0] words[];
    logic [63:0] a0_words[];
    trace = average.average(acc_re, acc_im, k_forget, restart);
    normalizer.normalize(n, average.avg_re, average.avg_im, trace, words);
    cm_track_model::transform(n, words, v_re, v_im, a0_words);
    jacobi.load(a0_words);
    jacobi.load_v(v_re, v_im);
    load_diag = new[n];
    foreach (load_diag[p]) load_diag[p] = jacobi.a_re[p][p] <<< (32 - jacobi.a_w);
    jacobi.run(warm_sweeps);
    selector.select(jacobi, beams, n_beam_max);
    warm = 1'b1;
    capture_test(capture_thr);
    store_capture(beams);
  endfunction

endclass
