// AXI4 write channels of the report manager, seen from the memory side.
interface cm_axi_wr_if (
    input logic clk
);
  logic awvalid;
  logic awready;
  logic [3:0] awid;
  logic [31:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [3:0] bid;
  logic [1:0] bresp;
endinterface
