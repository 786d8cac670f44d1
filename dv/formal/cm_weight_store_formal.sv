// Proof harness for bank ownership and activation in the weight store, in one or both directions.
module cm_weight_store_formal
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT  = 16,
    parameter int unsigned N_BEAM = 4,
    parameter bit          TRX_EN = 1'b1,
    parameter bit          BOUNDS = 1'b1   // also prove the lifetime bounds
) (
    input logic clk,
    input logic ctl_all_soft_reset,
    input logic ctl_all_ant_change,
    // selector, constrained to the job the sequencer granted
    input logic sel_ws_wr_valid,
    input logic [SUBBAND_W-1:0] sel_ws_wr_subband,
    input logic sel_ws_wr_bank,
    input logic [3:0] sel_ws_wr_beam,
    // MAC reads, free
    input logic mac_ws_rd_valid,
    input logic [SUBBAND_W-1:0] mac_ws_rd_subband,
    input logic [ABS_SLOT_W-1:0] mac_ws_rd_abs_slot,
    input logic mac_ws_rd_half,
    input cm_dir_e mac_ws_rd_dir,
    input logic mac_ws_ul_idle,
    input logic mac_ws_dl_idle,
    // slot boundaries of both timelines
    input logic tim_ws_ul_slot_valid,
    input logic [ABS_SLOT_W-1:0] tim_ws_ul_abs_slot,
    input logic tim_ws_dl_slot_start,
    input logic [ABS_SLOT_W-1:0] tim_ws_dl_abs_slot,
    // sequencer
    input logic seq_ws_job_valid,
    input logic [ABS_SLOT_W-1:0] seq_ws_job_abs_slot,
    input logic [2:0] seq_ws_job_d_delay,
    input logic seq_ws_set_valid,
    input logic [ABS_SLOT_W-1:0] seq_ws_set_abs_slot,
    input logic [2:0] seq_ws_set_d_delay,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_mask,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_keep,
    // abstract sequencer decisions
    input logic bank_check,  // a job reaches its bank check
    input logic [SUBBAND_W-1:0] check_subband,
    input logic grant,  // the job passes its bank check
    input logic job_end  // the selector has written its last beam
);

  localparam int unsigned N_DIR = TRX_EN ? 2 : 1;
  localparam int unsigned LEAD = N_DIR - 1;
  localparam int unsigned D_MAX = 4;
  localparam int unsigned WORK_SLOTS = 8;  // work of a slot ends within this many slots
  // A complete set goes live in every direction within D_MAX leading boundaries, one more when the
  // first DL pulse after enable falls in that time, and its old banks are released by the following
  // boundary at the latest.
  localparam int unsigned PENDING_BOUND = TRX_EN ? D_MAX + 1 : D_MAX;
  localparam int unsigned BLOCKED_BOUND = PENDING_BOUND + 1;

  // RESET IN THE FIRST CYCLE
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;

  assign rst_n = !init;

  // DESIGN UNDER PROOF
  logic [SUBBAND_MAX-1:0] bank_free;
  logic [SUBBAND_MAX-1:0] bank;
  logic                   bank_wait;
  logic                   superseded;

  cm_weight_store #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM),
      .TRX_EN(TRX_EN)
  ) u_store (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_enable       (1'b1),
      .ctl_all_soft_reset   (ctl_all_soft_reset),
      .sel_ws_wr_valid      (sel_ws_wr_valid),
      .sel_ws_wr_subband    (sel_ws_wr_subband),
      .sel_ws_wr_bank       (sel_ws_wr_bank),
      .sel_ws_wr_beam       (sel_ws_wr_beam),
      .sel_ws_wr_weights    ('0),
      .ctl_ws_cal_wr_valid  (1'b0),
      .ctl_ws_cal_antenna   ('0),
      .ctl_ws_cal_subband   ('0),
      .ctl_ws_cal_data      ('0),
      .ctl_ws_cal_strobe    ('0),
      .mac_ws_rd_valid      (mac_ws_rd_valid),
      .mac_ws_rd_subband    (mac_ws_rd_subband),
      .mac_ws_rd_abs_slot   (mac_ws_rd_abs_slot),
      .mac_ws_rd_half       (mac_ws_rd_half),
      .mac_ws_rd_dir        (mac_ws_rd_dir),
      .ws_mac_weight        (),
      .ws_mac_cal           (),
      .mac_ws_ul_idle       (mac_ws_ul_idle),
      .mac_ws_dl_idle       (mac_ws_dl_idle),
      .tim_ws_ul_slot_valid (tim_ws_ul_slot_valid),
      .tim_ws_ul_abs_slot   (tim_ws_ul_abs_slot),
      .tim_ws_dl_slot_start (tim_ws_dl_slot_start),
      .tim_ws_dl_abs_slot   (tim_ws_dl_abs_slot),
      .tim_ws_epoch_commit  (1'b0),
      .tim_ws_epoch_retire  (1'b0),
      .tim_all_ul_epoch_next('0),
      .seq_ws_job_valid     (seq_ws_job_valid),
      .seq_ws_job_abs_slot  (seq_ws_job_abs_slot),
      .seq_ws_job_d_delay   (seq_ws_job_d_delay),
      .ws_seq_bank_free     (bank_free),
      .ws_seq_bank          (bank),
      .seq_ws_set_valid     (seq_ws_set_valid),
      .seq_ws_set_abs_slot  (seq_ws_set_abs_slot),
      .seq_ws_set_d_delay   (seq_ws_set_d_delay),
      .seq_ws_set_mask      (seq_ws_set_mask),
      .seq_ws_set_keep      (seq_ws_set_keep),
      .seq_ws_bank_wait     (bank_wait),
      .ctl_all_ant_change   (ctl_all_ant_change),
      .ws_ctl_alarm         (),
      .ws_ctl_superseded    (superseded),
      .ws_ctl_quiet         ()
  );

  // SLOT NUMBERS OF THE TWO TIMELINES
  // UL counts up by one. DL is never behind UL and less than a slot ahead, so the two pulse together
  // only with one number, and a realignment can pulse DL back to the UL number or repeat a number.
  // The harness reads the slot numbers that the store keeps (the last UL number, the last DL number
  // taken, the go-live slot and the switch slots) instead of keeping copies, so that the proof need
  // not find that the copies are equal. The unit tests check those numbers.
  logic [ABS_SLOT_W-1:0] ul_now;
  logic [ABS_SLOT_W-1:0] dl_now = '0;
  logic [ABS_SLOT_W-1:0] ul_after;
  logic [ABS_SLOT_W-1:0] dl_after;
  logic                  dl_seen;
  logic [ABS_SLOT_W-1:0] dl_counted;
  logic [ABS_SLOT_W-1:0] dl_step;

  assign ul_now   = u_store.last_slot[0];

  assign ul_after = tim_ws_ul_slot_valid ? tim_ws_ul_abs_slot : ul_now;
  assign dl_after = (TRX_EN && tim_ws_dl_slot_start) ? tim_ws_dl_abs_slot : dl_now;
  assign dl_step  = tim_ws_dl_abs_slot - dl_counted;

  logic [N_DIR-1:0]                 boundary;
  logic [N_DIR-1:0][ABS_SLOT_W-1:0] boundary_slot;
  logic [N_DIR-1:0]                 idle;

  assign boundary[0]      = tim_ws_ul_slot_valid;
  assign boundary_slot[0] = tim_ws_ul_abs_slot;
  assign idle[0]          = mac_ws_ul_idle;

  if (TRX_EN) begin : g_dl
    assign dl_seen = u_store.g_dl_boundary.dl_seen;
    assign dl_counted = u_store.last_slot[1];
    assign boundary[1] = tim_ws_dl_slot_start && (!dl_seen || (dl_step != '0 && !dl_step[ABS_SLOT_W-1]));
    assign boundary_slot[1] = tim_ws_dl_abs_slot;
    assign idle[1] = mac_ws_dl_idle;
  end

  if (!TRX_EN) begin : g_ul_only
    assign dl_seen = 1'b0;
    assign dl_counted = '0;
  end

  always_ff @(posedge clk) begin
    if (!init) dl_now <= dl_after;
  end

  // REFERENCE OF THE PENDING SET AND THE OLD BANKS
  logic                                    pending = 1'b0;
  logic [ ABS_SLOT_W-1:0]                  pending_go_live;
  logic [SUBBAND_MAX-1:0]                  pending_switch;
  logic [      N_DIR-1:0]                  pending_live = '0;
  logic                                    pending_late;
  logic                                    flush;
  logic                                    supersede;
  logic                                    supersede_d1 = 1'b0;
  logic [      N_DIR-1:0]                  reached;
  logic [      N_DIR-1:0]                  due;
  logic [      N_DIR-1:0]                  catch_up;
  logic [      N_DIR-1:0]                  release_now;
  logic [      N_DIR-1:0]                  switch_open = '0;
  logic [      N_DIR-1:0][ ABS_SLOT_W-1:0] switch_slot;
  logic [      N_DIR-1:0][SUBBAND_MAX-1:0] active_d1;
  logic [      N_DIR-1:0]                  flip_d1 = '0;
  logic [SUBBAND_MAX-1:0]                  switch_d1;
  logic                                    released_by_d1 = 1'b0;
  logic                                    everywhere;
  logic [SUBBAND_MAX-1:0]                  set_switch;

  assign set_switch = seq_ws_set_mask & ~seq_ws_set_keep;
  assign everywhere = pending && (pending_live | due) == '1;
  assign flush = ctl_all_soft_reset || ctl_all_ant_change;
  assign pending_go_live = u_store.pend_go_live;
  assign switch_slot = u_store.switch_slot;

  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_ref
    logic [ABS_SLOT_W-1:0] go_live_distance;
    logic [ABS_SLOT_W-1:0] read_distance;
    logic                  read_here;

    assign go_live_distance = boundary_slot[dir] - pending_go_live;
    assign read_distance = mac_ws_rd_abs_slot - switch_slot[dir];
    assign read_here = mac_ws_rd_valid && (!TRX_EN || mac_ws_rd_dir == cm_dir_e'(dir));
    // In the first cycle of a soft reset the activation comes first, then the catch-up
    assign reached[dir] = boundary[dir] && pending && !pending_live[dir]
        && !go_live_distance[ABS_SLOT_W-1];
    assign catch_up[dir] = flush && pending && !pending_live[dir] && !due[dir]
        && (pending_live | due) != '0;
    assign release_now[dir] = boundary[dir] || flush || idle[dir]
        || (read_here && !read_distance[ABS_SLOT_W-1]);

    always_ff @(posedge clk) begin
      if (init) begin
        switch_open[dir] <= 1'b0;
      end else if (due[dir]) begin
        switch_open[dir] <= 1'b1;
      end else if (release_now[dir]) begin
        switch_open[dir] <= 1'b0;
      end
      active_d1[dir] <= u_store.active[dir];
      flip_d1[dir]   <= !init && (due[dir] || catch_up[dir]);
    end
  end

  // UL takes a set only once DL has it
  assign due[LEAD] = reached[LEAD];

  if (TRX_EN) begin : g_trail
    assign due[0] = reached[0] && (pending_live[LEAD] || reached[LEAD]);
  end

  // A late set that is live nowhere gives way to a job at its bank check. The late flag is the
  // store's, like the slot numbers, because a flag of the harness's own left pdr undecided.
  assign pending_late = u_store.pend_late;
  assign supersede = bank_wait && pending && pending_late && pending_live == '0 && due == '0
      && !flush;

  always_ff @(posedge clk) begin
    if (init || flush || everywhere || supersede) begin
      pending      <= 1'b0;
      pending_live <= '0;
    end else if (seq_ws_set_valid && (set_switch != '0)) begin
      pending        <= 1'b1;
      pending_switch <= set_switch;
      pending_live   <= '0;
    end else begin
      pending_live <= pending_live | due;
    end
    switch_d1 <= pending_switch;
    supersede_d1 <= !init && supersede;
    released_by_d1 <= !init && due == '0 && switch_open != '0 && (switch_open & ~release_now) == '0;
  end

  // ABSTRACT SEQUENCER AND SELECTOR
  // One occasion at a time and one job at a time: the job waits at its bank check until its
  // subband is free, writes only to the bank named then, and the set completes after the last job.
  logic                  occasion_open = 1'b0;
  logic [ABS_SLOT_W-1:0] occasion_slot;
  logic [           2:0] occasion_d;
  logic                  waiting = 1'b0;
  logic                  writing = 1'b0;
  logic [ SUBBAND_W-1:0] writing_subband;
  logic                  writing_bank;
  logic [ABS_SLOT_W-1:0] occasion_age;

  assign occasion_age = ul_now - seq_ws_set_abs_slot;
  assign bank_wait = waiting;

  always_ff @(posedge clk) begin
    if (init || ctl_all_soft_reset) begin
      occasion_open <= 1'b0;
      waiting       <= 1'b0;
      writing       <= 1'b0;
    end else begin
      if (seq_ws_job_valid && !occasion_open) begin
        occasion_open <= 1'b1;
        occasion_slot <= seq_ws_job_abs_slot;
        occasion_d    <= seq_ws_job_d_delay;
      end
      if (seq_ws_set_valid) occasion_open <= 1'b0;
      if (bank_check) begin
        waiting         <= 1'b1;
        writing_subband <= check_subband;
      end
      if (grant) begin
        waiting      <= 1'b0;
        writing      <= 1'b1;
        writing_bank <= bank[writing_subband];
      end else if (job_end) begin
        writing <= 1'b0;
      end
    end
  end

  always_comb begin
    // the antenna count changes only while disabled, after the flush has stopped every job
    if (ctl_all_ant_change) assume (!occasion_open && !waiting && !writing && !seq_ws_job_valid);

    if (init) begin
      assume (!tim_ws_ul_slot_valid && !tim_ws_dl_slot_start);
      assume (!seq_ws_job_valid && !seq_ws_set_valid);
      assume (!bank_check && !grant);
      assume (!sel_ws_wr_valid);
    end

    // UL slot numbers advance by one at every boundary, and DL keeps within one slot ahead
    if (tim_ws_ul_slot_valid) assume (tim_ws_ul_abs_slot == ul_now + ABS_SLOT_W'(1));
    if (TRX_EN) begin
      assume ((dl_after == ul_after) || (dl_after == ul_after + ABS_SLOT_W'(1)));
      if (tim_ws_ul_slot_valid && tim_ws_dl_slot_start)
        assume (tim_ws_dl_abs_slot == tim_ws_ul_abs_slot);
    end else begin
      assume (!tim_ws_dl_slot_start);
    end

    // a job belongs to the open occasion, whose D is 2 to 4 and whose slot is recent
    if (seq_ws_job_valid) begin
      assume ((seq_ws_job_d_delay >= 3'd2) && (seq_ws_job_d_delay <= 3'(D_MAX)));
      if (occasion_open) begin
        assume (seq_ws_job_abs_slot == occasion_slot);
        assume (seq_ws_job_d_delay == occasion_d);
      end
    end

    // a write window opens only on a free subband, for the bank the store names
    if (bank_check) assume (occasion_open && !waiting && !writing && !ctl_all_soft_reset);
    if (grant) assume (waiting && bank_free[writing_subband] && !ctl_all_soft_reset);
    if (sel_ws_wr_valid) begin
      assume (writing && !ctl_all_soft_reset);
      assume ((sel_ws_wr_subband == writing_subband) && (sel_ws_wr_bank == writing_bank));
    end

    // the set completes after its last write, one set that switches a subband waiting at most
    if (seq_ws_set_valid) begin
      assume (occasion_open && !waiting && !writing && !bank_check && !seq_ws_job_valid);
      assume (!ctl_all_soft_reset);
      assume ((seq_ws_set_abs_slot == occasion_slot) && (seq_ws_set_d_delay == occasion_d));
      assume (occasion_age <= ABS_SLOT_W'(WORK_SLOTS));
      assume (!pending || (set_switch == '0));
    end
  end

  // LIFETIMES IN LEADING BOUNDARIES
  logic [      3:0] pending_boundaries = '0;
  logic [N_DIR-1:0] store_open;
  logic [      3:0] open_boundaries         [N_DIR];
  logic [      3:0] blocked_boundaries = '0;

  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_life
    assign store_open[dir] = u_store.switch_valid[dir] && !u_store.released[dir];

    always_ff @(posedge clk) begin
      if (init || !store_open[dir] || due[dir]) begin
        open_boundaries[dir] <= '0;
      end else if (boundary[dir] && (open_boundaries[dir] != '1)) begin
        open_boundaries[dir] <= open_boundaries[dir] + 4'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (init || !u_store.pend_valid) begin
      pending_boundaries <= '0;
    end else if (boundary[LEAD] && (pending_boundaries != '1)) begin
      pending_boundaries <= pending_boundaries + 4'd1;
    end
    if (init || !waiting || bank_free[writing_subband]) begin
      blocked_boundaries <= '0;
    end else if (boundary[LEAD] && (blocked_boundaries != '1)) begin
      blocked_boundaries <= blocked_boundaries + 4'd1;
    end
  end

  // PROPERTIES
  for (genvar dir = 0; dir < N_DIR; dir++) begin : g_prop
    always_comb begin
      if (!init) begin
        // no write to an active bank of either direction or a bank older vectors still read
        if (sel_ws_wr_valid) begin
          a_write_not_active : assert (sel_ws_wr_bank != u_store.active[dir][sel_ws_wr_subband]);
          a_write_not_old :
          assert (!(switch_open[dir] && u_store.switch_mask[dir][sel_ws_wr_subband]));
        end

        // the switch records are the ones the store holds
        a_open_lemma : assert (switch_open[dir] == store_open[dir]);

        // a due set or a catch-up switches all its subbands at once and nothing else switches
        if (flip_d1[dir]) begin
          a_switch_whole : assert (u_store.active[dir] == (active_d1[dir] ^ switch_d1));
        end else begin
          a_switch_only_due : assert (u_store.active[dir] == active_d1[dir]);
        end

        // the old banks are released by the next boundary of the direction
        if (BOUNDS) a_release_bound : assert (open_boundaries[dir] <= 4'd1);
      end
    end
  end

  always_comb begin
    if (!init) begin
      if (sel_ws_wr_valid)
        a_write_not_pending : assert (!(pending && pending_switch[sel_ws_wr_subband]));

      // the pending set is the one the store holds, live in the same directions
      a_pending_lemma : assert (pending == u_store.pend_valid);
      if (pending) begin
        a_pending_mask_lemma : assert (pending_switch == u_store.pend_mask);
        a_pending_live_lemma : assert (pending_live == u_store.pend_live);
      end

      // a late set is superseded exactly when a job waits for it, and never once it is live
      a_supersede : assert (superseded == supersede_d1);

      // UL never holds a set that DL has not taken
      if (TRX_EN && pending && pending_live[0]) a_ul_after_dl : assert (pending_live[LEAD]);

      // both directions name the same bank once no set is between its activations
      if (!pending) a_pointers_agree : assert (u_store.active[0] == u_store.active[LEAD]);

      // the old banks are free again from the cycle after their release condition
      if (released_by_d1 && !pending) a_release_frees : assert (bank_free == '1);

      // a set goes live everywhere within D leading boundaries
      if (BOUNDS) a_pending_bound : assert (pending_boundaries <= 4'(PENDING_BOUND));

      // a job waits for its bank across a bounded number of leading boundaries
      if (BOUNDS) a_wait_bound : assert (blocked_boundaries <= 4'(BLOCKED_BOUND));
    end
  end

endmodule
