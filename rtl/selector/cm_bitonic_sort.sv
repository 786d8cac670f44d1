// Pipelined bitonic network that orders distinct keys from largest to smallest.
module cm_bitonic_sort #(
    parameter  int unsigned N      = 64,
    parameter  int unsigned KEY_W  = 38,
    localparam int unsigned LOG_N  = $clog2(N),
    localparam int unsigned STAGES = LOG_N * (LOG_N + 1) / 2
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    in_valid,
    input  logic [N-1:0][KEY_W-1:0] in_key,
    output logic                    out_valid,
    output logic [N-1:0][KEY_W-1:0] out_key
);

  logic [STAGES:0]            stage_valid;
  logic [   N-1:0][KEY_W-1:0] stage_key   [STAGES+1];

  assign stage_valid[0] = in_valid;
  assign stage_key[0]   = in_key;
  assign out_valid      = stage_valid[STAGES];
  assign out_key        = stage_key[STAGES];

  // One compare-exchange layer per stage, merge size 2^(merge+1), partner distance 2^distance
  for (genvar merge = 0; merge < LOG_N; merge++) begin : g_merge
    for (genvar step = 0; step <= merge; step++) begin : g_step
      localparam int unsigned DISTANCE = merge - step;
      localparam int unsigned STAGE = merge * (merge + 1) / 2 + step;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) stage_valid[STAGE+1] <= 1'b0;
        else stage_valid[STAGE+1] <= stage_valid[STAGE] && !flush;
      end

      for (genvar i = 0; i < N; i++) begin : g_lane
        localparam int unsigned PARTNER = i ^ (1 << DISTANCE);
        if (PARTNER > i) begin : g_pair
          // The block of size 2^(merge+1) around i sorts downward when its index is even
          localparam bit DOWN = ((i >> (merge + 1)) % 2) == 0;
          logic swap;

          assign swap = DOWN ? (stage_key[STAGE][i] < stage_key[STAGE][PARTNER])
                             : (stage_key[STAGE][i] > stage_key[STAGE][PARTNER]);

          always_ff @(posedge clk) begin
            if (stage_valid[STAGE]) begin
              stage_key[STAGE+1][i]       <= swap ? stage_key[STAGE][PARTNER] : stage_key[STAGE][i];
              stage_key[STAGE+1][PARTNER] <= swap ? stage_key[STAGE][i] : stage_key[STAGE][PARTNER];
            end
          end
        end
      end
    end
  end

endmodule
