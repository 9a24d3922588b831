module kyl_track_update
  import kyl_pkg::*;
#(
    parameter int unsigned GROUPS = NUM_GROUPS,
    parameter type lvl_t = kyl_level_update_t,
    localparam int unsigned INDEX_W = $clog2(GROUPS)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic   [GROUPS-1:0] mark,
    input  level_t [GROUPS-1:0] group_shift,
    output logic                lvl_valid,
    input  logic                lvl_ready,
    output lvl_t                lvl_data
);

  // two levels: blocks of BLOCK groups, and the blocks
  localparam int unsigned BLOCK_W = INDEX_W / 2;
  localparam int unsigned BLOCK = 2 ** BLOCK_W;
  localparam int unsigned BLOCKS_W = INDEX_W - BLOCK_W;
  localparam int unsigned BLOCKS = 2 ** BLOCKS_W;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BLOCK_W-1:0] offset_t;
  typedef logic [BLOCKS_W-1:0] block_t;

  typedef struct packed {
    logic    found;
    offset_t offset;
  } block_pick_t;

  typedef struct packed {
    logic   found;
    block_t block;
  } pick_t;

  if (GROUPS < 4 || (GROUPS & (GROUPS - 1)) != 0) begin : g_bad_groups
    $error("kyl_track_update: GROUPS must be a power of two of at least 4");
  end

  // lowest set bit, as a tree of pairs
  function automatic block_pick_t lowest_in_block(input logic [BLOCK-1:0] bits);
    logic    [BLOCK-1:0] found;
    offset_t [BLOCK-1:0] offset;
    found  = bits;
    offset = '0;
    for (int level = 0; level < int'(BLOCK_W); level++) begin
      for (int node = 0; node < int'(BLOCK >> (level + 1)); node++) begin
        offset[node] = found[2*node] ? offset[2*node] :
            (offset[2*node+1] | (offset_t'(1) << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return '{found: found[0], offset: offset[0]};
  endfunction

  function automatic pick_t lowest_block(input logic [BLOCKS-1:0] bits);
    logic   [BLOCKS-1:0] found;
    block_t [BLOCKS-1:0] block;
    found = bits;
    block = '0;
    for (int level = 0; level < int'(BLOCKS_W); level++) begin
      for (int node = 0; node < int'(BLOCKS >> (level + 1)); node++) begin
        block[node] = found[2*node] ? block[2*node] : (block[2*node+1] | (block_t'(1) << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return '{found: found[0], block: block[0]};
  endfunction

  // Round robin over the dirty marks. The pointer is kept decoded, as the offsets of its block
  // at or after it, its block and the blocks after it, so that the search starts at flops and the
  // next decode is chosen per block beside the choice of the block.
  logic [GROUPS-1:0] dirty;
  logic [ BLOCK-1:0] from_pointer;
  logic [BLOCKS-1:0] at_pointer;
  logic [BLOCKS-1:0] past_pointer;

  // In every block the candidate and its shift are found beside the choice of the block. The
  // pointer's block offers its first group at or after the pointer when it has one, and its
  // first group otherwise, which only the wrapped search can choose.
  block_pick_t [BLOCKS-1:0]            block_first;
  block_pick_t [BLOCKS-1:0]            block_ahead;
  offset_t     [BLOCKS-1:0]            candidate;
  logic        [BLOCKS-1:0][BLOCK-1:0] candidate_onehot;
  level_t      [BLOCKS-1:0]            candidate_shift;
  logic        [BLOCKS-1:0]            candidate_last;
  logic        [BLOCKS-1:0][BLOCK-1:0] candidate_after;
  logic        [BLOCKS-1:0]            block_dirty;
  logic        [BLOCKS-1:0]            block_later;

  for (genvar b = 0; b < int'(BLOCKS); b++) begin : g_block
    logic   [BLOCK-1:0] marks;
    level_t [BLOCK-1:0] shifts;

    assign marks = dirty[b*BLOCK+:BLOCK];
    assign shifts = group_shift[b*BLOCK+:BLOCK];
    assign block_first[b] = lowest_in_block(marks);
    assign block_ahead[b] = lowest_in_block(marks & from_pointer);
    assign candidate[b] = (at_pointer[b] && block_ahead[b].found) ?
        block_ahead[b].offset : block_first[b].offset;
    assign candidate_shift[b] = shifts[candidate[b]];
    assign block_dirty[b] = block_first[b].found;
    assign block_later[b] = past_pointer[b] ? block_first[b].found :
        (at_pointer[b] && block_ahead[b].found);

    // offsets after the candidate, every offset when the pointer moves on to the next block
    assign candidate_last[b] = (candidate[b] == offset_t'(BLOCK - 1));

    always_comb begin
      for (int i = 0; i < int'(BLOCK); i++) begin
        candidate_onehot[b][i] = (candidate[b] == offset_t'(i));
        candidate_after[b][i]  = candidate_last[b] || (offset_t'(i) > candidate[b]);
      end
    end
  end

  pick_t              ahead;
  pick_t              first;
  pick_t              pick;
  index_t             pick_index;
  logic               offer;
  logic  [BLOCKS-1:0] pick_block;
  logic  [BLOCKS-1:0] pick_past;
  logic  [BLOCKS-1:0] next_block;
  logic  [BLOCKS-1:0] next_past;

  assign ahead = lowest_block(block_later);
  assign first = lowest_block(block_dirty);
  assign pick = ahead.found ? ahead : first;
  assign pick_index = {pick.block, candidate[pick.block]};
  assign offer = pick.found && (!lvl_valid || lvl_ready);

  // the pointer after the pick, in its block or at the start of the next one
  always_comb begin
    for (int b = 0; b < int'(BLOCKS); b++) begin
      pick_block[b] = (pick.block == block_t'(b));
      pick_past[b]  = (block_t'(b) > pick.block);
      next_block[b] = (block_t'(b) == block_t'(pick.block + 1'b1));
      next_past[b]  = (block_t'(b) > block_t'(pick.block + 1'b1));
    end
  end

  // A mark in the cycle of an offer of the same group wins over the clear, so a change at the
  // end of that cycle is sent again after the offer that carries the older shift.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty <= '1;
    end else begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        dirty[g] <= mark[g] || (dirty[g] && !(offer && pick_block[g/BLOCK] &&
                                              candidate_onehot[g/BLOCK][g%BLOCK]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      from_pointer <= '1;
      at_pointer   <= BLOCKS'(1);
      past_pointer <= ~BLOCKS'(1);
      lvl_valid    <= 1'b0;
      lvl_data     <= '0;
    end else begin
      lvl_valid <= offer || (lvl_valid && !lvl_ready);
      if (offer) begin
        from_pointer   <= candidate_after[pick.block];
        at_pointer     <= candidate_last[pick.block] ? next_block : pick_block;
        past_pointer   <= candidate_last[pick.block] ? next_past : pick_past;
        lvl_data.group <= group_t'(pick_index);
        lvl_data.shift <= candidate_shift[pick.block];
      end
    end
  end

`ifndef SYNTHESIS
  // the pointer as an index, and its decode against the registers
  index_t  pointer;
  block_t  pointer_block;
  offset_t pointer_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (offer) begin
      pointer <= pick_index + 1'b1;
    end
  end

  assign pointer_block  = pointer[INDEX_W-1:BLOCK_W];
  assign pointer_offset = pointer[BLOCK_W-1:0];

  logic [ BLOCK-1:0] from_expected;
  logic [BLOCKS-1:0] at_expected;
  logic [BLOCKS-1:0] past_expected;

  always_comb begin
    for (int i = 0; i < int'(BLOCK); i++) begin
      from_expected[i] = (offset_t'(i) >= pointer_offset);
    end
    for (int b = 0; b < int'(BLOCKS); b++) begin
      at_expected[b]   = (block_t'(b) == pointer_block);
      past_expected[b] = (block_t'(b) > pointer_block);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    (from_pointer == from_expected) && (at_pointer == at_expected) &&
    (past_pointer == past_expected))
  else $error("kyl_track_update: decoded pointer differs from pointer %0d", pointer);

  // an offer waits unchanged for lvl_ready
  logic offer_waited;
  lvl_t offer_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_waited <= 1'b0;
      offer_held   <= '0;
    end else begin
      offer_waited <= lvl_valid && !lvl_ready;
      offer_held   <= lvl_data;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    !offer_waited || (lvl_valid && (lvl_data == offer_held)))
  else $error("kyl_track_update: offer changed or dropped while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) pick.found == (dirty != '0))
  else $error("kyl_track_update: dirty group not found");
  assert property (@(posedge clk) disable iff (!rst_n) !pick.found || dirty[pick_index])
  else $error("kyl_track_update: offer of a group that is not dirty");
  assert property (@(posedge clk) disable iff (!rst_n)
    !pick.found || (candidate_shift[pick.block] == group_shift[pick_index]))
  else $error("kyl_track_update: offer of group %0d with another group's shift", pick_index);

  // no dirty group lies between the pointer and the pick, counting round the end
  logic [GROUPS-1:0] after_pointer;
  logic [GROUPS-1:0] below_pick;
  logic [GROUPS-1:0] passed_over;

  assign after_pointer = ~((GROUPS'(1) << pointer) - 1'b1);
  assign below_pick = (GROUPS'(1) << pick_index) - 1'b1;
  assign passed_over = (pick_index >= pointer) ? (after_pointer & below_pick) :
      (after_pointer | below_pick);

  assert property (@(posedge clk) disable iff (!rst_n) !pick.found || ((dirty & passed_over) == '0))
  else $error("kyl_track_update: a dirty group was passed over");

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n)
    lvl_valid && !lvl_ready |=> lvl_valid && $stable(
      lvl_data
  ))
  else $error("kyl_track_update: offer changed or dropped while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lvl_ready, mark}))
  else $error("kyl_track_update: unknown input");
`endif
`endif

endmodule
