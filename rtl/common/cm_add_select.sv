// Carry-select adder: every block above the first is added for both carries, and the carry picks one.
module cm_add_select #(
    parameter int unsigned WIDTH   = 48,
    parameter int unsigned BLOCK_W = 8
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned BLOCKS = (WIDTH + BLOCK_W - 1) / BLOCK_W;

  if (BLOCK_W < 1) begin : g_bad_block
    $error("cm_add_select: BLOCK_W must be at least 1");
  end

  logic [BLOCKS:0] carry;

  assign carry[0] = carry_in;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    localparam int unsigned LOW = block * BLOCK_W;
    localparam int unsigned SIZE = (LOW + BLOCK_W > WIDTH) ? WIDTH - LOW : BLOCK_W;

    if (block == 0) begin : g_ripple
      logic [SIZE:0] part;

      assign part           = {1'b0, a[LOW+:SIZE]} + {1'b0, b[LOW+:SIZE]} + (SIZE + 1)'(carry_in);
      assign sum[LOW+:SIZE] = part[SIZE-1:0];
      assign carry[block+1] = part[SIZE];
    end else begin : g_select
      logic [SIZE:0] part_carry_zero;
      logic [SIZE:0] part_carry_one;

      assign part_carry_zero = {1'b0, a[LOW+:SIZE]} + {1'b0, b[LOW+:SIZE]};
      assign part_carry_one  = {1'b0, a[LOW+:SIZE]} + {1'b0, b[LOW+:SIZE]} + (SIZE + 1)'(1);
      assign sum[LOW+:SIZE]  = carry[block] ? part_carry_one[SIZE-1:0] : part_carry_zero[SIZE-1:0];
      assign carry[block+1]  = carry[block] ? part_carry_one[SIZE] : part_carry_zero[SIZE];
    end
  end

  // The carry out of the top block is not needed.
  logic unused_carry;
  assign unused_carry = carry[BLOCKS];

endmodule
