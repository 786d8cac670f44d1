// Unit testbench for cm_report_axi with a random AXI4 subordinate and a ring model.
module tb_report_axi;
  import cm_pkg::*;

  parameter int unsigned N_ANT = 64;

  localparam int BEATS = N_ANT / 2 + 1;
  localparam int SLOT_BYTES = 512;
  localparam int SLOT_CYCLES = 40;  // a short slot for the position history

  typedef struct {
    logic [63:0] header;  // as offered, bits [31:16] and [50] are filled by the manager
    logic [63:0] expected;  // header beat expected in memory
    logic [N_ANT-1:0][31:0] eigen;
    int serial;
    bit address_seen;
    int beats;
  } record_t;

  typedef struct {
    bit valid;
    int abs_slot;
    int frame;
    int slot;
  } position_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic soft_reset;
  logic [31:0] ring_base;
  logic [15:0] ring_size, rd_ptr, wr_ptr;
  logic ring_clear;
  cm_alarm_t alarm;
  logic quiet;
  logic busy;
  logic pos_valid;
  logic [SLOT_W-1:0] pos_slot;
  logic [9:0] pos_frame;
  logic [ABS_SLOT_W-1:0] pos_abs;
  logic rec_valid, rec_ready;
  logic [63:0] rec_header;
  logic [N_ANT-1:0][31:0] rec_eigen;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic [3:0] awid, awcache, bid;
  logic [31:0] awaddr;
  logic [7:0] awlen, wstrb;
  logic [2:0] awsize, awprot;
  logic [1:0] awburst, bresp;
  logic [63:0] wdata;

  cm_report_axi #(
      .N_ANT(N_ANT)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_all_soft_reset (soft_reset),
      .ctl_rpt_ring_base  (ring_base),
      .ctl_rpt_ring_size  (ring_size),
      .ctl_rpt_rd_ptr     (rd_ptr),
      .ctl_rpt_ring_clear (ring_clear),
      .rpt_ctl_wr_ptr     (wr_ptr),
      .rpt_ctl_alarm      (alarm),
      .rpt_ctl_quiet      (quiet),
      .rpt_ctl_busy       (busy),
      .tim_ctl_ul_valid   (pos_valid),
      .tim_ctl_ul_slot    (pos_slot),
      .tim_ctl_ul_frame   (pos_frame),
      .tim_ctl_ul_abs_slot(pos_abs),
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
      .m_axi_bid          (bid),
      .m_axi_bresp        (bresp)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  longint cycle;
  int errors;
  bit checking;
  record_t current;  // record held by the manager, as the model sees it
  bit current_valid;
  int model_alloc;
  int model_wr_ptr;
  int model_outstanding;
  position_t history[16];  // latest slot entered for each value of the low four bits
  position_t history_prior[16];  // the same one cycle earlier
  int written;
  int full_drops;
  int discarded;
  int unknown_positions;
  int error_responses;
  int max_outstanding;
  int awready_percent;
  int wready_percent;
  int bvalid_percent;
  int error_percent;
  int aw_pending;
  bit response_error[$];
  int response_delay[$];

  task automatic fail(string what);
    errors++;
    if (errors < 30) $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic int ring_next(int pointer);
    return (pointer + 1 >= int'(ring_size)) ? 0 : pointer + 1;
  endfunction

  function automatic logic [63:0] expected_beat(record_t record, int beat);
    if (beat == 0) return record.expected;
    return {record.eigen[2*beat-1], record.eigen[2*beat-2]};
  endfunction

  // Header beat as the specification lays it out, from the position kept when the address was decided
  function automatic logic [63:0] expected_header(logic [63:0] offered);
    int               abs_slot = int'(offered[15:0]);
    position_t        entry = history_prior[abs_slot%16];
    bit               known = entry.valid && entry.abs_slot == abs_slot;
    logic      [63:0] header = offered;
    header[20:16] = known ? 5'(entry.slot) : 5'd0;
    header[21]    = 1'b0;
    header[31:22] = known ? 10'(entry.frame) : 10'd0;
    header[50]    = !known;
    return header;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS, EACH CYCLE
  // ---------------------------------------------------------------------------
  logic        awvalid_prior;
  logic        awready_prior;
  logic [31:0] awaddr_prior;
  logic        wvalid_prior;
  logic        wready_prior;
  logic [63:0] wdata_prior;
  logic        wlast_prior;
  logic        response_prior;
  logic        response_error_prior;
  logic [15:0] rd_ptr_prior;
  logic        soft_reset_prior;

  always @(posedge clk) begin
    if (checking && rst_n) begin
      // quiet against the model as it stood at the start of this cycle
      if (quiet && (model_outstanding - int'(response_prior) != 0 ||
                    (current_valid && current.address_seen && current.beats < BEATS))) begin
        fail("quiet with a burst unfinished");
      end

      // stability of the AXI4 channels and the record
      if (awvalid_prior && !awready_prior && (!awvalid || awaddr !== awaddr_prior)) begin
        fail("AW changed before its handshake");
      end
      if (wvalid_prior && !wready_prior &&
          (!wvalid || wdata !== wdata_prior || wlast !== wlast_prior)) begin
        fail("W changed before its handshake");
      end
      if (awvalid && !rec_valid) fail("address with no record offered");

      // the address is decided in the cycle before awvalid rises
      if (awvalid && !awvalid_prior) begin
        if (current.address_seen) fail("second address for one record");
        current.address_seen = 1'b1;
        current.expected = expected_header(current.header);
        if (current.expected[50]) unknown_positions++;
        if (ring_next(model_alloc) == int'(rd_ptr_prior)) fail("report written into a full ring");
      end

      // address channel
      if (awvalid && awready) begin
        if (awaddr !== ring_base + 32'(model_alloc * SLOT_BYTES)) begin
          fail($sformatf("awaddr %08x, expected slot %0d", awaddr, model_alloc));
        end
        if (awlen !== 8'(BEATS - 1) || awsize !== 3'd3 || awburst !== 2'b01 || awid !== 4'd0 ||
            awcache !== 4'b0011 || awprot !== 3'd0) begin
          fail("address attributes");
        end
        if ((awaddr % 4096) + BEATS * 8 > 4096) fail("burst crosses 4 KB");
        model_alloc = ring_next(model_alloc);
        model_outstanding++;
        aw_pending++;
      end
      if (model_outstanding > max_outstanding) max_outstanding = model_outstanding;
      if (model_outstanding > 2) fail("more than 2 bursts outstanding");

      // data channel
      if (wvalid && wready) begin
        if (aw_pending == 0 || !current_valid) begin
          fail("W beat before its address");
        end else begin
          if (wdata !== expected_beat(current, current.beats)) begin
            fail($sformatf(
                 "record %0d beat %0d = %016x, expected %016x",
                 current.serial,
                 current.beats,
                 wdata,
                 expected_beat(
                     current, current.beats
                 )
                 ));
          end
          if (wstrb !== 8'hFF) fail("write strobes");
          if (wlast !== (current.beats == BEATS - 1)) begin
            fail($sformatf("wlast at beat %0d", current.beats));
          end
          current.beats++;
          if (wlast) begin
            aw_pending--;
            response_error.push_back($urandom_range(0, 99) < error_percent);
            response_delay.push_back($urandom_range(0, 12));
          end
        end
      end

      // hand-over: written, dropped on a full ring, or discarded in a soft reset
      if (rec_ready) begin
        if (!rec_valid || !current_valid) begin
          fail("ready with no record");
        end else if (current.address_seen) begin
          if (current.beats != BEATS) fail("record released before its last beat");
          if (alarm.report_drop) fail("drop alarm for a written report");
          written++;
        end else if (alarm.report_drop) begin
          if (!((ring_size < 2) || (ring_next(model_alloc) == int'(rd_ptr_prior)))) begin
            fail("record dropped with room in the ring");
          end
          full_drops++;
        end else begin
          if (!soft_reset_prior) fail("record released unwritten outside a soft reset");
          discarded++;
        end
        current_valid = 1'b0;
      end else if (alarm.report_drop) begin
        fail("report_drop without a released record");
      end

      // responses
      if (response_prior) begin
        model_wr_ptr = ring_next(model_wr_ptr);
        model_outstanding--;
      end
      if (alarm.axi_error !== (response_prior && response_error_prior)) fail("axi_error alarm");
      if (wr_ptr !== 16'(model_wr_ptr)) begin
        fail($sformatf("wr_ptr %0d, expected %0d", wr_ptr, model_wr_ptr));
      end
      if ((alarm & ~{1'b1, 1'b1, 10'd0}) != 0) fail("foreign alarm bit");
    end

    // position history as the manager holds it after this cycle
    history_prior = history;
    if (pos_valid) begin
      history[int'(pos_abs)%16] = '{
          valid: 1'b1,
          abs_slot: int'(pos_abs),
          frame: int'(pos_frame),
          slot: int'(pos_slot)
      };
    end
    if (!rst_n) foreach (history[index]) history[index].valid = 1'b0;

    awvalid_prior        = awvalid;
    awready_prior        = awready;
    awaddr_prior         = awaddr;
    wvalid_prior         = wvalid;
    wready_prior         = wready;
    wdata_prior          = wdata;
    wlast_prior          = wlast;
    response_prior       = bvalid && bready;
    response_error_prior = bresp != 2'b00;
    rd_ptr_prior         = rd_ptr;
    soft_reset_prior     = soft_reset;
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // UL POSITION: short slots, with an occasional jump
  // ---------------------------------------------------------------------------
  int slot_timer;

  always @(negedge clk) begin
    if (!rst_n) begin
      pos_valid  <= 1'b0;
      pos_abs    <= '0;
      pos_slot   <= '0;
      pos_frame  <= '0;
      slot_timer <= 0;
    end else begin
      pos_valid <= 1'b1;
      if (slot_timer == SLOT_CYCLES - 1) begin
        slot_timer <= 0;
        pos_abs    <= pos_abs + (($urandom_range(0, 15) == 0) ? 16'd2 : 16'd1);
        pos_slot   <= (pos_slot == 5'd19) ? 5'd0 : pos_slot + 5'd1;
        if (pos_slot == 5'd19) pos_frame <= pos_frame + 10'd1;
      end else begin
        slot_timer <= slot_timer + 1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT SOURCE AND AXI4 SUBORDINATE
  // ---------------------------------------------------------------------------
  int offer_percent;
  int serial;
  bit record_taken;

  always @(posedge clk) record_taken <= rec_valid && rec_ready;

  // Bits [31:16] and [50] of the offered header are random, because the manager must replace them
  task automatic offer_report();
    int age = ($urandom_range(0, 9) == 0) ? $urandom_range(16, 40) : $urandom_range(0, 10);
    logic [63:0] header = {$urandom(), $urandom()};
    header[15:0] = pos_abs - 16'(age);
    current.header = header;
    current.serial = serial++;
    current.address_seen = 1'b0;
    current.beats = 0;
    for (int index = 0; index < int'(N_ANT); index++) current.eigen[index] = $urandom();
    current_valid = 1'b1;
    rec_valid  <= 1'b1;
    rec_header <= header;
    rec_eigen  <= current.eigen;
  endtask

  always @(negedge clk) begin
    awready <= ($urandom_range(0, 99) < awready_percent);
    wready  <= ($urandom_range(0, 99) < wready_percent);
    if (bvalid && !bready) begin
      fail("bready low");
    end else if (response_delay.size() > 0 && response_delay[0] == 0 && ($urandom_range(
            0, 99
        ) < bvalid_percent)) begin
      bvalid <= 1'b1;
      bresp  <= response_error[0] ? 2'($urandom_range(2, 3)) : 2'b00;
      bid    <= 4'd0;
      if (response_error[0]) error_responses++;
      void'(response_error.pop_front());
      void'(response_delay.pop_front());
    end else begin
      bvalid <= 1'b0;
    end
    foreach (response_delay[index]) if (response_delay[index] > 0) response_delay[index]--;

    // a record stays offered until it is taken
    if (!rst_n) begin
      rec_valid <= 1'b0;
    end else if (!rec_valid || record_taken) begin
      if (checking && $urandom_range(0, 99) < offer_percent) begin
        offer_report();
      end else begin
        rec_valid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SOFTWARE READING THE RING
  // ---------------------------------------------------------------------------
  int consume_percent;

  always @(negedge clk) begin
    if (rst_n && rd_ptr != wr_ptr && ring_size > 1 && $urandom_range(
            0, 999
        ) < consume_percent) begin
      rd_ptr <= 16'(ring_next(int'(rd_ptr)));
    end
  end

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic phase(string name, int cycles, int offer, int consume, int aw, int w, int b,
                       int err);
    offer_percent   = offer;
    consume_percent = consume;
    awready_percent = aw;
    wready_percent  = w;
    bvalid_percent  = b;
    error_percent   = err;
    idle(cycles);
    $display("%s: written %0d, full %0d, discarded %0d, error responses %0d", name, written,
             full_drops, discarded, error_responses);
  endtask

  task automatic new_ring(int size, bit [31:0] base);
    offer_percent = 0;
    idle(5);
    wait (quiet && !rec_valid);
    @(negedge clk);
    ring_size  = 16'(size);
    ring_base  = base;
    ring_clear = 1'b1;
    @(negedge clk);
    ring_clear   = 1'b0;
    rd_ptr       = '0;
    model_alloc  = 0;
    model_wr_ptr = 0;
  endtask

  // watchdog: a hang is a failure
  always @(posedge clk) begin
    if (cycle > 200_000) begin
      $error("tb_report_axi FAILED: no progress after %0d cycles", cycle);
      $finish;
    end
  end

  int discarded_before;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    serial = 0;
    cycle = 0;
    checking = 1'b0;
    current_valid = 1'b0;
    model_alloc = 0;
    model_wr_ptr = 0;
    model_outstanding = 0;
    max_outstanding = 0;
    aw_pending = 0;
    offer_percent = 0;
    consume_percent = 0;
    awready_percent = 100;
    wready_percent = 100;
    bvalid_percent = 100;
    error_percent = 0;
    rst_n = 1'b0;
    soft_reset = 1'b0;
    ring_base = 32'h8000_1E00;
    ring_size = 16'd6;
    rd_ptr = '0;
    ring_clear = 1'b0;
    bvalid = 1'b0;
    bresp = '0;
    bid = '0;
    awready = 1'b0;
    wready = 1'b0;
    rec_valid = 1'b0;
    idle(3);
    rst_n = 1'b1;
    checking = 1'b1;

    phase("fast subordinate", 3000, 60, 400, 100, 100, 100, 0);
    phase("slow subordinate", 6000, 40, 200, 30, 50, 40, 0);
    phase("ring full", 3000, 80, 0, 90, 90, 90, 0);
    phase("error responses", 4000, 50, 300, 70, 80, 60, 30);

    // soft reset in the middle of a burst
    wait (awvalid && awready);
    @(negedge clk);
    soft_reset = 1'b1;
    phase("soft reset", 400, 70, 300, 50, 50, 50, 0);
    wait (quiet);
    @(negedge clk);
    soft_reset = 1'b0;

    // a record waiting behind two outstanding bursts is discarded by a soft reset
    offer_percent = 100;
    consume_percent = 500;
    awready_percent = 100;
    wready_percent = 100;
    bvalid_percent = 0;
    wait (model_outstanding == 2 && current_valid && !current.address_seen);
    offer_percent = 0;
    idle(20);
    if (current.address_seen || model_outstanding != 2) fail("a third burst went out");
    discarded_before = discarded;
    soft_reset = 1'b1;
    idle(10);
    bvalid_percent = 100;
    wait (quiet);
    @(negedge clk);
    soft_reset = 1'b0;
    if (discarded == discarded_before) fail("waiting record not discarded by the soft reset");

    // a one-slot ring drops every report
    new_ring(1, 32'h0000_0000);
    phase("one-slot ring", 1000, 50, 300, 100, 100, 100, 0);

    // a large ring starting near the top of a 4 KB page
    new_ring(40, 32'h0000_0600);
    phase("large ring", 8000, 60, 500, 80, 90, 80, 5);

    offer_percent = 0;
    idle(200);
    if (written < 50 || full_drops < 10 || discarded == 0 || unknown_positions == 0) begin
      fail("too few reports of some kind");
    end
    if (error_responses == 0) fail("no error response exercised");
    if (max_outstanding != 2) fail($sformatf("at most %0d outstanding seen", max_outstanding));
    $display(
        "tb_report_axi N_ANT=%0d: %0d cycles, written %0d, full %0d, discarded %0d, unknown positions %0d, error responses %0d, %0d errors",
        N_ANT, cycle, written, full_drops, discarded, unknown_positions, error_responses, errors);
    if (errors != 0 || written == 0) begin
      $display("TEST FAILED tb_report_axi errors=%0d", errors);
      $error("tb_report_axi FAILED");
    end else $display("TEST PASSED tb_report_axi checks=%0d", written);
    $finish;
  end

endmodule
