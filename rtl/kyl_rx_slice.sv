module kyl_rx_slice #(
    parameter type         T     = logic,
    parameter int unsigned DEPTH = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;

  // capture stage, fed by the port pins alone
  logic take_valid;
  logic take_ready;
  T     take_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid <= 1'b0;
      take_ready <= 1'b0;
    end else begin
      take_valid <= in_valid;
      take_ready <= in_ready;
    end
  end

  always_ff @(posedge clk) begin
    take_data <= in_data;
  end

  // queue behind the capture stage
  logic   push;
  logic   pop;
  logic   store;
  count_t count;
  count_t count_next;
  index_t head;
  index_t tail;
  T       entries    [DEPTH];

  assign push = take_valid && take_ready;
  assign out_valid = (count != '0) || push;
  assign out_data = (count != '0) ? entries[head] : take_data;
  assign pop = out_valid && out_ready;
  assign store = push && !((count == '0) && pop);
  assign count_next = count + count_t'(push) - count_t'(pop);

  // Ready is set one cycle ahead, so it leaves room for a beat that may be taken in the cycle
  // where it is high, without looking at the valid pin.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count    <= '0;
      head     <= '0;
      tail     <= '0;
      in_ready <= 1'b0;
    end else begin
      count    <= count_next;
      in_ready <= ({1'b0, count_next} + (COUNT_W + 1)'(in_ready)) < (COUNT_W + 1)'(DEPTH);
      if (store) begin
        tail <= (tail == index_t'(DEPTH - 1)) ? '0 : tail + 1'b1;
      end
      if (pop && (count != '0)) begin
        head <= (head == index_t'(DEPTH - 1)) ? '0 : head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      entries[tail] <= take_data;
    end
  end

`ifndef SYNTHESIS
  // a taken beat always finds room
  assert property (@(posedge clk) disable iff (!rst_n) !(store && (count == count_t'(DEPTH))))
  else $error("kyl_rx_slice: beat taken while full");
  assert property (@(posedge clk) disable iff (!rst_n) count <= count_t'(DEPTH))
  else $error("kyl_rx_slice: count past depth");

  // input side protocol
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("kyl_rx_slice: in_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(in_data))
  else $error("kyl_rx_slice: in_data changed while waiting");

  // output side holds while waiting
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("kyl_rx_slice: out_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ))
  else $error("kyl_rx_slice: out_data changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("kyl_rx_slice: unknown handshake input");
`endif

endmodule
