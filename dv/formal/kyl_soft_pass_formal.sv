module kyl_soft_pass_formal
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic                     clk,
    input logic                     start,
    input pass_e                    start_kind,
    input logic       [COUNT_W-1:0] start_count,
    input list_word_t               start_first_word,
    input list_word_t               start_second_word,
    input list_word_t               list_word
);

  localparam int unsigned QUEUE_DEPTH = 4 * MAX_LAYER_EDGES;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic                     issue_active;
  logic                     issue_valid;
  circ_t                    issue_circ;
  logic                     issue_first;
  logic                     issue_last;
  logic                     clear;
  logic       [COL_W-1:0]   clear_column;

  kyl_soft_issue u_issue (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .start_kind       (start_kind),
      .start_ctx        (1'b0),
      .start_count      (start_count),
      .start_first_word (start_first_word),
      .start_second_word(start_second_word),
      .active           (issue_active),
      .list_read        (),
      .list_read_ctx    (),
      .list_read_address(),
      .list_word        (list_word),
      .clear            (clear),
      .clear_column     (clear_column),
      .issue_valid      (issue_valid),
      .issue_circ       (issue_circ),
      .issue_first      (issue_first),
      .issue_last       (issue_last),
      .issue_layer      ()
  );

  // check and update stages at their stated depths: a layer closes in s5 five cycles after its
  // last circulant issues, the q buffer is read from then on one circulant a cycle in layer
  // order, and each read clears its column in w4, four cycles later
  logic                                  decode;
  logic [              5:1]              close_stage;
  logic [              5:1][POS_W-1:0]   close_degree;
  logic [        POS_W-1:0]              remaining;
  logic                                  pop;
  logic [              4:1]              write_stage;
  logic [              4:1][COL_W-1:0]   write_column;
  logic [      COL_W-1:0]                queue       [QUEUE_DEPTH];
  logic [      QUEUE_W-1:0]              push_address;
  logic [      QUEUE_W-1:0]              pop_address;
  logic [        QUEUE_W:0]              level;
  pass_e                                 pass_kind;

  assign decode = (pass_kind == PASS_DECODE);
  assign pop = close_stage[5] || (remaining != '0);
  assign clear = write_stage[4];
  assign clear_column = write_column[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_stage  <= '0;
      remaining    <= '0;
      write_stage  <= '0;
      push_address <= '0;
      pop_address  <= '0;
      level        <= '0;
      pass_kind    <= PASS_DECODE;
    end else begin
      if (start) pass_kind <= start_kind;

      close_stage[1]  <= issue_valid && issue_last && decode;
      close_degree[1] <= issue_circ.position + 1'b1;
      for (int stage = 2; stage <= 5; stage++) begin
        close_stage[stage]  <= close_stage[stage-1];
        close_degree[stage] <= close_degree[stage-1];
      end

      if (close_stage[5]) remaining <= close_degree[5] - 1'b1;
      else if (remaining != '0) remaining <= remaining - 1'b1;

      if (issue_valid && decode) begin
        queue[push_address] <= issue_circ.column;
        push_address <= push_address + 1'b1;
      end
      if (pop) pop_address <= pop_address + 1'b1;
      level <= level + (issue_valid && decode) - pop;

      write_stage[1]  <= pop;
      write_column[1] <= queue[pop_address];
      for (int stage = 2; stage <= 4; stage++) begin
        write_stage[stage]  <= write_stage[stage-1];
        write_column[stage] <= write_column[stage-1];
      end
    end
  end

  // pass drain as the contexts see it: two cycles after the last write-back, and
  // iteration_done in the cycle after that
  logic pass_busy;
  logic pipe_busy;
  logic running;
  logic pass_end;
  logic iteration_done;

  assign pass_busy = issue_active || (close_stage != '0) || (remaining != '0) ||
      (write_stage != '0);
  assign pass_end = running && !pipe_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_busy      <= 1'b0;
      running        <= 1'b0;
      iteration_done <= 1'b0;
    end else begin
      pipe_busy      <= pass_busy || start;
      running        <= start || (running && !pass_end);
      iteration_done <= pass_end && decode;
    end
  end

  // rules of the contexts and of the soft list
  always_comb begin
    if (!rst_n) assume (!start);
    if (start) assume (!running || pass_end);
    if (start) assume ((start_count != '0) && (start_count <= COUNT_W'(MAX_CIRC)));
  end

  // cycles since the pass began, its soft count, layers and largest layer degree
  logic [15:0] cycles;
  logic [15:0] count;
  logic [15:0] layers;
  logic [15:0] largest;
  logic [15:0] degree;
  logic [15:0] last_largest;
  logic [15:0] span_bound;
  logic [15:0] pass_bound;
  logic [15:0] done_cycles;
  logic [15:0] done_bound;
  logic last_issue;

  assign last_issue = issue_valid && (u_issue.index == u_issue.last_index);
  assign degree = 16'(issue_circ.position) + 1'b1;
  assign last_largest = (degree > largest) ? degree : largest;
  assign span_bound = count + layers * (last_largest + 16'd8);
  assign pass_bound = count + layers * (largest + 16'd8) + 16'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles      <= '0;
      count       <= '0;
      layers      <= '0;
      largest     <= '0;
      done_cycles <= '0;
      done_bound  <= '0;
    end else if (start) begin
      cycles  <= 16'd1;
      count   <= 16'(start_count);
      layers  <= '0;
      largest <= '0;
    end else begin
      if (running && (cycles < 16'd4096)) cycles <= cycles + 1'b1;
      if (issue_valid && issue_last) begin
        layers  <= layers + 1'b1;
        largest <= last_largest;
      end
    end
    if (rst_n && pass_end) begin
      done_cycles <= cycles + 1'b1;
      done_bound  <= pass_bound;
    end
  end

  // The stall rules of a layer end at the latest degree + 9 cycles after the last circulant of the
  // layer before it issued, once that layer's last write-back has cleared its column. From then on
  // the issue stage must issue in every cycle, which keeps the cycle count within the budget.
  logic [POS_W:0] wait_cycles;
  logic [15:0]    budget;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      wait_cycles <= '0;
      budget      <= 16'd1;
    end else begin
      if (issue_valid && issue_last && decode) begin
        wait_cycles <= (POS_W + 1)'(issue_circ.position) + (POS_W + 1)'(9);
      end else if (wait_cycles != '0) begin
        wait_cycles <= wait_cycles - 1'b1;
      end
      if (issue_valid) begin
        budget <= budget + 1'b1 + ((issue_last && decode) ? degree + 16'd8 : 16'd0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // the last circulant issues within count + (layers before it) * (largest degree + 8)
      // cycles of the start, and iteration_done within count + layers * (largest degree + 8) + 3
      if (last_issue) assert (cycles <= span_bound);
      if (iteration_done) assert (done_cycles <= done_bound);

      // no stall past the budget
      if (issue_active && (wait_cycles == '0)) assert (issue_valid);
      if (issue_active) assert (cycles <= budget);
      if (running && (wait_cycles != '0)) assert (32'(wait_cycles) + 32'(cycles) <= 32'(budget));
      if (running && (wait_cycles == '0)) assert (cycles <= budget + 1'b1);

      // pass counters against the issue stage
      assert (level <= (QUEUE_W + 1)'(QUEUE_DEPTH));
      if (issue_active) assert (running);
      if (issue_active) assert (count == 16'(u_issue.last_index) + 1'b1);
      if (issue_active) assert (u_issue.kind == pass_kind);
    end
  end

  // helpers for the induction: the write-backs in flight, their deadlines and the scoreboard
  logic [             7:0] closing;
  logic [COLUMN_SLOTS-1:0] in_flight;
  logic [COLUMN_SLOTS-1:0] in_layer;
  logic [       POS_W-1:0] fbusy;
  logic [       POS_W-1:0] position;
  logic [            15:0] deadline;

  assign fbusy = u_issue.fbusy;
  assign position = u_issue.position;

  always_comb begin
    closing = 8'(remaining);
    for (int stage = 1; stage <= 5; stage++) begin
      if (close_stage[stage]) closing = closing + 8'(close_degree[stage]);
    end
    in_flight = '0;
    in_layer  = '0;
    for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
      if (entry < int'(level)) in_flight[queue[QUEUE_W'(pop_address + entry)]] = 1'b1;
      if (entry < int'(position)) in_layer[queue[QUEUE_W'(push_address - entry - 1)]] = 1'b1;
    end
    for (int stage = 1; stage <= 4; stage++) begin
      if (write_stage[stage]) in_flight[write_column[stage]] = 1'b1;
    end
    deadline = '0;
    for (int stage = 4; stage >= 1; stage--) begin
      if (write_stage[stage]) deadline = 16'(5 - stage);
    end
    if (remaining != '0) deadline = 16'(remaining) + 16'd4;
    for (int stage = 5; stage >= 1; stage--) begin
      if (close_stage[stage]) deadline = 16'(close_degree[stage]) + 16'(9 - stage);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (!decode) begin
        assert (level == '0);
        assert (close_stage == '0);
        assert (remaining == '0);
        assert (write_stage == '0);
        assert (wait_cycles == '0);
        assert (fbusy == '0);
        assert (u_issue.pending == '0);
      end
      if (!issue_active) assert (position == '0);
      if (issue_active) assert (u_issue.index <= u_issue.last_index);
      if (issue_active && (u_issue.index == u_issue.last_index)) assert (u_issue.entry_last);
      if (issue_active && (position == POS_W'(MAX_LAYER_EDGES - 1))) assert (u_issue.entry_last);
      if (issue_active) assert (16'(position) <= 16'(u_issue.index));
      if (!running) assert (!issue_active);
      if (!running) assert (!pass_busy);
      if (!running) assert (wait_cycles == '0);
      if (!running) assert (fbusy == '0);
      if (!running) assert (!pipe_busy);
      assert (16'(wait_cycles) == deadline);
      assert (QUEUE_W'(push_address - pop_address) == level[QUEUE_W-1:0]);
      assert (position < POS_W'(MAX_LAYER_EDGES));
      if (decode) assert (16'(level) == 16'(position) + 16'(closing));
      assert (remaining < POS_W'(MAX_LAYER_EDGES));
      assert ((remaining == '0) || (16'(wait_cycles) >= 16'(remaining) + 16'd4));
      assert ((fbusy == '0) || (16'(wait_cycles) >= 16'(fbusy) + 16'd8));
      for (int stage = 1; stage <= 5; stage++) begin
        if (close_stage[stage]) begin
          assert ((close_degree[stage] != '0) && (close_degree[stage] <= POS_W'(MAX_LAYER_EDGES)));
          assert (16'(wait_cycles) + 16'(stage) >= 16'(close_degree[stage]) + 16'd9);
          assert (16'(fbusy) + 16'(stage) >= 16'(close_degree[stage]) + 16'd1);
          if (remaining != '0) assert (16'(remaining) + 16'(stage) <= 16'd4);
          for (int older = stage + 1; older <= 5; older++) begin
            if (close_stage[older]) assert (older - stage >= int'(close_degree[older]) + 1);
          end
        end
      end
      for (int stage = 1; stage <= 4; stage++) begin
        if (write_stage[stage]) assert (16'(wait_cycles) + 16'(stage) >= 16'd5);
      end
      assert ((u_issue.pending & ~in_flight) == '0);
      if (decode && (position != '0)) assert ((in_layer & ~u_issue.marked) == '0);
      if (issue_active) assert (16'(u_issue.index) < count);
      if (issue_active) assert (budget <= 16'd1 + 16'(u_issue.index) + layers * (largest + 16'd8));
      if (running && !issue_active) assert (budget <= 16'd1 + count + layers * (largest + 16'd8));
      if (running && (wait_cycles == '0) && pipe_busy) assert (cycles <= budget);
      if (running && !issue_active && (wait_cycles == '0)) assert (!pass_busy);
      if (issue_active) assert (pipe_busy);
      assert (largest <= 16'(MAX_LAYER_EDGES));
      assert (layers <= count);
      if (issue_active) assert (layers <= 16'(u_issue.index));
      if (running) assert ((count != '0) && (count <= 16'(MAX_CIRC)));
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (iteration_done && (layers > 1));
      cover (iteration_done && (done_cycles == done_bound) && (layers > 1));
    end
  end

endmodule
