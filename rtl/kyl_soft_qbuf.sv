module kyl_soft_qbuf
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // check stage: the push is announced a cycle ahead of its data
    input logic       push_next,
    input qbuf_data_t push_data,
    input circ_t      push_circ,

    // update stage: the pop is announced a cycle ahead, and its data come a cycle after it
    input  logic       pop_next,
    output qbuf_data_t pop_data,
    output circ_t      pop_circ
);

  localparam int unsigned CIRC_W = $bits(circ_t);

  // four data groups and the circulant memory
  localparam int unsigned GROUPS = MEMORY_GROUPS + 1;

  logic                   push;
  logic                   pop;
  logic [QBUF_ADDR_W-1:0] write_address;
  logic [QBUF_ADDR_W-1:0] read_address;
  logic [QBUF_ADDR_W-1:0] write_address_next;
  logic [QBUF_ADDR_W-1:0] read_address_next;

  assign write_address_next = push ? write_address + 1'b1 : write_address;
  assign read_address_next  = pop ? read_address + 1'b1 : read_address;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push          <= 1'b0;
      pop           <= 1'b0;
      write_address <= '0;
      read_address  <= '0;
    end else begin
      push          <= push_next;
      pop           <= pop_next;
      write_address <= write_address_next;
      read_address  <= read_address_next;
    end
  end

  // The counters above drive only these copies. Every memory group has its own registers, named
  // *_copy, that load what the counters load, and synthesis must keep them apart.
  logic [GROUPS-1:0]                  push_copy;
  logic [GROUPS-1:0]                  pop_copy;
  logic [GROUPS-1:0][QBUF_ADDR_W-1:0] write_address_copy;
  logic [GROUPS-1:0][QBUF_ADDR_W-1:0] read_address_copy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_copy          <= '0;
      pop_copy           <= '0;
      write_address_copy <= '0;
      read_address_copy  <= '0;
    end else begin
      for (int group = 0; group < GROUPS; group++) begin
        push_copy[group]          <= push_next;
        pop_copy[group]           <= pop_next;
        write_address_copy[group] <= write_address_next;
        read_address_copy[group]  <= read_address_next;
      end
    end
  end

  for (genvar group = 0; group < MEMORY_GROUPS; group++) begin : g_data
    kyl_ram_2p #(
        .WIDTH(GROUP_POST_W),
        .DEPTH(QBUF_DEPTH)
    ) u_data (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (push_copy[group]),
        .write_address(write_address_copy[group]),
        .write_data   (push_data.q[group*GROUP_LANES+:GROUP_LANES]),
        .read_enable  (pop_copy[group]),
        .read_address (read_address_copy[group]),
        .read_data    (pop_data.q[group*GROUP_LANES+:GROUP_LANES])
    );
  end

  kyl_ram_2p #(
      .WIDTH(CIRC_W),
      .DEPTH(QBUF_DEPTH)
  ) u_circ (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (push_copy[MEMORY_GROUPS]),
      .write_address(write_address_copy[MEMORY_GROUPS]),
      .write_data   (push_circ),
      .read_enable  (pop_copy[MEMORY_GROUPS]),
      .read_address (read_address_copy[MEMORY_GROUPS]),
      .read_data    (pop_circ)
  );

`ifndef SYNTHESIS
  localparam int unsigned QBUF_LEVEL_W = QBUF_ADDR_W + 1;

  logic [QBUF_LEVEL_W-1:0] level;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else if (push != pop) begin
      level <= push ? level + 1'b1 : level - 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    push |-> (level < QBUF_LEVEL_W'(QBUF_DEPTH)) || pop)
  else $error("kyl_soft_qbuf: push into a full buffer");
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (level != '0))
  else $error("kyl_soft_qbuf: pop from an empty buffer");
  assert property (@(posedge clk) disable iff (!rst_n)
    (push_copy == {GROUPS{push}}) && (pop_copy == {GROUPS{pop}}) &&
      (write_address_copy == {GROUPS{write_address}}) &&
      (read_address_copy == {GROUPS{read_address}}))
  else $error("kyl_soft_qbuf: a group copy differs from its counter");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_next, pop_next}))
  else $error("kyl_soft_qbuf: unknown push or pop");
`endif

endmodule
