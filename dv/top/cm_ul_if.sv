// Uplink resource-element ports, AXI4-Stream.
interface cm_ul_if
  import cm_pkg::*;
#(
    parameter int unsigned N_PORT = 4
) (
    input logic clk
);
  logic [N_PORT-1:0] tvalid;
  logic [N_PORT-1:0] tready;
  logic [N_PORT-1:0][BEAT_W-1:0] tdata;
  logic [N_PORT-1:0][TAG_W-1:0] tuser;
  logic [N_PORT-1:0] tlast;
endinterface
