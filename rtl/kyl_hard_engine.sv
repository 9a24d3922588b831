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
    output logic                          syndrome_load,
    output logic [PAIRS-1:0]              read_valid,
    output logic [PAIRS-1:0][  ROW_W-1:0] read_row,
    input  logic [PAIRS-1:0][  LANES-1:0] read_data,
    input  logic                          syndrome_zero,
    output logic [LANES-1:0]              land_flips,
    output logic [ ROWS-1:0]              land_rows,
    output logic [ ROWS-1:0][SHIFT_W-1:0] land_shift,
    output logic [ROW_W-1:0]              count_row,
    input  logic [LANES-1:0]              count_data
);

  localparam int unsigned GROUP_W = 16;
  localparam int unsigned GROUPS = LANES / GROUP_W;
  localparam int unsigned GROUP_SUM_W = $clog2(GROUP_W + 1);
  localparam int unsigned ROW_SUM_W = $clog2(LANES + 1);
  localparam int unsigned PC_W = $clog2(PAIRS + 1);
  localparam int unsigned THRESH_IDX_W = $clog2(NUM_THRESH);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_SWEEP,
    ENGINE_DRAIN,
    ENGINE_COUNT,
    ENGINE_DONE
  } engine_state_e;

  typedef logic [ROWS-1:0] row_set_t;
  typedef logic [ROWS-1:0][SHIFT_W-1:0] row_shift_t;

  engine_state_e state;
  kyl_prof_hdr_t params;
  logic [BEAT_IDX_W:0] loaded_beats;
  logic [$bits(params.hdr0.hard_words)-1:0] word_index;
  logic [$bits(params.hdr0.hard_words)-1:0] last_word;
  logic [ITER_W-1:0] sweep;
  logic accept;
  logic stop;
  logic pipeline_busy;
  logic unused_params;
  z_sel_e z_sel;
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
  row_set_t open_rows;
  row_shift_t open_shift;
  row_set_t table_rows;
  row_shift_t table_shift;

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
  logic [PAIRS-1:0][SHIFT_W-1:0] s3_shift;
  row_set_t s3_table_rows;
  row_shift_t s3_table_shift;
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
  row_set_t s4_table_rows;
  row_shift_t s4_table_shift;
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
  logic [BANK_IDX_W-1:0] s5_bank;
  logic s5_in_range;
  row_set_t s5_table_rows;
  row_shift_t s5_table_shift;
  logic s5_nonzero;

  // s6: pad, so flips land exactly HARD_D steps after their decision
  logic s6_decide;
  logic s6_nonzero;
  logic [LANES-1:0] s6_flips;
  logic [LANES-1:0] s6_x;
  logic [COL_W-1:0] s6_column;
  row_set_t s6_table_rows;
  row_shift_t s6_table_shift;

  // s7: landing
  logic s7_decide;
  logic s7_nonzero;
  logic [LANES-1:0] s7_flips;
  logic [LANES-1:0] s7_x;
  logic [COL_W-1:0] s7_column;
  row_set_t s7_table_rows;
  row_shift_t s7_table_shift;
  logic s8_nonzero;
  logic s9_nonzero;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ENGINE_IDLE;
      word_index <= '0;
      sweep      <= '0;
      count_row  <= '0;
    end else begin
      case (state)
        ENGINE_IDLE, ENGINE_DONE: begin
          if (accept) begin
            word_index <= '0;
            sweep      <= '0;
            count_row  <= '0;
            if ((header.hdr0.hard_words == '0) || (header.hdr1.sweep_limit == '0)) begin
              state <= ENGINE_DRAIN;
            end else begin
              state <= ENGINE_SWEEP;
            end
          end else begin
            state <= ENGINE_IDLE;
          end
        end

        ENGINE_SWEEP: begin
          if (stop) begin
            state <= ENGINE_DONE;
          end else if (word_index == last_word) begin
            word_index <= '0;
            if (sweep == params.hdr1.sweep_limit - 1'b1) begin
              state <= ENGINE_DRAIN;
            end else begin
              sweep <= sweep + 1'b1;
            end
          end else begin
            word_index <= word_index + 1'b1;
          end
        end

        ENGINE_DRAIN: begin
          if (stop) begin
            state <= ENGINE_DONE;
          end else if (!pipeline_busy) begin
            state <= syndrome_zero ? ENGINE_DONE : ENGINE_COUNT;
          end
        end

        ENGINE_COUNT: begin
          if (count_issue) begin
            count_row <= count_row + 1'b1;
          end else if (!c1_valid && !c2_valid) begin
            state <= ENGINE_DONE;
          end
        end

        default: begin
          state <= ENGINE_IDLE;
        end
      endcase
    end
  end

  // result of a stop or of the sweep limit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_success <= 1'b0;
      done_sweeps  <= '0;
    end else if (stop) begin
      done_success <= 1'b1;
      done_sweeps  <= s4_step0 ? '0 : s4_sweep + 1'b1;
    end else if ((state == ENGINE_DRAIN) && !pipeline_busy) begin
      done_success <= syndrome_zero;
      done_sweeps  <= params.hdr1.sweep_limit;
    end
  end

  assign done_weight = done_success ? '0 : weight;

  always_ff @(posedge clk) begin
    if (accept) begin
      params       <= header;
      loaded_beats <= beats;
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
    case (z_sel)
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

  // s2: rows of the open column and their shifts
  assign s2_column_first = s2_first || !column_open;

  always_comb begin
    table_rows  = s2_column_first ? '0 : open_rows;
    table_shift = open_shift;
    for (int row = 0; row < ROWS; row++) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (s2_word.circ[pair].valid && (s2_word.circ[pair].row == ROW_W'(row))) begin
          table_rows[row]  = 1'b1;
          table_shift[row] = s2_word.circ[pair].shift;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_open <= 1'b0;
    end else if (s2_valid) begin
      column_open <= !s2_word.last_of_column;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      open_rows  <= table_rows;
      open_shift <= table_shift;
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
    s3_table_rows   <= s2_word.last_of_column ? table_rows : '0;
    s3_table_shift  <= table_shift;
    for (int pair = 0; pair < PAIRS; pair++) begin
      s3_shift[pair] <= s2_word.circ[pair].shift;
    end
  end

  // s3: unsatisfied checks in column lane order
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_rotate
    kyl_hard_rotate #(
        .WIDTH(LANES),
        .UP   (1'b1)
    ) u_rotate (
        .data_in (s3_rows[pair]),
        .amount  (s3_shift[pair]),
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
    s4_table_rows   <= s3_table_rows;
    s4_table_shift  <= s3_table_shift;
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

  // s4: stop rule, with the syndrome as step s4 read it and flips of the five steps before it
  assign pending = s5_nonzero || s6_nonzero || s7_nonzero || s8_nonzero || s9_nonzero;
  assign stop = s4_valid && s4_zero && !pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_decide <= 1'b0;
    end else begin
      s5_decide <= s4_valid && s4_last && !stop;
    end
  end

  always_ff @(posedge clk) begin
    s5_flips       <= flips;
    s5_x           <= x_current ^ flips;
    s5_column      <= s4_column;
    s5_address     <= s4_address;
    s5_bank        <= s4_bank;
    s5_in_range    <= ({1'b0, s4_address} < loaded_beats);
    s5_table_rows  <= s4_table_rows;
    s5_table_shift <= s4_table_shift;
  end

  // s5: decision write-back, only to the banks of the column, so no read-modify-write
  assign s5_nonzero = s5_decide && (s5_flips != '0);
  assign x_write_address = s5_address;
  assign x_write_data = {(BEAT_W / LANES) {replicate(s5_x, z_sel)}};

  always_comb begin
    logic [BANK_IDX_W:0] banks;
    case (z_sel)
      Z_64: banks = (BANK_IDX_W + 1)'(1);
      Z_128: banks = (BANK_IDX_W + 1)'(2);
      default: banks = (BANK_IDX_W + 1)'(4);
    endcase
    for (int bank = 0; bank < BANKS; bank++) begin
      x_write[bank] = s5_decide && s5_in_range && ((BANK_IDX_W + 1)'(bank) >= {1'b0, s5_bank}) &&
          ((BANK_IDX_W + 1)'(bank) < ({1'b0, s5_bank} + banks));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_decide  <= 1'b0;
      s6_nonzero <= 1'b0;
      s7_decide  <= 1'b0;
      s7_nonzero <= 1'b0;
      s8_nonzero <= 1'b0;
      s9_nonzero <= 1'b0;
    end else begin
      s6_decide  <= s5_decide && !stop;
      s6_nonzero <= s5_nonzero;
      s7_decide  <= s6_decide && !stop;
      s7_nonzero <= s6_nonzero;
      s8_nonzero <= s7_nonzero;
      s9_nonzero <= s8_nonzero;
    end
  end

  always_ff @(posedge clk) begin
    s6_flips       <= replicate(s5_flips, z_sel);
    s6_x           <= s5_x;
    s6_column      <= s5_column;
    s6_table_rows  <= s5_table_rows;
    s6_table_shift <= s5_table_shift;

    s7_flips       <= s6_flips;
    s7_x           <= s6_x;
    s7_column      <= s6_column;
    s7_table_rows  <= s6_table_rows;
    s7_table_shift <= s6_table_shift;
  end

  assign land_rows = s7_decide ? s7_table_rows : '0;
  assign land_flips = s7_flips;
  assign land_shift = s7_table_shift;

  assign pipeline_busy = s1_valid || s2_valid || s3_valid || s4_valid || s5_decide || s6_decide ||
      s7_decide;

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
      for (int bit_index = 0; bit_index < GROUP_W; bit_index++) begin
        sum += GROUP_SUM_W'(c1_data[group*GROUP_W+bit_index]);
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
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, state, stop}))
  else $error("kyl_hard_engine: unknown control state");
`endif

endmodule
