// One-port RAM wrapper with read latency 1, built from flops or tiled PDK macros.
module cm_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // ---------------------------------------------------------------------------
  // MACRO TABLE
  // ---------------------------------------------------------------------------
  localparam int unsigned MACRO_COUNT = 15;
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_OVERHEAD_BITS = 2048;  // periphery cost per macro in bit cells

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 64;
      2: return 128;
      3: return 256;
      4: return 256;
      5: return 2048;
      6: return 64;
      7: return 64;
      8: return 64;
      9: return 256;
      10: return 256;
      11: return 32;
      12: return 512;
      13: return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 256;
      1: return 256;
      2: return 64;
      3: return 32;
      4: return 34;
      5: return 39;
      6: return 21;
      7: return 25;
      8: return 28;
      9: return 128;
      10: return 64;
      11: return 46;
      12: return 8;
      13: return 20;
      default: return 22;
    endcase
  endfunction

  function automatic int unsigned macro_cost(int unsigned kind, int unsigned depth,
                                             int unsigned width);
    int unsigned tiles;
    tiles = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
        ((width + macro_width(kind) - 1) / macro_width(kind));
    return tiles * (macro_depth(kind) * macro_width(kind) + MACRO_OVERHEAD_BITS);
  endfunction

  // Lowest bit-cell cost wins, ties keep the earlier entry
  function automatic int unsigned best_macro(int unsigned depth, int unsigned width);
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < MACRO_COUNT; kind++) begin
      if (macro_cost(kind, depth, width) < macro_cost(best, depth, width)) best = kind;
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_BITS_MAX;

  // ---------------------------------------------------------------------------
  // FLOP ARRAY
  // ---------------------------------------------------------------------------
  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        rdata <= mem[addr];
        if (we) mem[addr] <= wdata;
      end
    end

    // ---------------------------------------------------------------------------
    // MACRO TILES
    // ---------------------------------------------------------------------------
  end else begin : g_macros
    localparam int unsigned KIND = best_macro(DEPTH, WIDTH);
    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_s1;
    logic [COLS*TILE_WIDTH-1:0] wdata_padded;
    logic [COLS*TILE_WIDTH-1:0] rdata_tiles[1<<ROW_W];  // padded to a power of two

    // Address split
    always_comb begin
      tile_addr = '0;
      row_sel   = '0;
      for (int unsigned bit_index = 0; bit_index < TILE_ADDR_W; bit_index++) begin
        if (bit_index < ADDR_W) tile_addr[bit_index] = addr[bit_index];
      end
      for (int unsigned bit_index = 0; bit_index < ROW_W; bit_index++) begin
        if (bit_index + TILE_ADDR_W < ADDR_W) row_sel[bit_index] = addr[bit_index+TILE_ADDR_W];
      end
    end

    assign wdata_padded = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

    // The row of the last read picks the output, so rdata holds between reads
    // as a single macro would.
    always_ff @(posedge clk) begin
      if (en) row_sel_s1 <= row_sel;
    end

    assign rdata = rdata_tiles[row_sel_s1][WIDTH-1:0];

    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_pad_row
      assign rdata_tiles[row] = '0;
    end

    `define CM_RAM_1P_TILE(NAME) \
          NAME u_macro ( \
              .clk    (clk), \
              .ce_in  (tile_ce), \
              .we_in  (we), \
              .addr_in(tile_addr), \
              .wd_in  (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]), \
              .rd_out (rdata_tiles[row][col*TILE_WIDTH+:TILE_WIDTH]) \
          );

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_ce;

      assign tile_ce = en && (ROWS == 1 || row_sel == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (KIND)
          0: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_256x256)
          end
          1: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_64x256)
          end
          2: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_128x64)
          end
          3: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_256x32)
          end
          4: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_256x34)
          end
          5: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_2048x39)
          end
          6: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_64x21)
          end
          7: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_64x25)
          end
          8: begin : g_k
            `CM_RAM_1P_TILE(fakeram7_64x28)
          end
          9: begin : g_k
            `CM_RAM_1P_TILE(fakeram_256x128)
          end
          10: begin : g_k
            `CM_RAM_1P_TILE(fakeram_256x64)
          end
          11: begin : g_k
            `CM_RAM_1P_TILE(fakeram_32x46)
          end
          12: begin : g_k
            `CM_RAM_1P_TILE(fakeram_512x8)
          end
          13: begin : g_k
            `CM_RAM_1P_TILE(fakeram_64x20)
          end
          default:
          begin : g_k
            `CM_RAM_1P_TILE(fakeram_64x22)
          end
        endcase
      end
    end

    `undef CM_RAM_1P_TILE
  end

endmodule
