// ---------------------------------------------------------------------------
// PRECODE AND CALIBRATION ARITHMETIC
// ---------------------------------------------------------------------------
class cm_dl_precode;

  static function logic [IQ_W-1:0] round_saturate(longint value, int shift);
    longint rounded = (value + (longint'(1) << (shift - 1))) >>> shift;
    if (rounded > 32767) return 16'sh7FFF;
    if (rounded < -32768) return 16'sh8000;
    return IQ_W'(rounded);
  endfunction

  static function longint re(logic [CPX_W-1:0] value);
    return longint'($signed(value[IQ_W-1:0]));
  endfunction

  static function longint im(logic [CPX_W-1:0] value);
    return longint'($signed(value[CPX_W-1:IQ_W]));
  endfunction

  // p_a = sum over l < n_beam of conj(w_la) s_l, exact, then rounded by S
  static function logic [CPX_W-1:0] column(logic [CPX_W-1:0] weight[BEAM_MAX][64], logic [CPX_W-1:0] layer[BEAM_MAX],
                                           int antenna, int n_beam, int dl_shift);
    longint acc_re = 0;
    longint acc_im = 0;
    for (int l = 0; l < n_beam && l < BEAM_MAX; l++) begin
      acc_re += re(weight[l][antenna]) * re(layer[l]) + im(weight[l][antenna]) * im(layer[l]);
      acc_im += re(weight[l][antenna]) * im(layer[l]) - im(weight[l][antenna]) * re(layer[l]);
    end
    return {
      round_saturate(acc_im, DL_PRECODE_SHIFT + dl_shift), round_saturate(acc_re, DL_PRECODE_SHIFT + dl_shift)
    };
  endfunction

  // x_a = p_a c_a with c in Q2.14
  static function logic [CPX_W-1:0] calibrate(logic [CPX_W-1:0] value, logic [CPX_W-1:0] factor);
    longint x_re = re(value) * re(factor) - im(value) * im(factor);
    longint x_im = re(value) * im(factor) + im(value) * re(factor);
    return {round_saturate(x_im, DL_CAL_SHIFT), round_saturate(x_re, DL_CAL_SHIFT)};
  endfunction

  static function logic [CPX_W-1:0] antenna(logic [CPX_W-1:0] weight[BEAM_MAX][64], logic [CPX_W-1:0] layer[BEAM_MAX],
                                            int index, int n_beam, int dl_shift, logic [CPX_W-1:0] factor);
    return calibrate(column(weight, layer, index, n_beam, dl_shift), factor);
  endfunction

  static function logic [CPX_W-1:0] cpx(int i_part, int q_part);
    return {IQ_W'(q_part), IQ_W'(i_part)};
  endfunction

  // Known answers worked by hand: gain, conjugation, ignored layers, shift,
  // rounding of ties toward plus infinity, saturation and calibration
  static function int self_check();
    logic [CPX_W-1:0] weight[BEAM_MAX][64];
    logic [CPX_W-1:0] layer[BEAM_MAX];
    int errors = 0;
    foreach (weight[l, a]) weight[l][a] = '0;
    foreach (layer[l]) layer[l] = '0;

    weight[0][0] = cpx(16384, 0);
    layer[0] = cpx(4096, 0);
    if (antenna(weight, layer, 0, 16, 0, DL_CAL_ONE) != cpx(16384, 0)) errors++;
    if (antenna(weight, layer, 0, 16, 3, DL_CAL_ONE) != cpx(2048, 0)) errors++;
    if (antenna(weight, layer, 0, 16, 0, cpx(0, 16384)) != cpx(0, 16384)) errors++;

    weight[0][0] = cpx(0, 16384);
    layer[0] = cpx(0, 4096);
    if (antenna(weight, layer, 0, 16, 0, DL_CAL_ONE) != cpx(16384, 0)) errors++;

    weight[0][0] = '0;
    weight[1][0] = cpx(16384, 0);
    layer[1] = cpx(4096, 0);
    if (antenna(weight, layer, 0, 1, 0, DL_CAL_ONE) != '0) errors++;
    if (antenna(weight, layer, 0, 2, 0, DL_CAL_ONE) != cpx(16384, 0)) errors++;

    weight[1][0] = cpx(1, 0);
    layer[1] = cpx(2048, 0);
    if (antenna(weight, layer, 0, 16, 0, DL_CAL_ONE) != cpx(1, 0)) errors++;
    layer[1] = cpx(-2048, 0);
    if (antenna(weight, layer, 0, 16, 0, DL_CAL_ONE) != cpx(0, 0)) errors++;

    if (calibrate(cpx(1, -1), cpx(8192, 0)) != cpx(1, 0)) errors++;
    if (calibrate(cpx(32767, 0), cpx(32767, 0)) != cpx(32767, 0)) errors++;
    if (calibrate(cpx(32767, 0), cpx(-32768, 0)) != cpx(-32768, 0)) errors++;
    if (calibrate(cpx(16384, 0), cpx(32767, 0)) != cpx(32767, 0)) errors++;

    foreach (weight[l, a]) weight[l][a] = cpx(32767, 0);
    foreach (layer[l]) layer[l] = cpx(32767, -32768);
    if (antenna(weight, layer, 5, 16, 0, DL_CAL_ONE) != cpx(32767, -32768)) errors++;
    return errors;
  endfunction

endclass
