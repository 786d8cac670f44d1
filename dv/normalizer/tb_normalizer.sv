// Unit testbench of the normalizer: exponent, rounding, saturation and the load sequence.
module tb_normalizer;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 64;

  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 2 * MAC_ACC_W;
  localparam int unsigned ENTRIES = N_ANT * (N_ANT + 1) / 2;
  localparam int unsigned WORDS = (ENTRIES + LANES - 1) / LANES;
  localparam int unsigned GROUPS = N_ANT / 8;
  localparam int unsigned BEATS = 4 * GROUPS * (GROUPS + 1);
  localparam int unsigned LOAD_CYCLES = BEATS + 7;  // start to nrm_jac_start

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                     clk;
  logic                                     rst_n;
  logic                                     ctl_all_soft_reset;
  logic                                     seq_nrm_start;
  logic         [SUBBAND_W-1:0]             seq_nrm_subband;
  logic signed  [         54:0]             seq_nrm_trace;
  logic         [          3:0]             seq_nrm_sweeps;
  logic                                     nrm_cov_rd_valid;
  logic         [SUBBAND_W-1:0]             nrm_cov_rd_subband;
  logic         [          7:0]             nrm_cov_rd_word;
  logic         [  2*LANES-1:0][LANE_W-1:0] cov_nrm_rd_data;
  logic                                     nrm_jac_load_valid;
  cm_jac_load_t                             nrm_jac_load;
  logic                                     nrm_jac_start;
  logic         [          3:0]             nrm_jac_sweeps;
  logic                                     nrm_seq_done;
  logic signed  [          6:0]             nrm_seq_shift;
  logic                                     nrm_seq_no_energy;
  logic                                     nrm_ctl_quiet;

  cm_normalizer #(.N_ANT(N_ANT)) u_dut (.*);

  // Reset falls before the first clock edge, so a random start state is cleared
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // AVERAGED MATRIX, READ WITH THE STORE'S TWO-CYCLE LATENCY
  // ---------------------------------------------------------------------------
  longint       matrix        [ENTRIES] [2];
  int           row_start     [  N_ANT];
  logic         read_valid_s1;
  logic   [7:0] read_word_s1;

  always @(posedge clk) begin
    read_valid_s1 <= nrm_cov_rd_valid;
    read_word_s1  <= nrm_cov_rd_word;
    if (read_valid_s1) begin
      for (int lane = 0; lane < 2 * LANES; lane++) begin
        int e;
        e = 16 * read_word_s1 + lane;
        if (e < ENTRIES)
          cov_nrm_rd_data[lane] <= {matrix[e][1][MAC_ACC_W-1:0], matrix[e][0][MAC_ACC_W-1:0]};
        else cov_nrm_rd_data[lane] <= {$urandom, $urandom, $urandom};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // EXPECTED VALUES
  // ---------------------------------------------------------------------------
  int errors;
  int beats_checked;

  function automatic int msb_of(longint value);
    int index;
    index = 0;
    for (int b = 0; b < 64; b++) if (value[b]) index = b;
    return index;
  endfunction

  // Round half up of x * 2^shift, written as add-then-shift in 128 bits
  function automatic logic [31:0] scale(longint x, int shift);
    logic signed [127:0] wide;
    wide = x;
    if (shift >= 0) wide = wide <<< shift;
    else wide = (wide + (128'sd1 <<< (-shift - 1))) >>> (-shift);
    if (wide > 128'sd2147483647) wide = 128'sd2147483647;
    if (wide < -128'sd2147483648) wide = -128'sd2147483648;
    return wide[31:0];
  endfunction

  task automatic run_load(longint trace, int sweeps, string label);
    int exponent;
    bit no_energy;
    int cycles;
    int beat;
    int first_beat_cycle;
    bit started;
    exponent = (trace > 0) ? msb_of(trace) : 0;
    no_energy = (trace <= 0);

    seq_nrm_start = 1'b1;
    seq_nrm_subband = SUBBAND_W'($urandom % 4);
    seq_nrm_trace = 55'(trace);
    seq_nrm_sweeps = 4'(sweeps);
    @(negedge clk);
    seq_nrm_start = 1'b0;

    cycles = 1;
    beat = 0;
    started = 1'b0;
    first_beat_cycle = 0;
    while (!started) begin
      if (nrm_cov_rd_valid && nrm_cov_rd_subband != seq_nrm_subband) begin
        $error("%s: read of subband %0d", label, nrm_cov_rd_subband);
        errors++;
      end
      if (nrm_jac_load_valid) begin
        int r;
        int g;
        // Expected order: row by row, column groups from the diagonal block on
        r = 0;
        g = 0;
        begin
          int count;
          count = 0;
          for (int rr = 0; rr < N_ANT; rr++) begin
            for (int gg = rr / 8; gg < GROUPS; gg++) begin
              if (count == beat) begin
                r = rr;
                g = gg;
              end
              count++;
            end
          end
        end
        if (beat == 0) first_beat_cycle = cycles;
        else if (cycles != first_beat_cycle + beat) begin
          $error("%s: beat %0d not on consecutive cycles", label, beat);
          errors++;
        end
        if (nrm_jac_load.row != 6'(r) || nrm_jac_load.col_group != 3'(g)) begin
          $error("%s: beat %0d is row %0d group %0d, expected %0d %0d", label, beat,
                 nrm_jac_load.row, nrm_jac_load.col_group, r, g);
          errors++;
        end
        for (int lane = 0; lane < 8; lane++) begin
          int col;
          logic [31:0] want_re;
          logic [31:0] want_im;
          col = 8 * g + lane;
          want_re = '0;
          want_im = '0;
          if (col >= r) begin
            int e;
            e = row_start[r] + col - r;
            want_re = scale(matrix[e][0], 29 - exponent);
            want_im = (col == r) ? '0 : scale(matrix[e][1], 29 - exponent);
          end
          if (nrm_jac_load.entry[lane].re != want_re || nrm_jac_load.entry[lane].im != want_im) begin
            if (errors < 10) begin
              $error("%s: row %0d col %0d got %h %h, expected %h %h", label, r, col,
                     nrm_jac_load.entry[lane].re, nrm_jac_load.entry[lane].im, want_re, want_im);
            end
            errors++;
          end
        end
        beat++;
        beats_checked++;
      end
      if (nrm_jac_start) begin
        started = 1'b1;
        if (cycles != LOAD_CYCLES) begin
          $error("%s: start after %0d cycles, expected %0d", label, cycles, LOAD_CYCLES);
          errors++;
        end
        if (!nrm_seq_done || nrm_jac_sweeps != 4'(sweeps)) begin
          $error("%s: start without done or with sweeps %0d", label, nrm_jac_sweeps);
          errors++;
        end
        if (nrm_seq_shift != 7'(29 - exponent) || nrm_seq_no_energy != no_energy) begin
          $error("%s: shift %0d no_energy %0b, expected %0d %0b", label, nrm_seq_shift,
                 nrm_seq_no_energy, 29 - exponent, no_energy);
          errors++;
        end
      end
      @(negedge clk);
      cycles++;
      if (cycles > 4 * LOAD_CYCLES) begin
        $error("%s: no start", label);
        errors++;
        return;
      end
    end
    if (beat != BEATS) begin
      $error("%s: %0d beats, expected %0d", label, beat, BEATS);
      errors++;
    end
    repeat (3) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // MATRICES
  // ---------------------------------------------------------------------------
  function automatic longint random_below(int bits);
    longint value;
    value = {$urandom, $urandom};
    if (bits <= 0) return 0;
    if (bits < 63) value = value & ((longint'(1) <<< bits) - 1);
    else value = value & 64'h7fff_ffff_ffff_ffff;
    return value;
  endfunction

  // Diagonal of about 2^bits, off-diagonal parts below half the smaller diagonal
  function automatic longint fill_matrix(int bits);
    longint trace;
    longint diag  [N_ANT];
    trace = 0;
    for (int r = 0; r < N_ANT; r++) begin
      diag[r] = random_below(bits);
      trace += diag[r];
    end
    for (int r = 0; r < N_ANT; r++) begin
      for (int c = r; c < N_ANT; c++) begin
        int e;
        e = row_start[r] + c - r;
        if (c == r) begin
          matrix[e][0] = diag[r];
          matrix[e][1] = random_below(40) - random_below(40);  // must be dropped
        end else begin
          longint limit;
          limit = (diag[r] < diag[c]) ? diag[r] : diag[c];
          limit = limit / 2;
          matrix[e][0] = (limit == 0) ? 0 : longint'({$urandom, $urandom} % limit) * (($urandom % 2) ? 1 : -1);
          matrix[e][1] = (limit == 0) ? 0 : longint'({$urandom, $urandom} % limit) * (($urandom % 2) ? 1 : -1);
        end
      end
    end
    return trace;
  endfunction

  initial begin
    longint trace;
    errors = 0;
    beats_checked = 0;
    begin
      int start;
      start = 0;
      for (int r = 0; r < N_ANT; r++) begin
        row_start[r] = start;
        start += N_ANT - r;
      end
    end

    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    ctl_all_soft_reset = 1'b0;
    seq_nrm_start = 1'b0;
    seq_nrm_subband = '0;
    seq_nrm_trace = '0;
    seq_nrm_sweeps = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Random traces from tiny to large, each m hit at least once near 0, 29 and the top
    $display("case random_traces");
    for (int bits = 0; bits <= 47; bits += 1 + ($urandom % 4)) begin
      trace = fill_matrix(bits);
      run_load(trace, 4 + $urandom % 7, $sformatf("bits %0d", bits));
    end

    $display("case small_exact");
    for (int t = 1; t <= 3; t++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        matrix[e][0] = 0;
        matrix[e][1] = 0;
      end
      matrix[0][0] = t;
      run_load(t, 8, $sformatf("trace %0d", t));
    end

    // Zero trace is the no-energy case
    $display("case zero_trace");
    for (int e = 0; e < ENTRIES; e++) begin
      matrix[e][0] = 0;
      matrix[e][1] = 0;
    end
    run_load(0, 8, "zero");
    run_load(-5, 8, "negative");

    // Full scale: every diagonal at the 48-bit maximum, off-diagonal at both extremes
    $display("case full_scale");
    for (int r = 0; r < N_ANT; r++) begin
      for (int c = r; c < N_ANT; c++) begin
        int e;
        e = row_start[r] + c - r;
        matrix[e][0] = (c == r) ? 64'sh7fff_ffff_ffff : -64'sh8000_0000_0000;
        matrix[e][1] = (c == r) ? 0 : 64'sh7fff_ffff_ffff;
      end
    end
    trace = 0;
    for (int r = 0; r < N_ANT; r++) trace += 64'sh7fff_ffff_ffff;
    run_load(trace, 10, "full scale");
    run_load(64'sh003f_ffff_ffff_ffff, 10, "largest trace");

    // Entries above the trace saturate
    $display("case saturation");
    for (int e = 0; e < ENTRIES; e++) begin
      matrix[e][0] = (e % 2) ? 64'sh1000_0000 : -64'sh1000_0000;
      matrix[e][1] = -matrix[e][0];
    end
    run_load(64'sh10, 8, "saturation");

    // Soft reset in mid-load, then a clean load
    $display("case soft_reset");
    trace = fill_matrix(30);
    seq_nrm_start = 1'b1;
    seq_nrm_trace = 55'(trace);
    @(negedge clk);
    seq_nrm_start = 1'b0;
    repeat (BEATS / 2) @(negedge clk);
    ctl_all_soft_reset = 1'b1;
    repeat (2) @(negedge clk);
    if (!nrm_ctl_quiet || nrm_jac_load_valid || nrm_cov_rd_valid) begin
      $error("soft reset: quiet %0b load %0b read %0b", nrm_ctl_quiet, nrm_jac_load_valid,
             nrm_cov_rd_valid);
      errors++;
    end
    repeat (20) begin
      if (nrm_jac_start) begin
        $error("start during soft reset");
        errors++;
      end
      @(negedge clk);
    end
    ctl_all_soft_reset = 1'b0;
    @(negedge clk);
    run_load(trace, 8, "after soft reset");

    if (errors != 0) $display("TEST FAILED tb_normalizer errors=%0d", errors);
    if (errors != 0) $fatal(1, "tb_normalizer FAILED: %0d errors", errors);
    $display("tb_normalizer PASSED: %0d beats checked, N_ANT %0d", beats_checked, N_ANT);
    if (beats_checked == 0) $fatal(1, "tb_normalizer checked nothing");
    $display("TEST PASSED tb_normalizer checks=%0d", beats_checked);
    $finish;
  end

  initial begin
    #10000000;
    $fatal(1, "tb_normalizer timed out");
  end

endmodule
