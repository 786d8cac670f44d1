// Assertions for the ingress elastic buffer.
module cm_ingress_buffer_chk
  import cm_pkg::*;
#(
    parameter  int unsigned DEPTH   = 32,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       soft_reset,
    input logic                       ing_mac_vec_valid,
    input logic                       mac_ing_vec_ready,
    input cm_vec_desc_t               ing_mac_vec_desc,
    input logic                       commit_s3,
    input logic                       read_issue,
    input logic         [COUNT_W-1:0] count
);

  // HANDSHAKE
  a_offer_held :
  assert property (@(posedge clk) disable iff (!rst_n || soft_reset)
    ing_mac_vec_valid && !mac_ing_vec_ready |=> ing_mac_vec_valid && $stable(
      ing_mac_vec_desc
  ));

  a_offer_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ing_mac_vec_valid));

  // OCCUPANCY
  a_commit_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit_s3 |-> count != COUNT_W'(DEPTH));

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH));

  a_read_only_committed :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> count != '0);

endmodule

bind cm_ingress_buffer cm_ingress_buffer_chk #(.DEPTH(DEPTH)) u_cm_ingress_buffer_chk (.*);
