// One air-interface timeline: cycle in symbol, symbol, slot and absolute slot.
module cm_timing_line
  import cm_pkg::*;
#(
    parameter int unsigned CYCLE_W = 15
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  line_clear,        // hold at zero
    input  logic                  line_run,
    input  logic                  line_scs30,
    input  logic                  line_load,         // jump, wins over the natural step
    input  logic [   CYCLE_W-1:0] line_load_cycle,
    input  logic [  SYMBOL_W-1:0] line_load_symbol,
    input  logic [    SLOT_W-1:0] line_load_slot,
    input  logic [ABS_SLOT_W-1:0] line_load_abs,
    input  logic [    SLOT_W-1:0] line_wrap_slot,    // taken at a natural slot end
    input  logic [ABS_SLOT_W-1:0] line_wrap_abs,
    output logic [   CYCLE_W-1:0] line_cycle,
    output logic [  SYMBOL_W-1:0] line_symbol,
    output logic [    SLOT_W-1:0] line_slot,
    output logic [ABS_SLOT_W-1:0] line_abs,
    output logic                  line_symbol_end,
    output logic                  line_slot_end
);

  localparam logic [CYCLE_W-1:0] LAST_NORMAL_30K = CYCLE_W'(SYM_NORMAL_30K - 1);
  localparam logic [CYCLE_W-1:0] LAST_LONG_30K = CYCLE_W'(SYM_LONG_30K - 1);
  localparam logic [CYCLE_W-1:0] LAST_NORMAL_15K = CYCLE_W'(SYM_NORMAL_15K - 1);
  localparam logic [CYCLE_W-1:0] LAST_LONG_15K = CYCLE_W'(SYM_LONG_15K - 1);
  localparam logic [SYMBOL_W-1:0] LAST_SYMBOL = SYMBOL_W'(SYMBOLS_PER_SLOT - 1);
  localparam logic [SYMBOL_W-1:0] MID_LONG_SYMBOL = SYMBOL_W'(SYMBOLS_PER_SLOT / 2);

  logic                  long_symbol;
  logic [   CYCLE_W-1:0] last_cycle;
  logic                  line_enable;
  logic [   CYCLE_W-1:0] cycle_next;
  logic [  SYMBOL_W-1:0] symbol_next;
  logic [    SLOT_W-1:0] slot_next;
  logic [ABS_SLOT_W-1:0] abs_next;

  // SYMBOL LENGTH
  assign long_symbol = (line_symbol == '0) || (!line_scs30 && (line_symbol == MID_LONG_SYMBOL));

  always_comb begin
    unique case ({
      line_scs30, long_symbol
    })
      2'b11:   last_cycle = LAST_LONG_30K;
      2'b10:   last_cycle = LAST_NORMAL_30K;
      2'b01:   last_cycle = LAST_LONG_15K;
      default: last_cycle = LAST_NORMAL_15K;
    endcase
  end

  assign line_symbol_end = line_run && (line_cycle == last_cycle);
  assign line_slot_end   = line_symbol_end && (line_symbol == LAST_SYMBOL);

  // NEXT STATE
  assign line_enable     = line_clear || line_load || line_run;

  always_comb begin
    cycle_next  = line_cycle + CYCLE_W'(1);
    symbol_next = line_symbol;
    slot_next   = line_slot;
    abs_next    = line_abs;
    if (line_clear) begin
      cycle_next  = '0;
      symbol_next = '0;
      slot_next   = '0;
      abs_next    = '0;
    end else if (line_load) begin
      cycle_next  = line_load_cycle;
      symbol_next = line_load_symbol;
      slot_next   = line_load_slot;
      abs_next    = line_load_abs;
    end else if (line_symbol_end) begin
      cycle_next = '0;
      if (line_slot_end) begin
        symbol_next = '0;
        slot_next   = line_wrap_slot;
        abs_next    = line_wrap_abs;
      end else begin
        symbol_next = line_symbol + SYMBOL_W'(1);
      end
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_cycle  <= '0;
      line_symbol <= '0;
      line_slot   <= '0;
      line_abs    <= '0;
    end else if (line_enable) begin
      line_cycle  <= cycle_next;
      line_symbol <= symbol_next;
      line_slot   <= slot_next;
      line_abs    <= abs_next;
    end
  end

endmodule
