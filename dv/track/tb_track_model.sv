// Check of the tracking transform model against real arithmetic and exact directed results.
module tb_track_model;
  import cm_jacobi_model_pkg::*;

  parameter int unsigned N_ANT = 64;

  int errors;
  int checks;

  function automatic longint part(logic [31:0] word);
    return longint'(signed'(word));
  endfunction

  function automatic void unit_matrix(int n, output longint v_re[][], output longint v_im[][]);
    v_re = new[n];
    v_im = new[n];
    foreach (v_re[r]) begin
      v_re[r] = new[n];
      v_im[r] = new[n];
      for (int c = 0; c < n; c++) begin
        v_re[r][c] = (r == c) ? (64'sd1 <<< 30) : 0;
        v_im[r][c] = 0;
      end
    end
  endfunction

  // Entry (r, c) of Rn from the upper triangle, the lower im negated and saturated
  function automatic logic [63:0] rn_entry(int n, logic [63:0] words[], int r, int c);
    longint im;
    if (c >= r) return (c == r) ? {words[r*n+c][63:32], 32'd0} : words[r*n+c];
    im = -part(words[c*n+r][31:0]);
    if (im > 64'sd2147483647) im = 64'sd2147483647;
    return {words[c*n+r][63:32], 32'(im)};
  endfunction

  function automatic void compare_upper(int n, logic [63:0] got[], logic [63:0] want[],
                                        string label);
    int mismatches;
    mismatches = 0;
    for (int i = 0; i < n; i++) begin
      for (int j = i; j < n; j++) begin
        checks++;
        if (got[i*n+j] !== want[i*n+j]) begin
          if (mismatches < 5) begin
            $error("%s: A0[%0d][%0d] = %h, expected %h", label, i, j, got[i*n+j], want[i*n+j]);
          end
          mismatches++;
        end
      end
    end
    errors += mismatches;
  endfunction

  // Upper triangle of full-scale words: both parts at -2^31 or 2^31 - 1
  function automatic void full_scale_words(int n, output logic [63:0] words[]);
    words = new[n * n];
    for (int r = 0; r < n; r++) begin
      for (int c = r; c < n; c++) begin
        logic [31:0] re;
        logic [31:0] im;
        re = ($urandom % 2) ? 32'h8000_0000 : 32'h7fff_ffff;
        im = (c == r) ? 32'd0 : (($urandom % 2) ? 32'h8000_0000 : 32'h7fff_ffff);
        words[r*n+c] = {re, im};
        words[c*n+r] = {re, (im == 32'h8000_0000) ? 32'h7fff_ffff : 32'(-signed'(im))};
      end
    end
  endfunction

  task automatic run_size(int n);
    logic [63:0] rn[];
    logic [63:0] a0[];
    logic [63:0] want[];
    longint v_re[][];
    longint v_im[][];
    real worst_ratio;
    int permutation[];
    cm_track_model::load_beat_t beat_list[$];

    // Random covariance and unitary V against real arithmetic
    worst_ratio = 0.0;
    for (int trial = 0; trial < 3; trial++) begin
      cm_track_model::random_covariance(n, rn);
      cm_track_model::random_unitary(n, v_re, v_im);
      errors += cm_track_model::check_against_real(n, rn, v_re, v_im, worst_ratio);
      checks += n * (n + 1) / 2;
    end
    $display("n %0d: worst error %.3f of the bound", n, worst_ratio);
    if (worst_ratio == 0.0) begin
      $error("n %0d: no rounding error seen, the comparison is suspect", n);
      errors++;
    end

    // Unitary V of the rounded basis: the column norms stay within 2^-28 of one
    for (int c = 0; c < n; c++) begin
      real norm;
      norm = 0.0;
      for (int r = 0; r < n; r++) begin
        norm += (real'(v_re[r][c]) ** 2 + real'(v_im[r][c]) ** 2) / (2.0 ** 60);
      end
      if (norm < 1.0 - 2.0 ** -28 || norm > 1.0 + 2.0 ** -28) begin
        $error("n %0d: column %0d of the random unitary has norm %f", n, c, norm);
        errors++;
      end
    end

    // Identity V gives Rn back exactly, full scale included
    full_scale_words(n, rn);
    unit_matrix(n, v_re, v_im);
    cm_track_model::transform(n, rn, v_re, v_im, a0);
    want = new[n * n];
    for (int i = 0; i < n; i++) for (int j = i; j < n; j++) want[i*n+j] = rn_entry(n, rn, i, j);
    compare_upper(n, a0, want, $sformatf("identity n %0d", n));

    // A permutation V reorders Rn, with the conjugate where the order turns over
    permutation = new[n];
    foreach (permutation[k]) permutation[k] = k;
    permutation.shuffle();
    foreach (v_re[r]) begin
      for (int c = 0; c < n; c++) v_re[r][c] = (r == permutation[c]) ? (64'sd1 <<< 30) : 0;
    end
    cm_track_model::transform(n, rn, v_re, v_im, a0);
    for (int i = 0; i < n; i++) begin
      for (int j = i; j < n; j++) want[i*n+j] = rn_entry(n, rn, permutation[i], permutation[j]);
    end
    compare_upper(n, a0, want, $sformatf("permutation n %0d", n));

    // Zero Rn
    foreach (rn[k]) rn[k] = '0;
    cm_track_model::random_unitary(n, v_re, v_im);
    cm_track_model::transform(n, rn, v_re, v_im, a0);
    foreach (want[k]) want[k] = '0;
    compare_upper(n, a0, want, $sformatf("zero n %0d", n));

    // V at -2 - 2j everywhere and Rn at 2^31 - 1: T saturates at -2^35 in both parts and the
    // exact sum is 2^73 for every entry, one past the 74-bit accumulator.
    foreach (rn[k]) rn[k] = {32'h7fff_ffff, 32'd0};
    foreach (v_re[r]) begin
      for (int c = 0; c < n; c++) begin
        v_re[r][c] = -(64'sd1 <<< 31);
        v_im[r][c] = -(64'sd1 <<< 31);
      end
    end
    cm_track_model::transform(n, rn, v_re, v_im, a0);
    foreach (want[k]) want[k] = {32'h7fff_ffff, 32'd0};
    compare_upper(n, a0, want, $sformatf("extreme V n %0d", n));

    // Beats: normalizer order, zero left of the diagonal
    cm_track_model::random_covariance(n, rn);
    cm_track_model::beats(n, rn, beat_list);
    if (beat_list.size() != n * (n + 8) / 16) begin
      $error("n %0d: %0d beats", n, beat_list.size());
      errors++;
    end
    begin
      int index;
      index = 0;
      for (int r = 0; r < n; r++) begin
        for (int g = r / 8; g < n / 8; g++) begin
          logic [63:0] lane_want;
          checks++;
          if (beat_list[index][520-:6] != 6'(r) || beat_list[index][512+:3] != 3'(g)) begin
            $error("n %0d: beat %0d is row %0d group %0d", n, index, beat_list[index][520-:6],
                   beat_list[index][512+:3]);
            errors++;
          end
          for (int lane = 0; lane < 8; lane++) begin
            int c;
            c = 8 * g + lane;
            lane_want = (c < r) ? '0 : rn_entry(n, rn, r, c);
            if (beat_list[index][64*lane+:64] !== lane_want) begin
              $error("n %0d: beat %0d lane %0d = %h, expected %h", n, index, lane,
                     beat_list[index][64*lane+:64], lane_want);
              errors++;
            end
          end
          index++;
        end
      end
    end
  endtask

  initial begin
    errors = 0;
    checks = 0;
    run_size(16);
    if (N_ANT != 16) run_size(N_ANT);
    if (checks == 0) $fatal(1, "tb_track_model checked nothing");
    if (errors != 0) $fatal(1, "tb_track_model FAILED: %0d errors in %0d checks", errors, checks);
    $display("TEST PASSED tb_track_model checks=%0d", checks);
    $finish;
  end

endmodule
