// Alarm pulse stretcher: events of one kind that coincide leave as pulses on successive cycles.
module cm_ingress_alarm #(
    parameter int unsigned EVENT_W = 3
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               soft_reset,
    input  logic [EVENT_W-1:0] events,
    output logic               pulse
);

  localparam int unsigned PENDING_W = EVENT_W + 3;

  logic [PENDING_W-1:0] pending;
  logic [  PENDING_W:0] total;  // one bit wider, so a full wait plus events never reads as zero

  assign total = (PENDING_W + 1)'(pending) + (PENDING_W + 1)'(events);

  // Saturates rather than wraps under a flood of events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      pulse   <= 1'b0;
    end else if (soft_reset) begin
      pending <= '0;
      pulse   <= 1'b0;
    end else begin
      pulse <= total != '0;
      if (total != '0) pending <= total[PENDING_W] ? '1 : total[PENDING_W-1:0] - 1'b1;
    end
  end

endmodule
