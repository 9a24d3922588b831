module kyl_soft_unload
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decisions of one context
    input  logic               start,
    input  logic   [CTX_W-1:0] start_ctx,
    input  z_sel_e             start_z,
    input  logic   [COL_W-1:0] start_columns,
    output logic               busy,
    output logic   [CTX_W-1:0] ctx,

    // decision memory
    output logic                           x_read,
    output logic [X_ADDR_W-1:0]            x_pair,
    input  logic [ X_BANKS-1:0][LANES-1:0] x_data,

    // output stream
    output logic  out_valid,
    input  logic  out_ready,
    output beat_t out_data,
    output logic  out_last
);

  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PHASE_W = 2;
  localparam int unsigned CHUNK_64 = 2 * MIN_Z;
  localparam int unsigned CHUNK_128 = 4 * MIN_Z;

  typedef struct packed {
    logic  last;
    beat_t data;
  } out_beat_t;

  z_sel_e z_sel;
  logic [COL_W-1:0] columns;
  logic [X_ADDR_W-1:0] last_pair;
  logic [PHASE_W-1:0] last_phase;
  logic [PHASE_W-1:0] phase;
  logic [OUT_LEVEL_W-1:0] credit;
  logic issuing;
  logic read_closes;
  logic read_last;
  logic out_fire;

  // returning read
  logic back_valid;
  logic back_closes;
  logic back_last;
  logic back_odd_valid;
  logic [PHASE_W-1:0] back_phase;
  beat_t assembly;
  beat_t placed;
  logic [LANES-1:0] even_lanes;
  logic [LANES-1:0] odd_lanes;

  out_beat_t push_beat;
  out_beat_t head_beat;
  logic push_ready;
  logic [OUT_LEVEL_W-1:0] level;
  logic unused_fifo;

  // pairs of columns per word: one at Z = 256, two at 128, four at 64
  always_comb begin
    case (z_sel)
      Z_64: last_phase = 2'd3;
      Z_128: last_phase = 2'd1;
      default: last_phase = 2'd0;
    endcase
  end

  assign read_last = (x_pair == last_pair);
  assign read_closes = (phase == last_phase) || read_last;
  assign x_read = issuing && (credit != OUT_LEVEL_W'(OUT_DEPTH));
  assign out_fire = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing   <= 1'b0;
      busy      <= 1'b0;
      ctx       <= '0;
      z_sel     <= Z_256;
      columns   <= '0;
      last_pair <= '0;
      x_pair    <= '0;
      phase     <= '0;
    end else if (start) begin
      issuing   <= 1'b1;
      busy      <= 1'b1;
      ctx       <= start_ctx;
      z_sel     <= start_z;
      columns   <= start_columns;
      last_pair <= X_ADDR_W'((start_columns - 1'b1) >> 1);
      x_pair    <= '0;
      phase     <= '0;
    end else begin
      if (x_read) begin
        x_pair <= x_pair + 1'b1;
        phase  <= (phase == last_phase) ? '0 : phase + 1'b1;
        if (read_last) begin
          issuing <= 1'b0;
        end
      end
      if (out_fire && out_last) begin
        busy <= 1'b0;
      end
    end
  end

  // output credit counts words in the fifo or on their way to it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '0;
    end else if ((x_read && read_closes) != out_fire) begin
      credit <= out_fire ? credit - 1'b1 : credit + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid <= 1'b0;
    end else begin
      back_valid <= x_read;
    end
  end

  always_ff @(posedge clk) begin
    if (x_read) begin
      back_closes    <= read_closes;
      back_last      <= read_last;
      back_phase     <= phase;
      back_odd_valid <= ({x_pair, 1'b1} < (X_ADDR_W + 1)'(columns));
    end
  end

  // a column past nb in the last pair leaves zeros, like every lane past N
  assign even_lanes = x_data[0];
  assign odd_lanes  = back_odd_valid ? x_data[1] : '0;

  always_comb begin
    placed = '0;
    case (z_sel)
      Z_64: placed[back_phase*CHUNK_64+:CHUNK_64] = {odd_lanes[MIN_Z-1:0], even_lanes[MIN_Z-1:0]};
      Z_128:
      placed[back_phase[0]*CHUNK_128+:CHUNK_128] = {
        odd_lanes[2*MIN_Z-1:0], even_lanes[2*MIN_Z-1:0]
      };
      default: placed = {odd_lanes, even_lanes};
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembly <= '0;
    end else if (back_valid) begin
      assembly <= back_closes ? '0 : (assembly | placed);
    end
  end

  assign push_beat.data = assembly | placed;
  assign push_beat.last = back_last;

  kyl_fifo #(
      .T    (out_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(back_valid && back_closes),
      .push_ready(push_ready),
      .push_data (push_beat),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (head_beat),
      .level     (level)
  );

  assign out_data    = head_beat.data;
  assign out_last    = head_beat.last;
  assign unused_fifo = ^{push_ready, level};

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("kyl_soft_unload: start while a context is unloading");
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (start_columns != '0) && (start_columns <= COL_W'(MAX_NB)))
  else $error("kyl_soft_unload: nb %0d outside 1 to %0d", start_columns, MAX_NB);
  assert property (@(posedge clk) disable iff (!rst_n) back_valid && back_closes |-> push_ready)
  else $error("kyl_soft_unload: output fifo overflow");
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_last
  ))
  else $error("kyl_soft_unload: output beat changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> busy)
  else $error("kyl_soft_unload: output outside an unload");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, out_ready}))
  else $error("kyl_soft_unload: unknown control input");
`endif

endmodule
