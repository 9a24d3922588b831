module kyl_ram_2p
  import kyl_ram_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam ram_kind_e KIND = RAM_TWO_PORT;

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
    $error("kyl_ram_2p: WIDTH must be at least 1 and DEPTH at least 2");
  end

  if (!TILED) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        memory[write_address] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= memory[read_address];
      end
`ifndef SYNTHESIS
      // a size that is built from macros has no read data after a cycle without a read, and none
      // for a read of the address written in the same cycle
      if ((BITS > RAM_FLOP_LIMIT) &&
          (!read_enable || (write_enable && (write_address == read_address)))) begin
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
          "kyl_ram_2p: %0d x %0d needs %0d macros, above the limit of %0d",
          WIDTH,
          DEPTH,
          ROWS * COLS,
          RAM_MAX_TILES
      );
    end

    logic [     FULL_W-1:0]             full_write_address;
    logic [     FULL_W-1:0]             full_read_address;
    logic [      ROW_W-1:0]             write_row;
    logic [      ROW_W-1:0]             read_row;
    logic [      ROW_W-1:0]             data_row;
    logic [TILE_ADDR_W-1:0]             tile_write_address;
    logic [TILE_ADDR_W-1:0]             tile_read_address;
    logic [     WIDE_W-1:0]             wide_write;
    logic [   2**ROW_W-1:0][WIDE_W-1:0] row_data;

    assign full_write_address = FULL_W'(write_address);
    assign full_read_address  = FULL_W'(read_address);
    assign write_row          = full_write_address[FULL_W-1-:ROW_W];
    assign read_row           = full_read_address[FULL_W-1-:ROW_W];
    assign tile_write_address = full_write_address[TILE_ADDR_W-1:0];
    assign tile_read_address  = full_read_address[TILE_ADDR_W-1:0];
    assign wide_write         = WIDE_W'(write_data);

    always_ff @(posedge clk) begin
      if (read_enable) begin
        data_row <= read_row;
      end
    end

    assign read_data = row_data[data_row][WIDTH-1:0];

    // rows past the last hold zero, so no row select reads past the array
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_pad_row
      assign row_data[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic tile_write;
      logic tile_read;

      assign tile_write = write_enable && (write_row == ROW_W'(row));
      assign tile_read  = read_enable && (read_row == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        `define KYL_RAM_2P_TILE(NAME) \
          NAME u_macro ( \
              .rclk     (clk), \
              .wclk     (clk), \
              .ren_in   (tile_read), \
              .raddr_in (tile_read_address), \
              .rdata_out(row_data[row][col*TILE_W+:TILE_W]), \
              .wen_in   (tile_write), \
              .waddr_in (tile_write_address), \
              .wdata_in (wide_write[col*TILE_W+:TILE_W]), \
              .wmask_in ({TILE_W{1'b1}}) \
          );
        case (MACRO)
          0: begin : g_tile
            `KYL_RAM_2P_TILE(fakeregfile_128x64)
          end
          1: begin : g_tile
            `KYL_RAM_2P_TILE(fakeregfile_64x64)
          end
          default:
          begin : g_tile
            `KYL_RAM_2P_TILE(fakeregfile_32x46)
          end
        endcase
        `undef KYL_RAM_2P_TILE
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({write_enable, read_enable}))
  else $error("kyl_ram_2p: unknown enable");
  assert property (@(posedge clk) disable iff (!rst_n) write_enable |-> !$isunknown(
      write_address
  ) && ({1'b0, write_address} < (ADDR_W + 1)'(DEPTH)))
  else $error("kyl_ram_2p: write address %0d unknown or beyond DEPTH %0d", write_address, DEPTH);
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> !$isunknown(
      read_address
  ) && ({1'b0, read_address} < (ADDR_W + 1)'(DEPTH)))
  else $error("kyl_ram_2p: read address %0d unknown or beyond DEPTH %0d", read_address, DEPTH);

  // A read of the address written in the same cycle is undefined in the register files. The
  // read itself is legal when its data is discarded, which the wrapper cannot see, so this warns
  // and the unknowns of the array or the macro models show any use of the data.
  if (BITS > RAM_FLOP_LIMIT) begin : g_collision_check
    assert property (@(posedge clk) disable iff (!rst_n)
      !(write_enable && read_enable && (write_address == read_address)))
    else
      $warning(
          "kyl_ram_2p: %m, %0d x %0d, read of address %0d in the cycle it is written",
          WIDTH,
          DEPTH,
          read_address
      );
  end
`endif

endmodule
