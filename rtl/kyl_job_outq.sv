module kyl_job_outq
  import kyl_pkg::*;
  import kyl_job_pkg::*;
#(
    parameter type entry_t = logic
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // events ahead in stages 1 and 2
    input  logic                                s1_valid,
    input  event_kind_e                         s1_kind,
    input  logic                                s2_valid,
    // only the push flags of the outcome are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  job_outcome_t                        s2_outcome,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                cpl_room,
    output logic                                read_room,
    output logic                                launch_room,
    output logic                                soft_launch_room,
    output logic                                release_room,
    // pushes of stage 2
    input  logic                                cpl_push,
    input  entry_t                              cpl_push_data,
    input  logic                                read_push,
    input  kyl_read_req_t                       read_push_data,
    input  logic                                launch_push,
    input  kyl_hard_launch_t                    launch_push_data,
    input  logic                                soft_launch_push,
    input  kyl_soft_launch_t                    soft_launch_push_data,
    input  logic                                release_push,
    input  slot_t                               release_push_slot,
    // queue outputs
    output logic                                cpl_valid,
    input  logic                                cpl_ready,
    output entry_t                              cpl_head,
    output logic                                read_req_valid,
    input  logic                                read_req_ready,
    output kyl_read_req_t                       read_req,
    output logic                                launch_valid,
    input  logic                                launch_ready,
    output kyl_hard_launch_t                    launch_data,
    output logic                                soft_launch_valid,
    input  logic                                soft_launch_ready,
    output kyl_soft_launch_t                    soft_launch,
    output logic                                slot_release_valid,
    output logic             [SLOT_COUNT_W-1:0] slot_release_count,
    output slot_t            [             2:0] slot_release_slots
);

  localparam int unsigned CPL_DEPTH = 4;
  localparam int unsigned READ_DEPTH = 4;
  localparam int unsigned LAUNCH_DEPTH = 8;
  localparam int unsigned SOFT_LAUNCH_DEPTH = 4;
  localparam int unsigned RELEASE_DEPTH = 2;
  localparam int unsigned CPL_LEVEL_W = $clog2(CPL_DEPTH + 1);
  localparam int unsigned READ_LEVEL_W = $clog2(READ_DEPTH + 1);
  localparam int unsigned LAUNCH_LEVEL_W = $clog2(LAUNCH_DEPTH + 1);
  localparam int unsigned SOFT_LAUNCH_LEVEL_W = $clog2(SOFT_LAUNCH_DEPTH + 1);
  localparam int unsigned RELEASE_LEVEL_W = $clog2(RELEASE_DEPTH + 1);

  // push readies feed only the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            cpl_push_ready;
  logic                            read_push_ready;
  logic                            launch_push_ready;
  logic                            soft_launch_push_ready;
  logic                            release_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  logic  [        CPL_LEVEL_W-1:0] cpl_level;
  logic  [       READ_LEVEL_W-1:0] read_level;
  logic  [     LAUNCH_LEVEL_W-1:0] launch_level;
  logic  [SOFT_LAUNCH_LEVEL_W-1:0] soft_launch_level;
  logic  [    RELEASE_LEVEL_W-1:0] release_level;
  logic                            release_pop_valid;
  logic                            release_pop_ready;
  slot_t                           release_head;

  kyl_fifo #(
      .T    (entry_t),
      .DEPTH(CPL_DEPTH)
  ) u_cpl_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(cpl_push),
      .push_ready(cpl_push_ready),
      .push_data (cpl_push_data),
      .pop_valid (cpl_valid),
      .pop_ready (cpl_ready),
      .pop_data  (cpl_head),
      .level     (cpl_level)
  );

  kyl_fifo #(
      .T    (kyl_read_req_t),
      .DEPTH(READ_DEPTH)
  ) u_read_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(read_push),
      .push_ready(read_push_ready),
      .push_data (read_push_data),
      .pop_valid (read_req_valid),
      .pop_ready (read_req_ready),
      .pop_data  (read_req),
      .level     (read_level)
  );

  kyl_fifo #(
      .T    (kyl_hard_launch_t),
      .DEPTH(LAUNCH_DEPTH)
  ) u_launch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(launch_push),
      .push_ready(launch_push_ready),
      .push_data (launch_push_data),
      .pop_valid (launch_valid),
      .pop_ready (launch_ready),
      .pop_data  (launch_data),
      .level     (launch_level)
  );

  kyl_fifo #(
      .T    (kyl_soft_launch_t),
      .DEPTH(SOFT_LAUNCH_DEPTH)
  ) u_soft_launch_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(soft_launch_push),
      .push_ready(soft_launch_push_ready),
      .push_data (soft_launch_push_data),
      .pop_valid (soft_launch_valid),
      .pop_ready (soft_launch_ready),
      .pop_data  (soft_launch),
      .level     (soft_launch_level)
  );

  kyl_fifo #(
      .T    (slot_t),
      .DEPTH(RELEASE_DEPTH)
  ) u_release_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(release_push),
      .push_ready(release_push_ready),
      .push_data (release_push_slot),
      .pop_valid (release_pop_valid),
      .pop_ready (release_pop_ready),
      .pop_data  (release_head),
      .level     (release_level)
  );

  // what the events in stages 1 and 2 may still push
  logic s1_may_cpl;
  logic s1_may_read;
  logic s1_may_launch;
  logic s1_may_soft_launch;
  logic s2_may_cpl;
  logic s2_may_read;
  logic s2_may_launch;
  logic s2_may_soft_launch;
  logic s2_may_release;

  assign s1_may_cpl = s1_valid && (s1_kind != EVENT_SUBMIT) && (s1_kind != EVENT_DISPATCH) &&
      (s1_kind != EVENT_SOFT_DISPATCH);
  assign s1_may_read = s1_valid && (s1_kind == EVENT_READ);
  assign s1_may_launch = s1_valid && (s1_kind == EVENT_DISPATCH);
  assign s1_may_soft_launch = s1_valid && (s1_kind == EVENT_SOFT_DISPATCH);
  assign s2_may_cpl = s2_valid && (s2_outcome.complete || s2_outcome.abortable);
  assign s2_may_read = s2_valid && s2_outcome.read;
  assign s2_may_launch = s2_valid && s2_outcome.launch;
  assign s2_may_soft_launch = s2_valid && s2_outcome.soft_launch;
  assign s2_may_release = s2_valid && s2_outcome.release_slot;

  // an event issues only if every queue it may fill has room behind the two stages ahead, and a
  // completion also behind the record that waits a stage before its queue
  assign cpl_room = ({1'b0, cpl_level} + (CPL_LEVEL_W + 1)'(s1_may_cpl) +
      (CPL_LEVEL_W + 1)'(s2_may_cpl) + (CPL_LEVEL_W + 1)'(cpl_push)) < (CPL_LEVEL_W + 1)'(CPL_DEPTH);
  assign read_room = ({1'b0, read_level} + (READ_LEVEL_W + 1)'(s1_may_read) +
      (READ_LEVEL_W + 1)'(s2_may_read)) < (READ_LEVEL_W + 1)'(READ_DEPTH);
  assign launch_room = ({1'b0, launch_level} + (LAUNCH_LEVEL_W + 1)'(s1_may_launch) +
      (LAUNCH_LEVEL_W + 1)'(s2_may_launch)) < (LAUNCH_LEVEL_W + 1)'(LAUNCH_DEPTH);
  assign soft_launch_room = ({1'b0, soft_launch_level} +
      (SOFT_LAUNCH_LEVEL_W + 1)'(s1_may_soft_launch) +
      (SOFT_LAUNCH_LEVEL_W + 1)'(s2_may_soft_launch)) <
      (SOFT_LAUNCH_LEVEL_W + 1)'(SOFT_LAUNCH_DEPTH);
  assign release_room = ({1'b0, release_level} + (RELEASE_LEVEL_W + 1)'(s1_may_read) +
      (RELEASE_LEVEL_W + 1)'(s2_may_release)) < (RELEASE_LEVEL_W + 1)'(RELEASE_DEPTH);

  // a completion releases its slots as the record leaves, and the slot that a soft attempt
  // gave up goes out in a cycle without one
  logic cpl_release;

  assign cpl_release = cpl_valid && cpl_ready && (cpl_head.slot_count != '0);
  assign release_pop_ready = !cpl_release;

  // The release is registered before it leaves, because the choice between the record and the
  // queue is made late in the cycle and the slot allocator decodes it into 64 slots.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_release_valid <= 1'b0;
    end else begin
      slot_release_valid <= cpl_release || release_pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    slot_release_count <= cpl_release ? cpl_head.slot_count : SLOT_COUNT_W'(1);
    slot_release_slots <= cpl_release ? cpl_head.slots : {slot_t'(0), slot_t'(0), release_head};
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |-> cpl_push_ready)
  else $error("kyl_job_outq: completion queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> read_push_ready)
  else $error("kyl_job_outq: read request queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) launch_push |-> launch_push_ready)
  else $error("kyl_job_outq: launch queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) soft_launch_push |-> soft_launch_push_ready)
  else $error("kyl_job_outq: soft launch queue overrun");
  assert property (@(posedge clk) disable iff (!rst_n) release_push |-> release_push_ready)
  else $error("kyl_job_outq: release queue overrun");

  // pushes only come from events that were counted
  assert property (@(posedge clk) disable iff (!rst_n) cpl_push |-> $past(s2_may_cpl))
  else $error("kyl_job_outq: completion pushed by an event that did not reserve it");
  assert property (@(posedge clk) disable iff (!rst_n) read_push |-> s2_may_read)
  else $error("kyl_job_outq: read request pushed by an event that did not reserve it");
  assert property (@(posedge clk) disable iff (!rst_n) release_push |-> s2_may_release)
  else $error("kyl_job_outq: release pushed by an event that did not reserve it");

  // outputs hold while waiting
  assert property (@(posedge clk) disable iff (!rst_n)
    soft_launch_valid && !soft_launch_ready |=> soft_launch_valid && $stable(
      soft_launch
  ))
  else $error("kyl_job_outq: soft launch changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_release_valid |-> slot_release_count != '0)
  else $error("kyl_job_outq: release of no slot");
`endif

endmodule
