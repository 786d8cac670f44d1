// Ring register writes against the report manager: refusals while it is busy, the fullness decision cycle, and
// a hardware reset while the memory still owes a write response.
module tb_report_ring;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 16;

  localparam int N_ALARM_SRC = 1;
  localparam int N_QUIET = 1;
  localparam int BEATS = N_ANT / 2 + 1;
  localparam int SLOT_BYTES = 512;
  localparam int ADDR_RING_BASE = 'h090;
  localparam int ADDR_RING_SIZE = 'h094;
  localparam int ADDR_RING_WR_PTR = 'h098;
  localparam int ADDR_RING_RD_PTR = 'h09C;
  localparam logic [31:0] BASE_FIRST = 32'h8000_0000;
  localparam logic [31:0] BASE_SECOND = 32'h8001_0000;
  localparam logic [31:0] BASE_RESET = 32'h1000_0000;
  localparam int RESET_RING_SIZE = 8;
  localparam int WAIT_LIMIT = 200;  // cycles before a wait counts as a hang

  // When the memory presents the response it owes across a hardware reset
  typedef enum {
    IN_RESET,  // first cycle of the reset, held until taken
    AFTER_RESET,  // first cycle after the internal reset ends
    IN_NEXT_BURST  // while the first burst after the reset waits for its address handshake
  } owed_response_e;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic core_rst_n;
  logic psel, penable, pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic soft_reset;
  logic [31:0] ring_base;
  logic [15:0] ring_size, rd_ptr, wr_ptr;
  logic ring_clear;
  logic busy;
  logic quiet;
  cm_alarm_t rpt_alarm;
  logic rec_valid, rec_ready;
  logic [63:0] rec_header;
  logic [N_ANT-1:0][31:0] rec_eigen;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic [3:0] awid, awcache;
  logic [31:0] awaddr;
  logic [7:0] awlen, wstrb;
  logic [2:0] awsize, awprot;
  logic [ 1:0] awburst;
  logic [63:0] wdata;

  cm_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(rst_n),
      .sync_rst_n (core_rst_n)
  );

  cm_control #(
      .N_ANT      (N_ANT),
      .N_BEAM     (4),
      .TRX_EN     (1'b0),
      .N_ALARM_SRC(N_ALARM_SRC),
      .N_QUIET    (N_QUIET)
  ) u_control (
      .clk                 (clk),
      .rst_n               (core_rst_n),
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
      .ctl_all_enable      (),
      .ctl_all_soft_reset  (soft_reset),
      .ctl_ing_soft_request(),
      .ctl_all_static      (),
      .all_ctl_quiet       (quiet),
      .all_ctl_alarm       (rpt_alarm),
      .irq                 (),
      .ctl_tim_pulse_window(),
      .ctl_tim_epoch_cfg   (),
      .ctl_tim_sym_table   (),
      .ctl_tim_commit_req  (),
      .tim_ctl_commit_done (1'b0),
      .tim_ctl_ul_valid    (1'b0),
      .tim_ctl_ul_slot     ('0),
      .tim_ctl_ul_symbol   ('0),
      .tim_ctl_ul_frame    ('0),
      .tim_ctl_ul_abs_slot ('0),
      .tim_ctl_dl_abs_slot ('0),
      .ctl_ws_cal_wr_valid (),
      .ctl_ws_cal_antenna  (),
      .ctl_ws_cal_subband  (),
      .ctl_ws_cal_data     (),
      .ctl_ws_cal_strobe   (),
      .ctl_rpt_ring_base   (ring_base),
      .ctl_rpt_ring_size   (ring_size),
      .ctl_rpt_rd_ptr      (rd_ptr),
      .ctl_rpt_ring_clear  (ring_clear),
      .rpt_ctl_wr_ptr      (wr_ptr),
      .rpt_ctl_busy        (busy)
  );

  cm_report_axi #(
      .N_ANT(N_ANT)
  ) u_report (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .ctl_all_soft_reset (soft_reset),
      .ctl_rpt_ring_base  (ring_base),
      .ctl_rpt_ring_size  (ring_size),
      .ctl_rpt_rd_ptr     (rd_ptr),
      .ctl_rpt_ring_clear (ring_clear),
      .rpt_ctl_wr_ptr     (wr_ptr),
      .rpt_ctl_alarm      (rpt_alarm),
      .rpt_ctl_quiet      (quiet),
      .rpt_ctl_busy       (busy),
      .tim_ctl_ul_valid   (1'b0),
      .tim_ctl_ul_slot    ('0),
      .tim_ctl_ul_frame   ('0),
      .tim_ctl_ul_abs_slot('0),
      .sel_ctl_rpt_valid  (rec_valid),
      .ctl_sel_rpt_ready  (rec_ready),
      .sel_ctl_rpt_header (rec_header),
      .sel_ctl_rpt_eigen  (rec_eigen),
      .m_axi_awvalid      (awvalid),
      .m_axi_awready      (awready),
      .m_axi_awid         (awid),
      .m_axi_awaddr       (awaddr),
      .m_axi_awlen        (awlen),
      .m_axi_awsize       (awsize),
      .m_axi_awburst      (awburst),
      .m_axi_awcache      (awcache),
      .m_axi_awprot       (awprot),
      .m_axi_wvalid       (wvalid),
      .m_axi_wready       (wready),
      .m_axi_wdata        (wdata),
      .m_axi_wstrb        (wstrb),
      .m_axi_wlast        (wlast),
      .m_axi_bvalid       (bvalid),
      .m_axi_bready       (bready),
      .m_axi_bid          (4'd0),
      .m_axi_bresp        (2'b00)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // AXI SUBORDINATE AND RECORD SOURCE
  // ---------------------------------------------------------------------------
  // The sequence drives on the falling edge. The subordinate answers from flops, one cycle after
  // its allow bits, so that no answer races the sequence. In the reset cases the memory is not reset
  // with the block, and the sequence raises bvalid itself to place the owed response exactly.
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  bit aw_allow;
  bit b_allow;
  bit memory_runs;  // not reset with the block
  bit b_manual;  // bvalid driven by the sequence
  int responses_due;
  longint aw_addresses[$];
  int drops_seen;
  int responses_seen;
  longint response_cycle;
  longint access_cycle;
  bit record_taken;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check(bit condition, string what);
    checks++;
    if (!condition) fail(what);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && !memory_runs) begin
      awready <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      if (awvalid && awready) aw_addresses.push_back(longint'(awaddr));
      if (wvalid && wready && wlast) responses_due++;
      if (bvalid && bready) begin
        responses_due--;
        responses_seen++;
        response_cycle = cycle;
      end
      if (rpt_alarm.report_drop) drops_seen++;
      if (rec_valid && rec_ready) record_taken = 1'b1;
      awready <= aw_allow;
      if (!b_manual) bvalid <= b_allow && responses_due > 0;
      else if (bvalid && bready) bvalid <= 1'b0;
    end
  end

  // No response is taken while the writer or the synchronizer ahead of it is in reset
  always @(posedge clk) begin
    if ((!rst_n || !core_rst_n) && bready !== 1'b0) fail("m_axi_bready high in reset");
  end

  assign wready = 1'b1;

  // The source withdraws a record after the cycle in which it was taken
  always @(negedge clk) begin
    if (record_taken) rec_valid = 1'b0;
    record_taken = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // APB DRIVER
  // ---------------------------------------------------------------------------
  // The access phase is the cycle after the call, so a caller can line it up with another event
  task automatic apb_access(bit write, int offset, logic [31:0] data, output logic [31:0] read_data,
                            output logic error);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(offset);
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    read_data    = prdata;
    error        = pslverr;
    access_cycle = cycle;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(int offset, logic [31:0] data, bit refused, string what);
    logic [31:0] ignored;
    logic        error;
    apb_access(1'b1, offset, data, ignored, error);
    check(error === refused, $sformatf("%s: PSLVERR %b, expected %b", what, error, refused));
  endtask

  task automatic expect_read(int offset, logic [31:0] expected, string what);
    logic [31:0] data;
    logic        error;
    apb_access(1'b0, offset, '0, data, error);
    check(data === expected && !error, $sformatf(
          "%s: read %08x, expected %08x", what, data, expected));
  endtask

  task automatic offer_record();
    rec_header = {$urandom(), $urandom()};
    foreach (rec_eigen[index]) rec_eigen[index] = $urandom();
    rec_valid = 1'b1;
  endtask

  task automatic wait_idle();
    do @(negedge clk); while (busy);
  endtask

  // One report all the way to its response, and the slot it went to
  task automatic write_report(int slot, logic [31:0] base, string what);
    int addresses_before;
    addresses_before = aw_addresses.size();
    offer_record();
    wait_idle();
    check(aw_addresses.size() == addresses_before + 1, $sformatf("%s: no burst", what));
    if (aw_addresses.size() > addresses_before) begin
      check(aw_addresses[$] == longint'(base) + slot * SLOT_BYTES, $sformatf(
            "%s: burst to %08x, expected slot %0d", what, aw_addresses[$], slot));
    end
  endtask

  task automatic set_up_ring(logic [31:0] base, int size, string what);
    apb_write(ADDR_RING_BASE, base, 1'b0, {what, ": RING_BASE"});
    apb_write(ADDR_RING_SIZE, 32'(size), 1'b0, {what, ": RING_SIZE"});
    expect_read(ADDR_RING_SIZE, 32'(size), {what, ": RING_SIZE read back"});
  endtask

  // ---------------------------------------------------------------------------
  // HARDWARE RESET WITH A RESPONSE OWED
  // ---------------------------------------------------------------------------
  task automatic wait_response_taken(int seen_before, string what);
    int waited = 0;
    while (bvalid && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    b_manual = 1'b0;
    check(responses_seen == seen_before + 1, {what, ": owed response not taken once"});
  endtask

  task automatic reset_with_response_owed(int low_cycles, owed_response_e when);
    string what;
    int seen_before;
    int addresses_before;
    int waited;
    what = $sformatf("%0d-cycle reset, response %s", low_cycles, when.name());

    // one report into slot 0 of a new ring, its response held back
    set_up_ring(BASE_RESET, RESET_RING_SIZE, what);
    b_manual = 1'b1;
    bvalid = 1'b0;
    addresses_before = aw_addresses.size();
    offer_record();
    waited = 0;
    while (responses_due == 0 && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(responses_due == 1, {what, ": report before the reset not written"});
    check(aw_addresses.size() == addresses_before + 1 && aw_addresses[$] == longint'(BASE_RESET),
          {what, ": report before the reset not in slot 0"});
    repeat (3) @(negedge clk);
    check(!rec_valid, {what, ": record not taken after its last beat"});

    // the reset, with the memory still owing the response
    seen_before = responses_seen;
    rst_n = 1'b0;
    if (when == IN_RESET) bvalid = 1'b1;
    repeat (low_cycles) @(negedge clk);
    rst_n = 1'b1;
    while (!core_rst_n) @(negedge clk);
    if (when == AFTER_RESET) bvalid = 1'b1;
    if (when != IN_NEXT_BURST) wait_response_taken(seen_before, what);

    // a stray response moves nothing
    repeat (2) @(negedge clk);
    check(quiet && !busy, {what, ": writer not quiet after the reset"});
    expect_read(ADDR_RING_WR_PTR, 32'd0, {what, ": RING_WR_PTR after the reset"});

    // the writer carries on: two bursts go out with their responses held, and a third record waits
    set_up_ring(BASE_RESET, RESET_RING_SIZE, {what, ", after the reset"});
    b_allow = 1'b0;
    addresses_before = aw_addresses.size();
    for (int report = 0; report < 3; report++) begin
      offer_record();
      if (report == 0 && when == IN_NEXT_BURST) begin
        aw_allow = 1'b0;
        waited = 0;
        while (!awvalid && waited < WAIT_LIMIT) begin
          @(negedge clk);
          waited++;
        end
        bvalid = 1'b1;
        wait_response_taken(seen_before, what);
        aw_allow = 1'b1;
      end
      waited = 0;
      while (rec_valid && waited < WAIT_LIMIT / 4) begin
        @(negedge clk);
        waited++;
      end
    end
    check(aw_addresses.size() == addresses_before + 2, $sformatf(
          "%s: %0d bursts with responses held, expected 2", what, aw_addresses.size() - addresses_before));
    check(rec_valid, {what, ": third record taken with two bursts outstanding"});
    expect_read(ADDR_RING_WR_PTR, 32'd0, {what, ": RING_WR_PTR with no response yet"});

    // the responses let the third report out, and every report is acknowledged
    b_allow = 1'b1;
    waited = 0;
    while (busy && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(!busy && quiet, {what, ": writer busy after the responses"});
    check(aw_addresses.size() == addresses_before + 3, {what, ": third report not written"});
    for (int slot = 0; slot < 3 && addresses_before + slot < aw_addresses.size(); slot++) begin
      check(aw_addresses[addresses_before+slot] == longint'(BASE_RESET) + slot * SLOT_BYTES, $sformatf(
            "%s: burst to %08x, expected slot %0d", what, aw_addresses[addresses_before+slot], slot));
    end
    expect_read(ADDR_RING_WR_PTR, 32'd3, {what, ": RING_WR_PTR after three reports"});
    check(responses_due == 0, {what, ": responses still due"});
  endtask

  // ---------------------------------------------------------------------------
  // RING REGISTER WRITES
  // ---------------------------------------------------------------------------
  task automatic ring_register_writes();
    int drops_before;
    int addresses_before;

    // IDLE MANAGER: ring writes are taken
    apb_write(ADDR_RING_BASE, BASE_FIRST, 1'b0, "RING_BASE while idle");
    apb_write(ADDR_RING_SIZE, 32'd4, 1'b0, "RING_SIZE while idle");
    expect_read(ADDR_RING_SIZE, 32'd4, "RING_SIZE");
    write_report(0, BASE_FIRST, "first report");
    expect_read(ADDR_RING_WR_PTR, 32'd1, "RING_WR_PTR after one report");

    // RECORD HELD: refused while the address waits, while data goes out and while the response waits
    aw_allow = 1'b0;
    b_allow  = 1'b0;
    offer_record();
    repeat (3) @(negedge clk);
    apb_write(ADDR_RING_SIZE, 32'd8, 1'b1, "RING_SIZE with the address waiting");
    apb_write(ADDR_RING_BASE, BASE_SECOND, 1'b1, "RING_BASE with the address waiting");
    aw_allow = 1'b1;
    while (rec_valid) @(negedge clk);
    apb_write(ADDR_RING_SIZE, 32'd8, 1'b1, "RING_SIZE with the response outstanding");
    expect_read(ADDR_RING_SIZE, 32'd4, "RING_SIZE kept while busy");
    expect_read(ADDR_RING_BASE, BASE_FIRST, "RING_BASE kept while busy");

    // A RING_SIZE write whose access phase carries the write response is refused, and the pointer advances
    b_allow = 1'b1;
    apb_write(ADDR_RING_SIZE, 32'd8, 1'b1, "RING_SIZE on the response cycle");
    check(response_cycle == access_cycle,
          "response not in the access phase of the RING_SIZE write");
    check(aw_addresses[$] == longint'(BASE_FIRST) + SLOT_BYTES,
          "held report not in the first ring");
    wait_idle();
    expect_read(ADDR_RING_WR_PTR, 32'd2, "RING_WR_PTR advanced by the response");
    expect_read(ADDR_RING_SIZE, 32'd4, "RING_SIZE kept after the response");

    // A new ring once the manager is idle, and a record offered in the cycle the new ring takes effect
    apb_write(ADDR_RING_BASE, BASE_SECOND, 1'b0, "RING_BASE once idle");
    fork
      apb_write(ADDR_RING_SIZE, 32'd4, 1'b0, "RING_SIZE once idle");
      begin
        @(negedge clk);
        @(negedge clk);
        offer_record();
      end
    join
    wait_idle();
    check(aw_addresses[$] == longint'(BASE_SECOND), "record after the new ring not in its slot 0");
    expect_read(ADDR_RING_WR_PTR, 32'd1, "RING_WR_PTR in the new ring");
    expect_read(ADDR_RING_RD_PTR, 32'd0, "RING_RD_PTR cleared by RING_SIZE");

    // FULLNESS DECISION: slots 1 and 2 fill the ring of 4 while software has read nothing
    write_report(1, BASE_SECOND, "second ring, slot 1");
    write_report(2, BASE_SECOND, "second ring, slot 2");

    // RING_RD_PTR written in the decision cycle: the record still finds the ring full
    drops_before = drops_seen;
    addresses_before = aw_addresses.size();
    fork
      apb_write(ADDR_RING_RD_PTR, 32'd2, 1'b0, "RING_RD_PTR in the decision cycle");
      begin
        @(negedge clk);
        offer_record();
      end
    join
    wait_idle();
    check(drops_seen == drops_before + 1, "record not dropped on a full ring");
    check(aw_addresses.size() == addresses_before, "burst for a record that found the ring full");

    // The next record finds room
    write_report(3, BASE_SECOND, "slot 3 after RING_RD_PTR moved");
    write_report(0, BASE_SECOND, "slot 0 after the wrap");
    expect_read(ADDR_RING_WR_PTR, 32'd1, "RING_WR_PTR after the wrap");

    // RING_RD_PTR written one cycle before the decision: the record takes the freed slot
    drops_before = drops_seen;
    fork
      apb_write(ADDR_RING_RD_PTR, 32'd3, 1'b0, "RING_RD_PTR before the decision cycle");
      begin
        @(negedge clk);
        @(negedge clk);
        offer_record();
      end
    join
    wait_idle();
    check(drops_seen == drops_before, "record dropped after RING_RD_PTR made room");
    check(aw_addresses[$] == longint'(BASE_SECOND) + SLOT_BYTES, "record not in slot 1");
  endtask

  // ---------------------------------------------------------------------------
  // MAIN SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    string reset_case;

    if (!$value$plusargs("reset_response=%s", reset_case)) reset_case = "";
    if (reset_case != "" && reset_case != "in" && reset_case != "after" && reset_case != "burst") begin
      $fatal(1, "unknown reset case %s", reset_case);
    end
    memory_runs = (reset_case != "");
    b_manual = 1'b0;
    awready = 1'b0;
    bvalid = 1'b0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    rec_valid = 1'b0;
    rec_header = '0;
    rec_eigen = '0;
    aw_allow = 1'b1;
    b_allow = 1'b1;
    responses_due = 0;
    drops_seen = 0;
    responses_seen = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (reset_case == "") begin
      ring_register_writes();
    end else begin
      for (int low_cycles = 1; low_cycles <= 4; low_cycles++) begin
        reset_with_response_owed(low_cycles, reset_case == "in" ? IN_RESET :
                                 reset_case == "after" ? AFTER_RESET : IN_NEXT_BURST);
      end
    end

    repeat (10) @(negedge clk);
    check(responses_due == 0, "responses still due at the end");
    $display("tb_report_ring N_ANT=%0d: %0d bursts, %0d drops, %0d responses, %0d checks", N_ANT,
             aw_addresses.size(), drops_seen, responses_seen, checks);
    if (errors == 0) $display("TEST PASSED tb_report_ring checks=%0d", checks);
    else begin
      $display("TEST FAILED tb_report_ring errors=%0d", errors);
      $fatal(1, "FAIL");
    end
    $finish;
  end

  // A lost handshake would otherwise hang the run
  initial begin
    #20000;
    $fatal(1, "watchdog: tb_report_ring did not finish");
  end

endmodule
