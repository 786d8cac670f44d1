// Beam output port, AXI4-Stream.
interface cm_beam_if
  import cm_pkg::*;
#(
    parameter int unsigned N_BEAM = 16
) (
    input logic clk
);
  logic tvalid;
  logic tready;
  logic [N_BEAM*CPX_W-1:0] tdata;
  logic [TAG_W-1:0] tuser;
  logic tlast;
endinterface
