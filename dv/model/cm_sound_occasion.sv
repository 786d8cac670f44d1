// ---------------------------------------------------------------------------
// SOUNDING OCCASION
// ---------------------------------------------------------------------------
// Accumulation bank of one occasion: the upper triangle of sum y_p conj(y_q)
// per subband, exact, in packed row-major order.
class cm_sound_occasion;

  int n;  // matrix size, 64 for 32-antenna runs too
  int abs_slot;
  cm_epoch_cfg_t cfg;  // settings of the occasion's epoch
  longint unsigned open_cycle;  // first sounding vector
  longint unsigned take_early;  // the bank is taken at the first drain beat, in this window
  longint unsigned take_late;
  longint acc_re[SUBBAND_MAX][];
  longint acc_im[SUBBAND_MAX][];
  int vectors[SUBBAND_MAX];
  int symbols[$];  // sounding symbols seen, in order
  logic [CPX_W-1:0] samples[SUBBAND_MAX][$][];  // kept for the NumPy check
  cm_sound_occasion previous;  // opened just before this one, none after a reset
  bit bank_known;  // whether it found a bank is decided
  bit skipped;  // found no free bank
  bit marked;  // first occasion opened after a skip, every job cold

  function new(int n, int abs_slot, cm_epoch_cfg_t cfg);
    this.n = n;
    this.abs_slot = abs_slot;
    this.cfg = cfg;
    for (int s = 0; s < SUBBAND_MAX; s++) begin
      acc_re[s] = new[n * (n + 1) / 2];
      acc_im[s] = new[n * (n + 1) / 2];
      foreach (acc_re[s][e]) begin
        acc_re[s][e] = 0;
        acc_im[s][e] = 0;
      end
      vectors[s] = 0;
    end
  endfunction

  static function longint part(logic [CPX_W-1:0] value, bit imaginary);
    return imaginary ? longint'($signed(value[CPX_W-1:IQ_W])) : longint'($signed(value[IQ_W-1:0]));
  endfunction

  // One sounding vector, antenna a at index a (antennas past n_used read zero).
  // A drain cut by the close adds only the entries below `entries`.
  function void add(int subband, logic [CPX_W-1:0] antenna[64], bit keep_samples, int entries = -1);
    logic [CPX_W-1:0] kept[] = new[n];
    for (int p = 0; p < n; p++) begin
      longint p_re = part(antenna[p], 1'b0);
      longint p_im = part(antenna[p], 1'b1);
      kept[p] = antenna[p];
      for (int q = p; q < n; q++) begin
        longint q_re = part(antenna[q], 1'b0);
        longint q_im = part(antenna[q], 1'b1);
        int e = cm_jacobi_average::index(n, p, q);
        if (entries >= 0 && e >= entries) continue;
        acc_re[subband][e] += p_re * q_re + p_im * q_im;
        if (q != p) acc_im[subband][e] += p_im * q_re - p_re * q_im;
      end
    end
    vectors[subband]++;
    if (keep_samples && entries < 0) samples[subband].push_back(kept);
  endfunction

endclass
