// Random access test of one cm_ram_1p size against an array model.
module tb_ram_1p_case #(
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  cm_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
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
    en             = 1'b0;
    we             = 1'b0;
    addr           = '0;
    wdata          = '0;

    // Fill, then random traffic with about one write in three
    for (int unsigned cycle = 0; cycle < CYCLES + DEPTH; cycle++) begin
      @(negedge clk);
      if (expected_valid && rdata !== expected) begin
        errors++;
        $error("ram_1p %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expected);
      end

      if (cycle < DEPTH) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = ADDR_W'(cycle);
      end else begin
        en   = ($urandom_range(0, 99) < 70);
        we   = ($urandom_range(0, 99) < 35);
        addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      end
      wdata = random_word();

      if (en) begin
        expected_valid = model_known[addr];
        expected = model_mem[addr];
        if (cycle >= DEPTH) reads++;
        if (we) begin
          if (model_known[addr]) collisions++;
          model_mem[addr]   = wdata;
          model_known[addr] = 1'b1;
        end
      end
    end

    @(negedge clk);
    if (expected_valid && rdata !== expected) begin
      errors++;
      $error("ram_1p %0dx%0d: last read %h, expected %h", DEPTH, WIDTH, rdata, expected);
    end
    en = 1'b0;
    $display("ram_1p %0dx%0d: %0d accesses, %0d read-before-write, %0d errors", DEPTH, WIDTH,
             reads, collisions, errors);
    done = 1'b1;
  end

endmodule
