module kyl_fifo
  import kyl_ram_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned DEPTH = 2,
    localparam int unsigned FIFO_LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    push_valid,
    output logic                    push_ready,
    input  T                        push_data,
    output logic                    pop_valid,
    input  logic                    pop_ready,
    output T                        pop_data,
    output logic [FIFO_LEVEL_W-1:0] level
);

  localparam int unsigned WIDTH = $bits(T);
  // a FIFO of one or two entries keeps them in flops, as the RAM form would
  localparam bit IN_RAM = (DEPTH > 2) && (DEPTH * WIDTH > RAM_FLOP_LIMIT);

  if (DEPTH < 1) begin : g_bad_depth
    $error("kyl_fifo: DEPTH must be at least 1");
  end

  logic push;
  logic pop;

  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;
  // ready is low in reset and high in the first cycle after it
  assign push_ready = rst_n && (level != FIFO_LEVEL_W'(DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= '0;
    end else if (push != pop) begin
      level <= push ? level + 1'b1 : level - 1'b1;
    end
  end

  if (!IN_RAM) begin : g_flops
    // the head sits in the output register, the rest in a ring of DEPTH - 1 entries
    localparam int unsigned RING_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
    localparam int unsigned PTR_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;
    localparam int unsigned RING_LEVEL_W = $clog2(RING_DEPTH + 1);

    logic                    head_load;
    logic [RING_LEVEL_W-1:0] ring_level;
    T                        head_data;
    logic                    head_valid;

    assign pop_valid = head_valid;
    assign pop_data  = head_data;

    // head refill
    assign head_load = !head_valid || pop;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid <= 1'b0;
      end else if (head_load) begin
        head_valid <= (ring_level != '0) || push;
      end
    end

    if (DEPTH > 1) begin : g_ring
      logic             ring_read;
      logic             ring_write;
      logic [PTR_W-1:0] write_ptr;
      logic [PTR_W-1:0] read_ptr;

      // a whole power of two of entries, so no pointer value reads past the array
      T                 ring       [2**PTR_W];

      assign ring_read  = head_load && (ring_level != '0);
      assign ring_write = push && !(head_load && (ring_level == '0));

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
      assign ring_level = '0;

      always_ff @(posedge clk) begin
        if (head_load && push) begin
          head_data <= push_data;
        end
      end
    end

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
      level == FIFO_LEVEL_W'(ring_level) + FIFO_LEVEL_W'(head_valid))
    else $error("kyl_fifo: ring and head disagree with level");
`endif
  end else begin : g_ram
    // Entries wait in the RAM and move through a two-entry output queue of flops, whose head
    // drives pop_data. A read is issued only with room for its word in the queue, counting the
    // word in flight and a pop in the same cycle, so the queue keeps up with one pop per cycle.
    // While the RAM holds entries the queue and the word in flight fill both places, so the RAM
    // never holds more than DEPTH - 2 words and a write never meets a read of its address.
    localparam int unsigned PTR_W = $clog2(DEPTH);
    localparam int unsigned QUEUE_W = 2;
    localparam logic [QUEUE_W-1:0] QUEUE_DEPTH = QUEUE_W'(2);

    logic [       PTR_W-1:0] write_ptr;
    logic [       PTR_W-1:0] read_ptr;
    logic [FIFO_LEVEL_W-1:0] stored;
    logic                    in_flight;
    logic [     QUEUE_W-1:0] queued;
    logic [     QUEUE_W-1:0] kept;
    logic                    room;
    logic                    direct;
    logic                    ram_write;
    logic                    ram_read;
    logic                    enter;
    T                        first_data;
    T                        head_data;
    T                        next_data;
    logic [       WIDTH-1:0] read_word;

    assign kept = queued - QUEUE_W'(pop);
    assign room = (kept + QUEUE_W'(in_flight)) < QUEUE_DEPTH;

    // a push joins the queue behind the word in flight when the RAM holds nothing older
    assign direct = push && (stored == '0) && room;
    assign ram_write = push && !direct;
    assign ram_read = (stored != '0) && room;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
        stored    <= '0;
        in_flight <= 1'b0;
        queued    <= '0;
      end else begin
        if (ram_write) begin
          write_ptr <= (write_ptr == PTR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
        end
        if (ram_read) begin
          read_ptr <= (read_ptr == PTR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
        end
        if (ram_write != ram_read) begin
          stored <= ram_write ? stored + 1'b1 : stored - 1'b1;
        end
        in_flight <= ram_read;
        queued    <= kept + QUEUE_W'(in_flight) + QUEUE_W'(direct);
      end
    end

    kyl_ram_2p #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (ram_write),
        .write_address(write_ptr),
        .write_data   (push_data),
        .read_enable  (ram_read),
        .read_address (read_ptr),
        .read_data    (read_word)
    );

    // output queue, the word in flight ahead of a push in the same cycle
    assign enter      = in_flight || direct;
    assign first_data = in_flight ? T'(read_word) : push_data;

    always_ff @(posedge clk) begin
      if (kept == '0) begin
        if (enter) begin
          head_data <= first_data;
        end
        if (in_flight && direct) begin
          next_data <= push_data;
        end
      end else begin
        if (pop) begin
          head_data <= next_data;
        end
        if (enter && (kept == QUEUE_W'(1))) begin
          next_data <= first_data;
        end
      end
    end

    assign pop_valid = (queued != '0);
    assign pop_data  = head_data;

`ifndef SYNTHESIS
    assert property (@(posedge clk) disable iff (!rst_n)
      level == stored + FIFO_LEVEL_W'(in_flight) + FIFO_LEVEL_W'(queued))
    else $error("kyl_fifo: RAM, read in flight and queue disagree with level");
    assert property (@(posedge clk) disable iff (!rst_n)
      queued + QUEUE_W'(in_flight) <= QUEUE_DEPTH)
    else $error("kyl_fifo: output queue overbooked");
    assert property (@(posedge clk) disable iff (!rst_n)
      (stored != '0) || in_flight |-> (queued + QUEUE_W'(in_flight) == QUEUE_DEPTH))
    else $error("kyl_fifo: output queue not kept full while the RAM holds entries");
`endif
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
  assert property (@(posedge clk) disable iff (!rst_n) level <= FIFO_LEVEL_W'(DEPTH))
  else $error("kyl_fifo: level above DEPTH");
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == (level != '0))
  else $error("kyl_fifo: pop_valid disagrees with level");
  assert property (@(posedge clk) disable iff (!rst_n) !(push && (level == FIFO_LEVEL_W'(DEPTH))))
  else $error("kyl_fifo: push when full");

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
