module kyl_fill_order_formal
  import kyl_pkg::*;
#(
    localparam int unsigned LINES = NUM_HARD + NUM_SOFT * NUM_CTX,
    localparam int unsigned LINES_PER_SOFT = (LINES - NUM_HARD) / NUM_SOFT,
    localparam int unsigned LINE_W = $clog2(LINES)
) (
    input logic                       clk,
    input logic                       store_valid,
    input kyl_tbl_write_t             store,
    input logic           [LINES-1:0] fill_req_valid,
    input kyl_fill_req_t  [LINES-1:0] fill_req
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic           [    LINES-1:0] fill_req_ready;
  logic                           fill_word_valid;
  kyl_fill_word_t [NUM_CORES-1:0] fill_word;

  kyl_profile_store u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .store_valid    (store_valid),
      .store          (store),
      .prof_hdr       (),
      .llr_map        (),
      .retry_bank     (1'b0),
      .retry_list     ('0),
      .retry_index    ('0),
      .retry_offset   (),
      .retry_lengths  (),
      .fill_req_valid (fill_req_valid),
      .fill_req_ready (fill_req_ready),
      .fill_req       (fill_req),
      .fill_word_valid(fill_word_valid),
      .fill_word      (fill_word)
  );

  function automatic core_id_t line_core(int unsigned line);
    return (line < NUM_HARD) ? core_id_t'(line) :
        core_id_t'(NUM_HARD + (line - NUM_HARD) / LINES_PER_SOFT);
  endfunction

  // header words 0 and 1, then the list
  function automatic logic [PS_INDEX_W-1:0] next_index(logic [PS_INDEX_W-1:0] index,
                                                      logic soft_list);
    return (index != PS_INDEX_W'(PS_HDR_BASE + 1)) ? index + 1'b1 :
        soft_list ? PS_INDEX_W'(PS_SOFT_BASE) : PS_INDEX_W'(PS_HARD_BASE);
  endfunction

  // steps of the rotation from one line to another
  function automatic int distance(int from, int to);
    return (to >= from) ? to - from : to + LINES - from;
  endfunction

  // the store's view of the lines, a cycle late
  logic          [LINES-1:0] seen_valid;
  kyl_fill_req_t [LINES-1:0] seen_req;
  logic          [LINES-1:0] answered_before;
  logic          [LINES-1:0] waiting;
  logic          [LINES-1:0] host_waiting;
  logic          [LINES-1:0] waiting_before;
  logic          [LINES-1:0] host_waiting_before;
  kyl_fill_req_t [LINES-1:0] seen_req_before;
  logic          [LINES-1:0] dropped;
  logic          [LINES-1:0] dropped_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_valid          <= '0;
      answered_before     <= '0;
      waiting_before      <= '0;
      host_waiting_before <= '0;
      seen_req            <= '0;
      seen_req_before     <= '0;
      dropped_before      <= '0;
    end else begin
      seen_valid          <= fill_req_valid;
      answered_before     <= fill_req_ready;
      waiting_before      <= waiting;
      host_waiting_before <= host_waiting;
      seen_req            <= fill_req;
      seen_req_before     <= seen_req;
      dropped_before      <= dropped;
    end
  end

  for (genvar line = 0; line < LINES; line++) begin : g_waiting
    assign waiting[line] = seen_valid[line] && !answered_before[line];
    assign host_waiting[line] = waiting[line] && seen_req[line].soft_list && seen_req[line].host;
    assign dropped[line] = waiting[line] && !fill_req_valid[line];
  end

  // Protocol: a hard line holds its request until answered. A soft line holds it until answered or
  // dropped, and stays low in the cycle after a drop. Table words come at most once in three
  // cycles.
  logic [1:0] store_recent;
  logic [1:0] ram_recent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_recent <= '0;
      ram_recent   <= '0;
    end else begin
      store_recent <= {store_recent[0], store_valid};
      ram_recent   <= {ram_recent[0], store_valid && (store.table_id <= TABLE_PROFILE3)};
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int line = 0; line < LINES; line++) begin
        if (line < NUM_HARD) begin
          assume (!waiting[line] || fill_req_valid[line]);
        end
        assume (!waiting[line] || !fill_req_valid[line] || (fill_req[line] == seen_req[line]));
        assume (!dropped_before[line] || !fill_req_valid[line]);
      end
      assume (!store_valid || (store_recent == '0));
    end
  end

  // the fill last answered, from its answer to its last word
  logic                  answer;
  logic [    LINE_W-1:0] answer_line;
  logic                  open;
  core_id_t              open_core;
  logic                  open_soft;
  logic [           1:0] open_age;
  logic [PS_INDEX_W-1:0] open_index;
  logic                  word;
  kyl_fill_word_t        open_word;
  logic                  open_ends;
  logic                  open_after;
  logic                  word_missed;
  logic                  word_missed_before;
  logic                  idle_waiting;

  assign answer = (fill_req_ready != '0);

  always_comb begin
    answer_line = '0;
    for (int line = 0; line < LINES; line++) begin
      if (fill_req_ready[line]) answer_line = LINE_W'(line);
    end
  end

  assign word = fill_word_valid;
  assign open_word = fill_word[open_core];
  assign open_ends = open && word && open_word.last;
  assign open_after = answer || (open && !open_ends);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open               <= 1'b0;
      open_core          <= '0;
      open_soft          <= 1'b0;
      open_age           <= 2'd2;
      open_index         <= '0;
      word_missed        <= 1'b0;
      word_missed_before <= 1'b0;
      idle_waiting       <= 1'b0;
    end else begin
      if (answer) begin
        open       <= 1'b1;
        open_core  <= line_core(answer_line);
        open_soft  <= seen_req_before[answer_line].soft_list;
        open_age   <= 2'd1;
        open_index <= PS_INDEX_W'(PS_HDR_BASE);
      end else begin
        if (open_ends) open <= 1'b0;
        if (open_age != 2'd2) open_age <= open_age + 2'd1;
        if (word) open_index <= next_index(open_index, open_soft);
      end
      word_missed        <= open && !open_ends && !answer && (open_age == 2'd2) && !word;
      word_missed_before <= word_missed && !open_ends && !answer;
      idle_waiting       <= (waiting != '0) && !open_after;
    end
  end

  // fills granted inside the window of each waiting host soft line
  logic [LINES-1:0][LINES-1:0] served_in_window;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_in_window <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        served_in_window[line] <= host_waiting[line] ? served_in_window[line] |
            (host_waiting_before[line] ? fill_req_ready & ~(LINES'(1) << line) : '0) : '0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // One answer at a time, only to a request that the store had seen and not answered. A hard
      // line is answered only while raised, a dropped soft line only in its first two cycles low.
      assert ((fill_req_ready & (fill_req_ready - 1'b1)) == '0);
      assert ((fill_req_ready & ~waiting_before) == '0);
      for (int line = 0; line < NUM_HARD; line++) begin
        assert (!fill_req_ready[line] || fill_req_valid[line]);
      end
      for (int line = NUM_HARD; line < LINES; line++) begin
        assert (!fill_req_ready[line] || fill_req_valid[line] || seen_valid[line] ||
                dropped_before[line]);
      end

      // one fill at a time: an answer only when no fill is open or in the cycle of its last
      // word, and every word belongs to the open fill, in order, from the second cycle after
      // the answer
      assert (!answer || !open || open_ends);
      assert (!word || (open && (open_age == 2'd2)));
      for (int core = 0; core < NUM_CORES; core++) begin
        assert (!word || (fill_word[core] == open_word));
      end
      assert (!word || (open_word.dest == open_core));
      assert (!word || (open_word.index == open_index));

      // at most one cycle in three without a word of the open fill, and no idle store while a
      // request waits
      assert (!(word_missed || word_missed_before) || word);
      assert (!idle_waiting || answer);
      assert (!(open_ends && (waiting_before != '0)) || answer);

      // host soft requests first
      assert (!answer || (host_waiting_before == '0) ||
              ((fill_req_ready & host_waiting_before) != '0));

      // while a host soft line waits, only host soft lines are granted, each at most once
      for (int line = 0; line < LINES; line++) begin
        if (host_waiting_before[line]) begin
          assert ((fill_req_ready & ~host_waiting_before) == '0);
          assert ((fill_req_ready & served_in_window[line]) == '0);
        end
      end
    end
  end

  // reached events
  logic [LINES-1:0][1:0] wait_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_age <= '0;
    end else begin
      for (int line = 0; line < LINES; line++) begin
        wait_age[line] <= !waiting[line] ? 2'd0 : (wait_age[line] == 2'd3) ? 2'd3 :
            wait_age[line] + 2'd1;
      end
    end
  end

  logic host_passes_older;
  logic host_after_host;

  always_comb begin
    host_passes_older = 1'b0;
    host_after_host   = 1'b0;
    for (int line = 0; line < LINES; line++) begin
      for (int other = 0; other < LINES; other++) begin
        if (fill_req_ready[line] && host_waiting_before[line] && waiting_before[other] &&
            !host_waiting_before[other] && (wait_age[other] > wait_age[line])) begin
          host_passes_older = 1'b1;
        end
      end
      if (fill_req_ready[line] && host_waiting_before[line] &&
          (served_in_window[line] != '0)) begin
        host_after_host = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (host_passes_older);
      cover (host_after_host);
      cover (fill_req_ready[NUM_HARD + 1] && host_waiting_before[NUM_HARD] &&
             host_waiting_before[NUM_HARD + 1]);
      cover (answer && open_ends);
      cover (word_missed && word);
      cover (word_missed_before && word && !open_ends);
      cover (idle_waiting && answer);
      cover (open_ends && (waiting_before != '0) && answer);
      cover ((fill_req_ready[LINES-1:NUM_HARD] & ~fill_req_valid[LINES-1:NUM_HARD] &
              seen_valid[LINES-1:NUM_HARD]) != '0);
      cover ((fill_req_ready[LINES-1:NUM_HARD] & dropped_before[LINES-1:NUM_HARD]) != '0);
    end
  end

  // helper invariants
  logic                  settled;
  logic [PS_INDEX_W-1:0] read_expected;
  logic [PS_INDEX_W-1:0] issue_expected;
  logic                  word_last;

  always_ff @(posedge clk) settled <= rst_n;

  assign word_last = word && open_word.last;
  assign read_expected = word ? next_index(open_index, open_soft) : open_index;
  assign issue_expected = u_store.read_valid ? next_index(read_expected, open_soft) : read_expected;

  always_comb begin
    if (rst_n) begin
      assert (u_store.request_valid == seen_valid);
      assert (u_store.request == seen_req);
      assert (store_recent != 2'b11);
      assert ((ram_recent & ~store_recent) == '0);
      assert (u_store.u_fill_arb.pointer < LINES);
      assert (settled || ((seen_valid == '0) && !u_store.fill_active));
      for (int profile = 0; profile < NUM_PROFILES; profile++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          assert (!settled || (u_store.soft_length[profile][bank] >= 2));
          assert (!settled || (u_store.hard_length[profile][bank] >= 2));
        end
      end
      assert (!u_store.fill_active || (u_store.fill_remaining != '0));

      // an answer comes with its fill in the engine and nothing read yet
      assert (!answer || (u_store.fill_active && !u_store.read_valid &&
                          (u_store.fill_remaining >= 2) &&
                          (u_store.fill_index == PS_INDEX_W'(PS_HDR_BASE)) &&
                          (u_store.fill_core == line_core(answer_line)) &&
                          (u_store.fill_list_base == (seen_req_before[answer_line].soft_list ?
                              PS_INDEX_W'(PS_SOFT_BASE) : PS_INDEX_W'(PS_HARD_BASE)))));

      // the open fill is the one in the pipeline
      assert (open || answer || !u_store.fill_active);
      assert (open || !u_store.read_valid);
      assert (open || !word);
      assert (!(u_store.read_valid && u_store.read_last) || !u_store.fill_active);
      assert (!(u_store.read_valid && !u_store.read_last) || u_store.fill_active);
      assert (!word_last || (!u_store.read_valid && (u_store.fill_active == answer)));
      assert (!(word && !word_last) || u_store.read_valid || u_store.fill_active);
      assert (!open || (open_age == 2'd2) || !word);
      assert (!open || (open_age != 2'd1) || ((u_store.read_valid == (u_store.fill_index !=
              PS_INDEX_W'(PS_HDR_BASE))) && u_store.fill_active));
      assert (open_age != 2'd0);
      if (open && !answer) begin
        assert (!u_store.fill_active || (u_store.fill_core == open_core));
        assert (!u_store.fill_active || (u_store.fill_list_base == (open_soft ?
                PS_INDEX_W'(PS_SOFT_BASE) : PS_INDEX_W'(PS_HARD_BASE))));
        assert (!u_store.fill_active || (u_store.fill_index == issue_expected));
        assert (!u_store.read_valid || (u_store.read_core == open_core));
        assert (!u_store.read_valid || (u_store.read_index == read_expected));
        assert (!u_store.fill_active || u_store.read_valid || ram_recent[0] ||
                (open_age == 2'd1));
        assert ((open_age != 2'd2) || word || u_store.read_valid || !u_store.fill_active);
        assert (!(word_missed && word && !open_ends) || u_store.read_valid);
        assert ((open_age != 2'd1) || (u_store.read_valid != ram_recent[0]));
      end

      // the pointer has passed every line served in a window and not the waiting line
      for (int line = 0; line < LINES; line++) begin
        for (int other = 0; other < LINES; other++) begin
          assert (!served_in_window[line][line]);
          if (host_waiting[line] && !fill_req_ready[line] && (other != line) &&
              served_in_window[line][other]) begin
            assert (distance(other, line) > distance(int'(u_store.u_fill_arb.pointer), line));
          end
        end
      end
    end
  end

endmodule
