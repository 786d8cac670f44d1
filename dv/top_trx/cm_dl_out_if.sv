// Downlink antenna output ports, AXI4-Stream, 16 antennas each.
interface cm_dl_out_if
  import cm_pkg::*;
(
    input logic clk
);
  logic [3:0] tvalid;
  logic [3:0] tready;
  logic [3:0][BEAT_W-1:0] tdata;
  logic [3:0][TAG_W-1:0] tuser;
  logic [3:0] tlast;
endinterface
