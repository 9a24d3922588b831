package kyl_hard_pkg;

  import kyl_pkg::*;

  // datapath sizes
  localparam int unsigned LANES = MAX_Z;
  localparam int unsigned ROWS = MAX_MB;
  localparam int unsigned PAIRS = 4;
  localparam int unsigned MIN_Z = 64;
  localparam int unsigned BANK_W = MIN_Z;
  localparam int unsigned BANKS = BEAT_W / BANK_W;
  localparam int unsigned BANK_IDX_W = $clog2(BANKS);
  localparam int unsigned CW_WORDS = SLOT_BEATS;
  localparam int unsigned CW_ADDR_W = BEAT_IDX_W;
  localparam int unsigned CACHE_WORDS = MAX_HARD_WORDS;
  localparam int unsigned CACHE_ADDR_W = $clog2(CACHE_WORDS);
  localparam int unsigned HARD_WORD_W = $bits(kyl_hard_word_t);

  // a column of up to ROWS circulants takes at most this many hard-list words
  localparam int unsigned MAX_COLUMN_WORDS = ROWS / PAIRS;
  localparam int unsigned COLUMN_WORDS_W = $clog2(MAX_COLUMN_WORDS + 1);
  typedef logic [COLUMN_WORDS_W-1:0] column_words_t;

  // flips land HARD_D + K - 1 steps after their word, K the words of the longest column
  localparam int unsigned MAX_LAND_DELAY = HARD_D + MAX_COLUMN_WORDS - 1;
  localparam int unsigned LAND_DELAY_W = $clog2(MAX_LAND_DELAY + 1);

  // unsatisfied count saturates at 15, energy adds a 3-bit weight
  localparam int unsigned COUNT_W = THRESH_W;
  localparam int unsigned ENERGY_W = COUNT_W + 1;

  // lanes below Z
  function automatic logic [LANES-1:0] lane_mask(z_sel_e sel);
    case (sel)
      Z_64: return LANES'({MIN_Z{1'b1}});
      Z_128: return LANES'({2 * MIN_Z{1'b1}});
      default: return '1;
    endcase
  endfunction

  // copies of the low Z lanes across all lanes, so a rotation of the whole vector is one mod Z
  function automatic logic [LANES-1:0] replicate(logic [LANES-1:0] value, z_sel_e sel);
    case (sel)
      Z_64: return {(LANES / MIN_Z) {value[MIN_Z-1:0]}};
      Z_128: return {(LANES / (2 * MIN_Z)) {value[2*MIN_Z-1:0]}};
      default: return value;
    endcase
  endfunction

endpackage
