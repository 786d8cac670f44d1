// Reference model of the downlink path of the TRX build.
package cm_dl_pkg;
  import cm_pkg::*;
  import cm_model_pkg::*;

  // ---------------------------------------------------------------------------
  // FIGURES OF THE SPECIFICATION
  // ---------------------------------------------------------------------------
  localparam int unsigned DL_LATENCY = 128;  // L_DL, DL beat taken to antenna vector presented
  localparam int unsigned DL_PLACES = 8;  // DL ingress buffer
  localparam int unsigned DL_OFFER_DELAY = 3;  // beat taken to vector offered to an idle array
  localparam int unsigned DL_MAC_LATENCY = 10;  // L_MAC_DL, vector taken by the array to antenna vector
  localparam int unsigned DL_EGRESS_HELD = 130;  // playout RAM, fetched vector and port registers
  localparam int unsigned DL_EGRESS_MIN = 4;  // antenna vector to earliest presentation
  localparam int unsigned DL_STALL_ABSORBED = 324;  // stall on any set of ports at the contract rate
  localparam int unsigned DL_LONG_STALL = 40000;  // port stall past half the 16-bit cycle range
  localparam int unsigned DL_CUT_BURST = 22;  // vectors of the burst that ends a cut DL symbol
  localparam int unsigned DL_HOLD_BEFORE = 128;  // tready low ahead of a UL sounding symbol
  localparam int unsigned DL_HOLD_AFTER = 128;  // and after its end
  localparam int unsigned DL_PRECODE_SHIFT = 12;  // S = 12 + dl_shift
  localparam int unsigned DL_CAL_SHIFT = 14;  // calibration factor in Q2.14
  localparam logic [CPX_W-1:0] DL_CAL_ONE = 32'h0000_4000;
  localparam int unsigned DL_SHORT_CHECK = 16;  // symbol start to the short-symbol check
  localparam int unsigned DL_PORTS = 4;

  `include "cm_dl_precode.sv"
  `include "cm_dl_cal.sv"
  `include "cm_dl_chain.sv"

endpackage
