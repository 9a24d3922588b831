module kyl_hard_cache
  import kyl_pkg::*;
  import kyl_hard_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tag of a new load
    input logic      claim,
    input prof_idx_t claim_profile,
    input logic      claim_bank,
    input gen_t      claim_gen,

    // fill
    output logic           fill_needed,
    output prof_idx_t      fill_profile,
    output logic           fill_bank,
    input  logic           fill_start,
    input  logic           fill_write,
    input  kyl_fill_word_t fill_word,

    // commit of a profile bank
    input logic      commit_valid,
    input prof_idx_t commit_profile,
    input logic      commit_bank,

    // decode
    output logic                              complete,
    output kyl_prof_hdr_t                     header,
    input  logic                              read,
    input  logic           [CACHE_ADDR_W-1:0] read_address,
    output kyl_hard_word_t                    read_word
);

  typedef enum logic [1:0] {
    CACHE_EMPTY,
    CACHE_WAIT,
    CACHE_FILL,
    CACHE_FULL
  } cache_state_e;

  cache_state_e                    state;
  logic                            tag_valid;
  prof_idx_t                       tag_profile;
  logic                            tag_bank;
  gen_t                            tag_gen;
  logic                            list_write;
  logic         [CACHE_ADDR_W-1:0] list_address;
  logic                            dropped;
  logic                            hit;
  logic                            unused_dest;

  assign hit = tag_valid && (state == CACHE_FULL) && (tag_profile == claim_profile) &&
      (tag_bank == claim_bank) && (tag_gen == claim_gen);
  assign fill_needed = (state == CACHE_WAIT);
  assign fill_profile = tag_profile;
  assign fill_bank = tag_bank;
  assign complete = (state == CACHE_FULL);
  assign dropped = commit_valid && (commit_profile == tag_profile) && (commit_bank == tag_bank);

  // tag and fill state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= CACHE_EMPTY;
      tag_valid   <= 1'b0;
      tag_profile <= '0;
      tag_bank    <= 1'b0;
      tag_gen     <= '0;
    end else begin
      if (claim && !hit) begin
        state       <= CACHE_WAIT;
        tag_valid   <= 1'b1;
        tag_profile <= claim_profile;
        tag_bank    <= claim_bank;
        tag_gen     <= claim_gen;
      end else if (fill_start) begin
        state <= CACHE_FILL;
      end else if (fill_write && fill_word.last) begin
        state <= CACHE_FULL;
      end

      // a dropped tag never matches again, while a fill under way still completes for its load
      if (claim && !hit) begin
        if (commit_valid && (commit_profile == claim_profile) && (commit_bank == claim_bank)) begin
          tag_valid <= 1'b0;
        end
      end else if (dropped) begin
        tag_valid <= 1'b0;
      end
    end
  end

  // header words 0 and 1, then the hard list from its region base
  always_ff @(posedge clk) begin
    if (fill_write && (fill_word.index == PS_INDEX_W'(PS_HDR_BASE))) begin
      header.hdr0 <= kyl_prof_hdr0_t'(fill_word.data);
    end
    if (fill_write && (fill_word.index == PS_INDEX_W'(PS_HDR_BASE + 1))) begin
      header.hdr1 <= kyl_prof_hdr1_t'(fill_word.data);
    end
  end

  assign unused_dest  = ^fill_word.dest;
  assign list_write   = fill_write && (fill_word.index >= PS_INDEX_W'(PS_HARD_BASE));
  assign list_address = CACHE_ADDR_W'(fill_word.index - PS_INDEX_W'(PS_HARD_BASE));

  kyl_ram_2p #(
      .WIDTH(HARD_WORD_W),
      .DEPTH(CACHE_WORDS)
  ) u_list (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (list_write),
      .write_address(list_address),
      .write_data   (fill_word.data),
      .read_enable  (read),
      .read_address (read_address),
      .read_data    (read_word)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
    claim |-> (state == CACHE_EMPTY) || (state == CACHE_FULL))
  else $error("kyl_hard_cache: new load while a fill is outstanding");
  assert property (@(posedge clk) disable iff (!rst_n) fill_start |-> (state == CACHE_WAIT) && !claim)
  else $error("kyl_hard_cache: fill started without a miss");
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_write |-> (state == CACHE_FILL) && !claim)
  else $error("kyl_hard_cache: fill word outside a fill");
  assert property (@(posedge clk) disable iff (!rst_n) read |-> (state == CACHE_FULL))
  else $error("kyl_hard_cache: list read from an incomplete cache");
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_write && fill_word.last |-> (fill_word.index >= PS_INDEX_W'(PS_HARD_BASE)))
  else $error("kyl_hard_cache: fill ended before the hard list");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {claim, fill_start, fill_write, commit_valid, read}
  ))
  else $error("kyl_hard_cache: unknown control input");
`endif

endmodule
