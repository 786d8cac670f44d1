// Clock, reset, frame pulse and interrupt of the block under test.
interface cm_sys_if (
    input logic clk
);
  logic rst_n;
  logic frame_pulse;
  logic irq;
  longint unsigned cycle;  // edges since time zero, read before the edge updates it

  initial begin
    cycle = 0;
    forever @(posedge clk) cycle <= cycle + 1;
  end
endinterface
