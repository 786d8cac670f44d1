// Elastic buffer of checked UL vectors in front of the MAC array.
module cm_ingress_buffer
  import cm_pkg::*;
#(
    parameter  int unsigned N_ANT = 64,
    parameter  int unsigned DEPTH = 32,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic soft_reset,

    input logic                                vector_valid_s2,
    input logic         [N_ANT-1:0][CPX_W-1:0] vector_data_s2,
    input cm_vec_desc_t                        vector_desc_s2,
    input logic                                check_pass_s3,

    output logic overrun,

    output logic                                ing_mac_vec_valid,
    input  logic                                mac_ing_vec_ready,
    output cm_vec_desc_t                        ing_mac_vec_desc,
    output logic         [N_ANT-1:0][CPX_W-1:0] ing_mac_vec_data
);

  localparam int unsigned DESC_W = $bits(cm_vec_desc_t);
  localparam int unsigned DATA_W = N_ANT * CPX_W;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // ---------------------------------------------------------------------------
  // WRITE SIDE
  // ---------------------------------------------------------------------------
  // The vector is written while its tags are checked and committed a cycle
  // later only if it passed. The write goes to the slot after any commit that
  // is still in flight, so a failed vector leaves the buffer untouched.
  logic [  PTR_W-1:0] write_ptr;
  logic [  PTR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] count;
  logic               written_s3;
  logic               full_s3;
  logic               commit_s3;
  logic               full_s2;
  logic [  PTR_W-1:0] write_addr_s2;
  logic               write_s2;
  logic               read_issue;

  assign commit_s3 = written_s3 && check_pass_s3;
  assign full_s2 = (count + COUNT_W'(commit_s3)) >= COUNT_W'(DEPTH);
  assign write_addr_s2 = write_ptr + PTR_W'(commit_s3);
  // The RAM write is left ungated by soft reset to keep that wide net off the
  // write enables. The pointers are cleared, so such a word is never read.
  assign write_s2 = vector_valid_s2 && !full_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_s3 <= 1'b0;
      full_s3    <= 1'b0;
      overrun    <= 1'b0;
    end else if (soft_reset) begin
      written_s3 <= 1'b0;
      full_s3    <= 1'b0;
      overrun    <= 1'b0;
    end else begin
      written_s3 <= write_s2;
      full_s3    <= vector_valid_s2 && full_s2;
      overrun    <= full_s3 && check_pass_s3;
    end
  end

  // ---------------------------------------------------------------------------
  // POINTERS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else if (soft_reset) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (commit_s3) write_ptr <= write_ptr + 1'b1;
      if (read_issue) read_ptr <= read_ptr + 1'b1;
      if (commit_s3 != read_issue) count <= commit_s3 ? count + 1'b1 : count - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE AND OUTPUT
  // ---------------------------------------------------------------------------
  // The descriptor is stored beside the antennas. The RAM output register
  // holds the offered vector, so a read is issued only when the offered one
  // is gone or leaves in this cycle.
  logic [DESC_W+DATA_W-1:0] ram_rdata;

  assign read_issue = count != '0 && (!ing_mac_vec_valid || mac_ing_vec_ready) && !soft_reset;

  cm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DESC_W + DATA_W)
  ) u_ram (
      .clk  (clk),
      .re   (read_issue),
      .raddr(read_ptr),
      .rdata(ram_rdata),
      .we   (write_s2),
      .waddr(write_addr_s2),
      .wdata({vector_desc_s2, vector_data_s2})
  );

  assign ing_mac_vec_desc = cm_vec_desc_t'(ram_rdata[DATA_W+:DESC_W]);
  assign ing_mac_vec_data = ram_rdata[DATA_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_mac_vec_valid <= 1'b0;
    end else if (soft_reset) begin
      ing_mac_vec_valid <= 1'b0;
    end else if (read_issue) begin
      ing_mac_vec_valid <= 1'b1;
    end else if (mac_ing_vec_ready) begin
      ing_mac_vec_valid <= 1'b0;
    end
  end

endmodule
