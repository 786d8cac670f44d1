// Proof harness for bank ownership and activation in the weight store.
module cm_weight_store_formal
  import cm_pkg::*;
#(
    parameter int unsigned N_ANT  = 16,
    parameter int unsigned N_BEAM = 4
) (
    input logic                   clk,
    input logic                   ctl_all_soft_reset,
    // selector, constrained to the job the sequencer granted
    input logic                   sel_ws_wr_valid,
    input logic [  SUBBAND_W-1:0] sel_ws_wr_subband,
    input logic                   sel_ws_wr_bank,
    input logic [            3:0] sel_ws_wr_beam,
    // MAC reads, free
    input logic                   mac_ws_rd_valid,
    input logic [  SUBBAND_W-1:0] mac_ws_rd_subband,
    input logic [ ABS_SLOT_W-1:0] mac_ws_rd_abs_slot,
    input logic                   mac_ws_rd_half,
    input logic                   mac_ws_ul_idle,
    // slot boundaries
    input logic                   tim_ws_ul_slot_valid,
    input logic [ ABS_SLOT_W-1:0] tim_ws_ul_abs_slot,
    // sequencer
    input logic                   seq_ws_job_valid,
    input logic [ ABS_SLOT_W-1:0] seq_ws_job_abs_slot,
    input logic [            2:0] seq_ws_job_d_delay,
    input logic                   seq_ws_set_valid,
    input logic [ ABS_SLOT_W-1:0] seq_ws_set_abs_slot,
    input logic [            2:0] seq_ws_set_d_delay,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_mask,
    input logic [SUBBAND_MAX-1:0] seq_ws_set_keep,
    // abstract sequencer decisions
    input logic                   bank_check,            // a job reaches its bank check
    input logic [  SUBBAND_W-1:0] check_subband,
    input logic                   grant,                 // the job passes its bank check
    input logic                   job_end                // the selector has written its last beam
);

  localparam int unsigned D_MAX = 4;
  localparam int unsigned WORK_SLOTS = 8;  // work of a slot ends within this many slots
  // A complete set is at most D_MAX slots from going live, and its old banks are released
  // by the following boundary at the latest.
  localparam int unsigned BLOCKED_BOUND = D_MAX + 1;

  // RESET IN THE FIRST CYCLE
  logic init = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init <= 1'b0;

  assign rst_n = !init;

  // DESIGN UNDER PROOF
  logic [SUBBAND_MAX-1:0] bank_free;
  logic [SUBBAND_MAX-1:0] bank;

  cm_weight_store #(
      .N_ANT (N_ANT),
      .N_BEAM(N_BEAM)
  ) u_store (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_all_soft_reset  (ctl_all_soft_reset),
      .sel_ws_wr_valid     (sel_ws_wr_valid),
      .sel_ws_wr_subband   (sel_ws_wr_subband),
      .sel_ws_wr_bank      (sel_ws_wr_bank),
      .sel_ws_wr_beam      (sel_ws_wr_beam),
      .sel_ws_wr_weights   ('0),
      .mac_ws_rd_valid     (mac_ws_rd_valid),
      .mac_ws_rd_subband   (mac_ws_rd_subband),
      .mac_ws_rd_abs_slot  (mac_ws_rd_abs_slot),
      .mac_ws_rd_half      (mac_ws_rd_half),
      .ws_mac_weight       (),
      .mac_ws_ul_idle      (mac_ws_ul_idle),
      .tim_ws_ul_slot_valid(tim_ws_ul_slot_valid),
      .tim_ws_ul_abs_slot  (tim_ws_ul_abs_slot),
      .seq_ws_job_valid    (seq_ws_job_valid),
      .seq_ws_job_abs_slot (seq_ws_job_abs_slot),
      .seq_ws_job_d_delay  (seq_ws_job_d_delay),
      .ws_seq_bank_free    (bank_free),
      .ws_seq_bank         (bank),
      .seq_ws_set_valid    (seq_ws_set_valid),
      .seq_ws_set_abs_slot (seq_ws_set_abs_slot),
      .seq_ws_set_d_delay  (seq_ws_set_d_delay),
      .seq_ws_set_mask     (seq_ws_set_mask),
      .seq_ws_set_keep     (seq_ws_set_keep),
      .ws_ctl_alarm        (),
      .ws_ctl_quiet        ()
  );

  // REFERENCE OF THE PENDING SET
  logic                   pending = 1'b0;
  logic [ ABS_SLOT_W-1:0] pending_go_live;
  logic [SUBBAND_MAX-1:0] pending_switch;
  logic [ ABS_SLOT_W-1:0] go_live_distance;
  logic                   due;
  logic [SUBBAND_MAX-1:0] active_d1;
  logic                   due_d1 = 1'b0;
  logic [SUBBAND_MAX-1:0] switch_d1;
  logic                   boundary_d1 = 1'b0;
  logic                   released_by_d1 = 1'b0;
  logic [ ABS_SLOT_W-1:0] switch_slot;
  logic [ ABS_SLOT_W-1:0] read_distance;
  logic                   switch_open = 1'b0;

  logic [SUBBAND_MAX-1:0] set_switch;

  assign set_switch = seq_ws_set_mask & ~seq_ws_set_keep;
  assign go_live_distance = tim_ws_ul_abs_slot - pending_go_live;
  assign due = tim_ws_ul_slot_valid && pending && !ctl_all_soft_reset && !go_live_distance[ABS_SLOT_W-1];
  assign read_distance = mac_ws_rd_abs_slot - switch_slot;

  // The old banks stay owned until a boundary, a soft reset, an idle array or a read of the new slot.
  logic switch_open_next;

  assign switch_open_next = due || (switch_open && !(tim_ws_ul_slot_valid || ctl_all_soft_reset ||
      mac_ws_ul_idle || (mac_ws_rd_valid && !read_distance[ABS_SLOT_W-1])));

  always_ff @(posedge clk) begin
    if (init || ctl_all_soft_reset || due) begin
      pending <= 1'b0;
    end else if (seq_ws_set_valid && (set_switch != '0)) begin
      pending         <= 1'b1;
      pending_go_live <= seq_ws_set_abs_slot + ABS_SLOT_W'(seq_ws_set_d_delay);
      pending_switch  <= set_switch;
    end
    switch_open <= !init && switch_open_next;
    if (due) switch_slot <= tim_ws_ul_abs_slot;
    active_d1      <= u_store.active;
    due_d1         <= due && !init;
    switch_d1      <= pending_switch;
    boundary_d1    <= tim_ws_ul_slot_valid && !init;
    released_by_d1 <= !init && !due && switch_open && !switch_open_next;
  end

  // ABSTRACT SEQUENCER AND SELECTOR
  // One occasion at a time and one job at a time: the job waits at its bank check until its
  // subband is free, writes only to the bank named then, and the set completes after the last job.
  logic [ABS_SLOT_W-1:0] slot_now = '0;
  logic                  occasion_open = 1'b0;
  logic [ABS_SLOT_W-1:0] occasion_slot;
  logic [           2:0] occasion_d;
  logic                  waiting = 1'b0;
  logic                  writing = 1'b0;
  logic [ SUBBAND_W-1:0] writing_subband;
  logic                  writing_bank;
  logic [ABS_SLOT_W-1:0] occasion_age;

  assign occasion_age = slot_now - seq_ws_set_abs_slot;

  always_ff @(posedge clk) begin
    if (tim_ws_ul_slot_valid) slot_now <= tim_ws_ul_abs_slot;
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
    if (init) begin
      assume (!tim_ws_ul_slot_valid && !seq_ws_job_valid && !seq_ws_set_valid);
      assume (!bank_check && !grant);
      assume (!sel_ws_wr_valid);
    end

    // slot numbers advance by one at every boundary
    if (tim_ws_ul_slot_valid) assume (tim_ws_ul_abs_slot == slot_now + ABS_SLOT_W'(1));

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

  // LIFETIMES IN SLOT BOUNDARIES
  logic       store_open;
  logic [3:0] pending_boundaries = '0;
  logic [3:0] open_boundaries = '0;

  assign store_open = u_store.switch_valid && !u_store.released;

  always_ff @(posedge clk) begin
    if (init || !u_store.pend_valid) begin
      pending_boundaries <= '0;
    end else if (tim_ws_ul_slot_valid && (pending_boundaries != '1)) begin
      pending_boundaries <= pending_boundaries + 4'd1;
    end
    if (init || !store_open || due) begin
      open_boundaries <= '0;
    end else if (tim_ws_ul_slot_valid && (open_boundaries != '1)) begin
      open_boundaries <= open_boundaries + 4'd1;
    end
  end

  // BANK WAIT OF A JOB
  logic [3:0] blocked_boundaries = '0;

  always_ff @(posedge clk) begin
    if (init || !waiting || bank_free[writing_subband]) begin
      blocked_boundaries <= '0;
    end else if (tim_ws_ul_slot_valid && (blocked_boundaries != '1)) begin
      blocked_boundaries <= blocked_boundaries + 4'd1;
    end
  end

  // PROPERTIES
  always_comb begin
    if (!init) begin
      // no write to an active bank, a pending bank or a bank older vectors still read
      if (sel_ws_wr_valid) begin
        a_write_not_active : assert (sel_ws_wr_bank != u_store.active[sel_ws_wr_subband]);
        a_write_not_pending : assert (!(pending && pending_switch[sel_ws_wr_subband]));
        a_write_not_old : assert (!(switch_open && u_store.switch_mask[sel_ws_wr_subband]));
      end

      // the pending set is the one the store holds
      a_pending_lemma : assert (pending == u_store.pend_valid);
      if (pending) a_pending_mask_lemma : assert (pending_switch == u_store.pend_mask);

      // a due set switches all its subbands at once and nothing else switches
      if (due_d1) begin
        a_switch_whole : assert (u_store.active == (active_d1 ^ switch_d1));
      end else begin
        a_switch_only_due : assert (u_store.active == active_d1);
      end

      // the old banks are free again from the cycle after their release condition
      if (released_by_d1 && !pending) a_release_frees : assert (bank_free == '1);

      // a set goes live within D slots and its old banks are released by the next boundary
      a_pending_bound : assert (pending_boundaries <= 4'(D_MAX));
      a_release_bound : assert (open_boundaries <= 4'd1);

      // a job waits for its bank across a bounded number of slot boundaries
      a_wait_bound : assert (blocked_boundaries <= 4'(BLOCKED_BOUND));
    end
  end

endmodule
