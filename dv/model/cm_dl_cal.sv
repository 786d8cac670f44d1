// ---------------------------------------------------------------------------
// CALIBRATION TABLE
// ---------------------------------------------------------------------------
class cm_dl_cal_table;
  int first_slot;
  logic [CPX_W-1:0] factor[SUBBAND_MAX][64];
endclass

// Shadow table written through CAL_INDEX and CAL_DATA, and the committed
// tables, each with the first absolute slot of its epoch
class cm_dl_cal;
  logic [CPX_W-1:0] shadow[SUBBAND_MAX][64];
  int index_antenna;
  int index_subband;
  cm_dl_cal_table tables[$];  // oldest first

  function new();
    reset();
  endfunction

  function void reset();
    foreach (shadow[s, a]) shadow[s][a] = DL_CAL_ONE;
    index_antenna = 0;
    index_subband = 0;
    follow();
  endfunction

  function void set_index(int antenna, int subband);
    index_antenna = antenna;
    index_subband = subband;
  endfunction

  // Antenna first, wrapping from antenna 63 of subband 3 to 0 of subband 0.
  // Byte lanes whose strobe is low keep their value.
  function void write(logic [CPX_W-1:0] data, logic [3:0] strobe = 4'hF);
    for (int b = 0; b < 4; b++) if (strobe[b]) shadow[index_subband][index_antenna][8*b+:8] = data[8*b+:8];
    index_antenna++;
    if (index_antenna == 64) begin
      index_antenna = 0;
      index_subband = (index_subband + 1) % SUBBAND_MAX;
    end
  endfunction

  function cm_dl_cal_table snapshot(int first_slot);
    cm_dl_cal_table table_copy = new();
    table_copy.first_slot = first_slot;
    foreach (shadow[s, a]) table_copy.factor[s][a] = shadow[s][a];
    return table_copy;
  endfunction

  // While the block is disabled the tables follow the shadow table
  function void follow();
    tables.delete();
    tables.push_back(snapshot(-1000000));
  endfunction

  function void commit(int first_slot);
    tables.push_back(snapshot(first_slot));
  endfunction

  function cm_dl_cal_table table_of(int abs_slot);
    cm_dl_cal_table chosen = tables[0];
    foreach (tables[i]) if (tables[i].first_slot <= abs_slot) chosen = tables[i];
    return chosen;
  endfunction
endclass
