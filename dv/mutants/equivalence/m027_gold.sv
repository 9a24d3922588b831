module m027_flips #(
    parameter int unsigned LANES = 256,
    parameter int unsigned BEAT_W = 512,
    parameter int unsigned BANK_W = 64,
    parameter int unsigned COL_W = 8,
    parameter int unsigned CW_ADDR_W = 7,
    parameter int unsigned COUNT_W = 4,
    parameter int unsigned THRESH_W = 4,
    parameter int unsigned WEIGHT_W = 3,
    localparam int unsigned BANK_IDX_W = $clog2(BEAT_W / BANK_W),
    localparam int unsigned ENERGY_W = COUNT_W + 1
) (
    input  logic [         1:0]              z_sel,
    input  logic [   COL_W-1:0]              nb,
    input  logic [   COL_W-1:0]              column,
    input  logic [  BEAT_W-1:0]              y_word,
    input  logic [   LANES-1:0]              x_current,
    input  logic [   LANES-1:0][COUNT_W-1:0] count_sum,
    input  logic [WEIGHT_W-1:0]              bf_weight,
    input  logic [THRESH_W-1:0]              threshold,
    output logic [   LANES-1:0]              column_flips
);

  logic [ CW_ADDR_W-1:0] address;
  logic [BANK_IDX_W-1:0] bank;
  logic [   CW_ADDR_W:0] beats;
  logic                  in_range;
  logic [     LANES-1:0] active_lanes;
  logic [     LANES-1:0] y_lanes;
  logic [     LANES-1:0] flips;

  // s2: word address and lane group of the column
  always_comb begin
    case (z_sel)
      2'd0: begin
        address = CW_ADDR_W'(column >> 3);
        bank    = column[2:0];
      end
      2'd1: begin
        address = CW_ADDR_W'(column >> 2);
        bank    = {column[1:0], 1'b0};
      end
      default: begin
        address = CW_ADDR_W'(column >> 1);
        bank    = {column[0], 2'b00};
      end
    endcase
  end

  // load length, which the core checks against the profile when a decode starts
  always_comb begin
    case (z_sel)
      2'd0: beats = (CW_ADDR_W + 1)'(({1'b0, nb} + 9'd7) >> 3);
      2'd1: beats = (CW_ADDR_W + 1)'(({1'b0, nb} + 9'd3) >> 2);
      default: beats = (CW_ADDR_W + 1)'(({1'b0, nb} + 9'd1) >> 1);
    endcase
  end

  assign in_range = ({1'b0, address} < beats);

  always_comb begin
    case (z_sel)
      2'd0: active_lanes = LANES'({BANK_W{1'b1}});
      2'd1: active_lanes = LANES'({2 * BANK_W{1'b1}});
      default: active_lanes = '1;
    endcase
  end

  // s3: read bits of the column
  always_comb begin
    for (int group = 0; group < LANES / BANK_W; group++) begin
      logic [BANK_IDX_W-1:0] word_bank;
      word_bank = bank + BANK_IDX_W'(group);
      y_lanes[group*BANK_W+:BANK_W] = y_word[word_bank*BANK_W+:BANK_W];
    end
    y_lanes &= active_lanes & {LANES{in_range}};
  end

  // s4: energy and flips
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ENERGY_W-1:0] energy;
      energy = ENERGY_W'(count_sum[lane]);
      if (x_current[lane] != y_lanes[lane]) begin
        energy += ENERGY_W'(bf_weight);
      end
      flips[lane] = (energy >= ENERGY_W'(threshold));
    end
    flips &= active_lanes;
  end

  // a list that follows the list rules names no column at or past nb
  assign column_flips = (column < nb) ? flips : '0;

endmodule
