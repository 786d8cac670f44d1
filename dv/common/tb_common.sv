// Unit test of the common blocks: RAM wrappers, FIFO and reset synchronizer.
module tb_common;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned FIFO_DEPTH = 5;
  localparam int unsigned FIFO_WIDTH = 8;
  localparam int unsigned FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned FIFO_CYCLES = 20000;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // RAM CASES
  // ---------------------------------------------------------------------------
  // Sizes: flops, 3x3 tiles of 256x32, 2x2 tiles of 128x64 and 1x32 tiles of 64x64
  logic [4:0] ram_done;
  int         ram_errors[5];

  tb_ram_1p_case #(
      .DEPTH(16),
      .WIDTH(32)
  ) u_ram_1p_flops (
      .clk   (clk),
      .done  (ram_done[0]),
      .errors(ram_errors[0])
  );

  tb_ram_1p_case #(
      .DEPTH(600),
      .WIDTH(70)
  ) u_ram_1p_tiled (
      .clk   (clk),
      .done  (ram_done[1]),
      .errors(ram_errors[1])
  );

  tb_ram_1r1w_case #(
      .DEPTH(16),
      .WIDTH(16)
  ) u_ram_1r1w_flops (
      .clk   (clk),
      .done  (ram_done[2]),
      .errors(ram_errors[2])
  );

  tb_ram_1r1w_case #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_ram_1r1w_tiled (
      .clk   (clk),
      .done  (ram_done[3]),
      .errors(ram_errors[3])
  );

  tb_ram_1r1w_case #(
      .DEPTH(48),
      .WIDTH(2048)
  ) u_ram_1r1w_wide (
      .clk   (clk),
      .done  (ram_done[4]),
      .errors(ram_errors[4])
  );

  // ---------------------------------------------------------------------------
  // FIFO
  // ---------------------------------------------------------------------------
  logic                  fifo_rst_n;
  logic                  fifo_flush;
  logic                  fifo_in_valid;
  logic                  fifo_in_ready;
  logic [FIFO_WIDTH-1:0] fifo_in_data;
  logic                  fifo_out_valid;
  logic                  fifo_out_ready;
  logic [FIFO_WIDTH-1:0] fifo_out_data;
  logic                  fifo_done;
  int                    fifo_errors;

  cm_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(FIFO_WIDTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (fifo_rst_n),
      .flush    (fifo_flush),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data)
  );

  logic [FIFO_WIDTH-1:0] fifo_model[$];

  task automatic fifo_fail(string what);
    fifo_errors++;
    $error("fifo: %s (model %0d entries, count %0d)", what, fifo_model.size(), u_fifo.count);
  endtask

  initial begin
    int unsigned pushes;
    int unsigned pops;
    int unsigned full_cycles;
    int unsigned resets;
    int unsigned fill_bias;

    fifo_done      = 1'b0;
    fifo_errors    = 0;
    pushes         = 0;
    pops           = 0;
    full_cycles    = 0;
    resets         = 0;
    fill_bias      = 50;
    fifo_rst_n     = 1'b0;
    fifo_flush     = 1'b0;
    fifo_in_valid  = 1'b0;
    fifo_in_data   = '0;
    fifo_out_ready = 1'b0;
    repeat (3) @(negedge clk);
    fifo_rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < FIFO_CYCLES; cycle++) begin
      @(negedge clk);

      // Compare flags with the model
      if (fifo_out_valid !== (fifo_model.size() != 0)) fifo_fail("out_valid");
      if (fifo_in_ready !== (fifo_model.size() < FIFO_DEPTH)) fifo_fail("in_ready");
      if (u_fifo.count !== FIFO_COUNT_W'(fifo_model.size())) fifo_fail("count");
      if (fifo_model.size() != 0 && fifo_out_data !== fifo_model[0]) fifo_fail("head data");
      if (fifo_model.size() == FIFO_DEPTH) full_cycles++;

      // Phases alternate between filling and draining so both limits are reached
      if (cycle % 500 == 0) fill_bias = (fill_bias == 80) ? 20 : 80;

      // A held beat keeps its data, a new beat gets fresh data
      if (!(fifo_in_valid && !fifo_in_ready)) begin
        fifo_in_valid = ($urandom_range(0, 99) < fill_bias);
        fifo_in_data  = FIFO_WIDTH'($urandom());
      end
      fifo_out_ready = ($urandom_range(0, 99) >= fill_bias);
      fifo_flush     = ($urandom_range(0, 999) == 0);

      // Asynchronous reset mid-traffic, then an access in the first cycle after it
      if (cycle % 5000 == 4999) begin
        fifo_rst_n = 1'b0;
        fifo_model.delete();
        resets++;
        @(negedge clk);
        if (fifo_out_valid !== 1'b0 || u_fifo.count !== '0) fifo_fail("not empty in reset");
        fifo_rst_n    = 1'b1;
        fifo_in_valid = 1'b1;
        fifo_flush    = 1'b0;
      end

      if (fifo_flush) begin
        fifo_model.delete();
      end else begin
        if (fifo_out_valid && fifo_out_ready) begin
          void'(fifo_model.pop_front());
          pops++;
        end
        if (fifo_in_valid && fifo_in_ready) begin
          fifo_model.push_back(fifo_in_data);
          pushes++;
        end
      end
    end

    @(negedge clk);
    $display("fifo %0dx%0d: %0d pushes, %0d pops, %0d full cycles, %0d resets, %0d errors",
             FIFO_DEPTH, FIFO_WIDTH, pushes, pops, full_cycles, resets, fifo_errors);
    if (full_cycles == 0) fifo_fail("never full");
    fifo_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // RESET SYNCHRONIZER
  // ---------------------------------------------------------------------------
  logic sync_async_rst_n;
  logic sync_rst_n;
  logic sync_done;
  int   sync_errors;

  cm_reset_sync u_reset_sync (
      .clk        (clk),
      .async_rst_n(sync_async_rst_n),
      .sync_rst_n (sync_rst_n)
  );

  initial begin
    sync_done        = 1'b0;
    sync_errors      = 0;
    sync_async_rst_n = 1'b0;
    repeat (4) @(negedge clk);

    for (int unsigned trial = 0; trial < 20; trial++) begin
      // Release: low for one more edge, high after the second
      sync_async_rst_n = 1'b1;
      @(posedge clk);
      #0.5;
      if (sync_rst_n !== 1'b0) begin
        sync_errors++;
        $error("reset sync released after one edge");
      end
      @(posedge clk);
      #0.5;
      if (sync_rst_n !== 1'b1) begin
        sync_errors++;
        $error("reset sync not released after two edges");
      end
      repeat ($urandom_range(1, 5)) @(negedge clk);

      // Assertion away from any edge takes effect at once
      #0.3;
      sync_async_rst_n = 1'b0;
      #0.1;
      if (sync_rst_n !== 1'b0) begin
        sync_errors++;
        $error("reset sync did not assert asynchronously");
      end
      repeat ($urandom_range(1, 3)) @(negedge clk);
    end
    $display("reset sync: 20 trials, %0d errors", sync_errors);
    sync_done = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // END OF TEST
  // ---------------------------------------------------------------------------
  initial begin
    int total;
    wait (ram_done == '1 && fifo_done && sync_done);
    total = fifo_errors + sync_errors;
    foreach (ram_errors[index]) total += ram_errors[index];
    if (total == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", total);
    $finish;
  end

  initial begin
    #10_000_000;
    $error("TEST FAILED: timeout");
    $finish;
  end

endmodule
