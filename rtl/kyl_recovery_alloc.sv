module kyl_recovery_alloc
  import kyl_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(NUM_SLOTS + 1)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   intake_valid,
    output logic                   intake_ready,
    input  job_id_t                intake_job,
    input  logic                   intake_background,
    input  logic                   intake_three,
    input  logic                   intake_holds_slot,
    input  slot_t                  intake_slot,
    input  logic    [NUM_JOBS-1:0] abort_mark,
    input  logic                   release_valid,
    input  logic    [         1:0] release_count,
    input  slot_t   [         2:0] release_slots,
    input  logic                   end_valid,
    input  slot_t                  end_slot,
    input  logic                   end_error,
    output job_id_t                end_job,
    output job_id_t [NUM_SLOTS-1:0] slot_job,
    input  logic    [ COUNT_W-1:0] quota,
    input  logic                   issue_room,
    output logic                   issue_valid,
    output job_id_t                issue_job,
    output slot_t                  issue_slot,
    output logic    [   SEQ_W-1:0] issue_seq,
    output logic    [         1:0] issue_sense_idx,
    output logic                   cancel_valid,
    output job_id_t                cancel_job,
    output logic    [         1:0] cancel_taken,
    output logic    [         1:0] cancel_dropped,
    output logic    [ COUNT_W-1:0] free_count,
    output logic    [ COUNT_W-1:0] background_count
);

  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = NUM_SLOTS / GROUP;
  localparam int unsigned PICK_W = $clog2(GROUP);
  localparam int unsigned JOB_GROUP = 16;
  localparam int unsigned JOB_GROUPS = NUM_JOBS / JOB_GROUP;
  localparam int unsigned MEMBER_W = $clog2(JOB_GROUP);
  localparam logic [1:0] LAST_GATHER = 2'd2;
  localparam logic [1:0] GATHER_SENSES = 2'd3;
  // one entry per job and class
  localparam int unsigned GATHER_DEPTH = 2 * NUM_JOBS;

  if (JOB_GROUPS != GROUP) begin : g_bad_job_groups
    $error("kyl_recovery_alloc: the cancel pick needs %0d groups of jobs", GROUP);
  end

  typedef struct packed {
    job_id_t job;
    logic    background;
  } gather_entry_t;

  typedef struct packed {
    job_id_t job;
    slot_t   slot;
  } reread_entry_t;

  typedef enum logic [2:0] {
    PICK_NONE,
    PICK_REREAD,
    PICK_GATHER,
    PICK_HOST,
    PICK_BACKGROUND
  } pick_e;

  function automatic logic [PICK_W-1:0] first_of_group(input logic [GROUP-1:0] bits);
    first_of_group = '0;
    for (int i = GROUP - 1; i >= 0; i--) begin
      if (bits[i]) first_of_group = PICK_W'(i);
    end
  endfunction

  function automatic logic [MEMBER_W-1:0] first_of_jobs(input logic [JOB_GROUP-1:0] bits);
    first_of_jobs = '0;
    for (int i = JOB_GROUP - 1; i >= 0; i--) begin
      if (bits[i]) first_of_jobs = MEMBER_W'(i);
    end
  endfunction

  // request queues
  logic                                      host_push;
  logic                                      host_push_ready;
  logic                                      host_valid;
  logic                                      host_pop;
  job_id_t                                   host_job;

  logic                                      background_push;
  logic                                      background_push_ready;
  logic                                      background_valid;
  logic                                      background_pop;
  job_id_t                                   background_job;

  logic                                      gather_push;
  logic                                      gather_push_ready;
  logic                                      gather_valid;
  logic                                      gather_pop;
  gather_entry_t                             gather_head;

  logic                                      reread_push;
  logic                                      reread_push_ready;
  logic                                      reread_valid;
  logic                                      reread_pop;
  reread_entry_t                             reread_head;

  // queue levels feed only the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [   $clog2(NUM_JOBS+1)-1:0] host_level;
  logic          [   $clog2(NUM_JOBS+1)-1:0] background_level;
  logic          [$clog2(GATHER_DEPTH+1)-1:0] gather_level;
  logic          [  $clog2(NUM_SLOTS+1)-1:0] reread_level;
  /* verilator lint_on UNUSEDSIGNAL */

  gather_entry_t                             gather_entry;
  reread_entry_t                             reread_entry;

  assign gather_entry = '{job: intake_job, background: intake_background};
  assign reread_entry = '{job: intake_job, slot: intake_slot};

  // No queue can fill, so the intake is ready in every cycle out of reset. The ready is a flop of
  // its own, which keeps logic off the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) intake_ready <= 1'b0;
    else intake_ready <= 1'b1;
  end

  // Reads that have requested no packet wait as bits by job, and the queues keep their order. A
  // dropped read leaves its entry behind. A job's next read of the same queue and class takes over
  // that entry rather than add a second one, which keeps a queue to one entry per job and class.
  // The re-read queue needs no take-over, because no slot is granted while it holds an entry.
  logic                host_intake;
  logic                background_intake;
  logic                gather_intake;
  logic                gather_takeover;
  logic [NUM_JOBS-1:0] host_waiting;
  logic [NUM_JOBS-1:0] host_waiting_next;
  logic [NUM_JOBS-1:0] host_queued;
  logic [NUM_JOBS-1:0] background_waiting;
  logic [NUM_JOBS-1:0] background_waiting_next;
  logic [NUM_JOBS-1:0] background_queued;
  logic [NUM_JOBS-1:0] gather_waiting;
  logic [NUM_JOBS-1:0] gather_waiting_next;
  logic [NUM_JOBS-1:0] gather_waiting_background;
  logic [NUM_JOBS-1:0] gather_queued_host;
  logic [NUM_JOBS-1:0] gather_queued_background;
  logic [NUM_JOBS-1:0] reread_waiting;
  logic [NUM_JOBS-1:0] reread_waiting_next;

  assign host_intake = intake_valid && intake_ready && !intake_holds_slot && !intake_three &&
      !intake_background;
  assign background_intake = intake_valid && intake_ready && !intake_holds_slot &&
      !intake_three && intake_background;
  assign gather_intake = intake_valid && intake_ready && !intake_holds_slot && intake_three;
  assign gather_takeover = gather_intake && (intake_background ? gather_queued_background[intake_job] :
      gather_queued_host[intake_job]);

  assign reread_push = intake_valid && intake_ready && intake_holds_slot;
  assign gather_push = gather_intake && !gather_takeover;
  assign host_push = host_intake && !host_queued[intake_job];
  assign background_push = background_intake && !background_queued[intake_job];

  kyl_fifo #(
      .T    (job_id_t),
      .DEPTH(NUM_JOBS)
  ) u_host_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(host_push),
      .push_ready(host_push_ready),
      .push_data (intake_job),
      .pop_valid (host_valid),
      .pop_ready (host_pop),
      .pop_data  (host_job),
      .level     (host_level)
  );

  kyl_fifo #(
      .T    (job_id_t),
      .DEPTH(NUM_JOBS)
  ) u_background_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(background_push),
      .push_ready(background_push_ready),
      .push_data (intake_job),
      .pop_valid (background_valid),
      .pop_ready (background_pop),
      .pop_data  (background_job),
      .level     (background_level)
  );

  kyl_fifo #(
      .T    (gather_entry_t),
      .DEPTH(GATHER_DEPTH)
  ) u_gather_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(gather_push),
      .push_ready(gather_push_ready),
      .push_data (gather_entry),
      .pop_valid (gather_valid),
      .pop_ready (gather_pop),
      .pop_data  (gather_head),
      .level     (gather_level)
  );

  kyl_fifo #(
      .T    (reread_entry_t),
      .DEPTH(NUM_SLOTS)
  ) u_reread_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(reread_push),
      .push_ready(reread_push_ready),
      .push_data (reread_entry),
      .pop_valid (reread_valid),
      .pop_ready (reread_pop),
      .pop_data  (reread_head),
      .level     (reread_level)
  );

  // slot state
  logic    [NUM_SLOTS-1:0] slot_free;
  logic    [NUM_SLOTS-1:0] slot_background;
  logic    [NUM_SLOTS-1:0] slot_busy;
  logic    [NUM_SLOTS-1:0] slot_release_wait;
  logic    [NUM_SLOTS-1:0] slot_gathering;
  // the sequence number of the slot's next arm, so no adder follows the slot choice
  logic    [    SEQ_W-1:0] slot_next_seq     [NUM_SLOTS];
  job_id_t                 slot_owner        [NUM_SLOTS];
  logic    [  COUNT_W-1:0] free_total;
  logic    [  COUNT_W-1:0] background_total;
  logic    [          1:0] gather_taken;

  assign free_count = free_total;
  assign background_count = background_total;
  assign end_job = slot_owner[end_slot];

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_job[s] = slot_owner[s];
    end
  end

  // lowest free slot, eight groups of eight
  logic  [GROUPS-1:0] group_any;
  logic  [PICK_W-1:0] group_pick;
  logic  [PICK_W-1:0] member_pick;
  slot_t              free_slot;

  always_comb begin
    for (int g = 0; g < GROUPS; g++) group_any[g] = |slot_free[g*GROUP+:GROUP];
    group_pick  = first_of_group(group_any);
    member_pick = first_of_group(slot_free[group_pick*GROUP+:GROUP]);
    free_slot   = {group_pick, member_pick};
  end

  // abort mark of the gathering request
  logic gather_head_waits;
  logic gather_head_takeover;
  logic gather_live;
  logic gather_dead;
  logic gather_known;
  logic gather_marked;
  logic gather_cancel;
  logic gather_failed;

  // a head that has taken a slot no longer waits but gathers
  assign gather_head_waits = gather_waiting[gather_head.job] &&
      (gather_waiting_background[gather_head.job] == gather_head.background);
  assign gather_head_takeover = gather_valid && gather_takeover &&
      (intake_job == gather_head.job) && (intake_background == gather_head.background);
  assign gather_live = gather_valid && ((gather_taken != '0) || gather_head_waits);
  assign gather_dead = gather_valid && (gather_taken == '0) && !gather_head_waits &&
      !gather_head_takeover;

  // an entry taken over at the head waits a cycle as a new head does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_known  <= 1'b0;
      gather_marked <= 1'b0;
    end else begin
      gather_known  <= gather_valid && !gather_pop && !gather_head_takeover;
      gather_marked <= gather_valid && abort_mark[gather_head.job];
    end
  end

  // A gathering request that holds slots is cancelled here, and a cancel waits out a packet end
  // because either can finish a read. One that holds none is dropped as a waiting read.
  assign gather_cancel = gather_valid && (gather_taken != '0) && gather_known && gather_marked &&
      !end_valid;

  // a failed packet stops its gathering request in the cycle the packet ends
  assign gather_failed = end_valid && end_error && slot_gathering[end_slot];

  // waiting reads of marked jobs
  logic    [  NUM_JOBS-1:0] drop_due;
  logic    [  NUM_JOBS-1:0] drop_open;
  logic    [JOB_GROUPS-1:0] due_group_any;
  logic    [    PICK_W-1:0] due_group;
  logic    [  MEMBER_W-1:0] due_member;
  logic                     drop_pick_valid;
  job_id_t                  drop_pick_job;
  logic                     drop;
  logic                     drop_gather;
  logic                     drop_reread;

  assign drop = drop_pick_valid && !end_valid && !gather_cancel;
  assign drop_gather = gather_waiting[drop_pick_job];
  assign drop_reread = reread_waiting[drop_pick_job];

  // The pick register loads the next job in the cycle that drops the one it holds. That job is
  // masked from the pick, because its bit of drop_due clears only in the next cycle.
  always_comb begin
    drop_open = drop_due;
    if (drop) drop_open[drop_pick_job] = 1'b0;
    for (int g = 0; g < JOB_GROUPS; g++) begin
      due_group_any[g] = |drop_open[g*JOB_GROUP+:JOB_GROUP];
    end
    due_group  = first_of_group(due_group_any);
    due_member = first_of_jobs(drop_open[due_group*JOB_GROUP+:JOB_GROUP]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_due        <= '0;
      drop_pick_valid <= 1'b0;
      drop_pick_job   <= '0;
    end else begin
      drop_due <= (host_waiting_next | background_waiting_next | gather_waiting_next |
          reread_waiting_next) & abort_mark;
      if (!drop_pick_valid || drop) begin
        drop_pick_valid <= |due_group_any;
        drop_pick_job   <= {due_group, due_member};
      end
    end
  end

  // a dropped re-read keeps the slot its job holds
  always_comb begin
    cancel_valid   = gather_failed || gather_cancel || drop;
    cancel_job     = gather_head.job;
    cancel_taken   = gather_taken;
    cancel_dropped = GATHER_SENSES - gather_taken;
    if (drop) begin
      cancel_job     = drop_pick_job;
      cancel_taken   = drop_reread ? 2'd1 : 2'd0;
      cancel_dropped = drop_gather ? GATHER_SENSES : 2'd1;
    end
  end

  // grant rules
  logic  any_free;
  logic  below_quota;
  logic  reread_live;
  logic  reread_dead;
  logic  reread_go;
  logic  gather_go;
  logic  singles_open;
  logic  host_live;
  logic  host_dead;
  logic  host_go;
  logic  background_live;
  logic  background_dead;
  logic  background_go;
  pick_e pick;

  assign any_free = free_total != '0;
  assign below_quota = background_total < quota;
  assign reread_live = reread_valid && reread_waiting[reread_head.job];
  assign reread_dead = reread_valid && !reread_waiting[reread_head.job];
  assign reread_go = reread_live && !drop_due[reread_head.job];
  assign gather_go = gather_live && gather_known && !gather_marked && !gather_failed && any_free &&
      (!gather_head.background || below_quota);
  assign singles_open = !gather_valid || (gather_head.background && !below_quota);

  // a head whose read was dropped leaves without a slot, unless its job takes it over now
  assign host_live = host_valid && host_waiting[host_job];
  assign host_dead = host_valid && !host_waiting[host_job] &&
      !(host_intake && (intake_job == host_job));
  assign host_go = host_live && !drop_due[host_job] && any_free && singles_open;
  assign background_live = background_valid && background_waiting[background_job];
  assign background_dead = background_valid && !background_waiting[background_job] &&
      !(background_intake && (intake_job == background_job));
  assign background_go = background_live && !host_valid && !drop_due[background_job] &&
      any_free && singles_open && below_quota;

  // nothing is granted while the re-read queue holds an entry
  always_comb begin
    pick = PICK_NONE;
    if (issue_room) begin
      if (reread_valid) begin
        if (reread_go) pick = PICK_REREAD;
      end else if (gather_go) pick = PICK_GATHER;
      else if (host_go) pick = PICK_HOST;
      else if (background_go) pick = PICK_BACKGROUND;
    end
  end

  logic grant;
  logic grant_background;

  assign grant = (pick == PICK_GATHER) || (pick == PICK_HOST) || (pick == PICK_BACKGROUND);
  assign grant_background = (pick == PICK_BACKGROUND) ||
      ((pick == PICK_GATHER) && gather_head.background);

  assign reread_pop = (pick == PICK_REREAD) || reread_dead;
  assign gather_pop = ((pick == PICK_GATHER) && (gather_taken == LAST_GATHER)) || gather_cancel ||
      gather_failed || gather_dead;
  assign host_pop = (pick == PICK_HOST) || host_dead;
  assign background_pop = (pick == PICK_BACKGROUND) || background_dead;

  always_comb begin
    issue_valid     = pick != PICK_NONE;
    issue_slot      = free_slot;
    issue_sense_idx = '0;
    case (pick)
      PICK_REREAD: begin
        issue_job  = reread_head.job;
        issue_slot = reread_head.slot;
      end
      PICK_GATHER: begin
        issue_job       = gather_head.job;
        issue_sense_idx = gather_taken;
      end
      PICK_HOST:       issue_job = host_job;
      PICK_BACKGROUND: issue_job = background_job;
      default:         issue_job = host_job;
    endcase
    issue_seq = slot_next_seq[issue_slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) gather_taken <= '0;
    else if (gather_cancel || gather_failed) gather_taken <= '0;
    else if (pick == PICK_GATHER) gather_taken <= gather_pop ? '0 : gather_taken + 1'b1;
  end

  // waiting reads by job
  always_comb begin
    host_waiting_next       = host_waiting;
    background_waiting_next = background_waiting;
    gather_waiting_next     = gather_waiting;
    reread_waiting_next     = reread_waiting;
    if (pick == PICK_HOST) host_waiting_next[host_job] = 1'b0;
    if (pick == PICK_BACKGROUND) background_waiting_next[background_job] = 1'b0;
    if (pick == PICK_GATHER) gather_waiting_next[gather_head.job] = 1'b0;
    if (pick == PICK_REREAD) reread_waiting_next[reread_head.job] = 1'b0;
    if (drop) begin
      host_waiting_next[drop_pick_job]       = 1'b0;
      background_waiting_next[drop_pick_job] = 1'b0;
      gather_waiting_next[drop_pick_job]     = 1'b0;
      reread_waiting_next[drop_pick_job]     = 1'b0;
    end
    if (host_intake) host_waiting_next[intake_job] = 1'b1;
    if (background_intake) background_waiting_next[intake_job] = 1'b1;
    if (gather_intake) gather_waiting_next[intake_job] = 1'b1;
    if (reread_push) reread_waiting_next[intake_job] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_waiting              <= '0;
      host_queued               <= '0;
      background_waiting        <= '0;
      background_queued         <= '0;
      gather_waiting            <= '0;
      gather_waiting_background <= '0;
      gather_queued_host        <= '0;
      gather_queued_background  <= '0;
      reread_waiting            <= '0;
    end else begin
      host_waiting       <= host_waiting_next;
      background_waiting <= background_waiting_next;
      gather_waiting     <= gather_waiting_next;
      reread_waiting     <= reread_waiting_next;
      if (host_pop) host_queued[host_job] <= 1'b0;
      if (host_push) host_queued[intake_job] <= 1'b1;
      if (background_pop) background_queued[background_job] <= 1'b0;
      if (background_push) background_queued[intake_job] <= 1'b1;
      if (gather_pop && !gather_head.background) gather_queued_host[gather_head.job] <= 1'b0;
      if (gather_pop && gather_head.background) gather_queued_background[gather_head.job] <= 1'b0;
      if (gather_push && !intake_background) gather_queued_host[intake_job] <= 1'b1;
      if (gather_push && intake_background) gather_queued_background[intake_job] <= 1'b1;
      if (gather_intake) gather_waiting_background[intake_job] <= intake_background;
    end
  end

  // releases take effect at once unless a packet into the slot is still due
  logic [          2:0] release_named;
  logic [NUM_SLOTS-1:0] release_decoded[3];
  logic [NUM_SLOTS-1:0] slot_named;
  logic [NUM_SLOTS-1:0] slot_ended;
  logic [NUM_SLOTS-1:0] slot_idle;
  logic [NUM_SLOTS-1:0] slot_freed;
  logic [NUM_SLOTS-1:0] slot_armed;

  // Every slot decodes the release for itself and the counts reduce the decoded bits. Indexing the
  // slot state by the released slot puts a 64-way mux and a net of 64 loads behind the job table's
  // release register, which misses the clock.
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      release_named[k] = release_valid && (release_count > 2'(k));
      for (int s = 0; s < NUM_SLOTS; s++) begin
        release_decoded[k][s] = release_named[k] && (release_slots[k] == slot_t'(s));
      end
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_named[s] = release_decoded[0][s] || release_decoded[1][s] || release_decoded[2][s];
      slot_ended[s] = end_valid && (end_slot == slot_t'(s));
    end
    slot_idle = ~slot_busy | slot_ended;
    slot_freed = (slot_named & slot_idle) | (slot_ended & slot_release_wait);
    slot_armed = '0;
    slot_armed[issue_slot] = issue_valid;
  end

  logic [2:0] release_now;
  logic [2:0] release_now_background;
  logic       end_frees;
  logic       end_frees_background;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      release_now[k] = |(release_decoded[k] & slot_idle);
      release_now_background[k] = |(release_decoded[k] & slot_idle & slot_background);
    end
    end_frees = |(slot_ended & slot_release_wait);
    end_frees_background = |(slot_ended & slot_release_wait & slot_background);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free         <= '1;
      slot_background   <= '0;
      slot_busy         <= '0;
      slot_release_wait <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_next_seq[s] <= SEQ_W'(1);
        slot_owner[s]    <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_freed[s]) begin
          slot_free[s]       <= 1'b1;
          slot_background[s] <= 1'b0;
        end else if (grant && slot_armed[s]) begin
          slot_free[s]       <= 1'b0;
          slot_background[s] <= grant_background;
        end

        if (slot_armed[s]) begin
          slot_busy[s]     <= 1'b1;
          slot_next_seq[s] <= slot_next_seq[s] + 1'b1;
          slot_owner[s]    <= issue_job;
        end else if (slot_ended[s]) begin
          slot_busy[s] <= 1'b0;
        end

        if (slot_freed[s]) slot_release_wait[s] <= 1'b0;
        else if (slot_named[s]) slot_release_wait[s] <= 1'b1;
      end
    end
  end

  // slots granted to the gathering request so far
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_gathering <= '0;
    else if (gather_pop) slot_gathering <= '0;
    else if (pick == PICK_GATHER) slot_gathering <= slot_gathering | slot_armed;
  end

  // free and background counts
  logic [2:0] freed_sum;
  logic [2:0] freed_background_sum;

  always_comb begin
    freed_sum = 3'(end_frees);
    freed_background_sum = 3'(end_frees_background);
    for (int k = 0; k < 3; k++) begin
      freed_sum += 3'(release_now[k]);
      freed_background_sum += 3'(release_now_background[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_total       <= COUNT_W'(NUM_SLOTS);
      background_total <= '0;
    end else begin
      free_total <= free_total + COUNT_W'(freed_sum) - COUNT_W'(grant);
      background_total <= background_total + COUNT_W'(grant_background) -
          COUNT_W'(freed_background_sum);
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes and invariants
  a_intake_never_waits :
  assert property (intake_valid |-> intake_ready);

  a_intake_room :
  assert property ((!host_push || host_push_ready) && (!background_push || background_push_ready) &&
                   (!gather_push || gather_push_ready) && (!reread_push || reread_push_ready));

  a_free_count :
  assert property (free_total == COUNT_W'($countones(slot_free)));

  a_background_count :
  assert property (background_total == COUNT_W'($countones(slot_background)));

  a_grant_free_slot :
  assert property (grant |-> slot_free[issue_slot]);

  a_grant_once :
  assert property (grant |=> !slot_free[$past(issue_slot)]);

  a_quota_kept :
  assert property (grant_background |-> background_total < quota);

  a_gather_alone :
  assert property (pick == PICK_HOST || pick == PICK_BACKGROUND |->
                   !gather_valid || (gather_head.background && !below_quota));

  a_reread_slot_held :
  assert property (pick == PICK_REREAD |-> !slot_free[issue_slot] && !slot_busy[issue_slot] &&
                   !slot_release_wait[issue_slot]);

  a_end_of_busy_slot :
  assert property (end_valid |-> slot_busy[end_slot]);

  a_arm_not_beside_end :
  assert property (issue_valid && end_valid |-> issue_slot != end_slot);

  a_arm_not_beside_release :
  assert property (issue_valid |-> !slot_named[issue_slot]);

  for (genvar k = 0; k < 3; k++) begin : g_release
    a_held :
    assert property (release_named[k] |->
                     !slot_free[release_slots[k]] && !slot_release_wait[release_slots[k]]);
    for (genvar m = k + 1; m < 3; m++) begin : g_distinct
      a_distinct :
      assert property (release_named[m] |-> release_slots[k] != release_slots[m]);
    end
  end

  a_free_slot_idle :
  assert property ((slot_free & (slot_busy | slot_release_wait | slot_background)) == '0);

  a_release_count :
  assert property (release_valid |-> release_count != '0);

  // aborted gathering
  a_gather_taken_range :
  assert property (gather_taken != 2'd3);

  a_gather_taken_idle :
  assert property (!gather_valid |-> gather_taken == '0);

  logic [NUM_JOBS-1:0] mark_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mark_seen <= '0;
    else mark_seen <= abort_mark;
  end

  a_gather_unmarked :
  assert property (pick == PICK_GATHER |-> gather_known && !mark_seen[gather_head.job]);

  a_cancel_marked :
  assert property (cancel_valid && !gather_failed |-> abort_mark[cancel_job]);

  a_cancel_not_beside_end :
  assert property (gather_cancel || drop |-> !end_valid);

  // failed gathering
  a_gathering_slots :
  assert property ($countones(slot_gathering) == 32'(gather_taken));

  a_failed_gather_job :
  assert property (gather_failed |-> gather_valid && end_job == gather_head.job);

  // waiting reads, one per job
  a_one_entry_per_job :
  assert property (32'(host_level) == $countones(host_queued) &&
                   32'(background_level) == $countones(background_queued) &&
                   32'(gather_level) ==
                   $countones(gather_queued_host) + $countones(gather_queued_background));

  a_waiting_queued :
  assert property ((host_waiting & ~host_queued) == '0 &&
                   (background_waiting & ~background_queued) == '0 &&
                   (gather_waiting & ~gather_waiting_background & ~gather_queued_host) == '0 &&
                   (gather_waiting & gather_waiting_background & ~gather_queued_background) == '0);

  a_waiting_once :
  assert property ((host_waiting & background_waiting) == '0 &&
                   ((host_waiting | background_waiting) & gather_waiting) == '0 &&
                   ((host_waiting | background_waiting | gather_waiting) & reread_waiting) == '0);

  a_gathering_not_waiting :
  assert property (gather_valid && gather_taken != '0 |->
                   !host_waiting[gather_head.job] && !background_waiting[gather_head.job] &&
                   !gather_waiting[gather_head.job] && !reread_waiting[gather_head.job]);

  a_intake_not_waiting :
  assert property (intake_valid |->
                   !host_waiting[intake_job] && !background_waiting[intake_job] &&
                   !gather_waiting[intake_job] && !reread_waiting[intake_job]);

  a_reread_live_head :
  assert property (pick == PICK_REREAD |-> reread_waiting[reread_head.job] &&
                   !mark_seen[reread_head.job]);

  a_single_unmarked :
  assert property (pick == PICK_HOST |-> host_waiting[host_job] && !mark_seen[host_job]);

  a_background_unmarked :
  assert property (pick == PICK_BACKGROUND |->
                   background_waiting[background_job] && !mark_seen[background_job]);

  a_first_gather_unmarked :
  assert property (pick == PICK_GATHER && gather_taken == '0 |-> gather_head_waits);

  // dropped reads
  a_drop_due_waiting :
  assert property ((drop_due &
                    ~(host_waiting | background_waiting | gather_waiting | reread_waiting)) ==
                   '0);

  a_drop_pick_due :
  assert property (drop_pick_valid |-> drop_due[drop_pick_job]);

  // a drop clears the job's waiting bit, so each read is dropped at most once
  a_drop_once :
  assert property (drop |=> !(host_waiting[$past(drop_pick_job)] ||
                              background_waiting[$past(drop_pick_job)] ||
                              gather_waiting[$past(drop_pick_job)] ||
                              reread_waiting[$past(drop_pick_job)]));

  a_drop_not_repicked :
  assert property (drop |=> !(drop_pick_valid && drop_pick_job == $past(drop_pick_job)));
`endif

endmodule
