// Random access test of one cm_ram_1r1w size against an array model.
module tb_ram_1r1w_case #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  cm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] model_mem  [DEPTH];
  bit               model_known[DEPTH];

  function automatic logic [WIDTH-1:0] random_word();
    logic [((WIDTH+31)/32)*32-1:0] words;
    for (int unsigned chunk = 0; chunk < (WIDTH + 31) / 32; chunk++)
    words[chunk*32+:32] = $urandom();
    return words[WIDTH-1:0];
  endfunction

  initial begin
    logic        [WIDTH-1:0] expected;
    bit                      expected_valid;
    int unsigned             reads;
    int unsigned             collisions;

    done           = 1'b0;
    errors         = 0;
    reads          = 0;
    collisions     = 0;
    expected_valid = 1'b0;
    expected       = '0;
    re             = 1'b0;
    we             = 1'b0;
    raddr          = '0;
    waddr          = '0;
    wdata          = '0;

    for (int unsigned cycle = 0; cycle < CYCLES + DEPTH; cycle++) begin
      @(negedge clk);
      if (expected_valid && rdata !== expected) begin
        errors++;
        $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end

      // Fill first, then random reads and writes with frequent same-address pairs
      if (cycle < DEPTH) begin
        re = 1'b0;
        we = 1'b1;
        waddr = ADDR_W'(cycle);
      end else begin
        re = ($urandom_range(0, 99) < 70);
        we = ($urandom_range(0, 99) < 50);
        waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      end
      raddr = ($urandom_range(0, 3) == 0) ? waddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      wdata = random_word();

      if (re) begin
        expected_valid = model_known[raddr];
        expected = model_mem[raddr];
        reads++;
        if (we && raddr == waddr && model_known[raddr]) collisions++;
      end
      if (we) begin
        model_mem[waddr]   = wdata;
        model_known[waddr] = 1'b1;
      end
    end

    @(negedge clk);
    if (expected_valid && rdata !== expected) begin
      errors++;
      $error("ram_1r1w %0dx%0d: last read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end
    re = 1'b0;
    we = 1'b0;
    $display("ram_1r1w %0dx%0d: %0d reads, %0d same-address pairs, %0d errors", DEPTH, WIDTH,
             reads, collisions, errors);
    done = 1'b1;
  end

endmodule
