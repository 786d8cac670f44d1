// Unit testbench of the tracking transform, bit-exact against the transform model.
module tb_track;
  import cm_pkg::*;
  import cm_jacobi_model_pkg::*;

  parameter int unsigned N_ANT = 64;

  localparam int unsigned GROUPS = N_ANT / JAC_BLOCK;
  localparam int unsigned BEATS = 4 * GROUPS * (GROUPS + 1);
  localparam int unsigned PHASE2_CYCLES = 32 * GROUPS * (GROUPS + 1);
  localparam int unsigned JOB_NOMINAL = BEATS + N_ANT * N_ANT + PHASE2_CYCLES;
  localparam int unsigned JOB_LIMIT = JOB_NOMINAL + JOB_NOMINAL / 8;  // first Rn beat to the start
  localparam int unsigned WB_LIMIT = N_ANT + 16;  // write-back start to done
  localparam int unsigned COLD_SWEEPS = 8;
  localparam int unsigned RESET_HOLD = 6;
  localparam int unsigned MASK_MAX = (N_ANT < BEAM_MAX) ? N_ANT : BEAM_MAX;  // positions of a stored mask
  localparam int unsigned ENERGY_LAG = 1;  // start to the first cycle of a valid E_prev

  typedef cm_jac_cpx_t [N_ANT-1:0] row_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  logic                         ctl_all_soft_reset;
  logic                         trk_ctl_quiet;
  logic                         seq_trk_warm;
  logic         [SUBBAND_W-1:0] seq_trk_subband;
  logic         [          1:0] seq_trk_sweeps;
  logic         [    N_ANT-1:0] seq_trk_mask;
  logic                         nrm_trk_load_valid;
  cm_jac_load_t                 nrm_trk_load;
  logic                         nrm_trk_start;
  logic         [          3:0] nrm_trk_sweeps;
  logic                         trk_jac_load_valid;
  cm_jac_load_t                 trk_jac_load;
  logic                         trk_jac_start;
  logic         [          3:0] trk_jac_sweeps;
  logic                         trk_jac_warm;
  logic                         trk_eig_load_valid;
  logic         [          5:0] trk_eig_load_row;
  row_t                         trk_eig_load_data;
  logic                         seq_trk_wb_start;
  logic         [          5:0] trk_eig_rd_row;
  row_t                         eig_trk_row;
  logic                         trk_seq_wb_done;
  logic signed  [TRK_ENERGY_W-1:0] trk_sel_energy;

  cm_track #(
      .N_ANT(N_ANT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_all_soft_reset(ctl_all_soft_reset),
      .trk_ctl_quiet     (trk_ctl_quiet),
      .seq_trk_warm      (seq_trk_warm),
      .seq_trk_subband   (seq_trk_subband),
      .seq_trk_sweeps    (seq_trk_sweeps),
      .seq_trk_mask      (seq_trk_mask),
      .nrm_trk_load_valid(nrm_trk_load_valid),
      .nrm_trk_load      (nrm_trk_load),
      .nrm_trk_start     (nrm_trk_start),
      .nrm_trk_sweeps    (nrm_trk_sweeps),
      .trk_jac_load_valid(trk_jac_load_valid),
      .trk_jac_load      (trk_jac_load),
      .trk_jac_start     (trk_jac_start),
      .trk_jac_sweeps    (trk_jac_sweeps),
      .trk_jac_warm      (trk_jac_warm),
      .trk_eig_load_valid(trk_eig_load_valid),
      .trk_eig_load_row  (trk_eig_load_row),
      .trk_eig_load_data (trk_eig_load_data),
      .seq_trk_wb_start  (seq_trk_wb_start),
      .trk_eig_rd_row    (trk_eig_rd_row),
      .eig_trk_row       (eig_trk_row),
      .trk_seq_wb_done   (trk_seq_wb_done),
      .trk_sel_energy    (trk_sel_energy)
  );

  // Reset falls before the first clock edge, so a random start state is cleared
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // EIGENVECTOR ARRAY ROW READ, TWO CYCLES
  // ---------------------------------------------------------------------------
  row_t       eig_array  [N_ANT];
  logic [5:0] eig_row_s1;

  always @(posedge clk) begin
    eig_row_s1 <= trk_eig_rd_row;
    if (32'(eig_row_s1) < N_ANT) eig_trk_row <= eig_array[eig_row_s1[$clog2(N_ANT)-1:0]];
    else eig_trk_row <= random_row();
  end

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0]  cycle;
    cm_jac_load_t beat;
  } beat_record_t;

  typedef struct packed {
    logic [31:0] cycle;
    logic [3:0]  sweeps;
    logic        warm;
  } start_record_t;

  typedef struct packed {
    logic [31:0] cycle;
    logic [5:0]  row;
    row_t        data;
  } eig_record_t;

  typedef struct packed {
    logic [31:0] cycle;
    logic [5:0]  row;
  } read_record_t;

  int            cycle;
  int            errors;
  int            checks;
  bit            warm_mode;  // a warm job owns the outputs
  bit            wb_mode;
  bit            reset_window;  // outputs idle from the cycle after reset_cycle
  int            reset_cycle;
  int            passed_beats;
  int            passed_starts;
  beat_record_t  beat_log                                                       [$];
  start_record_t start_log                                                      [$];
  eig_record_t   eig_log                                                        [$];
  read_record_t  read_log                                                       [$];
  int            done_log                                                       [$];

  always @(posedge clk) begin
    if (rst_n) begin
      if ($isunknown(
              {
                trk_jac_load_valid,
                trk_jac_start,
                trk_eig_load_valid,
                trk_seq_wb_done,
                trk_ctl_quiet
              }
          )) begin
        $error("cycle %0d: unknown control output", cycle);
        errors++;
      end

      if (reset_window && cycle > reset_cycle) begin
        if (trk_jac_load_valid || trk_jac_start || trk_eig_load_valid || trk_seq_wb_done) begin
          $error("cycle %0d: output %0b%0b%0b%0b after the soft reset of cycle %0d", cycle,
                 trk_jac_load_valid, trk_jac_start, trk_eig_load_valid, trk_seq_wb_done,
                 reset_cycle);
          errors++;
        end
      end else if (warm_mode) begin
        if (trk_jac_load_valid) beat_log.push_back('{cycle: 32'(cycle), beat: trk_jac_load});
        if (trk_jac_start) begin
          start_log.push_back('{cycle: 32'(cycle), sweeps: trk_jac_sweeps, warm: trk_jac_warm});
        end
        if (trk_eig_load_valid) begin
          eig_log.push_back('{cycle: 32'(cycle), row: trk_eig_load_row, data: trk_eig_load_data
                            });
        end
      end else begin
        // Cold: the normalizer's signals in the same cycle
        if (trk_jac_load_valid !== nrm_trk_load_valid || trk_jac_start !== nrm_trk_start) begin
          $error("cycle %0d: cold pass-through valid %0b start %0b, normalizer %0b %0b", cycle,
                 trk_jac_load_valid, trk_jac_start, nrm_trk_load_valid, nrm_trk_start);
          errors++;
        end else if (nrm_trk_load_valid) begin
          if (trk_jac_load !== nrm_trk_load) begin
            $error("cycle %0d: cold beat row %0d group %0d changed", cycle, nrm_trk_load.row,
                   nrm_trk_load.col_group);
            errors++;
          end else passed_beats++;
        end
        if (nrm_trk_start && trk_jac_start) begin
          if (trk_jac_sweeps !== nrm_trk_sweeps || trk_jac_warm !== 1'b0) begin
            $error("cycle %0d: cold start with sweeps %0d warm %0b, expected %0d 0", cycle,
                   trk_jac_sweeps, trk_jac_warm, nrm_trk_sweeps);
            errors++;
          end else passed_starts++;
        end
        if (trk_eig_load_valid) begin
          $error("cycle %0d: eigenvector load outside a warm job", cycle);
          errors++;
        end
      end

      if (wb_mode) read_log.push_back('{cycle: 32'(cycle), row: trk_eig_rd_row});
      if (trk_seq_wb_done && !(reset_window && cycle > reset_cycle)) begin
        if (!wb_mode) begin
          $error("cycle %0d: write-back done outside a write-back", cycle);
          errors++;
        end
        done_log.push_back(cycle);
      end
    end
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // CAPTURED ENERGY
  // ---------------------------------------------------------------------------
  // E_prev is taken ENERGY_LAG cycles after the start of a complete warm job and must hold through cold jobs,
  // write-backs and the Rn beats of the next warm job until the second cycle after that job's first A0 beat.
  bit                            energy_armed;
  int                            energy_until;  // last cycle of the hold, once the next job's first A0 beat is seen
  bit                            energy_taken;
  int                            energy_wait;
  logic signed [TRK_ENERGY_W-1:0] energy_held;
  int                            energy_checks;
  int                            energy_hold_cycles;

  always @(posedge clk) begin
    if (rst_n && !(reset_window && cycle > reset_cycle)) begin
      if (energy_armed && energy_until < 0 && warm_mode && trk_jac_load_valid) energy_until = cycle + 1;
      if (energy_armed && energy_until >= 0 && cycle > energy_until) begin
        energy_armed = 1'b0;
        energy_taken = 1'b0;
      end
      if (energy_armed) begin
        energy_hold_cycles++;
        if (trk_sel_energy !== energy_held) begin
          if (errors < 20) begin
            $error("cycle %0d: E_prev changed from %0d to %0d before the next warm job", cycle, energy_held,
                   trk_sel_energy);
          end
          errors++;
          energy_held = trk_sel_energy;
        end
      end
      if (warm_mode && trk_jac_start) energy_wait = ENERGY_LAG + 1;
      if (energy_wait > 0) begin
        energy_wait--;
        if (energy_wait == 0) begin
          energy_held  = trk_sel_energy;
          energy_armed = 1'b1;
          energy_taken = 1'b1;
          energy_until = -1;
        end
      end
    end
  end

  // Sum of the diagonal of A0 at the mask positions, from the model's load words
  function automatic longint capture_energy(logic [63:0] a0[], logic [63:0] mask);
    longint sum;
    sum = 0;
    for (int p = 0; p < N_ANT; p++) if (mask[p]) sum += longint'(signed'(a0[p*N_ANT+p][63:32]));
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  longint stored_re[SUBBAND_MAX][N_ANT][N_ANT];  // what the V store must hold
  longint stored_im[SUBBAND_MAX][N_ANT][N_ANT];
  bit stored_valid[SUBBAND_MAX];
  longint work_re[N_ANT][N_ANT];  // V of the write-back in progress
  longint work_im[N_ANT][N_ANT];

  // Rows an interrupted write-back may have stored
  int partial_subband;
  longint partial_re[N_ANT][N_ANT];
  longint partial_im[N_ANT][N_ANT];
  bit partial_row[N_ANT];

  // Timing of the first complete warm job and write-back, which every later one must repeat
  int job_cycles;
  int eig_offset;
  int beat_offset;
  int wb_cycles;
  int warm_jobs;
  int cold_jobs;
  int write_backs;

  function automatic row_t random_row();
    row_t row;
    for (int k = 0; k < N_ANT; k++) row[k] = {$urandom, $urandom};
    return row;
  endfunction

  function automatic cm_jac_load_t random_load();
    logic [$bits(cm_jac_load_t)-1:0] bits;
    for (int k = 0; k < $bits(cm_jac_load_t); k += 32) bits[k+:32] = $urandom;
    return bits;
  endfunction

  function automatic void store_row(int r, longint re[N_ANT], longint im[N_ANT]);
    for (int c = 0; c < N_ANT; c++) eig_array[r][c] = '{re: 32'(re[c]), im: 32'(im[c])};
  endfunction

  function automatic bit row_equal(row_t data, longint re[N_ANT], longint im[N_ANT]);
    for (int c = 0; c < N_ANT; c++) begin
      if (data[c] !== {32'(re[c]), 32'(im[c])}) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // JOB LIST
  // ---------------------------------------------------------------------------
  // Every job is planned first and run from one loop, so that each driver task has one call site.
  // The coverage build inlines a task at every call, and with calls in each case it had not
  // finished after 40 minutes.
  typedef enum int {
    JOB_COLD,
    JOB_WRITE_BACK,
    JOB_WARM
  } job_kind_e;

  typedef enum int {
    CUT_NONE,
    CUT_RN_BEATS,
    CUT_EIG_ROWS,
    CUT_PHASE_1,
    CUT_PHASE_2,
    CUT_BEFORE_START,
    CUT_WB_MIDDLE,
    CUT_WB_EARLY,
    CUT_HW_PHASE_2,    // hardware reset
    CUT_HW_WB
  } cut_e;

  typedef enum int {
    EXPECT_MODEL,
    EXPECT_RN,  // identity V, A0 is Rn
    EXPECT_ZERO,
    EXPECT_ACTIVE_32  // zero outside the top-left 32 x 32
  } expect_e;

  typedef struct packed {
    job_kind_e kind;
    int        subband;
    int        sweeps;
    cut_e      cut;
    expect_e   expect_rule;
    int        gap;          // idle cycles before the job
    int        rn_index;     // first word in rn_bank
    int        v_index;      // first entry in v_bank_re and v_bank_im
    logic [63:0] mask;       // stored capture mask of the subband
  } job_t;

  // Stimulus of every job, planned before the run
  class track_plan;
    longint        v_re     [      N_ANT] [N_ANT];  // V of the next planned write-back
    longint        v_im     [      N_ANT] [N_ANT];

    job_t          jobs     [          $];
    string         job_label[          $];
    logic   [63:0] rn_bank  [          $];
    longint        v_bank_re[          $];
    longint        v_bank_im[          $];
    bit            planned_v[SUBBAND_MAX];
    logic   [63:0] next_mask;  // mask of the next warm job, random unless set
    bit            next_mask_set;

    // Up to MASK_MAX positions, sometimes none or all of the first MASK_MAX
    function logic [63:0] random_mask();
      logic [63:0] mask;
      int positions[N_ANT];
      int count;
      mask = '0;
      case ($urandom % 8)
        0: count = 0;
        1: count = MASK_MAX;
        default: count = 1 + $urandom % MASK_MAX;
      endcase
      foreach (positions[k]) positions[k] = k;
      positions.shuffle();
      for (int k = 0; k < count; k++) mask[positions[k]] = 1'b1;
      return mask;
    endfunction

    function void add(job_kind_e kind, int subband, int sweeps, cut_e cut, expect_e expect_rule,
                      logic [63:0] rn[], string label);
      job_t job;
      job.kind = kind;
      job.subband = subband;
      job.sweeps = sweeps;
      job.cut = cut;
      job.expect_rule = expect_rule;
      job.gap = $urandom % 6;
      job.mask = next_mask_set ? next_mask : random_mask();
      next_mask_set = 1'b0;

      // The job after a reset starts in the first cycle without it
      if (jobs.size() > 0 && jobs[$].cut != CUT_NONE) job.gap = 0;
      job.rn_index = rn_bank.size();
      job.v_index  = v_bank_re.size();
      if (kind == JOB_WRITE_BACK) begin
        for (int r = 0; r < N_ANT; r++) begin
          for (int c = 0; c < N_ANT; c++) begin
            v_bank_re.push_back(v_re[r][c]);
            v_bank_im.push_back(v_im[r][c]);
          end
        end
        if (cut == CUT_NONE) planned_v[subband] = 1'b1;
      end else begin
        foreach (rn[k]) rn_bank.push_back(rn[k]);
      end
      jobs.push_back(job);
      job_label.push_back(label);
    endfunction

    function void add_write_back(int subband, string label, cut_e cut = CUT_NONE);
      logic [63:0] none[];
      add(JOB_WRITE_BACK, subband, 0, cut, EXPECT_MODEL, none, label);
    endfunction

    function void add_warm(int subband, int sweeps, logic [63:0] rn[], string label,
                           cut_e cut = CUT_NONE, expect_e expect_rule = EXPECT_MODEL);
      add(JOB_WARM, subband, sweeps, cut, expect_rule, rn, label);
    endfunction

    function void add_cold(logic [63:0] rn[], string label);
      add(JOB_COLD, 0, 0, CUT_NONE, EXPECT_MODEL, rn, label);
    endfunction

    function longint random_signed(int bits);
      longint value;
      value = longint'({$urandom, $urandom});
      return value >>> (64 - bits);
    endfunction

    function void set_entry(ref logic [63:0] words[], input int r, input int c, input longint re,
                            input longint im);
      longint mirror_im;
      if (r == c) im = 0;
      mirror_im = (im == -(64'sd1 <<< 31)) ? (64'sd1 <<< 31) - 1 : -im;
      words[r*N_ANT+c] = {32'(re), 32'(im)};
      words[c*N_ANT+r] = {32'(re), 32'(mirror_im)};
    endfunction

    // Rn generators, as normalizer words
    function void rn_random(int bits, output logic [63:0] words[]);
      words = new[N_ANT * N_ANT];
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = r; c < N_ANT; c++) begin
          set_entry(words, r, c, random_signed(bits), random_signed(bits));
        end
      end
    endfunction

    function void rn_full_scale(output logic [63:0] words[]);
      words = new[N_ANT * N_ANT];
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = r; c < N_ANT; c++) begin
          longint re;
          longint im;
          re = ($urandom % 2) ? -(64'sd1 <<< 31) : (64'sd1 <<< 31) - 1;
          im = ($urandom % 2) ? -(64'sd1 <<< 31) : (64'sd1 <<< 31) - 1;
          set_entry(words, r, c, re, im);
        end
      end
    endfunction

    function void rn_constant(longint re, longint im, output logic [63:0] words[]);
      words = new[N_ANT * N_ANT];
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = r; c < N_ANT; c++) set_entry(words, r, c, re, im);
      end
    endfunction

    // Covariance of the first n antennas, zero elsewhere
    function void rn_active(int n, output logic [63:0] words[]);
      logic [63:0] block_words[];
      cm_track_model::random_covariance(n, block_words);
      rn_constant(0, 0, words);
      for (int r = 0; r < n; r++) begin
        for (int c = r; c < n; c++) begin
          set_entry(words, r, c, longint'(signed'(block_words[r*n+c][63:32])),
                    longint'(signed'(block_words[r*n+c][31:0])));
        end
      end
    endfunction

    // V generators, into v_re and v_im
    function void v_unitary(int n);
      longint q_re[][];
      longint q_im[][];
      cm_track_model::random_unitary(n, q_re, q_im);
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = 0; c < N_ANT; c++) begin
          v_re[r][c] = (r < n && c < n) ? q_re[r][c] : 0;
          v_im[r][c] = (r < n && c < n) ? q_im[r][c] : 0;
        end
      end
    endfunction

    function void v_permutation();
      int order[N_ANT];
      foreach (order[k]) order[k] = k;
      order.shuffle();
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = 0; c < N_ANT; c++) begin
          v_re[r][c] = (r == order[c]) ? (64'sd1 <<< 30) : 0;
          v_im[r][c] = 0;
        end
      end
    endfunction

    function void v_identity_from(int first);
      for (int r = first; r < N_ANT; r++) begin
        for (int c = first; c < N_ANT; c++) begin
          v_re[r][c] = (r == c) ? (64'sd1 <<< 30) : 0;
          v_im[r][c] = 0;
        end
      end
    endfunction

    function void v_random(int bits);
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = 0; c < N_ANT; c++) begin
          v_re[r][c] = random_signed(bits);
          v_im[r][c] = random_signed(bits);
        end
      end
    endfunction

    function void v_constant(longint re, longint im);
      for (int r = 0; r < N_ANT; r++) begin
        for (int c = 0; c < N_ANT; c++) begin
          v_re[r][c] = re;
          v_im[r][c] = im;
        end
      end
    endfunction

    // CASES
    function void basic();
      logic [63:0] rn[];
      cm_track_model::random_covariance(N_ANT, rn);
      add_cold(rn, "basic cold");
      v_unitary(N_ANT);
      add_write_back(0, "basic write-back");
      add_warm(0, 1, rn, "basic warm");
      add_cold(rn, "basic cold after warm");
    endfunction

    function void random_jobs(int count);
      logic [63:0] rn[];
      for (int job = 0; job < count; job++) begin
        int subband;
        int flavour;
        string label;
        subband = $urandom % SUBBAND_MAX;
        flavour = $urandom % 3;
        label   = $sformatf("random job %0d flavour %0d", job, flavour);
        if (!planned_v[subband] || $urandom % 3 != 0) begin
          if (flavour == 1) v_random(31 - $urandom % 4);
          else v_unitary(N_ANT);
          add_write_back(subband, label);
        end
        if (flavour == 0) cm_track_model::random_covariance(N_ANT, rn);
        else rn_random(32 - $urandom % 12, rn);
        add_warm(subband, 1 + $urandom % 3, rn, label);
        if ($urandom % 3 == 0) add_cold(rn, {label, " cold"});
      end
    endfunction

    function void directed();
      logic [63:0] rn[];
      v_identity_from(0);
      add_write_back(1, "identity write-back");
      cm_track_model::random_covariance(N_ANT, rn);
      add_warm(1, 1, rn, "identity", CUT_NONE, EXPECT_RN);
      rn_full_scale(rn);
      add_warm(1, 2, rn, "identity full scale", CUT_NONE, EXPECT_RN);

      v_permutation();
      add_write_back(2, "permutation write-back");
      rn_full_scale(rn);
      add_warm(2, 3, rn, "permutation full scale");
      rn_random(32, rn);
      add_warm(2, 1, rn, "permutation");

      v_unitary(N_ANT);
      add_write_back(3, "unitary write-back");
      rn_full_scale(rn);
      add_warm(3, 1, rn, "unitary full scale");
      rn_constant(-(64'sd1 <<< 31), -(64'sd1 <<< 31), rn);
      add_warm(3, 1, rn, "unitary at -2^31");
      rn_constant(0, 0, rn);
      add_warm(3, 1, rn, "zero", CUT_NONE, EXPECT_ZERO);

      // Large V entries saturate T and A0 in both directions
      v_random(32);
      add_write_back(0, "large V write-back");
      rn_full_scale(rn);
      add_warm(0, 2, rn, "large V full scale");
      cm_track_model::random_covariance(N_ANT, rn);
      add_warm(0, 2, rn, "large V");
    endfunction

    // 32 antennas on the full build, with V zero or the identity outside the active block
    function void active_32();
      logic [63:0] rn[];
      for (int flavour = 0; flavour < 2; flavour++) begin
        string label;
        label = flavour ? "32 antennas, identity below" : "32 antennas";
        v_unitary(32);
        if (flavour == 1) v_identity_from(32);
        add_write_back(flavour, {label, " write-back"});
        rn_active(32, rn);
        add_warm(flavour, 1, rn, label, CUT_NONE, EXPECT_ACTIVE_32);
        add_cold(rn, {label, " cold"});
      end
    endfunction

    // Four stored V, written and used out of order
    function void subbands();
      logic [63:0] rn[];
      int write_order[4] = '{2, 0, 3, 1};
      int job_order[8] = '{1, 3, 0, 2, 2, 1, 0, 3};
      foreach (write_order[k]) begin
        v_unitary(N_ANT);
        add_write_back(write_order[k], $sformatf("subband %0d write-back", write_order[k]));
      end
      foreach (job_order[k]) begin
        cm_track_model::random_covariance(N_ANT, rn);
        add_warm(job_order[k], 1 + k % 3, rn, $sformatf("subband %0d job %0d", job_order[k], k));
        if (k == 3) begin
          v_random(30);
          add_write_back(2, "subband 2 rewritten");
        end
      end
    endfunction

    // Each cut job is followed by a complete one on the same stored V
    function void soft_reset();
      logic [63:0] rn[];
      cut_e cut[5] = '{CUT_RN_BEATS, CUT_EIG_ROWS, CUT_PHASE_1, CUT_PHASE_2, CUT_BEFORE_START};
      string name[5] = '{
          "Rn beats",
          "eigenvector rows",
          "phase 1",
          "phase 2",
          "the cycle before the start"
      };
      v_unitary(N_ANT);
      add_write_back(1, "reset write-back");
      foreach (cut[k]) begin
        cm_track_model::random_covariance(N_ANT, rn);
        add_warm(1, 1, rn, {"reset in ", name[k]}, cut[k]);
        cm_track_model::random_covariance(N_ANT, rn);
        add_warm(1, 1 + k % 3, rn, {"after the reset in ", name[k]});
      end

      // Each row holds the old or the new V after a cut write-back, and the new one only where its
      // read came two cycles before the reset
      v_unitary(N_ANT);
      add_write_back(1, "reset in the write-back", CUT_WB_MIDDLE);
      cm_track_model::random_covariance(N_ANT, rn);
      add_warm(1, 1, rn, "after the reset in the write-back");
      v_unitary(N_ANT);
      add_write_back(1, "reset early in the write-back", CUT_WB_EARLY);
      add_warm(1, 2, rn, "after the early reset in the write-back");
      cm_track_model::random_covariance(N_ANT, rn);
      add_warm(1, 1, rn, "reset in phase 1 before a write-back", CUT_PHASE_1);
      v_unitary(N_ANT);
      add_write_back(1, "write-back after the resets");
      add_warm(1, 3, rn, "warm after the resets");
      add_cold(rn, "cold after the resets");
    endfunction

    // A cold job in the first cycle after each hardware reset
    function void hardware_reset();
      logic [63:0] rn[];
      cm_track_model::random_covariance(N_ANT, rn);
      v_unitary(N_ANT);
      add_write_back(3, "hardware reset write-back");
      add_warm(3, 2, rn, "hardware reset in phase 2", CUT_HW_PHASE_2);
      add_cold(rn, "cold after the hardware reset in phase 2");
      add_warm(3, 1, rn, "warm after the hardware reset in phase 2");
      v_unitary(N_ANT);
      add_write_back(3, "hardware reset in the write-back", CUT_HW_WB);
      add_cold(rn, "cold after the hardware reset in the write-back");
      v_unitary(N_ANT);
      add_write_back(3, "write-back after the hardware reset");
      add_warm(3, 3, rn, "warm after the hardware reset in the write-back");
    endfunction

    // V at -2 - 2j and Rn at 2^31 - 1 saturate T low in both parts. The exact A0 sums then reach
    // 2^73 at 64 antennas, which must still round to the largest word.
    function void extreme_v();
      logic [63:0] rn[];
      v_constant(-(64'sd1 <<< 31), -(64'sd1 <<< 31));
      add_write_back(2, "extreme V write-back");
      rn_constant((64'sd1 <<< 31) - 1, 0, rn);

      // Every mask position at the largest diagonal gives the largest E_prev
      next_mask = 64'((65'd1 << MASK_MAX) - 1) << (N_ANT - MASK_MAX);
      next_mask_set = 1'b1;
      add_warm(2, 1, rn, "extreme V");
      rn_constant(-(64'sd1 <<< 31), 0, rn);
      next_mask = 64'((65'd1 << MASK_MAX) - 1);
      next_mask_set = 1'b1;
      add_warm(2, 1, rn, "extreme V, Rn at -2^31");
    endfunction
  endclass

  track_plan plan;

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    nrm_trk_load_valid = 1'b0;
    nrm_trk_load = random_load();
    nrm_trk_start = 1'b0;
    nrm_trk_sweeps = 4'($urandom);
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      drive_idle();
      if (!warm_mode && !wb_mode) begin
        seq_trk_subband = SUBBAND_W'($urandom);
        seq_trk_sweeps  = 2'($urandom);
        seq_trk_mask    = N_ANT'({$urandom, $urandom});
      end
      @(negedge clk);
    end
  endtask

  // Holds a reset from the current cycle and returns in the first cycle without it
  task automatic cut_reset(string label, bit hardware);
    reset_cycle  = cycle;
    reset_window = 1'b1;
    if (hardware) rst_n = 1'b0;
    else ctl_all_soft_reset = 1'b1;
    @(negedge clk);
    seq_trk_warm = 1'b0;
    seq_trk_wb_start = 1'b0;
    repeat (RESET_HOLD - 1) begin
      drive_idle();
      @(negedge clk);
    end
    if (!hardware) begin
      checks++;
      if (trk_ctl_quiet !== 1'b1) begin
        $error("%s: not quiet after %0d cycles of soft reset", label, RESET_HOLD);
        errors++;
      end
    end
    rst_n = 1'b1;
    ctl_all_soft_reset = 1'b0;
    reset_window = 1'b0;
    warm_mode = 1'b0;
    wb_mode = 1'b0;
    energy_armed = 1'b0;
    energy_taken = 1'b0;
    energy_wait = 0;
  endtask

  function automatic void job_rn(int index, output logic [63:0] rn[]);
    rn = new[N_ANT * N_ANT];
    foreach (rn[k]) rn[k] = plan.rn_bank[plan.jobs[index].rn_index+k];
  endfunction

  task automatic run_cold(int index);
    logic [63:0] rn[];
    cm_track_model::load_beat_t beat_list[$];
    int beats_before;
    int starts_before;
    job_rn(index, rn);
    cm_track_model::beats(N_ANT, rn, beat_list);
    beats_before = passed_beats;
    starts_before = passed_starts;
    seq_trk_warm = 1'b0;
    seq_trk_subband = SUBBAND_W'($urandom);
    seq_trk_sweeps = 2'($urandom);
    foreach (beat_list[k]) begin
      nrm_trk_load_valid = 1'b1;
      nrm_trk_load = beat_list[k];
      nrm_trk_start = 1'b0;
      @(negedge clk);

      // The pass-through must not depend on back-to-back beats
      if ($urandom % 8 == 0) begin
        drive_idle();
        @(negedge clk);
      end
    end
    nrm_trk_load_valid = 1'b0;
    nrm_trk_load = random_load();
    nrm_trk_start = 1'b1;
    nrm_trk_sweeps = 4'(4 + $urandom % 7);
    @(negedge clk);
    idle(2);
    checks++;
    if (passed_beats - beats_before != BEATS || passed_starts - starts_before != 1) begin
      $error("%s: %0d beats and %0d starts passed through, expected %0d and 1",
             plan.job_label[index], passed_beats - beats_before, passed_starts - starts_before,
             BEATS);
      errors++;
    end
    cold_jobs++;
  endtask

  task automatic write_back(int index);
    int subband;
    int reset_offset;
    int first;
    int offset;
    bit abandoned;
    string label;
    subband = plan.jobs[index].subband;
    label   = plan.job_label[index];
    for (int r = 0; r < N_ANT; r++) begin
      for (int c = 0; c < N_ANT; c++) begin
        work_re[r][c] = plan.v_bank_re[plan.jobs[index].v_index+r*N_ANT+c];
        work_im[r][c] = plan.v_bank_im[plan.jobs[index].v_index+r*N_ANT+c];
      end
      store_row(r, work_re[r], work_im[r]);
    end
    case (plan.jobs[index].cut)
      CUT_WB_MIDDLE: reset_offset = N_ANT / 2;
      CUT_WB_EARLY: reset_offset = 2;
      CUT_HW_WB: reset_offset = N_ANT / 2;
      default: reset_offset = -1;
    endcase

    read_log.delete();
    done_log.delete();
    seq_trk_warm = 1'b0;
    seq_trk_subband = SUBBAND_W'(subband);
    seq_trk_wb_start = 1'b1;
    wb_mode = 1'b1;
    drive_idle();
    first = cycle;
    @(negedge clk);
    seq_trk_wb_start = 1'b0;
    offset = 1;
    abandoned = 1'b0;
    while (done_log.size() == 0 && offset <= WB_LIMIT) begin
      if (offset == reset_offset) begin
        abandoned = 1'b1;
        cut_reset(label, plan.jobs[index].cut == CUT_HW_WB);
        break;
      end
      drive_idle();
      @(negedge clk);
      offset++;
    end

    // A hardware reset leaves no defined V in the store, so the subband needs a new write-back
    if (abandoned && plan.jobs[index].cut == CUT_HW_WB) begin
      stored_valid[subband] = 1'b0;
      if (partial_subband == subband) partial_subband = -1;
      return;
    end
    if (abandoned) begin
      partial_subband = subband;
      partial_re = work_re;
      partial_im = work_im;
      foreach (partial_row[r]) partial_row[r] = 1'b0;
      foreach (read_log[k]) begin
        if (int'(read_log[k].cycle) <= reset_cycle - 2 && 32'(read_log[k].row) < N_ANT) begin
          partial_row[read_log[k].row] = 1'b1;
        end
      end
      return;
    end

    idle(4);
    wb_mode = 1'b0;
    checks++;
    if (done_log.size() != 1) begin
      $error("%s: %0d write-back done pulses in %0d cycles", label, done_log.size(), WB_LIMIT + 4);
      errors++;
      return;
    end
    if (write_backs == 0) wb_cycles = done_log[0] - first;
    else if (done_log[0] - first != wb_cycles) begin
      $error("%s: write-back took %0d cycles, the first one %0d", label, done_log[0] - first,
             wb_cycles);
      errors++;
    end
    stored_re[subband] = work_re;
    stored_im[subband] = work_im;
    stored_valid[subband] = 1'b1;
    if (partial_subband == subband) partial_subband = -1;
    write_backs++;
  endtask

  // ---------------------------------------------------------------------------
  // WARM JOB CHECKS
  // ---------------------------------------------------------------------------
  function automatic void check_eig_loads(int subband, string label);
    bit seen[N_ANT];
    int partial_count;
    partial_count = 0;
    checks++;
    if (eig_log.size() != N_ANT) begin
      $error("%s: %0d eigenvector rows loaded, expected %0d", label, eig_log.size(), N_ANT);
      errors++;
    end
    foreach (eig_log[k]) begin
      int row;
      row = int'(eig_log[k].row);
      if (k > 0 && eig_log[k].cycle != eig_log[k-1].cycle + 1) begin
        $error("%s: eigenvector row %0d not in the cycle after the previous one", label, row);
        errors++;
      end
      if (row >= N_ANT || seen[row]) begin
        $error("%s: eigenvector row %0d out of range or repeated", label, row);
        errors++;
        continue;
      end
      seen[row] = 1'b1;
      checks++;
      if (row_equal(eig_log[k].data, stored_re[subband][row], stored_im[subband][row])) continue;
      if (partial_subband == subband && partial_row[row] && row_equal(
              eig_log[k].data, partial_re[row], partial_im[row]
          )) begin
        stored_re[subband][row] = partial_re[row];
        stored_im[subband][row] = partial_im[row];
        partial_count++;
        continue;
      end
      $error("%s: eigenvector row %0d differs from the stored V of subband %0d", label, row,
             subband);
      errors++;
    end
    if (partial_subband == subband) begin
      $display("%s: %0d rows of the interrupted write-back were stored", label, partial_count);
      partial_subband = -1;
    end
  endfunction

  function automatic void check_beats(int subband, logic [63:0] rn[], string label,
                                      ref logic [63:0] a0[]);
    longint v_re[][];
    longint v_im[][];
    cm_track_model::load_beat_t want_list[$];
    int index[N_ANT][GROUPS];
    bit seen[N_ANT][GROUPS];
    int mismatches;
    int count;

    v_re = new[N_ANT];
    v_im = new[N_ANT];
    for (int r = 0; r < N_ANT; r++) begin
      v_re[r] = new[N_ANT];
      v_im[r] = new[N_ANT];
      for (int c = 0; c < N_ANT; c++) begin
        v_re[r][c] = stored_re[subband][r][c];
        v_im[r][c] = stored_im[subband][r][c];
      end
    end
    cm_track_model::transform(N_ANT, rn, v_re, v_im, a0);
    cm_track_model::beats(N_ANT, a0, want_list);
    count = 0;
    for (int r = 0; r < N_ANT; r++) begin
      for (int g = r / JAC_BLOCK; g < GROUPS; g++) index[r][g] = count++;
    end

    checks++;
    if (beat_log.size() != BEATS) begin
      $error("%s: %0d load beats, expected %0d", label, beat_log.size(), BEATS);
      errors++;
    end
    mismatches = 0;
    foreach (beat_log[k]) begin
      int r;
      int g;
      cm_jac_load_t want;
      r = int'(beat_log[k].beat.row);
      g = int'(beat_log[k].beat.col_group);
      checks++;
      if (r >= N_ANT || g >= GROUPS || g < r / JAC_BLOCK || seen[r][g]) begin
        $error("%s: beat at row %0d group %0d out of place or repeated", label, r, g);
        errors++;
        continue;
      end
      seen[r][g] = 1'b1;
      want = want_list[index[r][g]];
      if (beat_log[k].beat !== want) begin
        for (int lane = 0; lane < JAC_LOAD_LANES; lane++) begin
          if (beat_log[k].beat.entry[lane] !== want.entry[lane] && mismatches < 8) begin
            $error("%s: A0[%0d][%0d] = %h %h, expected %h %h", label, r, JAC_BLOCK * g + lane,
                   beat_log[k].beat.entry[lane].re, beat_log[k].beat.entry[lane].im,
                   want.entry[lane].re, want.entry[lane].im);
          end
        end
        mismatches++;
      end
    end
    errors += mismatches;

    checks++;
    if (start_log.size() != 1) begin
      $error("%s: %0d starts, expected 1", label, start_log.size());
      errors++;
      return;
    end
    if (beat_log.size() > 0 && beat_log[$].cycle >= start_log[0].cycle) begin
      $error("%s: load beat in cycle %0d, at or after the start in cycle %0d", label,
             beat_log[$].cycle, start_log[0].cycle);
      errors++;
    end
    if (eig_log.size() > 0 && beat_log.size() > 0 && eig_log[$].cycle >= beat_log[0].cycle) begin
      $error("%s: eigenvector load after the first A0 beat", label);
      errors++;
    end
  endfunction

  // Properties of the model's A0 that hold whatever the arithmetic details
  function automatic void check_expectation(expect_e expect_rule, logic [63:0] rn[],
                                            logic [63:0] a0[], string label);
    if (expect_rule == EXPECT_MODEL) return;
    checks++;
    for (int i = 0; i < N_ANT; i++) begin
      for (int j = i; j < N_ANT; j++) begin
        logic [63:0] want;
        case (expect_rule)
          EXPECT_RN: want = rn[i*N_ANT+j];
          EXPECT_ZERO: want = '0;
          default: want = (i < 32 && j < 32) ? a0[i*N_ANT+j] : '0;
        endcase
        if (a0[i*N_ANT+j] !== want) begin
          $error("%s: model A0[%0d][%0d] = %h, expected %h", label, i, j, a0[i*N_ANT+j], want);
          errors++;
        end
      end
    end
  endfunction

  task automatic run_warm(int index);
    logic [63:0] rn[];
    logic [63:0] a0[];
    cm_track_model::load_beat_t beat_list[$];
    int subband;
    int sweeps;
    int reset_offset;
    int first;
    int offset;
    bit abandoned;
    string label;
    subband = plan.jobs[index].subband;
    sweeps  = plan.jobs[index].sweeps;
    label   = plan.job_label[index];
    job_rn(index, rn);
    cm_track_model::beats(N_ANT, rn, beat_list);
    case (plan.jobs[index].cut)
      CUT_RN_BEATS: reset_offset = BEATS / 2;
      CUT_EIG_ROWS: reset_offset = eig_offset + N_ANT / 2;
      CUT_PHASE_1: reset_offset = eig_offset + N_ANT * N_ANT / 2;
      CUT_PHASE_2: reset_offset = beat_offset + (job_cycles - beat_offset) / 2;
      CUT_BEFORE_START: reset_offset = job_cycles - 1;
      CUT_HW_PHASE_2: reset_offset = beat_offset + (job_cycles - beat_offset) / 2;
      default: reset_offset = -1;
    endcase

    // The transform must not read the eigenvector array in a job
    for (int r = 0; r < N_ANT; r++) eig_array[r] = random_row();
    beat_log.delete();
    start_log.delete();
    eig_log.delete();
    seq_trk_warm = 1'b1;
    seq_trk_subband = SUBBAND_W'(subband);
    seq_trk_sweeps = 2'(sweeps);
    seq_trk_mask = N_ANT'(plan.jobs[index].mask);
    warm_mode = 1'b1;
    idle(1 + $urandom % 4);

    first = cycle;
    offset = 0;
    abandoned = 1'b0;
    forever begin
      if (offset < BEATS) begin
        nrm_trk_load_valid = 1'b1;
        nrm_trk_load = beat_list[offset];
        nrm_trk_start = 1'b0;
      end else if (offset == BEATS) begin
        nrm_trk_load_valid = 1'b0;
        nrm_trk_load = random_load();
        nrm_trk_start = 1'b1;
        nrm_trk_sweeps = 4'(COLD_SWEEPS);
      end else drive_idle();
      if (offset == reset_offset) begin
        abandoned = 1'b1;
        cut_reset(label, plan.jobs[index].cut == CUT_HW_PHASE_2);
        break;
      end
      @(negedge clk);
      offset++;
      if (offset > BEATS && start_log.size() > 0) break;
      if (offset > JOB_LIMIT) begin
        $error("%s: no start within %0d cycles of the first Rn beat", label, JOB_LIMIT);
        errors++;
        break;
      end
    end
    if (abandoned) return;

    // Warm is held through the start cycle only
    seq_trk_warm = 1'b0;
    warm_mode = 1'b0;
    idle(3);

    check_eig_loads(subband, label);
    check_beats(subband, rn, label, a0);
    check_expectation(plan.jobs[index].expect_rule, rn, a0, label);

    // E_prev from the model's A0
    begin
      longint want;
      want = capture_energy(a0, plan.jobs[index].mask);
      checks++;
      energy_checks++;
      if (!energy_taken) begin
        $error("%s: no E_prev taken after the start", label);
        errors++;
      end else if (longint'(energy_held) != want) begin
        $error("%s: E_prev %0d, expected %0d over %0d positions", label, energy_held, want,
               $countones(plan.jobs[index].mask));
        errors++;
      end
    end
    if (start_log.size() == 1) begin
      int cycles;
      int row_at;
      int beat_at;
      cycles  = int'(start_log[0].cycle) - first;
      row_at  = (eig_log.size() > 0) ? int'(eig_log[0].cycle) - first : -1;
      beat_at = (beat_log.size() > 0) ? int'(beat_log[0].cycle) - first : -1;
      if (start_log[0].sweeps !== 4'(sweeps) || start_log[0].warm !== 1'b1) begin
        $error("%s: start with sweeps %0d warm %0b, expected %0d 1", label, start_log[0].sweeps,
               start_log[0].warm, sweeps);
        errors++;
      end

      // Every warm job repeats the timing of the first
      if (warm_jobs == 0) begin
        job_cycles  = cycles;
        eig_offset  = row_at;
        beat_offset = beat_at;
        $display("warm job: from the first Rn beat, row %0d, A0 beat %0d, start %0d cycles",
                 eig_offset, beat_offset, job_cycles);
      end else if (cycles != job_cycles || row_at != eig_offset || beat_at != beat_offset) begin
        $error("%s: row %0d, A0 beat %0d, start %0d cycles, the first job %0d %0d %0d", label,
               row_at, beat_at, cycles, eig_offset, beat_offset, job_cycles);
        errors++;
      end
    end
    warm_jobs++;
  endtask

  initial begin
    string case_name;
    int random_jobs;
    errors = 0;
    checks = 0;
    cycle = 0;
    warm_mode = 1'b0;
    wb_mode = 1'b0;
    reset_window = 1'b0;
    reset_cycle = 0;
    partial_subband = -1;
    warm_jobs = 0;
    cold_jobs = 0;
    write_backs = 0;
    passed_beats = 0;
    passed_starts = 0;
    foreach (stored_valid[s]) stored_valid[s] = 1'b0;
    energy_armed = 1'b0;
    energy_taken = 1'b0;
    energy_wait = 0;
    energy_checks = 0;
    energy_hold_cycles = 0;
    for (int r = 0; r < N_ANT; r++) eig_array[r] = random_row();
    if (!$value$plusargs("case=%s", case_name)) case_name = "all";
    if (!$value$plusargs("random=%d", random_jobs)) random_jobs = 4;

    // The first warm job sets the timing that the cut points use
    plan = new();
    plan.basic();
    if (case_name == "random" || case_name == "all") plan.random_jobs(random_jobs);
    if (case_name == "directed" || case_name == "all") plan.directed();
    if ((case_name == "active_32" || case_name == "all") && N_ANT == 64) plan.active_32();
    if (case_name == "subbands" || case_name == "all") plan.subbands();
    if (case_name == "soft_reset" || case_name == "all") plan.soft_reset();
    if (case_name == "hardware_reset" || case_name == "all") plan.hardware_reset();
    if (case_name == "extreme_v" || case_name == "all") plan.extreme_v();
    $display("case %s: %0d jobs", case_name, plan.jobs.size());

    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    ctl_all_soft_reset = 1'b0;
    seq_trk_warm = 1'b0;
    seq_trk_subband = '0;
    seq_trk_sweeps = '0;
    seq_trk_mask = '0;
    seq_trk_wb_start = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    foreach (plan.jobs[k]) begin
      idle(plan.jobs[k].gap);
      case (plan.jobs[k].kind)
        JOB_COLD: run_cold(k);
        JOB_WRITE_BACK: write_back(k);
        default: run_warm(k);
      endcase
    end
    idle(8);

    $display("tb_track: %0d warm jobs, %0d cold jobs, %0d write-backs of %0d cycles, N_ANT %0d",
             warm_jobs, cold_jobs, write_backs, wb_cycles, N_ANT);
    $display("tb_track: %0d E_prev values checked, held for %0d cycles", energy_checks, energy_hold_cycles);
    if (warm_jobs == 0 || cold_jobs == 0 || write_backs == 0 || checks == 0 || energy_checks != warm_jobs ||
        energy_hold_cycles == 0) begin
      $display("TEST FAILED tb_track checked nothing");
      $fatal(1, "tb_track checked nothing");
    end
    if (errors != 0) begin
      $display("TEST FAILED tb_track errors=%0d", errors);
      $fatal(1, "tb_track FAILED: %0d errors", errors);
    end
    $display("TEST PASSED tb_track checks=%0d", checks);
    $finish;
  end

  initial begin
    #200000000;
    $display("TEST FAILED tb_track timed out");
    $fatal(1, "tb_track timed out");
  end

endmodule
