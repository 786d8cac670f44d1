// Unit test of the common blocks: RAM wrappers, FIFO and reset synchronizer.
module tb_common;

  timeunit 1ns; timeprecision 1ps;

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
  // FIFO CASES
  // ---------------------------------------------------------------------------
  // Depths: the ingress port FIFO (9), another odd depth, a power of two and a single entry
  logic [3:0] fifo_done;
  int         fifo_errors[4];

  tb_fifo_case #(
      .DEPTH(9),
      .WIDTH(8)
  ) u_fifo_depth_nine (
      .clk   (clk),
      .done  (fifo_done[0]),
      .errors(fifo_errors[0])
  );

  tb_fifo_case #(
      .DEPTH(5),
      .WIDTH(8)
  ) u_fifo_depth_five (
      .clk   (clk),
      .done  (fifo_done[1]),
      .errors(fifo_errors[1])
  );

  tb_fifo_case #(
      .DEPTH(4),
      .WIDTH(8)
  ) u_fifo_depth_four (
      .clk   (clk),
      .done  (fifo_done[2]),
      .errors(fifo_errors[2])
  );

  tb_fifo_case #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_fifo_depth_one (
      .clk   (clk),
      .done  (fifo_done[3]),
      .errors(fifo_errors[3])
  );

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
    wait (ram_done == '1 && fifo_done == '1 && sync_done);
    total = sync_errors;
    foreach (ram_errors[index]) total += ram_errors[index];
    foreach (fifo_errors[index]) total += fifo_errors[index];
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
