module kyl_soft_cache
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
#(
    parameter int unsigned CORE_ID = 6
) (
    input logic clk,
    input logic rst_n,

    // tag of a new load
    input logic                  claim,
    input logic      [CTX_W-1:0] claim_ctx,
    input prof_idx_t             claim_profile,
    input logic                  claim_bank,
    input gen_t                  claim_gen,
    input logic                  claim_host,

    // contexts that hold no job
    input logic [CONTEXTS-1:0] ctx_free,

    // fill bus, one request line per context
    output logic           [CONTEXTS-1:0] fill_req_valid,
    input  logic           [CONTEXTS-1:0] fill_req_ready,
    output kyl_fill_req_t  [CONTEXTS-1:0] fill_req,
    input  logic                          fill_word_valid,
    input  kyl_fill_word_t                fill_word,

    // commit of a profile bank
    input logic      commit_valid,
    input prof_idx_t commit_profile,
    input logic      commit_bank,

    // per context
    output logic          [CONTEXTS-1:0] idle,
    output logic          [CONTEXTS-1:0] complete,
    output kyl_prof_hdr_t [CONTEXTS-1:0] header,
    output list_word_t    [CONTEXTS-1:0] head_first,
    output list_word_t    [CONTEXTS-1:0] head_second,

    // list read for the running pass
    input  logic                         read,
    input  logic       [      CTX_W-1:0] read_ctx,
    input  logic       [LIST_ADDR_W-1:0] read_address,
    output list_word_t                   read_word
);

  localparam int unsigned LIST_DEPTH = CONTEXTS * LIST_WORDS;
  localparam int unsigned LIST_FULL_W = CTX_W + LIST_ADDR_W;

  typedef enum logic [1:0] {
    CACHE_EMPTY,
    CACHE_WAIT,
    CACHE_FILL,
    CACHE_FULL
  } cache_state_e;

  cache_state_e [   CONTEXTS-1:0] state;
  logic         [   CONTEXTS-1:0] tag_valid;
  prof_idx_t    [   CONTEXTS-1:0] tag_profile;
  logic         [   CONTEXTS-1:0] tag_bank;
  gen_t         [   CONTEXTS-1:0] tag_gen;
  logic         [   CONTEXTS-1:0] tag_host;
  logic         [   CONTEXTS-1:0] claim_here;
  logic         [   CONTEXTS-1:0] hit;
  logic         [   CONTEXTS-1:0] waiting;
  logic         [   CONTEXTS-1:0] fill_start;
  logic         [   CONTEXTS-1:0] drop;
  logic         [   CONTEXTS-1:0] dropped_first;
  logic         [   CONTEXTS-1:0] dropped_second;
  logic         [   CONTEXTS-1:0] drop_window;
  logic         [   CONTEXTS-1:0] orphan_start;
  logic         [   CONTEXTS-1:0] answer;
  logic         [   CONTEXTS-1:0] fill_write;

  logic                           fill_answer;
  logic         [      CTX_W-1:0] fill_answer_ctx;
  logic                           fill_mine;
  logic                           fill_take;
  logic                           fill_end;
  logic                           fill_keep;
  logic                           fill_open;
  logic                           fill_orphan;
  logic         [      CTX_W-1:0] fill_ctx;
  logic                           list_write;
  logic         [LIST_FULL_W-1:0] list_write_address;
  logic         [ PS_INDEX_W-1:0] list_offset;
  logic                           unused_fill;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_flags
    assign claim_here[c] = claim && (claim_ctx == CTX_W'(c));
    assign hit[c] = tag_valid[c] && (state[c] == CACHE_FULL) && (tag_profile[c] == claim_profile) &&
        (tag_bank[c] == claim_bank) && (tag_gen[c] == claim_gen);
    assign waiting[c] = (state[c] == CACHE_WAIT);
    assign idle[c] = ((state[c] == CACHE_EMPTY) || (state[c] == CACHE_FULL)) && !drop_window[c];
    assign complete[c] = (state[c] == CACHE_FULL);
    assign fill_start[c] = fill_req_valid[c] && fill_req_ready[c];
    assign fill_write[c] = fill_keep && (fill_ctx == CTX_W'(c));
  end

  // A free context drops its unanswered request. The store grants from a copy of the line one
  // cycle old, so an answer can still come in the first two cycles with the line low, and the
  // context stays closed to loads until then.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_drop
    assign drop[c] = waiting[c] && ctx_free[c] && !fill_req_ready[c];
    assign drop_window[c] = dropped_first[c] || dropped_second[c];
    assign orphan_start[c] = drop_window[c] && fill_req_ready[c];
    assign answer[c] = fill_start[c] || orphan_start[c];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_first  <= '0;
      dropped_second <= '0;
    end else begin
      dropped_first  <= drop;
      dropped_second <= dropped_first;
    end
  end

  // tag and fill state per context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= {CONTEXTS{CACHE_EMPTY}};
      tag_valid   <= '0;
      tag_profile <= '0;
      tag_bank    <= '0;
      tag_gen     <= '0;
      tag_host    <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (claim_here[c] && !hit[c]) begin
          state[c]       <= CACHE_WAIT;
          tag_valid[c]   <= 1'b1;
          tag_profile[c] <= claim_profile;
          tag_bank[c]    <= claim_bank;
          tag_gen[c]     <= claim_gen;
          tag_host[c]    <= claim_host;
        end else if (fill_start[c]) begin
          state[c] <= CACHE_FILL;
        end else if (drop[c]) begin
          state[c] <= CACHE_EMPTY;
        end else if (fill_write[c] && fill_end) begin
          state[c] <= CACHE_FULL;
        end

        // a dropped tag never matches again, while the job that holds the contents keeps them
        if (claim_here[c] && !hit[c]) begin
          if (commit_valid && (commit_profile == claim_profile) &&
              (commit_bank == claim_bank)) begin
            tag_valid[c] <= 1'b0;
          end
        end else if (commit_valid && (commit_profile == tag_profile[c]) &&
                     (commit_bank == tag_bank[c])) begin
          tag_valid[c] <= 1'b0;
        end
        if (drop[c]) begin
          tag_valid[c] <= 1'b0;
        end
      end
    end
  end

  // request lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_req_valid <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (claim_here[c] && !hit[c]) begin
          fill_req_valid[c] <= 1'b1;
        end else if (fill_start[c] || drop[c]) begin
          fill_req_valid[c] <= 1'b0;
        end
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_request
    assign fill_req[c].profile   = tag_profile[c];
    assign fill_req[c].bank      = tag_bank[c];
    assign fill_req[c].soft_list = 1'b1;
    assign fill_req[c].host      = tag_host[c];
  end

  // words go to the fill answered last, and an answer can come with the open fill's last word
  always_comb begin
    fill_answer_ctx = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (answer[c]) begin
        fill_answer_ctx = CTX_W'(c);
      end
    end
  end

  assign fill_answer = (answer != '0);
  assign fill_mine   = fill_word_valid && (fill_word.dest == CORE_W'(CORE_ID));
  assign fill_take   = fill_mine && fill_open;
  assign fill_end    = fill_take && fill_word.last;
  assign fill_keep   = fill_take && !fill_orphan;

  // a dropped request's fill streams to its end and is written nowhere
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open   <= 1'b0;
      fill_orphan <= 1'b0;
      fill_ctx    <= '0;
    end else begin
      fill_open <= fill_answer || (fill_open && !fill_end);
      if (fill_answer) begin
        fill_orphan <= (orphan_start != '0);
        fill_ctx    <= fill_answer_ctx;
      end
    end
  end

  // header words and the first two list words in flops
  always_ff @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      if (fill_write[c]) begin
        case (fill_word.index)
          PS_INDEX_W'(PS_HDR_BASE): header[c].hdr0 <= kyl_prof_hdr0_t'(fill_word.data);
          PS_INDEX_W'(PS_HDR_BASE + 1): header[c].hdr1 <= kyl_prof_hdr1_t'(fill_word.data);
          PS_INDEX_W'(PS_SOFT_BASE): head_first[c] <= fill_word.data[LIST_W-1:0];
          PS_INDEX_W'(PS_SOFT_BASE + 1): head_second[c] <= fill_word.data[LIST_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // soft list, both contexts in one array
  assign list_offset = fill_word.index - PS_INDEX_W'(PS_SOFT_BASE);
  assign list_write = fill_keep && (fill_word.index >= PS_INDEX_W'(PS_SOFT_BASE));
  assign list_write_address = {fill_ctx, list_offset[LIST_ADDR_W-1:0]};
  assign unused_fill = ^{fill_word.data[PS_WORD_W-1:LIST_W], list_offset[PS_INDEX_W-1:LIST_ADDR_W]};

  kyl_ram_2p #(
      .WIDTH(LIST_W),
      .DEPTH(LIST_DEPTH)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (list_write),
      .write_address(list_write_address),
      .write_data   (fill_word.data[LIST_W-1:0]),
      .read_enable  (read),
      .read_address ({read_ctx, read_address}),
      .read_data    (read_word)
  );

`ifndef SYNTHESIS
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_checks
    assert property (@(posedge clk) disable iff (!rst_n) claim_here[c] |-> idle[c])
    else $error("kyl_soft_cache: context %0d claimed while a fill is outstanding", c);
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_start[c] |-> waiting[c] && !claim_here[c])
    else $error("kyl_soft_cache: fill of context %0d started without a miss", c);
    assert property (@(posedge clk) disable iff (!rst_n) fill_write[c] |-> (state[c] == CACHE_FILL))
    else $error("kyl_soft_cache: fill word for context %0d outside a fill", c);

    // a context waits on its own line, whatever the other line does
    assert property (@(posedge clk) disable iff (!rst_n) waiting[c] |-> fill_req_valid[c])
    else $error("kyl_soft_cache: context %0d waits with its line down", c);
    assert property (@(posedge clk) disable iff (!rst_n) fill_req_valid[c] |-> waiting[c])
    else $error("kyl_soft_cache: line %0d raised without a waiting context", c);
    assert property (@(posedge clk) disable iff (!rst_n)
      fill_req_valid[c] && !fill_req_ready[c] && !ctx_free[c] |=> fill_req_valid[c] && $stable(
        fill_req[c]
    ))
    else $error("kyl_soft_cache: line %0d dropped or changed before its answer", c);

    // dropped requests
    assert property (@(posedge clk) disable iff (!rst_n)
      ctx_free[c] && fill_req_valid[c] |=> !fill_req_valid[c])
    else $error("kyl_soft_cache: free context %0d kept its line up for a second cycle", c);
    assert property (@(posedge clk) disable iff (!rst_n)
      drop[c] |=> !fill_req_valid[c] && !idle[c] ##1 !fill_req_valid[c] && !idle[c])
    else $error("kyl_soft_cache: line %0d up or context open within two cycles of its drop", c);
    assert property (@(posedge clk) disable iff (!rst_n) drop[c] |=> !tag_valid[c])
    else $error("kyl_soft_cache: context %0d kept the tag of its dropped request", c);
  end
  assert property (@(posedge clk) disable iff (!rst_n) read |-> complete[read_ctx])
  else $error("kyl_soft_cache: list read from an incomplete cache");

  // one fill open at a time
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(answer))
  else $error("kyl_soft_cache: both lines answered at once");
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take && fill_orphan |-> !list_write && (fill_write == '0))
  else $error("kyl_soft_cache: word of a dropped request's fill written to a context");
  assert property (@(posedge clk) disable iff (!rst_n) fill_answer && fill_open |-> fill_end)
  else $error("kyl_soft_cache: answer while a fill is open, outside its last word");
  assert property (@(posedge clk) disable iff (!rst_n) fill_mine |-> fill_open)
  else $error("kyl_soft_cache: fill word without an open fill");
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_take |-> (fill_word.index < PS_INDEX_W'(PS_SOFT_BASE + LIST_WORDS)))
  else $error("kyl_soft_cache: fill word beyond the soft list");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {claim, ctx_free, fill_req_ready, fill_word_valid, commit_valid, read}
  ))
  else $error("kyl_soft_cache: unknown control input");
`endif

endmodule
