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

  typedef struct packed {
    beat_t        data;
    logic         last;
    kyl_dec_hdr_t hdr;
  } stream_beat_t;

  // rotation among the first beats, then the winner keeps the grant to its last beat
  logic                       locked;
  logic         [INDEX_W-1:0] owner;
  logic                       held;
  logic         [SOURCES-1:0] held_mask;
  logic         [SOURCES-1:0] request;
  logic         [SOURCES-1:0] grant;
  logic         [INDEX_W-1:0] grant_index;
  logic                       grant_valid;
  logic         [INDEX_W-1:0] select;
  logic                       pick_valid;
  logic                       pick_ready;
  logic                       pick_fire;
  stream_beat_t               pick;
  stream_beat_t               out_beat;

  kyl_rr_arb #(
      .N(SOURCES)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (pick_fire && !locked),
      .grant      (grant),
      .grant_index(grant_index),
      .grant_valid(grant_valid)
  );

  // a first beat that waits keeps its source, so the skid input stays stable
  assign request    = held ? held_mask : core_out_valid;
  assign select     = locked ? owner : grant_index;
  assign pick_valid = locked ? core_out_valid[owner] : grant_valid;
  assign pick_fire  = pick_valid && pick_ready;

  always_comb begin
    pick.data = core_out_data[select];
    pick.last = core_out_last[select];
    pick.hdr  = core_out_hdr[select];
    for (int s = 0; s < SOURCES; s++) begin
      core_out_ready[s] = pick_ready && (select == INDEX_W'(s)) && (locked || grant[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked <= 1'b0;
      owner  <= '0;
    end else if (pick_fire) begin
      locked <= !pick.last;
      owner  <= select;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held      <= 1'b0;
      held_mask <= '0;
    end else if (pick_fire) begin
      held <= 1'b0;
    end else if (pick_valid && !locked && !held) begin
      held      <= 1'b1;
      held_mask <= grant;
    end
  end

  kyl_skid #(
      .T(stream_beat_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pick_valid),
      .in_ready (pick_ready),
      .in_data  (pick),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_beat)
  );

  assign out_data = out_beat.data;
  assign out_last = out_beat.last;
  assign out_hdr  = out_beat.hdr;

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
  end

  // one source at a time, held to its last beat
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(core_out_ready))
  else $error("kyl_out_arb: more than one source ready");
  assert property (@(posedge clk) disable iff (!rst_n) locked |-> select == owner)
  else $error("kyl_out_arb: grant moved inside a stream");
  job_id_t stream_job;

  always_ff @(posedge clk) begin
    if (pick_fire) begin
      stream_job <= pick.hdr.job;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    pick_fire && locked |-> pick.hdr.job == stream_job)
  else $error("kyl_out_arb: job changed inside a stream");
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, owner} < (INDEX_W + 1)'(SOURCES))
  else $error("kyl_out_arb: owner out of range");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({core_out_valid, out_ready}))
  else $error("kyl_out_arb: unknown handshake input");
`endif

endmodule
