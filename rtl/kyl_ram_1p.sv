module kyl_ram_1p
  import kyl_ram_pkg::*;
#(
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
  localparam ram_kind_e KIND = RAM_ONE_PORT;

  // simulation keeps the plain array unless the tiling itself is under test
`ifdef SYNTHESIS
  localparam bit MACROS_ON = 1'b1;
`elsif KYL_RAM_TILED
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit TILED = MACROS_ON && (BITS > RAM_FLOP_LIMIT);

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
`ifndef SYNTHESIS
      // a size that is built from macros has no read data after a write or an idle cycle
      if ((BITS > RAM_FLOP_LIMIT) && !(enable && !write)) begin
        read_data <= 'x;
      end
`endif
    end
  end else begin : g_macros
    localparam int unsigned MACRO = best_macro(KIND, WIDTH, DEPTH);
    localparam int unsigned TILE_W = macro_width(KIND, MACRO);
    localparam int unsigned TILE_D = macro_depth(KIND, MACRO);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
    localparam int unsigned COLS = (WIDTH + TILE_W - 1) / TILE_W;
    localparam int unsigned ROWS = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned WIDE_W = COLS * TILE_W;

    if (ROWS * COLS > RAM_MAX_TILES) begin : g_too_many
      $error(
          "kyl_ram_1p: %0d x %0d needs %0d macros, above the limit of %0d",
          WIDTH,
          DEPTH,
          ROWS * COLS,
          RAM_MAX_TILES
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
