module kyl_ram_1p #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam int unsigned FLOP_LIMIT = 4096;
  localparam int unsigned MAX_TILES = 256;
  localparam int unsigned NUM_MACROS = 15;

  // simulation keeps the plain array unless the tiling itself is under test
`ifdef SYNTHESIS
  localparam bit MACROS_ON = 1'b1;
`elsif KYL_RAM_TILED
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit TILED = MACROS_ON && (BITS > FLOP_LIMIT);

  // platform one-port macros: width, depth and footprint with the
  // 2 um placement halo, in 0.001 um2
  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0: return 256;
      1: return 256;
      2: return 39;
      3: return 32;
      4: return 34;
      5: return 64;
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

  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0: return 256;
      1: return 64;
      2: return 2048;
      3: return 256;
      4: return 256;
      5: return 128;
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

  function automatic longint unsigned macro_area(int unsigned index);
    case (index)
      0: return 3278000;  // fakeram7_256x256
      1: return 1892300;  // fakeram7_64x256
      2: return 4150698;  // fakeram7_2048x39
      3: return 568560;  // fakeram7_256x32
      4: return 594780;  // fakeram7_256x34
      5: return 530432;  // fakeram7_128x64
      6: return 144552;  // fakeram7_64x21
      7: return 171100;  // fakeram7_64x25
      8: return 186300;  // fakeram7_64x28
      9: return 1823360;  // fakeram_256x128
      10: return 953120;  // fakeram_256x64
      11: return 153216;  // fakeram_32x46
      12: return 376280;  // fakeram_512x8
      13: return 141664;  // fakeram_64x20
      default: return 150328;  // fakeram_64x22
    endcase
  endfunction

  function automatic int unsigned tile_count(int unsigned index);
    return ((WIDTH + macro_width(index) - 1) / macro_width(index)) *
        ((DEPTH + macro_depth(index) - 1) / macro_depth(index));
  endfunction

  // least total macro area, the first listed on a tie
  function automatic int unsigned best_macro();
    longint unsigned best_area;
    longint unsigned area;
    int unsigned best;
    best      = 0;
    best_area = longint'(tile_count(0)) * macro_area(0);
    for (int unsigned index = 1; index < NUM_MACROS; index++) begin
      area = longint'(tile_count(index)) * macro_area(index);
      if (area < best_area) begin
        best      = index;
        best_area = area;
      end
    end
    return best;
  endfunction

  if (WIDTH < 1 || DEPTH < 2) begin : g_bad_size
    $error("kyl_ram_1p: WIDTH must be at least 1 and DEPTH at least 2");
  end

  if (!TILED) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (enable) begin
        if (write) begin
          memory[address] <= write_data;
        end else begin
          read_data <= memory[address];
        end
      end
    end
  end else begin : g_macros
    localparam int unsigned MACRO = best_macro();
    localparam int unsigned TILE_W = macro_width(MACRO);
    localparam int unsigned TILE_D = macro_depth(MACRO);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned WIDE_W = COLS * TILE_W;

    if (ROWS * COLS > MAX_TILES) begin : g_too_many
      $error(
          "kyl_ram_1p: %0d x %0d needs %0d macros, above the limit of %0d",
          WIDTH,
          DEPTH,
          ROWS * COLS,
          MAX_TILES
      );
    end

    logic [     FULL_W-1:0]             full_address;
    logic [      ROW_W-1:0]             row_select;
    logic [      ROW_W-1:0]             read_row;
    logic [TILE_ADDR_W-1:0]             tile_address;
    logic [     WIDE_W-1:0]             wide_write;
    logic [   2**ROW_W-1:0][WIDE_W-1:0] row_data;

    assign full_address = FULL_W'(address);
    assign row_select   = full_address[FULL_W-1-:ROW_W];
    assign tile_address = full_address[TILE_ADDR_W-1:0];
    assign wide_write   = WIDE_W'(write_data);

    always_ff @(posedge clk) begin
      if (enable && !write) begin
        read_row <= row_select;
      end
    end

    assign read_data = row_data[read_row][WIDTH-1:0];

    // rows past the last hold zero, so no row select reads past the array
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_pad_row
      assign row_data[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_enable;

      assign tile_enable = enable && (row_select == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        `define KYL_RAM_1P_TILE(NAME) \
          NAME u_macro ( \
              .clk    (clk), \
              .ce_in  (tile_enable), \
              .we_in  (write), \
              .addr_in(tile_address), \
              .wd_in  (wide_write[col*TILE_W+:TILE_W]), \
              .rd_out (row_data[row][col*TILE_W+:TILE_W]) \
          );
        case (MACRO)
          0: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_256x256)
          end
          1: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_64x256)
          end
          2: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_2048x39)
          end
          3: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_256x32)
          end
          4: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_256x34)
          end
          5: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_128x64)
          end
          6: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_64x21)
          end
          7: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_64x25)
          end
          8: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram7_64x28)
          end
          9: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram_256x128)
          end
          10: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram_256x64)
          end
          11: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram_32x46)
          end
          12: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram_512x8)
          end
          13: begin : g_tile
            `KYL_RAM_1P_TILE(fakeram_64x20)
          end
          default:
          begin : g_tile
            `KYL_RAM_1P_TILE(fakeram_64x22)
          end
        endcase
        `undef KYL_RAM_1P_TILE
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(enable))
  else $error("kyl_ram_1p: unknown enable");
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> !$isunknown({write, address}))
  else $error("kyl_ram_1p: unknown write or address");
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> {1'b0, address} < (ADDR_W + 1)'(DEPTH))
  else $error("kyl_ram_1p: address %0d beyond DEPTH %0d", address, DEPTH);
`endif

endmodule
