module kyl_soft_issue
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pass start, from a context's cache
    input  logic                     start,
    input  pass_e                    start_kind,
    input  logic       [  CTX_W-1:0] start_ctx,
    input  logic       [COUNT_W-1:0] start_count,
    input  list_word_t               start_first_word,
    input  list_word_t               start_second_word,
    output logic                     active,

    // list words past the first two
    output logic                         list_read,
    output logic       [      CTX_W-1:0] list_read_ctx,
    output logic       [LIST_ADDR_W-1:0] list_read_address,
    input  list_word_t                   list_word,

    // write-back of a column
    input logic             clear,
    input logic [COL_W-1:0] clear_column,

    // one circulant a cycle
    output logic                issue_valid,
    output circ_t               issue_circ,
    output logic                issue_first,
    output logic                issue_last,
    output logic  [LAYER_W-1:0] issue_layer
);

  localparam int unsigned FBUSY_W = POS_W;
  localparam logic [POS_W-1:0] LAYER_LAST_POS = POS_W'(MAX_LAYER_EDGES - 1);

  pass_e                              kind;
  logic            [       CTX_W-1:0] ctx;
  logic            [     INDEX_W-1:0] index;
  logic            [     INDEX_W-1:0] last_index;
  logic            [       POS_W-1:0] position;
  logic            [     LAYER_W-1:0] layer;
  list_word_t                         word_now;
  list_word_t                         word_next;
  logic                               refill;
  logic            [       COL_W-1:0] entry_column;
  logic            [     SHIFT_W-1:0] entry_shift;
  logic                               entry_last;
  logic            [     FBUSY_W-1:0] fbusy;
  logic            [COLUMN_SLOTS-1:0] pending;
  logic            [COLUMN_SLOTS-1:0] marked;
  logic            [COLUMN_SLOTS-1:0] set_mask;
  logic            [COLUMN_SLOTS-1:0] clear_mask;
  logic                               decode;
  logic                               own_mark;
  logic                               hazard;
  logic                               hold_last;
  logic                               crossing;

  // following entry
  logic            [     INDEX_W-1:0] next_index;
  logic            [       POS_W-1:0] next_position;
  kyl_soft_entry_t                    next_entry;
  kyl_soft_entry_t                    start_entry;

  assign decode = (kind == PASS_DECODE);
  assign start_entry = kyl_soft_entry_t'(start_first_word[ENTRY_W-1:0]);

  // a column written back by an earlier layer and not yet landed stalls the read, unless this
  // layer has read it already; the marks turn over only as a layer's first circulant issues, so
  // they are the previous layer's until then and never excuse that circulant
  assign own_mark = (position != '0) && marked[entry_column];
  assign hazard = decode && pending[entry_column] && !own_mark;

  // the update stage holds one layer record, so a layer may close only once the last one is used
  assign hold_last = decode && entry_last && (fbusy != '0);

  assign issue_valid = active && !hazard && !hold_last;
  assign issue_circ.column = entry_column;
  assign issue_circ.shift = entry_shift;
  assign issue_circ.position = position;
  assign issue_circ.index = index;
  assign issue_first = (position == '0);
  assign issue_last = entry_last;
  assign issue_layer = layer;

  // next entry from the word in hand or the one after it
  assign crossing = (index[1:0] == 2'd3);
  assign next_index = index + 1'b1;
  assign next_position = entry_last ? '0 : position + 1'b1;

  always_comb begin
    if (crossing) begin
      next_entry = kyl_soft_entry_t'(word_next[ENTRY_W-1:0]);
    end else begin
      next_entry = kyl_soft_entry_t'(word_now[next_index[1:0]*ENTRY_W+:ENTRY_W]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= 1'b0;
      kind         <= PASS_DECODE;
      ctx          <= '0;
      index        <= '0;
      last_index   <= '0;
      position     <= '0;
      layer        <= '0;
      entry_column <= '0;
      entry_shift  <= '0;
      entry_last   <= 1'b0;
      refill       <= 1'b0;
      fbusy        <= '0;
    end else begin
      refill <= issue_valid && crossing;
      if (fbusy != '0) begin
        fbusy <= fbusy - 1'b1;
      end
      if (start) begin
        active       <= 1'b1;
        kind         <= start_kind;
        ctx          <= start_ctx;
        index        <= '0;
        last_index   <= INDEX_W'(start_count - 1'b1);
        position     <= '0;
        layer        <= '0;
        entry_column <= start_entry.column;
        entry_shift  <= start_entry.shift;
        entry_last   <= start_entry.last_in_layer || (start_count == COUNT_W'(1));
      end else if (issue_valid) begin
        if (index == last_index) begin
          active <= 1'b0;
        end
        index <= next_index;
        position <= next_position;
        layer <= entry_last ? layer + 1'b1 : layer;
        entry_column <= next_entry.column;
        entry_shift <= next_entry.shift;
        entry_last <= next_entry.last_in_layer || (next_index == last_index) ||
            (next_position == LAYER_LAST_POS);
        if (decode && entry_last) begin
          fbusy <= FBUSY_W'(position) + 1'b1;
        end
      end
    end
  end

  // list words: the first two come from the cache's flops, so a pass starts without a bubble
  always_ff @(posedge clk) begin
    if (start) begin
      word_now  <= start_first_word;
      word_next <= start_second_word;
    end else begin
      if (issue_valid && crossing) begin
        word_now <= word_next;
      end
      if (refill) begin
        word_next <= list_word;
      end
    end
  end

  assign list_read = issue_valid && crossing;
  assign list_read_ctx = ctx;
  assign list_read_address = LIST_ADDR_W'(index[INDEX_W-1:2] + 2'd2);

  // column scoreboard
  always_comb begin
    set_mask = '0;
    clear_mask = '0;
    set_mask[entry_column] = issue_valid && decode;
    clear_mask[clear_column] = clear;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      marked  <= '0;
    end else begin
      pending <= (pending & ~clear_mask) | set_mask;
      if (issue_valid && issue_first) begin
        marked <= set_mask;
      end else begin
        marked <= marked | set_mask;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active)
  else $error("kyl_soft_issue: pass started while one is issuing");
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> (start_count != '0) && (start_count <= COUNT_W'(MAX_CIRC)))
  else $error("kyl_soft_issue: soft count %0d outside 1 to %0d", start_count, MAX_CIRC);
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (pending == '0))
  else $error("kyl_soft_issue: pass started with write-backs outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({start, clear}))
  else $error("kyl_soft_issue: unknown control input");
  assert property (@(posedge clk) disable iff (!rst_n) active |-> !$isunknown(
      {entry_column, entry_shift, entry_last}
  ))
  else $error("kyl_soft_issue: unknown list entry");

  // cycle bound of a pass: its last circulant issues within count + (layers before it) *
  // (largest degree + 8) cycles of the start
  int pass_cycles;
  int pass_layers;
  int pass_largest;
  int pass_degree;
  int pass_bound;

  assign pass_degree = int'(position) + 1;
  assign pass_bound = int'(last_index) + 1 +
      pass_layers * (((pass_degree > pass_largest) ? pass_degree : pass_largest) + 8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_cycles  <= 0;
      pass_layers  <= 0;
      pass_largest <= 0;
    end else if (start) begin
      pass_cycles  <= 1;
      pass_layers  <= 0;
      pass_largest <= 0;
    end else if (active) begin
      pass_cycles <= pass_cycles + 1;
      if (issue_valid && entry_last) begin
        pass_layers  <= pass_layers + 1;
        pass_largest <= (pass_degree > pass_largest) ? pass_degree : pass_largest;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    issue_valid && (index == last_index) |-> (pass_cycles <= pass_bound))
  else $error("kyl_soft_issue: last circulant issued %0d cycles after the start, bound %0d",
              $sampled(pass_cycles), $sampled(pass_bound));
`endif

endmodule
