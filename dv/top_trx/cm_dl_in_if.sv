// Downlink layer input port, AXI4-Stream.
interface cm_dl_in_if
  import cm_pkg::*;
(
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [BEAM_MAX*CPX_W-1:0] tdata;
  logic [TAG_W-1:0] tuser;
  logic tlast;
endinterface
