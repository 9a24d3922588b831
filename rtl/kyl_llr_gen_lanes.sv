module kyl_llr_gen_lanes
  import kyl_pkg::*;
#(
    localparam int unsigned SENSES = 3
) (
    input logic clk,
    input logic rst_n,

    // settings of the load, held from start to its last column
    input logic                             start,
    input z_sel_e                           z_sel,
    input logic      [COL_W-1:0]            last_column,
    input logic                             three_sense,
    input logic      [      1:0][LLR_W-1:0] one_sense_llr,
    input logic      [      7:0][LLR_W-1:0] three_sense_llr,
    input logic                             flush,
    input soft_idx_t                        core,

    // head words of the sensings, popped together
    input  logic               word_valid,
    input  beat_t [SENSES-1:0] words,
    output logic               word_pop,

    // one block column a cycle, offered to the load's core alone
    output logic                           column_valid,
    output logic [NUM_SOFT-1:0]            column_offer,
    input  logic                           column_ready,
    output logic [   COL_W-1:0]            column,
    output logic [   MAX_Z-1:0][LLR_W-1:0] column_llr,
    output logic                           column_last
);

  typedef logic [SENSES-1:0][MAX_Z-1:0] sense_bits_t;

  // column counter
  logic                               pick_active;
  logic        [COL_W-1:0]            pick_column;
  logic                               pick_fire;
  logic                               pick_last;
  logic                               pick_word_end;
  sense_bits_t                        pick_bits;

  // stage a, bits of one column
  logic                               a_valid;
  logic                               a_move;
  logic                               a_free;
  sense_bits_t                        a_bits;
  logic        [COL_W-1:0]            a_column;
  logic                               a_last;

  // stage b, mapped column
  logic                               b_take;
  logic                               b_free;
  logic        [MAX_Z-1:0][LLR_W-1:0] b_next;
  logic        [MAX_Z-1:0]            lane_used;

  assign b_take = column_valid && column_ready;
  assign b_free = !column_valid || b_take;
  assign a_move = a_valid && b_free && !flush;
  assign a_free = !a_valid || a_move;
  assign pick_fire = pick_active && word_valid && a_free && !flush;
  assign pick_last = (pick_column == last_column);

  // a word holds 512 / Z columns, so the column's low bits pick its chunk
  always_comb begin
    case (z_sel)
      Z_64:    pick_word_end = (pick_column[2:0] == 3'd7);
      Z_128:   pick_word_end = (pick_column[1:0] == 2'd3);
      default: pick_word_end = pick_column[0];
    endcase
  end

  assign word_pop = pick_fire && (pick_word_end || pick_last);

  always_comb begin
    for (int s = 0; s < SENSES; s++) begin
      case (z_sel)
        Z_64:    pick_bits[s] = MAX_Z'(words[s][pick_column[2:0]*64+:64]);
        Z_128:   pick_bits[s] = MAX_Z'(words[s][pick_column[1:0]*128+:128]);
        default: pick_bits[s] = words[s][pick_column[0]*256+:256];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_active <= 1'b0;
      pick_column <= '0;
    end else if (start) begin
      pick_active <= 1'b1;
      pick_column <= '0;
    end else begin
      // the later if wins, with no else-if, so the equivalence reference has no unknown default
      if (pick_fire) begin
        pick_active <= !pick_last;
        pick_column <= pick_column + 1'b1;
      end
      if (flush) begin
        pick_active <= 1'b0;
      end
    end
  end

  // stage a
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else if (flush) begin
      a_valid <= 1'b0;
    end else if (a_free) begin
      a_valid <= pick_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_fire) begin
      a_bits   <= pick_bits;
      a_column <= pick_column;
      a_last   <= pick_last;
    end
  end

  // stage b, lanes at and above Z carry zero
  always_comb begin
    for (int l = 0; l < MAX_Z; l++) begin
      lane_used[l] = (z_sel == Z_256) || (l < 64) || ((z_sel == Z_128) && (l < 128));
    end
  end

  always_comb begin
    for (int l = 0; l < MAX_Z; l++) begin
      if (!lane_used[l]) begin
        b_next[l] = '0;
      end else if (three_sense) begin
        b_next[l] = three_sense_llr[{a_bits[2][l], a_bits[1][l], a_bits[0][l]}];
      end else begin
        b_next[l] = one_sense_llr[a_bits[0][l]];
      end
    end
  end

  // a column once offered stays until taken, even through a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_valid <= 1'b0;
    end else if (b_free) begin
      column_valid <= a_move;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_offer <= '0;
    end else if (b_free) begin
      for (int c = 0; c < NUM_SOFT; c++) begin
        column_offer[c] <= a_move && (core == soft_idx_t'(c));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_move) begin
      column_llr  <= b_next;
      column      <= a_column;
      column_last <= a_last;
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_column_held :
  assert property (column_valid && !column_ready |=> column_valid && $stable(
      {column, column_llr, column_last}
  ));

  a_start_empty :
  assert property (start |-> !pick_active && !a_valid && !column_valid);

  a_columns_in_order :
  assert property (b_take && !column_last |=> !column_valid || (column == $past(column) + 1'b1));

  a_last_column :
  assert property (column_valid |-> column_last == (column == last_column));

  a_offer_to_core :
  assert property (column_offer == (column_valid ? (NUM_SOFT'(1) << core) : '0));
`endif

endmodule
