module kyl_hard_syndrome
  import kyl_pkg::*;
  import kyl_hard_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // build of the spare buffer, held until a decode loads it
    input  logic                              build_start,
    input  kyl_prof_hdr0_t                    build_header,
    output logic                              build_busy,
    output logic                              build_held,
    output column_words_t                     build_column_words,
    input  logic                              build_loading,
    input  logic           [    BEAT_IDX_W:0] build_available,
    output logic                              cache_read,
    output logic           [CACHE_ADDR_W-1:0] cache_address,
    input  kyl_hard_word_t                    cache_word,
    output logic                              y_read,
    output logic           [   CW_ADDR_W-1:0] y_read_address,
    input  beat_t                             y_word,

    // start of a decode from the built syndrome
    input logic load,

    // rows of one hard word, copied to period Z
    input  logic [PAIRS-1:0]            read_valid,
    input  logic [PAIRS-1:0][ROW_W-1:0] read_row,
    output logic [PAIRS-1:0][LANES-1:0] read_data,
    output logic                        zero,

    // flips of a column, copied to period Z, landing on the rows of one of its words
    input logic                       land_valid,
    input kyl_hard_circ_t [PAIRS-1:0] land_circ,
    input logic           [LANES-1:0] land_flips,

    // one row for the weight count
    input  logic [ROW_W-1:0] count_row,
    output logic [LANES-1:0] count_data
);

  localparam int unsigned INDEX_W = $bits(build_header.hard_words) + 1;

  typedef enum logic [1:0] {
    BUILD_IDLE,
    BUILD_RUN,
    BUILD_HELD
  } build_state_e;

  // syndrome of the decode
  logic           [      ROWS-1:0][  LANES-1:0] syndrome;
  logic           [      ROWS-1:0][  LANES-1:0] landing;
  logic           [     PAIRS-1:0][  LANES-1:0] land_rotated;
  z_sel_e                                       z_sel;
  logic           [     LANES-1:0]              active_lanes;
  logic                                         loaded;

  // syndrome of the spare buffer
  logic           [      ROWS-1:0][  LANES-1:0] spare;
  build_state_e                                 build_state;
  z_sel_e                                       build_z_sel;
  logic           [   INDEX_W-1:0]              build_words;
  logic           [     LANES-1:0]              build_lanes;
  logic                                         build_clear;
  logic                                         build_drained;
  logic                                         unused_build;
  column_words_t                                build_run;
  column_words_t                                build_run_next;

  // build issue
  logic           [   INDEX_W-1:0]              issue_index;
  logic                                         issue_more;
  logic                                         issue;
  logic                                         advance;
  logic                                         proceed;

  // b1: cache read
  logic                                         b1_valid;
  logic           [   INDEX_W-1:0]              b1_index;
  logic           [ CW_ADDR_W-1:0]              word_address;
  logic           [BANK_IDX_W-1:0]              word_bank;

  // b2: word registered, read-bit read once its column is loaded
  logic                                         b2_valid;
  kyl_hard_circ_t [     PAIRS-1:0]              b2_circ;
  logic           [ CW_ADDR_W-1:0]              b2_address;
  logic           [BANK_IDX_W-1:0]              b2_bank;
  logic                                         b2_in_range;

  // b3: lanes of the column
  logic                                         b3_valid;
  logic                                         b3_in_range;
  logic           [BANK_IDX_W-1:0]              b3_bank;
  logic           [     PAIRS-1:0][SHIFT_W-1:0] b3_shift;
  logic           [     PAIRS-1:0][   ROWS-1:0] b3_hits;
  logic           [     LANES-1:0]              column_lanes;

  // b4: rotation into row order and landing
  logic                                         b4_valid;
  logic           [     LANES-1:0]              b4_lanes;
  logic           [     PAIRS-1:0][SHIFT_W-1:0] b4_shift;
  logic           [     PAIRS-1:0][   ROWS-1:0] b4_hits;
  logic           [     PAIRS-1:0][  LANES-1:0] build_rotated;
  logic           [     PAIRS-1:0][   ROWS-1:0] build_hits;

  assign active_lanes = lane_mask(z_sel);
  assign build_lanes = lane_mask(build_z_sel);
  assign unused_build = ^{
      build_header.reserved,
      build_header.meta_bytes,
      build_header.user_bytes,
      build_header.soft_count,
      build_header.kb,
      build_header.nb,
      build_header.mb,
      cache_word.reserved
  };

  // decode: one word lands per cycle, one rotator per pair
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_land
    kyl_hard_rotate #(
        .WIDTH(LANES),
        .UP   (1'b0)
    ) u_rotate (
        .data_in (land_flips),
        .amount  (land_circ[pair].shift),
        .data_out(land_rotated[pair])
    );
  end

  // rows of a word are distinct in a valid list, so its pairs are ORed onto a row, not XORed
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    always_comb begin
      landing[row] = '0;
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (land_valid && land_circ[pair].valid && (land_circ[pair].row == ROW_W'(row))) begin
          landing[row] |= land_rotated[pair];
        end
      end
      landing[row] &= active_lanes;
    end

    always_ff @(posedge clk) begin
      if (load) begin
        syndrome[row] <= spare[row];
      end else begin
        syndrome[row] <= syndrome[row] ^ landing[row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      z_sel <= build_z_sel;
    end
  end

  // the zero flag means nothing until the first load after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (load) begin
      loaded <= 1'b1;
    end
  end

  assign zero = loaded && (syndrome == '0);

  // decode: row selects
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_read
    logic [LANES-1:0] selected;

    always_comb begin
      selected = '0;
      for (int row = 0; row < ROWS; row++) begin
        selected |= syndrome[row] & {LANES{read_valid[pair] && (read_row[pair] == ROW_W'(row))}};
      end
    end

    assign read_data[pair] = replicate(selected, z_sel);
  end

  always_comb begin
    count_data = '0;
    for (int row = 0; row < ROWS; row++) begin
      count_data |= syndrome[row] & {LANES{count_row == ROW_W'(row)}};
    end
  end

  // build sequence
  // the build is held from the cycle after its last word lands
  assign build_busy = (build_state != BUILD_IDLE);
  assign build_held = (build_state == BUILD_HELD);
  assign build_clear = build_start && (build_state == BUILD_IDLE);
  assign build_drained = !issue_more && !b1_valid && !b2_valid && !b3_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_state <= BUILD_IDLE;
    end else begin
      case (build_state)
        BUILD_IDLE: begin
          if (build_start) begin
            build_state <= BUILD_RUN;
          end
        end
        BUILD_RUN: begin
          if (build_drained) begin
            build_state <= BUILD_HELD;
          end
        end
        BUILD_HELD: begin
          if (load) begin
            build_state <= BUILD_IDLE;
          end
        end
        default: begin
          build_state <= BUILD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (build_clear) begin
      build_z_sel <= build_header.z_sel;
      build_words <= INDEX_W'(build_header.hard_words);
    end
  end

  // build issue, one hard-list word per cycle
  // a word whose column is not loaded yet waits in b2, and the word read behind it is read again
  assign advance = !b2_valid || proceed;
  assign issue_more = (build_state == BUILD_RUN) && (issue_index != build_words);
  assign issue = issue_more && advance;
  assign cache_read = issue;
  assign cache_address = CACHE_ADDR_W'(issue_index);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_index <= '0;
      b1_valid    <= 1'b0;
      b2_valid    <= 1'b0;
      b3_valid    <= 1'b0;
      b4_valid    <= 1'b0;
    end else begin
      if (build_clear) begin
        issue_index <= '0;
      end else if (issue) begin
        issue_index <= issue_index + 1'b1;
      end else if (!advance && b1_valid) begin
        issue_index <= b1_index;
      end
      b1_valid <= issue;
      if (advance) begin
        b2_valid <= b1_valid;
      end
      b3_valid <= b2_valid && proceed;
      b4_valid <= b3_valid;
    end
  end

  always_ff @(posedge clk) begin
    b1_index <= issue_index;
  end

  // longest column, counted as each word moves into b2, so a word read again counts once
  assign build_run_next = (build_run == COLUMN_WORDS_W'(MAX_COLUMN_WORDS)) ? build_run :
      build_run + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_run          <= '0;
      build_column_words <= COLUMN_WORDS_W'(1);
    end else if (build_clear) begin
      build_run          <= '0;
      build_column_words <= COLUMN_WORDS_W'(1);
    end else if (advance && b1_valid) begin
      build_run <= cache_word.last_of_column ? '0 : build_run_next;
      if (build_run_next > build_column_words) begin
        build_column_words <= build_run_next;
      end
    end
  end

  // b1: word address and lane group of the column
  always_comb begin
    case (build_z_sel)
      Z_64: begin
        word_address = CW_ADDR_W'(cache_word.column >> 3);
        word_bank    = cache_word.column[2:0];
      end
      Z_128: begin
        word_address = CW_ADDR_W'(cache_word.column >> 2);
        word_bank    = {cache_word.column[1:0], 1'b0};
      end
      default: begin
        word_address = CW_ADDR_W'(cache_word.column >> 1);
        word_bank    = {cache_word.column[0], 2'b00};
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      b2_circ    <= cache_word.circ;
      b2_address <= word_address;
      b2_bank    <= word_bank;
    end
  end

  // b2: a column past the loaded words waits while the load goes on, and reads as zeros after it
  assign b2_in_range = ({1'b0, b2_address} < build_available);
  assign proceed = b2_in_range || !build_loading;
  assign y_read = b2_valid && b2_in_range;
  assign y_read_address = b2_address;

  always_ff @(posedge clk) begin
    b3_in_range <= b2_in_range;
    b3_bank     <= b2_bank;
    for (int pair = 0; pair < PAIRS; pair++) begin
      b3_shift[pair] <= b2_circ[pair].shift;
      for (int row = 0; row < ROWS; row++) begin
        b3_hits[pair][row] <= b2_circ[pair].valid && (b2_circ[pair].row == ROW_W'(row));
      end
    end
  end

  // b3: lanes of the column, copied to period Z
  always_comb begin
    logic [LANES-1:0] lanes;
    for (int group = 0; group < LANES / BANK_W; group++) begin
      logic [BANK_IDX_W-1:0] bank;
      bank = b3_bank + BANK_IDX_W'(group);
      lanes[group*BANK_W+:BANK_W] = y_word[bank*BANK_W+:BANK_W];
    end
    column_lanes = replicate(lanes & build_lanes & {LANES{b3_in_range}}, build_z_sel);
  end

  always_ff @(posedge clk) begin
    b4_lanes <= column_lanes;
    b4_shift <= b3_shift;
    b4_hits  <= b3_hits;
  end

  // b4: each circulant of the word turns the column into the order of its row
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_build_rotate
    logic [LANES-1:0] rotated;

    kyl_hard_rotate #(
        .WIDTH(LANES),
        .UP   (1'b0)
    ) u_rotate (
        .data_in (b4_lanes),
        .amount  (b4_shift[pair]),
        .data_out(rotated)
    );

    assign build_rotated[pair] = rotated & build_lanes;
    assign build_hits[pair] = b4_hits[pair] & {ROWS{b4_valid}};
  end

  // b4: landing on the spare rows
  // rows of a column are distinct in a valid list, so the circulants of a row are ORed, not XORed
  for (genvar row = 0; row < ROWS; row++) begin : g_spare
    logic [LANES-1:0] spare_landing;

    always_comb begin
      spare_landing = '0;
      for (int pair = 0; pair < PAIRS; pair++) begin
        spare_landing |= build_rotated[pair] & {LANES{build_hits[pair][row]}};
      end
    end

    always_ff @(posedge clk) begin
      if (build_clear) begin
        spare[row] <= '0;
      end else begin
        spare[row] <= spare[row] ^ spare_landing;
      end
    end
  end

`ifndef SYNTHESIS
  // decode
  assert property (@(posedge clk) disable iff (!rst_n)
    loaded |-> ((syndrome & {ROWS{~active_lanes}}) == '0))
  else $error("kyl_hard_syndrome: check bit set above Z");
  assert property (@(posedge clk) disable iff (!rst_n) load |-> !land_valid)
  else $error("kyl_hard_syndrome: landing in the cycle of a load");
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> loaded)
  else $error("kyl_hard_syndrome: landing before the first load");

  // build
  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> !build_busy)
  else $error("kyl_hard_syndrome: build started while another is under way or held");
  assert property (@(posedge clk) disable iff (!rst_n) load |-> build_held)
  else $error("kyl_hard_syndrome: decode loaded a syndrome that was not built");
  assert property (@(posedge clk) disable iff (!rst_n)
    (build_state != BUILD_RUN) |-> !b1_valid && !b2_valid && !b3_valid && !b4_valid)
  else $error("kyl_hard_syndrome: build word in flight outside a build");
  assert property (@(posedge clk) disable iff (!rst_n) b2_valid && !proceed |=> b2_valid && $stable(
      b2_circ
  ) && $stable(
      b2_address
  ))
  else $error("kyl_hard_syndrome: waiting build word lost");
  assert property (@(posedge clk) disable iff (!rst_n) y_read |->
      ({1'b0, y_read_address} < build_available))
  else $error("kyl_hard_syndrome: read bits read before they were loaded");
  assert property (@(posedge clk) disable iff (!rst_n)
    (build_column_words != '0) && (build_column_words <= COLUMN_WORDS_W'(MAX_COLUMN_WORDS)))
  else $error("kyl_hard_syndrome: longest column out of range");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load, land_valid, build_start, build_state, issue}
  ))
  else $error("kyl_hard_syndrome: unknown control input");
`endif

endmodule
