// Commit requests over APB against the timing unit's slot boundaries, cycle by cycle.
module tb_commit;
  import cm_pkg::*;

  parameter bit TRX_EN = 1'b0;

  localparam int PULSE_LATENCY = 5;
  localparam int ADVANCE = 3;  // DL advance in symbols for TRX_EN
  localparam int COMMIT_GAP = 8;
  localparam bit [31:0] SHADOW2_RESTART = 32'hE001_0012;

  // ---------------------------------------------------------------------------
  // DUT: control and timing
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic frame_pulse;
  logic enable, soft_reset;
  cm_static_cfg_t static_cfg;
  logic [11:0] pulse_window;
  cm_epoch_cfg_t epoch_cfg;
  logic [SLOTS_PER_FRAME_MAX-1:0][SYMBOLS_PER_SLOT-1:0][1:0] sym_table;
  logic commit_req, commit_done;
  logic ul_valid, ul_sym_start, dl_valid, dl_sym_start;
  logic [SLOT_W-1:0] ul_slot, dl_slot, ctl_slot;
  logic [SYMBOL_W-1:0] ul_symbol, dl_symbol, ctl_symbol;
  logic [ABS_SLOT_W-1:0] ul_abs, dl_abs, ws_ul_abs, ws_dl_abs, ctl_ul_abs, ctl_dl_abs;
  cm_sym_type_e ul_type, dl_type;
  logic ws_ul_start, ws_dl_start, realign, ctl_valid, tim_quiet;
  logic [9:0] ctl_frame;
  cm_epoch_t epoch_cur, epoch_next;
  cm_alarm_t tim_alarm;
  logic irq;
  logic restart;

  cm_control #(
      .N_ANT      (64),
      .N_BEAM     (16),
      .TRX_EN     (TRX_EN),
      .N_ALARM_SRC(1),
      .N_QUIET    (1)
  ) u_control (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_psel            (psel),
      .apb_penable         (penable),
      .apb_pwrite          (pwrite),
      .apb_paddr           (paddr),
      .apb_pwdata          (pwdata),
      .apb_pstrb           (4'hF),
      .apb_pprot           (3'd0),
      .apb_pready          (pready),
      .apb_prdata          (prdata),
      .apb_pslverr         (pslverr),
      .ctl_all_enable      (enable),
      .ctl_all_soft_reset  (soft_reset),
      .ctl_ing_soft_request(),
      .ctl_all_static      (static_cfg),
      .all_ctl_quiet       (tim_quiet),
      .all_ctl_alarm       (tim_alarm),
      .irq                 (irq),
      .ctl_tim_pulse_window(pulse_window),
      .ctl_tim_epoch_cfg   (epoch_cfg),
      .ctl_tim_sym_table   (sym_table),
      .ctl_tim_commit_req  (commit_req),
      .tim_ctl_commit_done (commit_done),
      .tim_ctl_ul_valid    (ctl_valid),
      .tim_ctl_ul_slot     (ctl_slot),
      .tim_ctl_ul_symbol   (ctl_symbol),
      .tim_ctl_ul_frame    (ctl_frame),
      .tim_ctl_ul_abs_slot (ctl_ul_abs),
      .tim_ctl_dl_abs_slot (ctl_dl_abs),
      .ctl_ws_cal_wr_valid (),
      .ctl_ws_cal_antenna  (),
      .ctl_ws_cal_subband  (),
      .ctl_ws_cal_data     (),
      .ctl_ws_cal_strobe   (),
      .ctl_rpt_ring_base   (),
      .ctl_rpt_ring_size   (),
      .ctl_rpt_rd_ptr      (),
      .ctl_rpt_ring_clear  (),
      .rpt_ctl_wr_ptr      (16'd0),
      .rpt_ctl_busy        (1'b0)
  );

  cm_timing #(
      .TRX_EN(TRX_EN)
  ) u_timing (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_all_enable       (enable),
      .ctl_all_static       (static_cfg),
      .frame_pulse          (frame_pulse),
      .ctl_tim_pulse_window (pulse_window),
      .ctl_tim_epoch_cfg    (epoch_cfg),
      .ctl_tim_sym_table    (sym_table),
      .ctl_tim_commit_req   (commit_req),
      .tim_ctl_commit_done  (commit_done),
      .tim_ing_ul_valid     (ul_valid),
      .tim_ing_ul_sym_start (ul_sym_start),
      .tim_ing_ul_slot      (ul_slot),
      .tim_ing_ul_symbol    (ul_symbol),
      .tim_ing_ul_abs_slot  (ul_abs),
      .tim_ing_ul_sym_type  (ul_type),
      .tim_ing_dl_valid     (dl_valid),
      .tim_ing_dl_sym_start (dl_sym_start),
      .tim_ing_dl_slot      (dl_slot),
      .tim_ing_dl_symbol    (dl_symbol),
      .tim_ing_dl_abs_slot  (dl_abs),
      .tim_ing_dl_sym_type  (dl_type),
      .tim_ws_ul_slot_start (ws_ul_start),
      .tim_ws_ul_abs_slot   (ws_ul_abs),
      .tim_ws_dl_slot_start (ws_dl_start),
      .tim_ws_dl_abs_slot   (ws_dl_abs),
      .tim_all_realign      (realign),
      .tim_all_ul_epoch_cur (epoch_cur),
      .tim_all_ul_epoch_next(epoch_next),
      .tim_seq_restart      (restart),
      .tim_ctl_ul_valid     (ctl_valid),
      .tim_ctl_ul_slot      (ctl_slot),
      .tim_ctl_ul_symbol    (ctl_symbol),
      .tim_ctl_ul_frame     (ctl_frame),
      .tim_ctl_ul_abs_slot  (ctl_ul_abs),
      .tim_ctl_dl_abs_slot  (ctl_dl_abs),
      .tim_ctl_alarm        (tim_alarm),
      .tim_ctl_quiet        (tim_quiet)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint cycle;
  int     errors;
  int     checks;

  always @(posedge clk) cycle++;

  longint restart_cycles[$];

  always @(negedge clk) if (restart) restart_cycles.push_back(cycle);

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // APB WITH EXACT ACCESS CYCLES
  // ---------------------------------------------------------------------------
  task automatic wait_cycle(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  task automatic apb_at(longint access, bit write, int offset, bit [31:0] data,
                        output bit [31:0] read_data);
    wait_cycle(access - 1);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(offset);
    pwdata  = data;
    @(negedge clk);
    if (cycle != access) fail("access phase missed its cycle");
    penable = 1'b1;
    @(posedge clk);
    read_data = prdata;
    if (pslverr) fail($sformatf("PSLVERR at %03x", offset));
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_at(longint access, int offset, bit [31:0] data);
    bit [31:0] ignored;
    apb_at(access, 1'b1, offset, data, ignored);
  endtask

  task automatic read_at(longint access, int offset, output bit [31:0] data);
    apb_at(access, 1'b0, offset, 32'd0, data);
  endtask

  // ---------------------------------------------------------------------------
  // BOUNDARIES FROM THE SPECIFICATION
  // ---------------------------------------------------------------------------
  longint frame_start;

  // Leading boundary k: UL slot k starts at F + k slots, DL slot k leads it by the advance
  function automatic longint lead_boundary(int k);
    if (!TRX_EN || k == 0) return frame_start + longint'(k) * SLOT_30K;
    return frame_start + longint'(k) * SLOT_30K - ADVANCE * SYM_NORMAL_30K;
  endfunction

  // SHADOW1 value that marks a write by its D and output shift
  function automatic bit [31:0] shadow1_value(int mark);
    return {21'd0, 3'(mark % 8), 5'd0, 3'(2 + mark % 3)};
  endfunction

  // Outputs are sampled at the falling edge, in the middle of their cycle
  task automatic expect_next(string name, int mark, int first_slot);
    bit [31:0] expected = shadow1_value(mark);
    checks++;
    if (epoch_next.cfg.d_delay !== expected[2:0] || epoch_next.cfg.out_shift !== expected[10:8] ||
        epoch_next.first_slot !== 16'(first_slot)) begin
      fail($sformatf(
           "%s: next epoch d %0d shift %0d slot %0d, expected d %0d shift %0d slot %0d",
           name,
           epoch_next.cfg.d_delay,
           epoch_next.cfg.out_shift,
           epoch_next.first_slot,
           expected[2:0],
           expected[10:8],
           first_slot
           ));
    end
  endtask

  // A commit at boundary B: done and the new epoch in B-1, the boundary pulse in B
  task automatic expect_commit(string name, longint boundary, int mark, int first_slot);
    if (cycle > boundary - 2) fail($sformatf("%s: checked too late", name));
    wait_cycle(boundary - 2);
    if (commit_done !== 1'b0) fail($sformatf("%s: commit done early", name));
    wait_cycle(boundary - 1);
    if (commit_done !== 1'b1) fail($sformatf("%s: no commit done", name));
    expect_next(name, mark, first_slot);
    wait_cycle(boundary);
    if ((TRX_EN ? ws_dl_start : ws_ul_start) !== 1'b1) fail($sformatf("%s: no boundary", name));
  endtask

  // RESTART in SHADOW2 and whether boundary B gave a restart in B-1
  task automatic expect_restart(string name, longint boundary, bit pulse, bit pending);
    bit [31:0] data;
    bit        seen;
    read_at(boundary + 2, 'h02C, data);
    seen = 1'b0;
    foreach (restart_cycles[index]) if (restart_cycles[index] == boundary - 1) seen = 1'b1;
    checks++;
    if (seen !== pulse) fail($sformatf("%s: restart pulse %0b, expected %0b", name, seen, pulse));
    if (epoch_next.cfg.restart !== pulse) fail($sformatf("%s: epoch restart bit", name));
    if (data !== (pending ? SHADOW2_RESTART : SHADOW2_RESTART & ~32'h2)) begin
      fail($sformatf("%s: SHADOW2 %08x after the boundary", name, data));
    end
  endtask

  // A request completed while disabled, with done in cycle D: the restart pulse comes with done when the
  // shadow held RESTART in D-1, and SHADOW2 reads `shadow2` from D+1
  task automatic expect_disabled_done(string name, longint done, bit pulse, bit [31:0] shadow2);
    bit [31:0] data;
    int        pulses;
    pulses = restart_cycles.size();
    wait_cycle(done - 1);
    if (commit_done !== 1'b0) fail($sformatf("%s: commit done early", name));
    wait_cycle(done);
    checks++;
    if (commit_done !== 1'b1) fail($sformatf("%s: no commit done", name));
    if (restart !== pulse) fail($sformatf("%s: restart pulse %0b, expected %0b", name, restart, pulse));
    if (epoch_next.cfg.restart !== pulse || epoch_next.first_slot !== '0) begin
      fail($sformatf("%s: epoch restart bit %0b, first slot %0d", name, epoch_next.cfg.restart,
                     epoch_next.first_slot));
    end
    read_at(done + 1, 'h02C, data);
    if (data !== shadow2) fail($sformatf("%s: SHADOW2 %08x, expected %08x", name, data, shadow2));
    read_at(done + 3, 'h01C, data);
    if (data !== 32'h0) fail($sformatf("%s: request still pending", name));
    if (restart_cycles.size() != pulses + int'(pulse)) begin
      fail($sformatf("%s: %0d restart pulses, expected %0d", name, restart_cycles.size() - pulses, pulse));
    end
  endtask

  // No commit at boundary B: the next epoch is unchanged after it
  task automatic expect_no_commit(string name, longint boundary, int mark, int first_slot);
    wait_cycle(boundary + 2);
    expect_next(name, mark, first_slot);
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    bit [31:0] data;
    int        boundary_index;
    int        committed_mark;
    int        committed_slot;
    longint    access;
    longint    pulse_cycle;
    int        disabled_pulses;

    errors      = 0;
    checks      = 0;
    cycle       = 0;
    rst_n       = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    frame_pulse = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // configuration, then enable and the first pulse
    write_at(cycle + 2, 'h00C, 32'h0001_1111 | (32'(TRX_EN ? ADVANCE : 0) << 24));
    write_at(cycle + 2, 'h010, 32'h0040_0000);
    write_at(cycle + 2, 'h018, shadow1_value(0));
    write_at(cycle + 2, 'h008, 32'h1);
    wait_cycle(100);
    frame_pulse = 1'b1;
    @(negedge clk);
    frame_pulse = 1'b0;
    frame_start = 100 + PULSE_LATENCY;
    committed_mark = 0;
    committed_slot = 0;
    boundary_index = 0;

    // request access at B-4 and B-3: taken at B; at B-2, B-1 and B: taken at the next boundary
    for (int lead = 4; lead >= 0; lead--) begin
      longint boundary;
      boundary_index += COMMIT_GAP + 1;
      boundary = lead_boundary(boundary_index);
      write_at(boundary - 100, 'h018, shadow1_value(lead + 1));
      write_at(boundary - lead, 'h01C, 32'h1);
      if (lead >= 3) begin
        expect_commit($sformatf("request at B-%0d", lead), boundary, lead + 1, boundary_index);
        read_at(boundary + 3, 'h01C, data);
        if (data !== 32'h0) fail("request still pending after its boundary");
      end else begin
        expect_no_commit($sformatf("request at B-%0d, this boundary", lead), boundary,
                         committed_mark, committed_slot);
        read_at(boundary + 3, 'h01C, data);
        if (data !== 32'h1) fail("request lost");
        boundary_index++;
        expect_commit($sformatf("request at B-%0d, next boundary", lead), lead_boundary(
                      boundary_index), lead + 1, boundary_index);
      end
      committed_mark = lead + 1;
      committed_slot = boundary_index;
    end

    // a shadow write at B-3 goes with a pending request, one at B-2 stays behind
    boundary_index += COMMIT_GAP + 1;
    write_at(lead_boundary(boundary_index) - 50, 'h01C, 32'h1);
    write_at(lead_boundary(boundary_index) - 3, 'h018, shadow1_value(6));
    expect_commit("shadow write at B-3", lead_boundary(boundary_index), 6, boundary_index);
    committed_slot = boundary_index;
    boundary_index += COMMIT_GAP + 1;
    write_at(lead_boundary(boundary_index) - 50, 'h01C, 32'h1);
    write_at(lead_boundary(boundary_index) - 2, 'h018, shadow1_value(7));
    // the request is taken with the older shadow value
    wait_cycle(lead_boundary(boundary_index) - 1);
    if (commit_done !== 1'b1) fail("shadow write at B-2: no commit");
    expect_next("shadow write at B-2", 6, boundary_index);

    // a request inside the gap waits for the 8th boundary
    write_at(lead_boundary(boundary_index) + 100, 'h01C, 32'h1);
    expect_no_commit("inside the gap", lead_boundary(boundary_index + 1), 6, boundary_index);
    expect_commit("after the gap", lead_boundary(boundary_index + COMMIT_GAP), 7,
                  boundary_index + COMMIT_GAP);
    boundary_index += COMMIT_GAP;

    // RESTART written by B-3 goes with the commit at B and reads 0 from B. Written at B-2 or B-1 it
    // misses that epoch and waits for the next commit.
    for (int lead = 3; lead >= 1; lead--) begin
      boundary_index += COMMIT_GAP + 1;
      write_at(lead_boundary(boundary_index) - 50, 'h01C, 32'h1);
      write_at(lead_boundary(boundary_index) - lead, 'h02C, SHADOW2_RESTART);
      expect_restart($sformatf("RESTART at B-%0d", lead), lead_boundary(boundary_index), lead >= 3,
                     lead < 3);
      if (lead < 3) begin
        boundary_index += COMMIT_GAP;
        write_at(lead_boundary(boundary_index) - 50, 'h01C, 32'h1);
        expect_restart($sformatf("RESTART at B-%0d, next commit", lead), lead_boundary(boundary_index),
                       1'b1, 1'b0);
      end
    end
    if (restart_cycles.size() != 3) fail($sformatf("%0d restart pulses, expected 3", restart_cycles.size()));

    // WHILE DISABLED
    // A request pending in the commit gap when the enable is cleared completes two cycles after that write
    write_at(cycle + 2, 'h02C, SHADOW2_RESTART);
    write_at(cycle + 2, 'h01C, 32'h1);
    read_at(cycle + 2, 'h01C, data);
    if (data !== 32'h1) fail("request in the gap not pending");
    access = cycle + 2;
    write_at(access, 'h008, 32'h0);
    expect_disabled_done("pending at the disable", access + 2, 1'b1, SHADOW2_RESTART & ~32'h2);

    // RESTART alone, then with other settings in one request
    write_at(cycle + 2, 'h02C, SHADOW2_RESTART);
    access = cycle + 2;
    write_at(access, 'h01C, 32'h1);
    expect_disabled_done("RESTART alone", access + 2, 1'b1, SHADOW2_RESTART & ~32'h2);

    write_at(cycle + 2, 'h018, shadow1_value(9));
    write_at(cycle + 2, 'h02C, SHADOW2_RESTART);
    access = cycle + 2;
    write_at(access, 'h01C, 32'h1);
    expect_disabled_done("RESTART with SHADOW1", access + 2, 1'b1, SHADOW2_RESTART & ~32'h2);
    expect_next("RESTART with SHADOW1", 9, 0);
    read_at(cycle + 2, 'h018, data);
    if (data !== shadow1_value(9)) fail($sformatf("SHADOW1 %08x after the disabled commit", data));

    // a 1 written in the done cycle misses the request and goes with the next one
    access = cycle + 2;
    write_at(access, 'h01C, 32'h1);
    fork
      write_at(access + 2, 'h02C, SHADOW2_RESTART);
      begin
        wait_cycle(access + 2);
        checks++;
        if (commit_done !== 1'b1 || restart !== 1'b0) begin
          fail($sformatf("RESTART with the done: done %0b restart %0b, expected 1 0", commit_done, restart));
        end
      end
    join
    read_at(cycle + 2, 'h02C, data);
    if (data !== SHADOW2_RESTART) fail($sformatf("RESTART with the done: SHADOW2 %08x after it", data));
    if (restart_cycles.size() != 6) fail("RESTART with the done: restart pulse");
    access = cycle + 2;
    write_at(access, 'h01C, 32'h1);
    expect_disabled_done("RESTART after the done", access + 2, 1'b1, SHADOW2_RESTART & ~32'h2);
    disabled_pulses = restart_cycles.size() - 3;
    if (disabled_pulses != 4) fail($sformatf("%0d restart pulses while disabled, expected 4", disabled_pulses));

    // ENABLE AFTER A DISABLED RESTART
    // The first commit after the enable carries RESTART clear and gives no restart pulse
    write_at(cycle + 2, 'h018, shadow1_value(10));
    write_at(cycle + 2, 'h008, 32'h1);
    write_at(cycle + 2, 'h01C, 32'h1);
    pulse_cycle = cycle + 20;
    wait_cycle(pulse_cycle);
    frame_pulse = 1'b1;
    @(negedge clk);
    frame_pulse = 1'b0;
    frame_start = pulse_cycle + PULSE_LATENCY;
    expect_commit("first commit after the enable", lead_boundary(0), 10, 0);
    expect_restart("first commit after the enable", lead_boundary(0), 1'b0, 1'b0);
    if (restart_cycles.size() != 3 + disabled_pulses) fail("restart pulse after the enable");

    $display("tb_commit TRX_EN=%0d: %0d cycles, %0d epoch checks, %0d errors", TRX_EN, cycle,
             checks, errors);
    if (errors != 0 || checks == 0) begin
      $display("TEST FAILED tb_commit errors=%0d", errors);
      $error("tb_commit FAILED");
    end else $display("TEST PASSED tb_commit checks=%0d", checks);
    $finish;
  end

endmodule
