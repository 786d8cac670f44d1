// Moving channel and dump records of the tracking job-chain benches.
package cm_track_chain_pkg;
  import cm_jacobi_model_pkg::*;

  localparam real Pi = 3.14159265358979323846;

  typedef real real2d_t[][];

  // ---------------------------------------------------------------------------
  // RANDOM NUMBERS
  // ---------------------------------------------------------------------------
  // The bench draws its stimulus from its own generator, seeded by a name, so a
  // named seed gives the same channel in every simulator and with every plusarg.
  class cm_track_random;
    bit [63:0] state;

    function new(string name);
      state = 64'hcbf2_9ce4_8422_2325;
      for (int i = 0; i < name.len(); i++) begin
        state = state ^ 64'(name[i]);
        state = state * 64'h0000_0100_0000_01b3;
      end
      if (state == 0) state = 1;
    endfunction

    function bit [63:0] next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_f491_4f6c_dd1d;
    endfunction

    // Uniform in (0, 1)
    function real uniform();
      bit [63:0] word = next();
      return (real'(word[63:11]) + 0.5) / 2.0 ** 53;
    endfunction

    function void gauss_pair(output real x, output real y);
      real radius = $sqrt(-$ln(uniform()));
      real angle = 2.0 * Pi * uniform();
      x = radius * $cos(angle);
      y = radius * $sin(angle);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // MOVING CHANNEL
  // ---------------------------------------------------------------------------
  // The average of an occasion is U B U^H. B holds the dominant eigenvalues on
  // its first L diagonal entries and the noise floor in the block below, either
  // flat or a sample covariance of white noise. Each move multiplies U by a
  // random unitary whose eigenphases lie within the move angle, so no subspace
  // turns by more than that angle.
  class cm_track_channel;
    int n;
    int dominant;
    bit sample_floor;
    real spread_db;
    int snapshots;  // of the sample-covariance floor
    real trace_target;  // trace of the 48-bit average
    cm_track_random random;

    real u_re[][];
    real u_im[][];
    real eigen[];  // dominant eigenvalues
    real floor_re[][];  // noise block of B
    real floor_im[][];
    real floor_top;  // its largest eigenvalue, from the power iteration

    function new(int n, int dominant, bit sample_floor, string seed, real spread_db = 27.0,
                 int snapshots = 0);
      this.n = n;
      this.snapshots = (snapshots > 0) ? snapshots : 8 * n;
      this.dominant = dominant;
      this.sample_floor = sample_floor;
      this.spread_db = spread_db;
      trace_target = 2.0 ** 40;
      random = new(seed);
      u_re = square(n);
      u_im = square(n);
      floor_re = square(n - dominant);
      floor_im = square(n - dominant);
      eigen = new[dominant];
      foreach (eigen[k]) eigen[k] = 10.0 ** (-spread_db / 10.0 * k / (dominant - 1));
      build_floor();
      replace();
    endfunction

    static function real2d_t square(int size);
      real2d_t matrix = new[size];
      foreach (matrix[i]) matrix[i] = new[size];
      return matrix;
    endfunction

    // An unrelated channel: a new Haar basis, the same spectrum
    function void replace();
      haar(u_re, u_im);
    endfunction

    // Gram-Schmidt of a complex Gaussian matrix, by columns
    function void haar(ref real q_re[][], ref real q_im[][]);
      for (int i = 0; i < n; i++) begin
        // The pair goes through locals, because Verilator cannot pass an element of a nested dynamic
        // array as an output argument.
        for (int j = 0; j < n; j++) begin
          real x;
          real y;
          random.gauss_pair(x, y);
          q_re[i][j] = x;
          q_im[i][j] = y;
        end
      end
      for (int j = 0; j < n; j++) begin
        real norm = 0.0;
        for (int k = 0; k < j; k++) begin
          real dot_re = 0.0, dot_im = 0.0;
          for (int i = 0; i < n; i++) begin
            dot_re += q_re[i][k] * q_re[i][j] + q_im[i][k] * q_im[i][j];
            dot_im += q_re[i][k] * q_im[i][j] - q_im[i][k] * q_re[i][j];
          end
          for (int i = 0; i < n; i++) begin
            q_re[i][j] -= dot_re * q_re[i][k] - dot_im * q_im[i][k];
            q_im[i][j] -= dot_re * q_im[i][k] + dot_im * q_re[i][k];
          end
        end
        for (int i = 0; i < n; i++) norm += q_re[i][j] * q_re[i][j] + q_im[i][j] * q_im[i][j];
        norm = $sqrt(norm);
        for (int i = 0; i < n; i++) begin
          q_re[i][j] /= norm;
          q_im[i][j] /= norm;
        end
      end
    endfunction

    // U <- W diag(exp(j phi)) W^H U with |phi| up to the move angle
    function void move(real angle_deg);
      real w_re[][] = square(n);
      real w_im[][] = square(n);
      real x_re[][] = square(n);
      real x_im[][] = square(n);
      real phase_re[] = new[n];
      real phase_im[] = new[n];
      real limit = angle_deg * Pi / 180.0;

      haar(w_re, w_im);
      foreach (phase_re[k]) begin
        real phi = limit * (2.0 * random.uniform() - 1.0);
        phase_re[k] = $cos(phi);
        phase_im[k] = $sin(phi);
      end

      // X = diag(phase) W^H U
      for (int k = 0; k < n; k++) begin
        for (int j = 0; j < n; j++) begin
          real sum_re = 0.0, sum_im = 0.0;
          for (int i = 0; i < n; i++) begin
            sum_re += w_re[i][k] * u_re[i][j] + w_im[i][k] * u_im[i][j];
            sum_im += w_re[i][k] * u_im[i][j] - w_im[i][k] * u_re[i][j];
          end
          x_re[k][j] = phase_re[k] * sum_re - phase_im[k] * sum_im;
          x_im[k][j] = phase_re[k] * sum_im + phase_im[k] * sum_re;
        end
      end

      // U = W X
      for (int i = 0; i < n; i++) begin
        for (int j = 0; j < n; j++) begin
          real sum_re = 0.0, sum_im = 0.0;
          for (int k = 0; k < n; k++) begin
            sum_re += w_re[i][k] * x_re[k][j] - w_im[i][k] * x_im[k][j];
            sum_im += w_re[i][k] * x_im[k][j] + w_im[i][k] * x_re[k][j];
          end
          u_re[i][j] = sum_re;
          u_im[i][j] = sum_im;
        end
      end
    endfunction

    // Noise block, scaled so that its largest eigenvalue is half the last
    // dominant one (the 3 dB gap). The power iteration only approaches that
    // eigenvalue from below, so the block is scaled 2 % further down.
    function void build_floor();
      int  size = n - dominant;
      real top = eigen[dominant-1] / 2.0;
      if (!sample_floor) begin
        foreach (floor_re[i, j]) begin
          floor_re[i][j] = (i == j) ? top : 0.0;
          floor_im[i][j] = 0.0;
        end
        floor_top = top;
        return;
      end
      begin
        real x_re  [][] = new[size];
        real x_im  [][] = new[size];
        real scale;
        foreach (x_re[i]) begin
          x_re[i] = new[snapshots];
          x_im[i] = new[snapshots];
          // Through locals, as in haar
          for (int t = 0; t < snapshots; t++) begin
            real x;
            real y;
            random.gauss_pair(x, y);
            x_re[i][t] = x;
            x_im[i][t] = y;
          end
        end
        for (int i = 0; i < size; i++) begin
          for (int j = 0; j < size; j++) begin
            real sum_re = 0.0, sum_im = 0.0;
            for (int t = 0; t < snapshots; t++) begin
              sum_re += x_re[i][t] * x_re[j][t] + x_im[i][t] * x_im[j][t];
              sum_im += x_im[i][t] * x_re[j][t] - x_re[i][t] * x_im[j][t];
            end
            floor_re[i][j] = sum_re / snapshots;
            floor_im[i][j] = (i == j) ? 0.0 : sum_im / snapshots;
          end
        end
        floor_top = largest_eigenvalue(floor_re, floor_im);
        scale = top / (1.02 * floor_top);
        foreach (floor_re[i, j]) begin
          floor_re[i][j] *= scale;
          floor_im[i][j] *= scale;
        end
        floor_top *= scale;
      end
    endfunction

    function real largest_eigenvalue(real m_re[][], real m_im[][]);
      int size = m_re.size();
      real x_re[] = new[size];
      real x_im[] = new[size];
      real value = 0.0;
      foreach (x_re[i]) begin
        x_re[i] = 1.0 + 0.01 * i;
        x_im[i] = 0.0;
      end
      repeat (400) begin
        real y_re[] = new[size];
        real y_im[] = new[size];
        real norm = 0.0, dot = 0.0;
        for (int i = 0; i < size; i++) begin
          y_re[i] = 0.0;
          y_im[i] = 0.0;
          for (int j = 0; j < size; j++) begin
            y_re[i] += m_re[i][j] * x_re[j] - m_im[i][j] * x_im[j];
            y_im[i] += m_re[i][j] * x_im[j] + m_im[i][j] * x_re[j];
          end
          dot += x_re[i] * y_re[i] + x_im[i] * y_im[i];
          norm += y_re[i] * y_re[i] + y_im[i] * y_im[i];
        end
        value = dot;
        norm  = $sqrt(norm);
        foreach (x_re[i]) begin
          x_re[i] = y_re[i] / norm;
          x_im[i] = y_im[i] / norm;
        end
      end
      return value;
    endfunction

    // Stationary channel drawn from snapshots: the dominant eigenvalues stand
    // over a white floor of 1, the smallest at `lowest` times it, the others
    // spread above it by spread_db.
    function void set_over_floor(real lowest, real spread);
      int size = n - dominant;
      foreach (eigen[k])
        eigen[k] = lowest * ((dominant == 1) ? 1.0 : 10.0 ** (spread / 10.0 * (dominant - 1 - k) / (dominant - 1)));
      foreach (floor_re[i, j]) begin
        floor_re[i][j] = (i == j) ? 1.0 : 0.0;
        floor_im[i][j] = 0.0;
      end
      floor_top = 1.0;
    endfunction

    // Sample covariance of `count` snapshots y = U B^(1/2) x, scaled as average()
    function void draw(int count, output longint acc_re[], output longint acc_im[]);
      real b_root[] = new[n];
      real x_re[][] = new[n];
      real x_im[][] = new[n];
      real y_re[][] = new[n];
      real y_im[][] = new[n];
      real trace = 0.0;
      real scale;
      foreach (b_root[k]) b_root[k] = $sqrt((k < dominant) ? eigen[k] : floor_re[k-dominant][k-dominant]);
      foreach (x_re[k]) begin
        x_re[k] = new[count];
        x_im[k] = new[count];
        for (int t = 0; t < count; t++) begin
          real x;
          real y;
          random.gauss_pair(x, y);
          x_re[k][t] = b_root[k] * x;
          x_im[k][t] = b_root[k] * y;
        end
      end
      for (int i = 0; i < n; i++) begin
        y_re[i] = new[count];
        y_im[i] = new[count];
        for (int t = 0; t < count; t++) begin
          real sum_re = 0.0, sum_im = 0.0;
          for (int k = 0; k < n; k++) begin
            sum_re += u_re[i][k] * x_re[k][t] - u_im[i][k] * x_im[k][t];
            sum_im += u_re[i][k] * x_im[k][t] + u_im[i][k] * x_re[k][t];
          end
          y_re[i][t] = sum_re;
          y_im[i][t] = sum_im;
        end
      end
      for (int i = 0; i < n; i++) for (int t = 0; t < count; t++) trace += y_re[i][t] ** 2 + y_im[i][t] ** 2;
      scale = trace_target / trace;
      pack_product(y_re, y_im, y_re, y_im, count, scale, acc_re, acc_im);
    endfunction

    // Average of the occasion as the covariance store holds it: upper
    // triangle packed by rows, integers of the 48-bit word, real diagonal
    function void average(output longint acc_re[], output longint acc_im[]);
      int size = n - dominant;
      real y_re[][] = square(n);
      real y_im[][] = square(n);
      real trace = 0.0;
      real scale;
      foreach (eigen[k]) trace += eigen[k];
      for (int i = 0; i < size; i++) trace += floor_re[i][i];
      scale = trace_target / trace;

      // Y = U B
      for (int i = 0; i < n; i++) begin
        for (int k = 0; k < dominant; k++) begin
          y_re[i][k] = u_re[i][k] * eigen[k];
          y_im[i][k] = u_im[i][k] * eigen[k];
        end
        for (int k = 0; k < size; k++) begin
          real sum_re = 0.0, sum_im = 0.0;
          for (int m = 0; m < size; m++) begin
            sum_re += u_re[i][dominant+m] * floor_re[m][k] - u_im[i][dominant+m] * floor_im[m][k];
            sum_im += u_re[i][dominant+m] * floor_im[m][k] + u_im[i][dominant+m] * floor_re[m][k];
          end
          y_re[i][dominant+k] = sum_re;
          y_im[i][dominant+k] = sum_im;
        end
      end

      // R = Y U^H, upper triangle
      pack_product(y_re, y_im, u_re, u_im, n, scale, acc_re, acc_im);
    endfunction

    // Upper triangle of A B^H over `inner` terms, scaled and packed by rows as the covariance store holds it
    function void pack_product(real a_re[][], real a_im[][], real b_re[][], real b_im[][], int inner, real scale,
                               output longint acc_re[], output longint acc_im[]);
      acc_re = new[n * (n + 1) / 2];
      acc_im = new[n * (n + 1) / 2];
      for (int r = 0; r < n; r++) begin
        for (int c = r; c < n; c++) begin
          real sum_re = 0.0, sum_im = 0.0;
          int e = cm_jacobi_average::index(n, r, c);
          for (int k = 0; k < inner; k++) begin
            sum_re += a_re[r][k] * b_re[c][k] + a_im[r][k] * b_im[c][k];
            sum_im += a_im[r][k] * b_re[c][k] - a_re[r][k] * b_im[c][k];
          end
          acc_re[e] = longint'(sum_re * scale);
          acc_im[e] = (r == c) ? 0 : longint'(sum_im * scale);
        end
      end
    endfunction
  endclass

  // Packed upper triangle of an n-antenna average placed on antennas 0 to n - 1 of a larger build
  function automatic void embed(int n, int n_build, longint acc_re[], longint acc_im[], output longint wide_re[],
                                output longint wide_im[]);
    wide_re = new[n_build * (n_build + 1) / 2];
    wide_im = new[n_build * (n_build + 1) / 2];
    foreach (wide_re[e]) begin
      wide_re[e] = 0;
      wide_im[e] = 0;
    end
    for (int r = 0; r < n; r++) begin
      for (int c = r; c < n; c++) begin
        wide_re[cm_jacobi_average::index(n_build, r, c)] = acc_re[cm_jacobi_average::index(n, r, c)];
        wide_im[cm_jacobi_average::index(n_build, r, c)] = acc_im[cm_jacobi_average::index(n, r, c)];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // UNITARITY OF A STORED V
  // ---------------------------------------------------------------------------
  // Largest | ||v_j|| - 1 | over the columns and largest |(V^H V)_ij| off the diagonal
  function automatic void unitarity(int n, longint v_re[][], longint v_im[][],
                                    output real norm_error, output real coupling);
    real scale = 2.0 ** 30;
    norm_error = 0.0;
    coupling   = 0.0;
    for (int i = 0; i < n; i++) begin
      for (int j = i; j < n; j++) begin
        real sum_re = 0.0, sum_im = 0.0, size;
        for (int r = 0; r < n; r++) begin
          real xr = v_re[r][i] / scale, xi = v_im[r][i] / scale;
          real yr = v_re[r][j] / scale, yi = v_im[r][j] / scale;
          sum_re += xr * yr + xi * yi;
          sum_im += xr * yi - xi * yr;
        end
        if (i == j) begin
          size = $sqrt(sum_re) - 1.0;
          if (size < 0.0) size = -size;
          if (size > norm_error) norm_error = size;
        end else begin
          size = $sqrt(sum_re * sum_re + sum_im * sum_im);
          if (size > coupling) coupling = size;
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // DUMP RECORDS
  // ---------------------------------------------------------------------------
  // One record per job in the layout the eigenvalue check reads, with the
  // job's kind and loss flag and the stimulus figures added.
  function automatic void dump_job(int fd, string name, int n, int dominant, int sweeps, bit warm,
                                   bit loss, real move_deg, logic [63:0] matrix[],
                                   logic [31:0] diag[], logic [63:0] v[], logic [63:0] a0[] = {});
    $fdisplay(fd, "case %s", name);
    $fdisplay(fd, "n %0d", n);
    $fdisplay(fd, "l %0d", dominant);
    $fdisplay(fd, "sweeps %0d", sweeps);
    $fdisplay(fd, "warm %0d", warm);
    $fdisplay(fd, "loss %0d", loss);
    $fdisplay(fd, "move %0.3f", move_deg);
    $fdisplay(fd, "afrac 31");
    $fdisplay(fd, "vfrac 30");
    $fdisplay(fd, "matrix");
    foreach (matrix[i]) $fdisplay(fd, "%016x", matrix[i]);
    $fdisplay(fd, "diag");
    foreach (diag[i]) $fdisplay(fd, "%08x", diag[i]);
    $fdisplay(fd, "v");
    foreach (v[i]) $fdisplay(fd, "%016x", v[i]);
    if (a0.size() != 0) begin
      $fdisplay(fd, "a0");
      foreach (a0[i]) $fdisplay(fd, "%016x", a0[i]);
    end
    $fdisplay(fd, "end");
  endfunction

endpackage
