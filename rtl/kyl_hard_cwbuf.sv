module kyl_hard_cwbuf
  import kyl_pkg::*;
  import kyl_hard_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // loads write both arrays, decisions write the banks of one column
    input logic                  y_write,
    input logic  [    BANKS-1:0] x_write,
    input logic  [CW_ADDR_W-1:0] write_address,
    input beat_t                 write_data,

    input  logic                  read,
    input  logic  [CW_ADDR_W-1:0] read_address,
    output beat_t                 x_data,
    output beat_t                 y_data
);

  kyl_ram_2p #(
      .WIDTH(BEAT_W),
      .DEPTH(CW_WORDS)
  ) u_read_bits (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (y_write),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (read),
      .read_address (read_address),
      .read_data    (y_data)
  );

  // decisions in banks of 64 lanes, the smallest Z, so a column write never touches a neighbour
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_read;

    // a bank written at the read address in the same cycle is not read, because the macro leaves
    // that data undefined and the engine takes no lane of the column being written
    assign bank_read = read && !(x_write[bank] && (write_address == read_address));

    kyl_ram_2p #(
        .WIDTH(BANK_W),
        .DEPTH(CW_WORDS)
    ) u_decisions (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (x_write[bank]),
        .write_address(write_address),
        .write_data   (write_data[bank*BANK_W+:BANK_W]),
        .read_enable  (bank_read),
        .read_address (read_address),
        .read_data    (x_data[bank*BANK_W+:BANK_W])
    );
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) y_write |-> (x_write == '1))
  else $error("kyl_hard_cwbuf: read bits written without their decisions");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({y_write, x_write, read}))
  else $error("kyl_hard_cwbuf: unknown control input");
`endif

endmodule
