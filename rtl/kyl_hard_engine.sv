module kyl_hard_engine
  import kyl_pkg::*;
  import kyl_hard_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // decode of the active buffer
    input  logic                         start,
    input  kyl_prof_hdr_t                header,
    input  logic          [BEAT_IDX_W:0] beats,
    input  column_words_t                column_words,
    output logic                         busy,
    output logic                         done,
    output logic                         done_success,
    output logic          [  ITER_W-1:0] done_sweeps,
    output logic          [   SYN_W-1:0] done_weight,

    // schedule cache of the active buffer
    output logic                              cache_read,
    output logic           [CACHE_ADDR_W-1:0] cache_address,
    input  kyl_hard_word_t                    cache_word,

    // codeword buffer of the active buffer
    output logic                  cw_read,
    output logic  [CW_ADDR_W-1:0] cw_read_address,
    input  beat_t                 x_word,
    input  beat_t                 y_word,
    output logic  [    BANKS-1:0] x_write,
    output logic  [CW_ADDR_W-1:0] x_write_address,
    output beat_t                 x_write_data,

    // syndrome, loaded from the build at the start
    output logic                                  syndrome_load,
    output logic           [PAIRS-1:0]            read_valid,
    output logic           [PAIRS-1:0][ROW_W-1:0] read_row,
    input  logic           [PAIRS-1:0][LANES-1:0] read_data,
    input  logic                                  syndrome_zero,
    output logic                                  land_valid,
    output kyl_hard_circ_t [PAIRS-1:0]            land_circ,
    output logic           [LANES-1:0]            land_flips,
    output logic           [ROW_W-1:0]            count_row,
    input  logic           [LANES-1:0]            count_data
);

  localparam int unsigned COUNT_GROUP_W = 16;
  localparam int unsigned GROUPS = LANES / COUNT_GROUP_W;
  localparam int unsigned GROUP_SUM_W = $clog2(COUNT_GROUP_W + 1);
  localparam int unsigned ROW_SUM_W = $clog2(LANES + 1);
  localparam int unsigned PC_W = $clog2(PAIRS + 1);
  localparam int unsigned THRESH_IDX_W = $clog2(NUM_THRESH);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // stages after the decision in which a word waits to land, and the steps the stop rule looks back
  localparam int unsigned WAIT_FIRST = 5;
  localparam int unsigned WAIT_LAST = MAX_LAND_DELAY;
  localparam int unsigned LOOK_BACK = MAX_LAND_DELAY - 1;

  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_SWEEP,
    ENGINE_DRAIN,
    ENGINE_COUNT,
    ENGINE_DONE
  } engine_state_e;

  engine_state_e state;
  engine_state_e state_next;
  kyl_prof_hdr_t params;
  logic [BEAT_IDX_W:0] loaded_beats;
  logic [LAND_DELAY_W-1:0] land_delay;
  logic [$bits(params.hdr0.hard_words)-1:0] word_index;
  logic [$bits(params.hdr0.hard_words)-1:0] word_index_next;
  logic [$bits(params.hdr0.hard_words)-1:0] last_word;
  logic [ITER_W-1:0] sweep;
  logic [ITER_W-1:0] sweep_next;
  logic [ROW_W-1:0] count_row_next;
  logic accept;
  logic stop;
  logic pipeline_busy;
  logic unused_params;
  z_sel_e z_sel;
  (* dont_touch = "true" *)
  z_sel_e z_sel_address;
  logic [LANES-1:0] active_lanes;

  // issue
  logic issue_valid;
  logic issue_first;
  logic issue_step0;

  // s1: cache read
  logic s1_valid;
  logic s1_first;
  logic s1_step0;
  logic [ITER_W-1:0] s1_sweep;

  // s2: syndrome rows, codeword read, column table
  logic s2_valid;
  logic s2_first;
  logic s2_step0;
  logic [ITER_W-1:0] s2_sweep;
  kyl_hard_word_t s2_word;
  logic s2_column_first;
  logic [CW_ADDR_W-1:0] s2_address;
  logic [BANK_IDX_W-1:0] s2_bank;
  logic s2_in_range;
  logic column_open;

  // s3: rotation, column lanes
  logic s3_valid;
  logic s3_step0;
  logic s3_last;
  logic s3_column_first;
  logic s3_zero;
  logic s3_in_range;
  logic [ITER_W-1:0] s3_sweep;
  logic [COL_W-1:0] s3_column;
  logic [CW_ADDR_W-1:0] s3_address;
  logic [BANK_IDX_W-1:0] s3_bank;
  logic [PAIRS-1:0][LANES-1:0] s3_rows;
  kyl_hard_circ_t [PAIRS-1:0] s3_circ;
  logic [PAIRS-1:0][LANES-1:0] rotated;
  logic [LANES-1:0] x_lanes;
  logic [LANES-1:0] y_lanes;

  // s4: count, energy, decision, stop rule
  logic s4_valid;
  logic s4_step0;
  logic s4_last;
  logic s4_column_first;
  logic s4_zero;
  logic [ITER_W-1:0] s4_sweep;
  logic [COL_W-1:0] s4_column;
  logic [CW_ADDR_W-1:0] s4_address;
  logic [BANK_IDX_W-1:0] s4_bank;
  logic [PAIRS-1:0][LANES-1:0] s4_unsat;
  logic [LANES-1:0] s4_x;
  logic [LANES-1:0] s4_y;
  kyl_hard_circ_t [PAIRS-1:0] s4_circ;
  logic [LANES-1:0][COUNT_W-1:0] unsat_count;
  logic [LANES-1:0][COUNT_W-1:0] count_sum;
  logic [THRESH_IDX_W-1:0] threshold_index;
  logic [THRESH_W-1:0] threshold;
  logic [LANES-1:0] x_current;
  logic [LANES-1:0] flips;
  logic pending;

  // s5: decision write, flip copies
  logic s5_decide;
  logic [LANES-1:0] s5_flips;
  logic [LANES-1:0] s5_x;
  logic [COL_W-1:0] s5_column;
  logic [CW_ADDR_W-1:0] s5_address;
  logic [BANKS-1:0] s5_banks;
  logic s5_in_range;
  logic s5_nonzero;

  // s6, s7: decisions still on their way to the write-back's readers
  logic s6_decide;
  logic [LANES-1:0] s6_x;
  logic [COL_W-1:0] s6_column;
  logic s7_decide;
  logic [LANES-1:0] s7_x;
  logic [COL_W-1:0] s7_column;

  // s5 to s10: words waiting to land, with their flips copied to period Z from s6
  logic [WAIT_LAST:WAIT_FIRST] wait_valid;
  logic [WAIT_LAST:WAIT_FIRST] wait_last;
  kyl_hard_circ_t [WAIT_LAST:WAIT_FIRST][PAIRS-1:0] wait_circ;
  logic [WAIT_LAST:WAIT_FIRST+1][LANES-1:0] wait_flips;
  logic [LOOK_BACK:2] flipped;

  // s(E): the word about to land and its column's flips
  logic pick_valid;
  kyl_hard_circ_t [PAIRS-1:0] pick_circ;
  logic [LANES-1:0] pick_flips;

  // weight count
  logic count_issue;
  logic c1_valid;
  logic [LANES-1:0] c1_data;
  logic c2_valid;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] c2_sums;
  logic [ROW_SUM_W-1:0] row_sum;
  logic [SYN_W-1:0] weight;

  assign z_sel = params.hdr0.z_sel;
  assign active_lanes = lane_mask(z_sel);
  assign last_word = params.hdr0.hard_words - 1'b1;
  assign unused_params = ^{
      params.hdr0.reserved,
      params.hdr0.meta_bytes,
      params.hdr0.user_bytes,
      params.hdr0.soft_count,
      params.hdr0.kb,
      params.hdr0.nb,
      params.hdr0.mb,
      params.hdr1.reserved,
      params.hdr1.ms_offset,
      s2_word.reserved
  };

  // sequence of a decode, from the syndrome built during the load
  // a new decode can start in the cycle in which the previous one reports done
  assign accept = start && ((state == ENGINE_IDLE) || (state == ENGINE_DONE));
  assign busy = (state != ENGINE_IDLE) && (state != ENGINE_DONE);
  assign done = (state == ENGINE_DONE);

  always_comb begin
    state_next      = state;
    word_index_next = word_index;
    sweep_next      = sweep;
    count_row_next  = count_row;
    case (state)
      ENGINE_IDLE, ENGINE_DONE: begin
        if (accept) begin
          word_index_next = '0;
          sweep_next      = '0;
          count_row_next  = '0;
          if ((header.hdr0.hard_words == '0) || (header.hdr1.sweep_limit == '0)) begin
            state_next = ENGINE_DRAIN;
          end else begin
            state_next = ENGINE_SWEEP;
          end
        end else begin
          state_next = ENGINE_IDLE;
        end
      end

      ENGINE_SWEEP: begin
        if (stop) begin
          state_next = ENGINE_DONE;
        end else if (word_index == last_word) begin
          word_index_next = '0;
          if (sweep == params.hdr1.sweep_limit - 1'b1) begin
            state_next = ENGINE_DRAIN;
          end else begin
            sweep_next = sweep + 1'b1;
          end
        end else begin
          word_index_next = word_index + 1'b1;
        end
      end

      ENGINE_DRAIN: begin
        if (stop) begin
          state_next = ENGINE_DONE;
        end else if (!pipeline_busy) begin
          state_next = syndrome_zero ? ENGINE_DONE : ENGINE_COUNT;
        end
      end

      ENGINE_COUNT: begin
        if (count_issue) begin
          count_row_next = count_row + 1'b1;
        end else if (!c1_valid && !c2_valid) begin
          state_next = ENGINE_DONE;
        end
      end

      default: begin
        state_next = ENGINE_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ENGINE_IDLE;
      word_index <= '0;
      sweep      <= '0;
      count_row  <= '0;
    end else begin
      state      <= state_next;
      word_index <= word_index_next;
      sweep      <= sweep_next;
      count_row  <= count_row_next;
    end
  end

  // result of a stop or of the sweep limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_success <= 1'b0;
      done_sweeps  <= '0;
    end else begin
      // the later if wins, with no else-if, so the equivalence reference has no unknown default
      if ((state == ENGINE_DRAIN) && !pipeline_busy) begin
        done_success <= syndrome_zero;
        done_sweeps  <= params.hdr1.sweep_limit;
      end
      if (stop) begin
        done_success <= 1'b1;
        done_sweeps  <= s4_step0 ? '0 : s4_sweep + 1'b1;
      end
    end
  end

  assign done_weight = done_success ? '0 : weight;

  // The column address takes its own copy of z_sel, so that the read of the decision memories
  // does not wait for the copy that every lane mask and data word loads.
  always_ff @(posedge clk) begin
    if (accept) begin
      params        <= header;
      z_sel_address <= header.hdr0.z_sel;
      loaded_beats  <= beats;
      land_delay    <= LAND_DELAY_W'(HARD_D) + LAND_DELAY_W'(column_words) - 1'b1;
    end
  end

  // issue, one hard-list word per cycle without a stall inside a decode
  assign issue_valid = (state == ENGINE_SWEEP) && !stop;
  assign issue_first = (word_index == '0);
  assign issue_step0 = (state == ENGINE_SWEEP) && (sweep == '0) && (word_index == '0);
  assign cache_read = issue_valid;
  assign cache_address = CACHE_ADDR_W'(word_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      s1_valid <= issue_valid;
      s2_valid <= s1_valid && !stop;
      s3_valid <= s2_valid && !stop;
      s4_valid <= s3_valid && !stop;
    end
  end

  always_ff @(posedge clk) begin
    s1_first <= issue_first;
    s1_step0 <= issue_step0;
    s1_sweep <= sweep;

    s2_first <= s1_first;
    s2_step0 <= s1_step0;
    s2_sweep <= s1_sweep;
    s2_word  <= cache_word;
  end

  // s2: column address and lane group of the word's column
  always_comb begin
    case (z_sel_address)
      Z_64: begin
        s2_address = CW_ADDR_W'(s2_word.column >> 3);
        s2_bank    = s2_word.column[2:0];
      end
      Z_128: begin
        s2_address = CW_ADDR_W'(s2_word.column >> 2);
        s2_bank    = {s2_word.column[1:0], 1'b0};
      end
      default: begin
        s2_address = CW_ADDR_W'(s2_word.column >> 1);
        s2_bank    = {s2_word.column[0], 2'b00};
      end
    endcase
  end

  // a list that names a column past the loaded words decodes to garbage, never to unknowns
  assign s2_in_range = ({1'b0, s2_address} < loaded_beats);
  assign cw_read = s2_valid && s2_word.last_of_column && s2_in_range;
  assign cw_read_address = s2_address;

  // s2: first word of a column, where the count restarts
  assign s2_column_first = s2_first || !column_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_open <= 1'b0;
    end else if (s2_valid) begin
      column_open <= !s2_word.last_of_column;
    end
  end

  // s2: syndrome
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_read
    assign read_valid[pair] = s2_word.circ[pair].valid;
    assign read_row[pair]   = s2_word.circ[pair].row;
  end

  assign syndrome_load = accept;

  always_ff @(posedge clk) begin
    s3_step0        <= s2_step0;
    s3_sweep        <= s2_sweep;
    s3_last         <= s2_word.last_of_column;
    s3_column_first <= s2_column_first;
    s3_zero         <= syndrome_zero;
    s3_in_range     <= s2_in_range;
    s3_column       <= s2_word.column;
    s3_address      <= s2_address;
    s3_bank         <= s2_bank;
    s3_rows         <= read_data;
    s3_circ         <= s2_word.circ;
  end

  // s3: unsatisfied checks in column lane order
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_rotate
    kyl_hard_rotate #(
        .WIDTH(LANES),
        .UP   (1'b1)
    ) u_rotate (
        .data_in (s3_rows[pair]),
        .amount  (s3_circ[pair].shift),
        .data_out(rotated[pair])
    );
  end

  // s3: lanes of the column from the read and decision words
  always_comb begin
    x_lanes = '0;
    y_lanes = '0;
    for (int group = 0; group < LANES / BANK_W; group++) begin
      logic [BANK_IDX_W-1:0] bank;
      bank = s3_bank + BANK_IDX_W'(group);
      x_lanes[group*BANK_W+:BANK_W] = x_word[bank*BANK_W+:BANK_W];
      y_lanes[group*BANK_W+:BANK_W] = y_word[bank*BANK_W+:BANK_W];
    end
    x_lanes &= active_lanes & {LANES{s3_in_range}};
    y_lanes &= active_lanes & {LANES{s3_in_range}};
  end

  always_ff @(posedge clk) begin
    s4_step0        <= s3_step0;
    s4_sweep        <= s3_sweep;
    s4_last         <= s3_last;
    s4_column_first <= s3_column_first;
    s4_zero         <= s3_zero;
    s4_column       <= s3_column;
    s4_address      <= s3_address;
    s4_bank         <= s3_bank;
    s4_unsat        <= rotated;
    s4_x            <= x_lanes;
    s4_y            <= y_lanes;
    s4_circ         <= s3_circ;
  end

  // s4: saturating count over the column's words
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ PC_W-1:0] step_count;
      logic [COUNT_W:0] total;
      step_count = '0;
      for (int pair = 0; pair < PAIRS; pair++) begin
        step_count += PC_W'(s4_unsat[pair][lane]);
      end
      total = (s4_column_first ? '0 : {1'b0, unsat_count[lane]}) + (COUNT_W + 1)'(step_count);
      count_sum[lane] = total[COUNT_W] ? COUNT_MAX : total[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      unsat_count <= count_sum;
    end
  end

  // s4: decisions still on their way to the syndrome forward into the column's lanes
  always_comb begin
    if (s5_decide && (s5_column == s4_column)) begin
      x_current = s5_x;
    end else if (s6_decide && (s6_column == s4_column)) begin
      x_current = s6_x;
    end else if (s7_decide && (s7_column == s4_column)) begin
      x_current = s7_x;
    end else begin
      x_current = s4_x;
    end
  end

  // s4: energy and threshold
  assign threshold_index = (s4_sweep > ITER_W'(NUM_THRESH - 1)) ? THRESH_IDX_W'(NUM_THRESH - 1) :
      s4_sweep[THRESH_IDX_W-1:0];
  assign threshold = params.hdr1.thresholds[threshold_index];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ENERGY_W-1:0] energy;
      energy = ENERGY_W'(count_sum[lane]);
      if (x_current[lane] != s4_y[lane]) begin
        energy += ENERGY_W'(params.hdr1.bf_weight);
      end
      flips[lane] = (energy >= ENERGY_W'(threshold));
    end
    flips &= active_lanes;
  end

  // s4: stop rule, with the syndrome as step s4 read it and flips of the E - 1 steps before it
  always_comb begin
    pending = s5_nonzero;
    for (int back = 2; back <= LOOK_BACK; back++) begin
      if (LAND_DELAY_W'(back) < land_delay) begin
        pending |= flipped[back];
      end
    end
  end

  assign stop = s4_valid && s4_zero && !pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_decide <= 1'b0;
    end else begin
      s5_decide <= s4_valid && s4_last && !stop;
    end
  end

  // banks of the column, decoded before the write so that its enables leave flops
  logic [BANKS-1:0] s4_banks;

  always_comb begin
    logic [BANK_IDX_W:0] banks;
    case (z_sel_address)
      Z_64: banks = (BANK_IDX_W + 1)'(1);
      Z_128: banks = (BANK_IDX_W + 1)'(2);
      default: banks = (BANK_IDX_W + 1)'(4);
    endcase
    for (int bank = 0; bank < BANKS; bank++) begin
      s4_banks[bank] = ((BANK_IDX_W + 1)'(bank) >= {1'b0, s4_bank}) &&
          ((BANK_IDX_W + 1)'(bank) < ({1'b0, s4_bank} + banks));
    end
  end

  always_ff @(posedge clk) begin
    s5_flips    <= flips;
    s5_x        <= x_current ^ flips;
    s5_column   <= s4_column;
    s5_address  <= s4_address;
    s5_banks    <= s4_banks;
    s5_in_range <= ({1'b0, s4_address} < loaded_beats);
  end

  // s5: decision write-back, only to the banks of the column, so no read-modify-write
  assign s5_nonzero = s5_decide && (s5_flips != '0);
  assign x_write_address = s5_address;
  assign x_write_data = {(BEAT_W / LANES) {replicate(s5_x, z_sel)}};

  assign x_write = {BANKS{s5_decide && s5_in_range}} & s5_banks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_decide <= 1'b0;
      s7_decide <= 1'b0;
    end else begin
      s6_decide <= s5_decide && !stop;
      s7_decide <= s6_decide && !stop;
    end
  end

  always_ff @(posedge clk) begin
    s6_x      <= s5_x;
    s6_column <= s5_column;
    s7_x      <= s6_x;
    s7_column <= s6_column;
  end

  // steps whose column flipped a bit, for the stop rule; a new decode starts with none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flipped <= '0;
    end else if (accept) begin
      flipped <= '0;
    end else begin
      flipped <= {flipped[LOOK_BACK-1:2], s5_nonzero};
    end
  end

  // s5 to s10: words wait until the last word of the longest column can have decided
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= '0;
    end else begin
      wait_valid[WAIT_FIRST] <= s4_valid && !stop;
      for (int stage = WAIT_FIRST + 1; stage <= WAIT_LAST; stage++) begin
        wait_valid[stage] <= wait_valid[stage-1] && !stop;
      end
    end
  end

  always_ff @(posedge clk) begin
    wait_last[WAIT_FIRST]    <= s4_last;
    wait_circ[WAIT_FIRST]    <= s4_circ;
    wait_flips[WAIT_FIRST+1] <= replicate(s5_flips, z_sel);
    for (int stage = WAIT_FIRST + 1; stage <= WAIT_LAST; stage++) begin
      wait_last[stage] <= wait_last[stage-1];
      wait_circ[stage] <= wait_circ[stage-1];
    end
    for (int stage = WAIT_FIRST + 2; stage <= WAIT_LAST; stage++) begin
      wait_flips[stage] <= wait_flips[stage-1];
    end
  end

  // s(E): the word takes the flips of the nearest column end at or behind it, which is its own
  // column on a valid list; a word whose column end is not in reach lands nothing
  always_comb begin
    pick_valid = 1'b0;
    pick_circ  = wait_circ[WAIT_LAST];
    pick_flips = '0;
    for (int stage = WAIT_FIRST + 1; stage <= WAIT_LAST; stage++) begin
      if (LAND_DELAY_W'(stage) == land_delay) begin
        pick_valid = wait_valid[stage];
        pick_circ  = wait_circ[stage];
      end
      if ((LAND_DELAY_W'(stage) <= land_delay) && wait_valid[stage] && wait_last[stage]) begin
        pick_flips = wait_flips[stage];
      end
    end
  end

  // s(E + 1): landing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_valid <= 1'b0;
    end else begin
      land_valid <= pick_valid && !stop;
    end
  end

  always_ff @(posedge clk) begin
    land_circ  <= pick_circ;
    land_flips <= pick_flips;
  end

  assign pipeline_busy = s1_valid || s2_valid || s3_valid || s4_valid || (wait_valid != '0) ||
      land_valid;

  // weight count of a failed decode, one row per cycle
  assign count_issue = (state == ENGINE_COUNT) && (count_row != ROW_W'(ROWS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
    end else begin
      c1_valid <= count_issue;
      c2_valid <= c1_valid;
    end
  end

  always_ff @(posedge clk) begin
    c1_data <= count_data;
    for (int group = 0; group < GROUPS; group++) begin
      logic [GROUP_SUM_W-1:0] sum;
      sum = '0;
      for (int bit_index = 0; bit_index < COUNT_GROUP_W; bit_index++) begin
        sum += GROUP_SUM_W'(c1_data[group*COUNT_GROUP_W+bit_index]);
      end
      c2_sums[group] <= sum;
    end
  end

  always_comb begin
    row_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      row_sum += ROW_SUM_W'(c2_sums[group]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight <= '0;
    end else if (accept) begin
      weight <= '0;
    end else if (c2_valid) begin
      weight <= weight + SYN_W'(row_sum);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy)
  else $error("kyl_hard_engine: start while a decode runs");
  assert property (@(posedge clk) disable iff (!rst_n) (state == ENGINE_SWEEP) && !stop |-> cache_read)
  else $error("kyl_hard_engine: issue stalled inside a sweep");
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> (state != ENGINE_COUNT))
  else $error("kyl_hard_engine: stop outside the sweeps");
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !pipeline_busy)
  else $error("kyl_hard_engine: syndrome loaded with steps still in the pipeline");
  assert property (@(posedge clk) disable iff (!rst_n) stop |-> !pending && s4_zero)
  else $error("kyl_hard_engine: stop with a flip on its way");
  assert property (@(posedge clk) disable iff (!rst_n) (x_write != '0) |-> s5_decide)
  else $error("kyl_hard_engine: decision write outside a decode step");
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("kyl_hard_engine: done held for two cycles");
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !pipeline_busy)
  else $error("kyl_hard_engine: done with steps still in the pipeline");
  assert property (@(posedge clk) disable iff (!rst_n)
    busy |-> (land_delay >= LAND_DELAY_W'(HARD_D)) && (land_delay <= LAND_DELAY_W'(MAX_LAND_DELAY)))
  else $error("kyl_hard_engine: landing delay out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
    s5_decide |-> wait_valid[WAIT_FIRST] && wait_last[WAIT_FIRST])
  else $error("kyl_hard_engine: decision without its waiting word");
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> (z_sel_address == z_sel))
  else $error("kyl_hard_engine: address copy of z_sel differs from the profile's");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, state, stop}))
  else $error("kyl_hard_engine: unknown control state");
`endif

endmodule
