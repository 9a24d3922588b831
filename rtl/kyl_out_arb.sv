module kyl_out_arb
  import kyl_pkg::*;
#(
    parameter  int unsigned SOURCES = NUM_CORES,
    localparam int unsigned INDEX_W = (SOURCES > 1) ? $clog2(SOURCES) : 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic         [SOURCES-1:0] core_out_valid,
    output logic         [SOURCES-1:0] core_out_ready,
    input  beat_t        [SOURCES-1:0] core_out_data,
    input  logic         [SOURCES-1:0] core_out_last,
    input  kyl_dec_hdr_t [SOURCES-1:0] core_out_hdr,
    output logic                       out_valid,
    input  logic                       out_ready,
    output beat_t                      out_data,
    output logic                       out_last,
    output kyl_dec_hdr_t               out_hdr
);

  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 1);

  typedef struct packed {
    beat_t        data;
    logic         last;
    kyl_dec_hdr_t hdr;
  } stream_beat_t;

  // A core holds its header from the cycle before its first beat to its last beat, so every
  // header is registered as it arrives and a beat takes the registered copy.
  kyl_dec_hdr_t [SOURCES-1:0] hdr_held;

  always_ff @(posedge clk) begin
    hdr_held <= core_out_hdr;
  end

  // beat of the source that holds ready
  logic         [INDEX_W-1:0] owner;
  logic                       locked;
  logic                       take;
  logic                       take_last;
  stream_beat_t               pick;

  assign take      = |(core_out_valid & core_out_ready);
  assign take_last = take && core_out_last[owner];
  assign pick.data = core_out_data[owner];
  assign pick.last = core_out_last[owner];
  assign pick.hdr  = hdr_held[owner];

  // output queue
  logic                             push_ready;
  logic                             pop;
  logic         [QUEUE_LEVEL_W-1:0] level;
  logic         [QUEUE_LEVEL_W-1:0] level_next;
  logic                             room_next;
  stream_beat_t                     out_beat;

  kyl_fifo #(
      .T    (stream_beat_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(take),
      .push_ready(push_ready),
      .push_data (pick),
      .pop_valid (out_valid),
      .pop_ready (out_ready),
      .pop_data  (out_beat),
      .level     (level)
  );

  assign pop        = out_valid && out_ready;
  assign level_next = level + QUEUE_LEVEL_W'(take) - QUEUE_LEVEL_W'(pop);
  assign room_next  = (level_next != QUEUE_LEVEL_W'(QUEUE_DEPTH));

  assign out_data   = out_beat.data;
  assign out_last   = out_beat.last;
  assign out_hdr    = out_beat.hdr;

  // grant of the next cycle
  // A source whose beat is taken now shows its next beat only in the next cycle, so it does not
  // request. With no other request the ready stays with the last owner, which can then start its
  // next stream without a gap.
  logic               locked_next;
  logic [SOURCES-1:0] request;
  logic [SOURCES-1:0] grant;
  logic [INDEX_W-1:0] grant_index;
  logic               grant_valid;
  logic               switch_owner;
  logic [INDEX_W-1:0] owner_next;
  logic [SOURCES-1:0] ready_next;
  logic               unused_grant;

  assign locked_next = take ? !take_last : locked;

  always_comb begin
    request = core_out_valid;
    if (take) begin
      request[owner] = 1'b0;
    end
  end

  kyl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (switch_owner),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  assign switch_owner = !locked_next && room_next && grant_valid;
  assign owner_next   = switch_owner ? grant_index : owner;
  assign unused_grant = ^grant;

  always_comb begin
    for (int s = 0; s < SOURCES; s++) begin
      ready_next[s] = room_next && (owner_next == INDEX_W'(s));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked         <= 1'b0;
      owner          <= '0;
      core_out_ready <= '0;
    end else begin
      locked         <= locked_next;
      owner          <= owner_next;
      core_out_ready <= ready_next;
    end
  end

`ifndef SYNTHESIS
  // sources hold their beats while waiting
  for (genvar s = 0; s < SOURCES; s++) begin : g_source_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      core_out_valid[s] && !core_out_ready[s] |=> core_out_valid[s])
    else $error("kyl_out_arb: source %0d dropped valid while waiting", s);
    assert property (@(posedge clk) disable iff (!rst_n)
      core_out_valid[s] && !core_out_ready[s] |=>
      $stable(
        {core_out_data[s], core_out_last[s], core_out_hdr[s]}
    ))
    else $error("kyl_out_arb: source %0d changed its beat while waiting", s);
    assert property (@(posedge clk) disable iff (!rst_n)
      core_out_valid[s] |-> core_out_hdr[s] == hdr_held[s])
    else $error("kyl_out_arb: source %0d header not held from the cycle before its beat", s);
    assert property (@(posedge clk) disable iff (!rst_n) core_out_ready[s] |-> owner == INDEX_W'(s))
    else $error("kyl_out_arb: source %0d ready without the grant", s);
  end

  // ready is the flop of the cycle before, whatever the inputs do now
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |->
    core_out_ready == $past(ready_next))
  else $error("kyl_out_arb: ready is not the registered grant");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(core_out_ready))
  else $error("kyl_out_arb: more than one source ready");

  // every taken beat finds room and leaves once, in order
  logic [31:0] beats_taken;
  logic [31:0] beats_sent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_taken <= '0;
      beats_sent  <= '0;
    end else begin
      beats_taken <= beats_taken + 32'(take);
      beats_sent  <= beats_sent + 32'(pop);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) take |-> push_ready)
  else $error("kyl_out_arb: beat taken with the queue full");
  assert property (@(posedge clk) disable iff (!rst_n) beats_taken - beats_sent == 32'(level))
  else $error("kyl_out_arb: %0d beats taken, %0d sent and %0d queued", beats_taken, beats_sent,
               level);

  // one source at a time, held to its last beat
  assert property (@(posedge clk) disable iff (!rst_n) locked |=> $stable(
      owner
  ) || $past(
      take_last
  ))
  else $error("kyl_out_arb: grant moved inside a stream");
  job_id_t stream_job;

  always_ff @(posedge clk) begin
    if (take) begin
      stream_job <= pick.hdr.job;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) take && locked |-> pick.hdr.job == stream_job)
  else $error("kyl_out_arb: job changed inside a stream");
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, owner} < (INDEX_W + 1)'(SOURCES))
  else $error("kyl_out_arb: owner out of range");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({core_out_valid, out_ready}))
  else $error("kyl_out_arb: unknown handshake input");
`endif

endmodule
