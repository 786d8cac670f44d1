// Random push, pop, flush and reset test of one cm_fifo depth against a queue model.
module tb_fifo_case #(
    parameter int unsigned DEPTH  = 5,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic             rst_n;
  logic             flush;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  cm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  logic [WIDTH-1:0] model[$];

  task automatic fail(string what);
    errors++;
    $error("fifo depth %0d: %s (model %0d entries, count %0d)", DEPTH, what, model.size(),
           u_dut.count);
  endtask

  initial begin
    int unsigned pushes;
    int unsigned pops;
    int unsigned full_cycles;
    int unsigned wraps;
    int unsigned resets;
    int unsigned fill_bias;

    done        = 1'b0;
    errors      = 0;
    pushes      = 0;
    pops        = 0;
    full_cycles = 0;
    resets      = 0;
    fill_bias   = 50;
    rst_n       = 1'b0;
    flush       = 1'b0;
    in_valid    = 1'b0;
    in_data     = '0;
    out_ready   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // Compare flags and head with the model
      if (out_valid !== (model.size() != 0)) fail("out_valid");
      if (in_ready !== (model.size() < DEPTH)) fail("in_ready");
      if (u_dut.count !== COUNT_W'(model.size())) fail("count");
      if (model.size() != 0 && out_data !== model[0]) fail("head data");
      if (model.size() == DEPTH) full_cycles++;

      // Phases alternate between filling and draining so both limits are reached
      if (cycle % 500 == 0) fill_bias = (fill_bias == 80) ? 20 : 80;

      // A held beat keeps its data, a new beat gets fresh data
      if (!(in_valid && !in_ready)) begin
        in_valid = ($urandom_range(0, 99) < fill_bias);
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(0, 99) >= fill_bias);
      flush     = ($urandom_range(0, 999) == 0);

      // Asynchronous reset mid-traffic, then an access in the first cycle after it
      if (cycle % 5000 == 4999) begin
        rst_n = 1'b0;
        model.delete();
        resets++;
        @(negedge clk);
        if (out_valid !== 1'b0 || u_dut.count !== '0) fail("not empty in reset");
        rst_n    = 1'b1;
        in_valid = 1'b1;
        flush    = 1'b0;
      end

      if (flush) begin
        model.delete();
      end else begin
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes++;
        end
      end
    end

    // Every pointer must have passed its last entry many times
    wraps = pops / DEPTH;
    @(negedge clk);
    $display(
        "fifo %0dx%0d: %0d pushes, %0d pops, %0d read wraps, %0d full cycles, %0d resets, %0d errors",
        DEPTH, WIDTH, pushes, pops, wraps, full_cycles, resets, errors);
    if (full_cycles == 0) fail("never full");
    if (wraps < 100) fail("too few pointer wraps");
    done = 1'b1;
  end

endmodule
