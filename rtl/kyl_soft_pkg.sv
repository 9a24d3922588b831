package kyl_soft_pkg;

  import kyl_pkg::*;

  // datapath sizes
  localparam int unsigned LANES = MAX_Z;
  localparam int unsigned MIN_Z = 64;
  localparam int unsigned CONTEXTS = 2;
  localparam int unsigned CTX_W = 1;
  localparam int unsigned POST_W = 7;
  localparam int unsigned MAG_W = 5;
  localparam int unsigned POS_W = 8;
  localparam int unsigned LAYER_W = 5;
  localparam int unsigned INDEX_W = $clog2(MAX_CIRC);
  localparam int unsigned COUNT_W = INDEX_W + 1;
  localparam int unsigned COLUMN_SLOTS = 2 ** COL_W;

  // a layer is closed at this many circulants, so the q buffer always holds a whole layer
  localparam int unsigned MAX_LAYER_EDGES = 192;

  // saturation limits
  localparam int unsigned POST_MAX = 63;

  // messages stop at half the posterior range, so one message never turns a saturated posterior
  localparam int unsigned MAG_MAX = 31;

  // schedule cache: four entries a word, words 0 and 1 also held in flops
  localparam int unsigned ENTRIES = 4;
  localparam int unsigned ENTRY_W = $bits(kyl_soft_entry_t);
  localparam int unsigned LIST_W = ENTRIES * ENTRY_W;
  localparam int unsigned LIST_WORDS = MAX_CIRC / ENTRIES;
  localparam int unsigned LIST_ADDR_W = $clog2(LIST_WORDS);

  // posterior and decision memories, one of each per context
  localparam int unsigned POST_ADDR_W = $clog2(MAX_NB);
  localparam int unsigned X_BANKS = 2;
  localparam int unsigned WORD_BANKS = 2;
  localparam int unsigned X_DEPTH = MAX_NB / X_BANKS;
  localparam int unsigned X_ADDR_W = $clog2(X_DEPTH);

  // a posterior or q buffer row is held in four groups of 64 lanes, each with its own write
  // controls, so a control register drives at most 14 macros
  localparam int unsigned MEMORY_GROUPS = 4;
  localparam int unsigned GROUP_LANES = LANES / MEMORY_GROUPS;
  localparam int unsigned GROUP_POST_W = GROUP_LANES * POST_W;

  // message memories, both contexts in one array with the context as the top address bit
  localparam int unsigned SIGN_DEPTH = CONTEXTS * MAX_CIRC;
  localparam int unsigned RECORD_DEPTH = CONTEXTS * (2 ** LAYER_W);

  // q buffer between the check stage and the update stage
  localparam int unsigned QBUF_DEPTH = 256;
  localparam int unsigned QBUF_ADDR_W = $clog2(QBUF_DEPTH);

  typedef logic [LANES-1:0][POST_W-1:0] post_vec_t;
  typedef logic [LANES-1:0][MAG_W-1:0] mag_vec_t;
  typedef logic [LANES-1:0][POS_W-1:0] pos_vec_t;
  typedef logic [LANES-1:0] lane_vec_t;
  typedef logic [LIST_W-1:0] list_word_t;

  // check record of one layer: magnitudes after the offset and the position of m1
  typedef struct packed {
    mag_vec_t lowest;
    mag_vec_t second;
    pos_vec_t position;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  // q buffer entry in check order
  typedef struct packed {post_vec_t q;} qbuf_data_t;

  // circulant in flight
  typedef struct packed {
    logic [COL_W-1:0]   column;
    logic [SHIFT_W-1:0] shift;
    logic [POS_W-1:0]   position;
    logic [INDEX_W-1:0] index;
  } circ_t;

  typedef enum logic {
    PASS_DECODE = 1'b0,
    PASS_COUNT  = 1'b1
  } pass_e;

  // lanes below Z
  function automatic lane_vec_t lane_mask(z_sel_e sel);
    case (sel)
      Z_64: return LANES'({MIN_Z{1'b1}});
      Z_128: return LANES'({2 * MIN_Z{1'b1}});
      default: return '1;
    endcase
  endfunction

endpackage
