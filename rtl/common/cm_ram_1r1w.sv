// One-read one-write RAM wrapper with read latency 1, built from flops or tiled PDK register files.
module cm_ram_1r1w #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // ---------------------------------------------------------------------------
  // MACRO TABLE
  // ---------------------------------------------------------------------------
  localparam int unsigned MACRO_COUNT = 3;
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam int unsigned MACRO_OVERHEAD_BITS = 2048;  // periphery cost per macro in bit cells

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      0: return 64;
      1: return 64;
      default: return 46;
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

    // A read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr];
    end

    always_ff @(posedge clk) begin
      if (we) mem[waddr] <= wdata;
    end

    // ---------------------------------------------------------------------------
    // REGISTER FILE TILES
    // ---------------------------------------------------------------------------
  end else begin : g_macros
    localparam int unsigned KIND = best_macro(DEPTH, WIDTH);
    localparam int unsigned TILE_DEPTH = macro_depth(KIND);
    localparam int unsigned TILE_WIDTH = macro_width(KIND);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row_s1;
    logic [COLS*TILE_WIDTH-1:0] wdata_padded;
    logic [COLS*TILE_WIDTH-1:0] rdata_tiles[1<<ROW_W];  // padded to a power of two

    // Address split
    always_comb begin
      tile_raddr = '0;
      tile_waddr = '0;
      read_row   = '0;
      write_row  = '0;
      for (int unsigned bit_index = 0; bit_index < TILE_ADDR_W; bit_index++) begin
        if (bit_index < ADDR_W) begin
          tile_raddr[bit_index] = raddr[bit_index];
          tile_waddr[bit_index] = waddr[bit_index];
        end
      end
      for (int unsigned bit_index = 0; bit_index < ROW_W; bit_index++) begin
        if (bit_index + TILE_ADDR_W < ADDR_W) begin
          read_row[bit_index]  = raddr[bit_index+TILE_ADDR_W];
          write_row[bit_index] = waddr[bit_index+TILE_ADDR_W];
        end
      end
    end

    assign wdata_padded = {{(COLS * TILE_WIDTH - WIDTH) {1'b0}}, wdata};

    // The row of the last read picks the output, so rdata holds between reads
    always_ff @(posedge clk) begin
      if (re) read_row_s1 <= read_row;
    end

    assign rdata = rdata_tiles[read_row_s1][WIDTH-1:0];

    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_pad_row
      assign rdata_tiles[row] = '0;
    end

    `define CM_RAM_1R1W_TILE(NAME) \
          NAME u_macro ( \
              .rclk     (clk), \
              .ren_in   (tile_re), \
              .raddr_in (tile_raddr), \
              .rdata_out(rdata_tiles[row][col*TILE_WIDTH+:TILE_WIDTH]), \
              .wclk     (clk), \
              .wen_in   (tile_we), \
              .waddr_in (tile_waddr), \
              .wdata_in (wdata_padded[col*TILE_WIDTH+:TILE_WIDTH]), \
              .wmask_in ({TILE_WIDTH{1'b1}}) \
          );

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_re;
      logic tile_we;

      assign tile_re = re && (ROWS == 1 || read_row == ROW_W'(row));
      assign tile_we = we && (ROWS == 1 || write_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (KIND)
          0: begin : g_k
            `CM_RAM_1R1W_TILE(fakeregfile_128x64)
          end
          1: begin : g_k
            `CM_RAM_1R1W_TILE(fakeregfile_64x64)
          end
          default:
          begin : g_k
            `CM_RAM_1R1W_TILE(fakeregfile_32x46)
          end
        endcase
      end
    end

    `undef CM_RAM_1R1W_TILE
  end

endmodule
