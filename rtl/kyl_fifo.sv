module kyl_fifo #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push_valid,
    output logic               push_ready,
    input  T                   push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output T                   pop_data,
    output logic [LEVEL_W-1:0] level
);

  // the head sits in the output register, the rest in a ring of DEPTH - 1 entries
  localparam int unsigned RING_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int unsigned PTR_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
  localparam int unsigned RING_LEVEL_W = $clog2(RING_DEPTH + 1);

  if (DEPTH < 1) begin : g_bad_depth
    $error("kyl_fifo: DEPTH must be at least 1");
  end

  logic                    push;
  logic                    pop;
  logic                    head_load;
  logic                    ring_read;
  logic                    ring_write;
  logic [       PTR_W-1:0] write_ptr;
  logic [       PTR_W-1:0] read_ptr;
  logic [RING_LEVEL_W-1:0] ring_level;
  T                        head_data;
  logic                    head_valid;

  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;
  // ready is low in reset and high in the first cycle after it
  assign push_ready = rst_n && (level != LEVEL_W'(DEPTH));
  assign pop_valid  = head_valid;
  assign pop_data   = head_data;

  // head refill
  assign head_load  = !head_valid || pop;
  assign ring_read  = head_load && (ring_level != '0);
  assign ring_write = push && !(head_load && (ring_level == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else if (head_load) begin
      head_valid <= (ring_level != '0) || push;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else if (push != pop) begin
      level <= push ? level + 1'b1 : level - 1'b1;
    end
  end

  if (DEPTH > 1) begin : g_ring
    // a whole power of two of entries, so no pointer value reads past the array
    T ring[2**PTR_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr  <= '0;
        read_ptr   <= '0;
        ring_level <= '0;
      end else begin
        if (ring_write) begin
          write_ptr <= (write_ptr == PTR_W'(RING_DEPTH - 1)) ? '0 : write_ptr + 1'b1;
        end
        if (ring_read) begin
          read_ptr <= (read_ptr == PTR_W'(RING_DEPTH - 1)) ? '0 : read_ptr + 1'b1;
        end
        if (ring_write != ring_read) begin
          ring_level <= ring_write ? ring_level + 1'b1 : ring_level - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (ring_write) begin
        ring[write_ptr] <= push_data;
      end
    end

    always_ff @(posedge clk) begin
      if (ring_read) begin
        head_data <= ring[read_ptr];
      end else if (head_load && push) begin
        head_data <= push_data;
      end
    end
  end else begin : g_no_ring
    assign write_ptr  = '0;
    assign read_ptr   = '0;
    assign ring_level = '0;

    always_ff @(posedge clk) begin
      if (head_load && push) begin
        head_data <= push_data;
      end
    end
  end

`ifndef SYNTHESIS
  // push side protocol
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> push_valid)
  else $error("kyl_fifo: push_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && !push_ready |=> $stable(
      push_data
  ))
  else $error("kyl_fifo: push_data changed while waiting");

  // occupancy
  assert property (@(posedge clk) disable iff (!rst_n) level <= LEVEL_W'(DEPTH))
  else $error("kyl_fifo: level above DEPTH");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (level != '0))
  else $error("kyl_fifo: pop_valid disagrees with level");
  assert property (@(posedge clk) disable iff (!rst_n) !(push && (level == LEVEL_W'(DEPTH))))
  else $error("kyl_fifo: push when full");
  assert property (@(posedge clk) disable iff (!rst_n)
    level == LEVEL_W'(ring_level) + LEVEL_W'(head_valid))
  else $error("kyl_fifo: ring and head disagree with level");

  // pop side holds while waiting
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> pop_valid)
  else $error("kyl_fifo: pop_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && !pop_ready |=> $stable(
      pop_data
  ))
  else $error("kyl_fifo: pop_data changed while waiting");

  // no control X out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop_ready}))
  else $error("kyl_fifo: unknown handshake input");
`endif

endmodule
