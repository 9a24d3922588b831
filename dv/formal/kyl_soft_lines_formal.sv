module kyl_soft_lines_formal
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
#(
    localparam int unsigned CORE_ID = 6
) (
    input logic                             clk,
    input logic                             claim,
    input logic           [      CTX_W-1:0] claim_ctx,
    input prof_idx_t                        claim_profile,
    input logic                             claim_bank,
    input gen_t                             claim_gen,
    input logic                             claim_host,
    input logic           [   CONTEXTS-1:0] ctx_free,
    input logic           [   CONTEXTS-1:0] fill_req_ready,
    input logic                             fill_word_valid,
    input kyl_fill_word_t                   fill_word,
    input logic                             commit_valid,
    input prof_idx_t                        commit_profile,
    input logic                             commit_bank,
    input logic                             read,
    input logic           [      CTX_W-1:0] read_ctx,
    input logic           [LIST_ADDR_W-1:0] read_address
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic          [CONTEXTS-1:0] fill_req_valid;
  kyl_fill_req_t [CONTEXTS-1:0] fill_req;
  logic          [CONTEXTS-1:0] idle;
  logic          [CONTEXTS-1:0] complete;
  kyl_prof_hdr_t [CONTEXTS-1:0] header;
  list_word_t    [CONTEXTS-1:0] head_first;
  list_word_t    [CONTEXTS-1:0] head_second;

  kyl_soft_cache #(
      .CORE_ID(CORE_ID)
  ) u_cache (
      .clk            (clk),
      .rst_n          (rst_n),
      .claim          (claim),
      .claim_ctx      (claim_ctx),
      .claim_profile  (claim_profile),
      .claim_bank     (claim_bank),
      .claim_gen      (claim_gen),
      .claim_host     (claim_host),
      .ctx_free       (ctx_free),
      .fill_req_valid (fill_req_valid),
      .fill_req_ready (fill_req_ready),
      .fill_req       (fill_req),
      .fill_word_valid(fill_word_valid),
      .fill_word      (fill_word),
      .commit_valid   (commit_valid),
      .commit_profile (commit_profile),
      .commit_bank    (commit_bank),
      .idle           (idle),
      .complete       (complete),
      .header         (header),
      .head_first     (head_first),
      .head_second    (head_second),
      .read           (read),
      .read_ctx       (read_ctx),
      .read_address   (read_address),
      .read_word      ()
  );

  typedef enum logic [1:0] {
    MODEL_EMPTY,
    MODEL_WAIT,
    MODEL_FILL,
    MODEL_FULL
  } model_state_e;

  // each context's cache as the soft core specification describes it
  model_state_e [CONTEXTS-1:0] model;
  logic         [CONTEXTS-1:0] tag_live;
  prof_idx_t    [CONTEXTS-1:0] tag_profile;
  logic         [CONTEXTS-1:0] tag_bank;
  gen_t         [CONTEXTS-1:0] tag_gen;
  logic         [CONTEXTS-1:0] tag_host;
  logic         [CONTEXTS-1:0] claimed;
  logic         [CONTEXTS-1:0] hit;
  logic         [CONTEXTS-1:0] miss;
  logic         [CONTEXTS-1:0] tag_dropped;
  logic         [CONTEXTS-1:0] drop;
  logic         [CONTEXTS-1:0][1:0] drop_age;
  logic         [CONTEXTS-1:0] drop_window;
  logic         [CONTEXTS-1:0] model_idle;

  // the fill last answered, from its answer to its last word
  logic                        answer;
  logic         [   CTX_W-1:0] answer_ctx;
  logic                        open;
  logic                        open_orphan;
  logic         [   CTX_W-1:0] open_ctx;
  logic         [         1:0] open_age;
  logic                        word;
  logic                        open_ends;

  assign answer = (fill_req_ready != '0);
  assign answer_ctx = CTX_W'(fill_req_ready[1]);
  assign word = fill_word_valid && (fill_word.dest == CORE_W'(CORE_ID));
  assign open_ends = open && word && fill_word.last;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_claims
    assign claimed[c] = claim && (claim_ctx == CTX_W'(c));
    assign hit[c] = (model[c] == MODEL_FULL) && tag_live[c] && (tag_profile[c] == claim_profile) &&
        (tag_bank[c] == claim_bank) && (tag_gen[c] == claim_gen);
    assign miss[c] = claimed[c] && !hit[c];
    assign tag_dropped[c] = commit_valid && (commit_profile == (miss[c] ? claim_profile :
        tag_profile[c])) && (commit_bank == (miss[c] ? claim_bank : tag_bank[c]));

    // a context freed while its request waits drops it and stays closed for two cycles
    assign drop[c] = (model[c] == MODEL_WAIT) && ctx_free[c] && !fill_req_ready[c];
    assign drop_window[c] = (drop_age[c] != 2'd0);
    assign model_idle[c] = ((model[c] == MODEL_EMPTY) || (model[c] == MODEL_FULL)) &&
        !drop_window[c];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model       <= {CONTEXTS{MODEL_EMPTY}};
      tag_live    <= '0;
      tag_profile <= '0;
      tag_bank    <= '0;
      tag_gen     <= '0;
      tag_host    <= '0;
      drop_age    <= '0;
      open        <= 1'b0;
      open_orphan <= 1'b0;
      open_ctx    <= '0;
      open_age    <= 2'd2;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (miss[c]) begin
          model[c]       <= MODEL_WAIT;
          tag_profile[c] <= claim_profile;
          tag_bank[c]    <= claim_bank;
          tag_gen[c]     <= claim_gen;
          tag_host[c]    <= claim_host;
        end else if (fill_req_ready[c] && (model[c] == MODEL_WAIT)) begin
          model[c] <= MODEL_FILL;
        end else if (drop[c]) begin
          model[c] <= MODEL_EMPTY;
        end else if (open_ends && !open_orphan && (open_ctx == CTX_W'(c))) begin
          model[c] <= MODEL_FULL;
        end
        tag_live[c] <= (miss[c] || tag_live[c]) && !tag_dropped[c] && !drop[c];
        drop_age[c] <= drop[c] ? 2'd1 : (drop_age[c] == 2'd1) ? 2'd2 : 2'd0;
      end
      if (answer) begin
        open        <= 1'b1;
        open_orphan <= drop_window[answer_ctx];
        open_ctx    <= answer_ctx;
        open_age    <= 2'd1;
      end else begin
        if (open_ends) open <= 1'b0;
        if (open_age != 2'd2) open_age <= open_age + 2'd1;
      end
    end
  end

  // The profile store answers one line at a time, a raised one or one in its first two cycles
  // after a drop, a fill of the core only when none is open or in the cycle of the open fill's
  // last word, and sends the words of a fill from the second cycle after its answer. The core
  // claims only an idle context.
  always_comb begin
    if (rst_n) begin
      assume ((fill_req_ready & (fill_req_ready - 1'b1)) == '0);
      assume ((fill_req_ready & ~(fill_req_valid | drop_window)) == '0);
      assume (!answer || !open || open_ends);
      assume (!word || (open && (open_age == 2'd2)));
      assume (!claim || model_idle[claim_ctx]);
    end
  end

  // words as they should land
  logic          [CONTEXTS-1:0] hdr0_known;
  logic          [CONTEXTS-1:0] hdr1_known;
  logic          [CONTEXTS-1:0] first_known;
  logic          [CONTEXTS-1:0] second_known;
  kyl_prof_hdr_t [CONTEXTS-1:0] expected_header;
  list_word_t    [CONTEXTS-1:0] expected_first;
  list_word_t    [CONTEXTS-1:0] expected_second;
  logic                            list_write;
  logic          [      CTX_W-1:0] list_write_ctx;
  logic          [LIST_ADDR_W-1:0] list_write_address;
  list_word_t                      list_write_data;
  logic          [ PS_INDEX_W-1:0] list_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr0_known   <= '0;
      hdr1_known   <= '0;
      first_known  <= '0;
      second_known <= '0;
    end else if (word && open && !open_orphan) begin
      case (fill_word.index)
        PS_INDEX_W'(PS_HDR_BASE): begin
          hdr0_known[open_ctx] <= 1'b1;
          expected_header[open_ctx].hdr0 <= kyl_prof_hdr0_t'(fill_word.data);
        end
        PS_INDEX_W'(PS_HDR_BASE + 1): begin
          hdr1_known[open_ctx] <= 1'b1;
          expected_header[open_ctx].hdr1 <= kyl_prof_hdr1_t'(fill_word.data);
        end
        PS_INDEX_W'(PS_SOFT_BASE): begin
          first_known[open_ctx] <= 1'b1;
          expected_first[open_ctx] <= fill_word.data[LIST_W-1:0];
        end
        PS_INDEX_W'(PS_SOFT_BASE + 1): begin
          second_known[open_ctx] <= 1'b1;
          expected_second[open_ctx] <= fill_word.data[LIST_W-1:0];
        end
        default: ;
      endcase
    end
  end

  assign list_offset = fill_word.index - PS_INDEX_W'(PS_SOFT_BASE);
  assign list_write = u_cache.u_list.write_enable;
  assign {list_write_ctx, list_write_address} = u_cache.u_list.write_address;
  assign list_write_data = u_cache.u_list.write_data;

  logic [CONTEXTS-1:0] line_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_held <= '0;
    end else begin
      line_held <= fill_req_valid & ~fill_req_ready & ~ctx_free;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        // a line is raised exactly while its context waits, falls only at its answer or with its
        // context freed, and names the context's tag
        assert (fill_req_valid[c] == (model[c] == MODEL_WAIT));
        assert (!line_held[c] || fill_req_valid[c]);
        assert (!fill_req_valid[c] || ((fill_req[c].profile == tag_profile[c]) &&
                (fill_req[c].bank == tag_bank[c]) && fill_req[c].soft_list &&
                (fill_req[c].host == tag_host[c])));

        // the state outputs follow the answers, the drops and the last words of each context's
        // own fill
        assert (idle[c] == model_idle[c]);
        assert (complete[c] == (model[c] == MODEL_FULL));

        assert (!hdr0_known[c] || (header[c].hdr0 == expected_header[c].hdr0));
        assert (!hdr1_known[c] || (header[c].hdr1 == expected_header[c].hdr1));
        assert (!first_known[c] || (head_first[c] == expected_first[c]));
        assert (!second_known[c] || (head_second[c] == expected_second[c]));
      end

      // the list words of a fill go to the answered context only, those of a dropped request's
      // fill nowhere
      assert (list_write == (word && open && !open_orphan &&
                             (fill_word.index >= PS_INDEX_W'(PS_SOFT_BASE))));
      assert (!list_write || ((list_write_ctx == open_ctx) &&
              (list_write_address == list_offset[LIST_ADDR_W-1:0]) &&
              (list_write_data == fill_word.data[LIST_W-1:0])));
    end
  end

  // reached events
  logic [CONTEXTS-1:0] raised_first;
  logic [CONTEXTS-1:0] passed_by_host;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raised_first   <= '0;
      passed_by_host <= '0;
    end else begin
      for (int c = 0; c < CONTEXTS; c++) begin
        raised_first[c] <= fill_req_valid[c] && (raised_first[c] || !fill_req_valid[1-c]);
        passed_by_host[c] <= fill_req_valid[c] && !fill_req_ready[c] && (passed_by_host[c] ||
            (fill_req_ready[1-c] && tag_host[1-c] && !tag_host[c] && raised_first[c]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        cover (fill_req_ready[c] && passed_by_host[c]);
      end
      cover (answer && open_ends);
      cover (drop != '0);
      cover (open_ends && open_orphan && fill_req_valid[open_ctx]);
      cover ((hit & claimed) != '0);
      cover (open && tag_dropped[open_ctx] && (open_age == 2'd2));
      cover (open_ends && hdr0_known[open_ctx] && hdr1_known[open_ctx] && first_known[open_ctx] &&
             second_known[open_ctx]);
    end
  end

  // helper invariants
  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        assert (2'(u_cache.state[c]) == 2'(model[c]));
        assert (u_cache.tag_valid[c] == tag_live[c]);
        assert (u_cache.tag_profile[c] == tag_profile[c]);
        assert (u_cache.tag_bank[c] == tag_bank[c]);
        assert (u_cache.tag_gen[c] == tag_gen[c]);
        assert (u_cache.tag_host[c] == tag_host[c]);
        assert ((model[c] != MODEL_FILL) || (open && !open_orphan && (open_ctx == CTX_W'(c))));
        assert (u_cache.dropped_first[c] == (drop_age[c] == 2'd1));
        assert (u_cache.dropped_second[c] == (drop_age[c] == 2'd2));
        assert (!drop_window[c] || (model[c] == MODEL_EMPTY));
      end
      assert (u_cache.fill_open == open);
      assert (!open || (u_cache.fill_orphan == open_orphan));
      assert (!open || (u_cache.fill_ctx == open_ctx));
      assert (!open || open_orphan || (model[open_ctx] == MODEL_FILL));
    end
  end

endmodule
