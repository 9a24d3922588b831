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

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic   found;
    index_t index;
  } pick_t;

  if (GROUPS < 2 || (GROUPS & (GROUPS - 1)) != 0) begin : g_bad_groups
    $error("kyl_track_update: GROUPS must be a power of two of at least 2");
  end

  // lowest set bit, as a tree of pairs
  function automatic pick_t lowest(input logic [GROUPS-1:0] bits);
    logic   [GROUPS-1:0] found;
    index_t [GROUPS-1:0] index;
    found = bits;
    index = '0;
    for (int level = 0; level < int'(INDEX_W); level++) begin
      for (int node = 0; node < int'(GROUPS >> (level + 1)); node++) begin
        index[node] = found[2*node] ? index[2*node] : (index[2*node+1] | (index_t'(1) << level));
        found[node] = found[2*node] || found[2*node+1];
      end
    end
    return '{found: found[0], index: index[0]};
  endfunction

  // round robin over the dirty marks
  logic   [GROUPS-1:0] dirty;
  logic   [GROUPS-1:0] after_pointer;
  index_t              pointer;
  pick_t               ahead;
  pick_t               first;
  pick_t               pick;
  logic                offer;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      after_pointer[g] = (index_t'(g) >= pointer);
    end
  end

  assign ahead = lowest(dirty & after_pointer);
  assign first = lowest(dirty);
  assign pick  = ahead.found ? ahead : first;
  assign offer = pick.found && (!lvl_valid || lvl_ready);

  // A mark in the cycle of an offer of the same group wins over the clear, so a change at the
  // end of that cycle is sent again after the offer that carries the older shift.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty <= '1;
    end else begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        dirty[g] <= mark[g] || (dirty[g] && !(offer && (pick.index == index_t'(g))));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer   <= '0;
      lvl_valid <= 1'b0;
      lvl_data  <= '0;
    end else begin
      lvl_valid <= offer || (lvl_valid && !lvl_ready);
      if (offer) begin
        pointer        <= pick.index + 1'b1;
        lvl_data.group <= group_t'(pick.index);
        lvl_data.shift <= group_shift[pick.index];
      end
    end
  end

`ifndef SYNTHESIS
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

  // level-update handshake
  assert property (@(posedge clk) disable iff (!rst_n)
    lvl_valid && !lvl_ready |=> lvl_valid && $stable(
      lvl_data
  ))
  else $error("kyl_track_update: offer changed or dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    !offer_waited || (lvl_valid && (lvl_data == offer_held)))
  else $error("kyl_track_update: offer changed or dropped while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) pick.found == (dirty != '0))
  else $error("kyl_track_update: dirty group not found");
  assert property (@(posedge clk) disable iff (!rst_n) !pick.found || dirty[pick.index])
  else $error("kyl_track_update: offer of a group that is not dirty");

  // no dirty group lies between the pointer and the pick, counting round the end
  logic [GROUPS-1:0] below_pick;
  logic [GROUPS-1:0] passed_over;

  assign below_pick = (GROUPS'(1) << pick.index) - 1'b1;
  assign passed_over = (pick.index >= pointer) ? (after_pointer & below_pick) :
      (after_pointer | below_pick);

  assert property (@(posedge clk) disable iff (!rst_n) !pick.found || ((dirty & passed_over) == '0))
  else $error("kyl_track_update: a dirty group was passed over");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({lvl_ready, mark}))
  else $error("kyl_track_update: unknown input");
`endif

endmodule
