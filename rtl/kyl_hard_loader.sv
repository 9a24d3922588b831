module kyl_hard_loader
  import kyl_pkg::*;
#(
    parameter kyl_cfg_t CFG = KYL_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // launches from the job table
    input  logic             launch_valid,
    output logic             launch_ready,
    input  kyl_hard_launch_t launch_data,

    // profile headers for the codeword length
    input kyl_prof_hdr_t [NUM_PROFILES-1:0][NUM_BANKS-1:0] prof_hdr,

    // sense buffer port
    output logic        sb_req_valid,
    input  logic        sb_req_ready,
    output kyl_sb_req_t sb_req,
    input  logic        sb_rsp_valid,
    input  beat_t       sb_rsp_data,

    // load stream to the hard cores
    output logic           [NUM_HARD-1:0] load_valid,
    input  logic           [NUM_HARD-1:0] load_ready,
    output beat_t                         load_data,
    output logic                          load_last,
    output kyl_hard_load_t                load_desc,

    // core state for the scheduler and drains
    output logic [NUM_HARD-1:0] core_load_start,
    output logic [NUM_HARD-1:0] load_pending
);

  // five reads cover the three-cycle read, the registered fifo head and the credit return at one
  // beat per cycle
  localparam int unsigned RSP_DEPTH = 5;
  localparam int unsigned DESC_DEPTH = 2;
  localparam int unsigned LAUNCH_DEPTH = int'(CFG.launch_fifo_depth);
  localparam int unsigned CREDIT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned RSP_LEVEL_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned LAUNCH_LEVEL_W = $clog2(LAUNCH_DEPTH + 1);
  localparam int unsigned PENDING_W = $clog2(LAUNCH_DEPTH + DESC_DEPTH + 2);
  localparam int unsigned BEATS_W = BEAT_IDX_W + 1;

  typedef struct packed {
    kyl_hard_load_t     desc;
    hcore_id_t          core;
    logic [BEATS_W-1:0] beats;
  } load_entry_t;

  // launch queue
  logic                                                 queued_valid;
  logic                                                 queued_ready;
  kyl_hard_launch_t                                     queued;
  logic             [LAUNCH_LEVEL_W-1:0]                launch_level;
  logic             [LAUNCH_LEVEL_W-1:0]                launch_level_next;
  logic                                                 launch_take;
  logic                                                 launch_push_ready;

  // read issue
  logic                                                 issue_active;
  slot_t                                                issue_slot;
  beat_idx_t                                            issue_word;
  beat_idx_t                                            issue_final;
  logic                                                 issue_accept;
  logic                                                 issue_start;
  logic                                                 issue_done;
  logic             [       BEATS_W-1:0]                start_beats;
  logic             [      CREDIT_W-1:0]                credits;

  // loads between issue and output, a head and a spare in flops
  load_entry_t                                          start_entry;
  logic                                                 entry_push_ready;
  logic                                                 entry_valid;
  load_entry_t                                          entry;
  logic                                                 entry_pop;
  logic                                                 entry_load;
  logic                                                 entry_valid_next;
  load_entry_t                                          entry_next;
  logic                                                 spare_valid;
  load_entry_t                                          spare;

  // read data
  logic                                                 rsp_push_ready;
  logic                                                 rsp_valid;
  logic             [   RSP_LEVEL_W-1:0]                rsp_level;
  logic             [   RSP_LEVEL_W-1:0]                rsp_level_next;

  // output
  logic                                                 out_valid;
  logic                                                 out_take;
  beat_idx_t                                            out_beat;
  beat_idx_t                                            out_beat_next;
  logic                                                 out_valid_next;
  logic             [      NUM_HARD-1:0][PENDING_W-1:0] pending_count;
  logic                                                 unused_ready;

  assign unused_ready = launch_push_ready;

  // ready from the level of the next cycle
  assign launch_take = launch_valid && launch_ready;
  assign launch_level_next = launch_level + LAUNCH_LEVEL_W'(launch_take) -
      LAUNCH_LEVEL_W'(queued_valid && queued_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_ready <= 1'b0;
    end else begin
      launch_ready <= (launch_level_next != LAUNCH_LEVEL_W'(LAUNCH_DEPTH));
    end
  end

  kyl_fifo #(
      .T    (kyl_hard_launch_t),
      .DEPTH(LAUNCH_DEPTH)
  ) u_launch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(launch_take),
      .push_ready(launch_push_ready),
      .push_data (launch_data),
      .pop_valid (queued_valid),
      .pop_ready (queued_ready),
      .pop_data  (queued),
      .level     (launch_level)
  );

  // the next launch starts in the cycle of the last read before it, so loads run back to back
  assign start_beats = beats_of(prof_hdr[queued.profile][queued.bank].hdr0);
  assign issue_done = !issue_active || (issue_accept && (issue_word == issue_final));
  assign issue_start = queued_valid && issue_done && entry_push_ready;
  assign queued_ready = issue_start;

  assign start_entry.desc.job = queued.job;
  assign start_entry.desc.slot = queued.slot;
  assign start_entry.desc.profile = queued.profile;
  assign start_entry.desc.bank = queued.bank;
  assign start_entry.desc.gen = queued.gen;
  assign start_entry.desc.step = queued.step;
  assign start_entry.desc.buf_addr = queued.buf_addr;
  assign start_entry.core = queued.core;
  assign start_entry.beats = start_beats;

  // reads go out while the response fifo has room for every one in flight
  assign sb_req_valid = issue_active && (credits < CREDIT_W'(RSP_DEPTH));
  assign issue_accept = sb_req_valid && sb_req_ready;
  assign sb_req.write = 1'b0;
  assign sb_req.slot = issue_slot;
  assign sb_req.word = issue_word;
  assign sb_req.wdata = '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_slot   <= '0;
      issue_word   <= '0;
      issue_final  <= '0;
    end else if (issue_start) begin
      issue_active <= 1'b1;
      issue_slot   <= queued.slot;
      issue_word   <= '0;
      issue_final  <= BEAT_IDX_W'(start_beats - 1'b1);
    end else if (issue_accept) begin
      issue_active <= (issue_word != issue_final);
      issue_word   <= issue_word + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits <= '0;
    end else if (issue_accept != out_take) begin
      credits <= issue_accept ? credits + 1'b1 : credits - 1'b1;
    end
  end

  // the head is loaded from the spare, or from the launch that starts
  assign entry_push_ready = !spare_valid;
  assign entry_pop = out_take && load_last;
  assign entry_load = !entry_valid || entry_pop;

  always_comb begin
    entry_valid_next = entry_valid;
    entry_next = entry;
    if (entry_load) begin
      entry_valid_next = spare_valid || issue_start;
      entry_next = spare_valid ? spare : start_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      entry_valid <= entry_valid_next;
      if (entry_load) begin
        spare_valid <= spare_valid && issue_start;
      end else if (issue_start) begin
        spare_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    entry <= entry_next;
    if (issue_start && !(entry_load && !spare_valid)) begin
      spare <= start_entry;
    end
  end

  kyl_fifo #(
      .T    (beat_t),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sb_rsp_valid),
      .push_ready(rsp_push_ready),
      .push_data (sb_rsp_data),
      .pop_valid (rsp_valid),
      .pop_ready (out_take),
      .pop_data  (load_data),
      .level     (rsp_level)
  );

  // output to the named core, valid and last set from the state of the next cycle
  assign out_valid = (load_valid != '0);
  assign out_take = (load_valid & load_ready) != '0;
  assign load_desc = entry.desc;

  assign rsp_level_next = rsp_level + RSP_LEVEL_W'(sb_rsp_valid) - RSP_LEVEL_W'(out_take);
  assign out_valid_next = entry_valid_next && (rsp_level_next != '0);

  always_comb begin
    out_beat_next = out_beat;
    if (out_take) begin
      out_beat_next = load_last ? '0 : out_beat + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat   <= '0;
      load_valid <= '0;
      load_last  <= 1'b0;
    end else begin
      out_beat <= out_beat_next;
      for (int c = 0; c < NUM_HARD; c++) begin
        load_valid[c] <= out_valid_next && (entry_next.core == HCORE_W'(c));
      end
      load_last <= (out_beat_next == BEAT_IDX_W'(entry_next.beats - 1'b1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_load_start <= '0;
    end else begin
      core_load_start <= '0;
      if (out_take && (out_beat == '0)) begin
        core_load_start[entry.core] <= 1'b1;
      end
    end
  end

  // launches held per core, from the launch port to the last beat
  for (genvar c = 0; c < NUM_HARD; c++) begin : g_pending
    logic taken;
    logic finished;

    assign taken = launch_valid && launch_ready && (launch_data.core == HCORE_W'(c));
    assign finished = out_take && load_last && (entry.core == HCORE_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_count[c] <= '0;
      end else if (taken != finished) begin
        pending_count[c] <= taken ? pending_count[c] + 1'b1 : pending_count[c] - 1'b1;
      end
    end

    assign load_pending[c] = (pending_count[c] != '0);
  end

`ifndef SYNTHESIS
  logic [CREDIT_W-1:0] reads_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_flight <= '0;
    end else if (issue_accept != sb_rsp_valid) begin
      reads_in_flight <= issue_accept ? reads_in_flight + 1'b1 : reads_in_flight - 1'b1;
    end
  end

  // sense buffer port
  assert property (@(posedge clk) disable iff (!rst_n) sb_rsp_valid |-> reads_in_flight != '0)
  else $error("kyl_hard_loader: read data without a read");
  assert property (@(posedge clk) disable iff (!rst_n) launch_take |-> launch_push_ready)
  else $error("kyl_hard_loader: launch taken into a full queue");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> entry_valid && rsp_valid)
  else $error("kyl_hard_loader: load offered without its entry or read data");
  assert property (@(posedge clk) disable iff (!rst_n) !(spare_valid && !entry_valid))
  else $error("kyl_hard_loader: spare entry without a head");
  assert property (@(posedge clk) disable iff (!rst_n) sb_rsp_valid |-> rsp_push_ready)
  else $error("kyl_hard_loader: response fifo overflow");
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CREDIT_W'(RSP_DEPTH))
  else $error("kyl_hard_loader: more reads than response space");
  assert property (@(posedge clk) disable iff (!rst_n)
    sb_req_valid && !sb_req_ready |=> sb_req_valid && $stable(
      sb_req
  ))
  else $error("kyl_hard_loader: read request changed while waiting");

  // load stream
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load_valid))
  else $error("kyl_hard_loader: load offered to two cores");
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_take |=> (load_valid == $past(
      load_valid
  )) && $stable(
      load_data
  ) && $stable(
      load_last
  ) && $stable(
      load_desc
  ))
  else $error("kyl_hard_loader: load beat changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) out_take && !load_last |=> $stable(
      load_desc
  ) && $stable(
      entry.core
  ))
  else $error("kyl_hard_loader: descriptor changed inside a load");
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> entry.beats != '0)
  else $error("kyl_hard_loader: load of zero beats");
  assert property (@(posedge clk) disable iff (!rst_n)
    issue_start |-> (start_beats != '0) && (start_beats <= BEATS_W'(SLOT_BEATS)))
  else $error("kyl_hard_loader: launch for a bank without a valid header");
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(core_load_start))
  else $error("kyl_hard_loader: two load starts in one cycle");
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_valid |-> launch_data.core < HCORE_W'(NUM_HARD))
  else $error("kyl_hard_loader: launch for a core that does not exist");
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_valid && !launch_ready |=> launch_valid && $stable(
      launch_data
  ))
  else $error("kyl_hard_loader: launch changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {launch_valid, sb_req_ready, sb_rsp_valid, load_ready}
  ))
  else $error("kyl_hard_loader: unknown control input");
`endif

endmodule
