module kyl_soft_qbuf
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // check stage
    input logic       push,
    input qbuf_data_t push_data,
    input circ_t      push_circ,

    // update stage, data one cycle after the pop
    input  logic       pop,
    output qbuf_data_t pop_data,
    output circ_t      pop_circ
);

  localparam int unsigned DATA_W = $bits(qbuf_data_t);
  localparam int unsigned CIRC_W = $bits(circ_t);

  logic [QBUF_ADDR_W-1:0] write_address;
  logic [QBUF_ADDR_W-1:0] read_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_address <= '0;
      read_address  <= '0;
    end else begin
      if (push) begin
        write_address <= write_address + 1'b1;
      end
      if (pop) begin
        read_address <= read_address + 1'b1;
      end
    end
  end

  kyl_ram_2p #(
      .WIDTH(DATA_W),
      .DEPTH(QBUF_DEPTH)
  ) u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (push),
      .write_address(write_address),
      .write_data   (push_data),
      .read_enable  (pop),
      .read_address (read_address),
      .read_data    (pop_data)
  );

  kyl_ram_2p #(
      .WIDTH(CIRC_W),
      .DEPTH(QBUF_DEPTH)
  ) u_circ (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (push),
      .write_address(write_address),
      .write_data   (push_circ),
      .read_enable  (pop),
      .read_address (read_address),
      .read_data    (pop_circ)
  );

`ifndef SYNTHESIS
  localparam int unsigned LEVEL_W = QBUF_ADDR_W + 1;

  logic [LEVEL_W-1:0] level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else if (push != pop) begin
      level <= push ? level + 1'b1 : level - 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> (level < LEVEL_W'(QBUF_DEPTH)) || pop)
  else $error("kyl_soft_qbuf: push into a full buffer");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (level != '0))
  else $error("kyl_soft_qbuf: pop from an empty buffer");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push, pop}))
  else $error("kyl_soft_qbuf: unknown push or pop");
`endif

endmodule
