module kyl_profile_store
  import kyl_pkg::*;
#(
    parameter int unsigned SOFT_CONTEXTS = 2,
    localparam int unsigned RETRY_IDX_W = 4,
    localparam int unsigned RETRY_LEN_W = 4,
    localparam int unsigned FILL_LINES = NUM_HARD + NUM_SOFT * SOFT_CONTEXTS
) (
    input logic clk,
    input logic rst_n,

    // checked table writes
    input logic           store_valid,
    input kyl_tbl_write_t store,

    // tables in flops
    output kyl_prof_hdr_t [NUM_PROFILES-1:0][ NUM_BANKS-1:0] prof_hdr,
    output kyl_llr_map_t  [   NUM_BANKS-1:0][NUM_LLR_MAPS-1:0] llr_map,

    // retry lookup, answered in the next cycle
    input  logic                   retry_bank,
    input  logic [    RETRY_W-1:0] retry_list,
    input  logic [RETRY_IDX_W-1:0] retry_index,
    output logic [   OFFSET_W-1:0] retry_offset,

    // retry list lengths in flops
    output retry_len_t [NUM_BANKS-1:0][NUM_RETRY-1:0] retry_lengths,

    // fill bus, a request line per hard core and per soft context
    input  logic           [FILL_LINES-1:0] fill_req_valid,
    output logic           [FILL_LINES-1:0] fill_req_ready,
    input  kyl_fill_req_t  [FILL_LINES-1:0] fill_req,
    output logic                            fill_word_valid,
    output kyl_fill_word_t [ NUM_CORES-1:0] fill_word
);

  localparam int unsigned PS_DEPTH = NUM_PROFILES * NUM_BANKS * PS_WORDS_PER_REGION;
  localparam int unsigned SOFT_PER_WORD = 4;
  localparam int unsigned MAX_SOFT_WORDS = MAX_CIRC / SOFT_PER_WORD;
  localparam int unsigned HEADER_WORDS = 2;
  localparam int unsigned FILL_COUNT_W = PS_INDEX_W + 1;
  localparam int unsigned LENGTH_LSB = 0;
  localparam int unsigned FIRST_OFFSETS = 8;
  localparam int unsigned LATER_OFFSETS = MAX_REREADS - FIRST_OFFSETS;
  localparam int unsigned RETRY_ROW_W = (2 ** RETRY_IDX_W) * OFFSET_W;
  localparam logic [PS_INDEX_W-1:0] HEADER_LAST = PS_INDEX_W'(HEADER_WORDS - 1);
  localparam int unsigned LINE_W = $clog2(FILL_LINES);
  localparam int unsigned REQ_W = $bits(kyl_fill_req_t);

  logic store_ram;
  logic [NUM_RETRY-1:0][MAX_REREADS-1:0][OFFSET_W-1:0] retry_offsets_bank[NUM_BANKS];
  logic [2**RETRY_IDX_W-1:0][OFFSET_W-1:0] retry_row;
  prof_idx_t store_profile;
  logic [RETRY_W-1:0] store_list;
  kyl_llr_map_t store_map;

  // fill engine
  logic fill_active;
  core_id_t fill_core;
  prof_idx_t fill_profile;
  logic fill_bank;
  logic [PS_INDEX_W-1:0] fill_index;
  logic [PS_INDEX_W-1:0] fill_list_base;
  logic [FILL_COUNT_W-1:0] fill_remaining;
  logic fill_issue;
  logic fill_last;
  logic [FILL_LINES-1:0] request_valid;
  kyl_fill_req_t [FILL_LINES-1:0] request;
  core_id_t [FILL_LINES-1:0] line_core;
  logic [FILL_LINES-1:0] host_soft;
  logic [FILL_LINES-1:0] arb_request;
  logic [FILL_LINES-1:0] arb_grant;
  logic [LINE_W-1:0] arb_index;
  logic arb_valid;
  logic start_fill;
  logic [REQ_W-1:0] start_bits;
  kyl_fill_req_t start_req;
  core_id_t start_core;
  logic [NUM_PROFILES-1:0][NUM_BANKS-1:0][FILL_COUNT_W-1:0] soft_length;
  logic [NUM_PROFILES-1:0][NUM_BANKS-1:0][FILL_COUNT_W-1:0] hard_length;
  logic [FILL_COUNT_W-1:0] start_words;
  logic unused_fields;

  // ram port
  logic ram_enable;
  logic [PS_ADDR_W-1:0] ram_address;
  ps_word_t ram_read_data;
  logic read_valid;
  core_id_t read_core;
  logic [PS_INDEX_W-1:0] read_index;
  logic read_last;

  assign store_profile = store.table_id[PROF_W-1:0];
  assign store_ram = store_valid && (store.table_id <= TABLE_PROFILE3);
  assign store_list = store.index[RETRY_W:1];

  // header copies
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prof_hdr <= '0;
    end else if (store_ram && (store.index == PS_INDEX_W'(0))) begin
      prof_hdr[store_profile][store.bank].hdr0 <= kyl_prof_hdr0_t'(store.data);
    end else if (store_ram && (store.index == PS_INDEX_W'(1))) begin
      prof_hdr[store_profile][store.bank].hdr1 <= kyl_prof_hdr1_t'(store.data);
    end
  end

  // llr maps
  always_comb begin
    store_map          = kyl_llr_map_t'(store.data);
    store_map.reserved = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_map <= '0;
    end else if (store_valid && (store.table_id == TABLE_LLR)) begin
      llr_map[store.bank][store.index[LLR_MAP_W-1:0]] <= store_map;
    end
  end

  // retry lists: even word holds the length and offsets 0 to 7, odd word offsets 8 to 14
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        retry_offsets_bank[b] <= '0;
      end
      retry_lengths <= '0;
    end else if (store_valid && (store.table_id == TABLE_RETRY)) begin
      if (!store.index[0]) begin
        retry_lengths[store.bank][store_list] <= store.data[LENGTH_LSB+:RETRY_LEN_W];
        for (int k = 0; k < FIRST_OFFSETS; k++) begin
          retry_offsets_bank[store.bank][store_list][k] <=
              store.data[RETRY_LEN_W+k*OFFSET_W+:OFFSET_W];
        end
      end else begin
        for (int k = 0; k < LATER_OFFSETS; k++) begin
          retry_offsets_bank[store.bank][store_list][FIRST_OFFSETS+k] <=
              store.data[k*OFFSET_W+:OFFSET_W];
        end
      end
    end
  end

  // offset of the lookup of the cycle before, zero past the last reread
  assign retry_row = RETRY_ROW_W'(retry_offsets_bank[retry_bank][retry_list]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_offset <= '0;
    end else begin
      retry_offset <= retry_row[retry_index];
    end
  end

  // Fill requests are registered on entry and granted from the registers. A granted request
  // still shows in them for two cycles, while its fill holds the engine.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid <= '0;
      request       <= '0;
    end else begin
      request_valid <= fill_req_valid;
      request       <= fill_req;
    end
  end

  // fill arbitration: host soft fills first, then rotation over the lines
  for (genvar line = 0; line < FILL_LINES; line++) begin : g_line
    assign host_soft[line] = request_valid[line] && request[line].soft_list && request[line].host;
    assign line_core[line] = (line < NUM_HARD) ? CORE_W'(line) :
        CORE_W'(NUM_HARD + (line - NUM_HARD) / SOFT_CONTEXTS);
  end

  assign arb_request = (host_soft != '0) ? host_soft : request_valid;
  assign start_fill  = rst_n && arb_valid && !fill_active;

  kyl_rr_arb #(
      .N(FILL_LINES)
  ) u_fill_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .advance    (start_fill),
      .grant      (arb_grant),
      .grant_index(arb_index),
      .grant_valid(arb_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_req_ready <= '0;
    end else begin
      fill_req_ready <= start_fill ? arb_grant : '0;
    end
  end

  // the one-hot grant selects, because an index into ten lines could pass the last one
  always_comb begin
    start_bits = '0;
    start_core = '0;
    for (int line = 0; line < FILL_LINES; line++) begin
      start_bits = start_bits | ({REQ_W{arb_grant[line]}} & request[line]);
      start_core = start_core | ({CORE_W{arb_grant[line]}} & line_core[line]);
    end
  end

  assign start_req = kyl_fill_req_t'(start_bits);
  assign unused_fields = ^{start_req.host, arb_index};

  // fill lengths per bank, header words included, registered off the arbitration path
  for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_length
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      kyl_prof_hdr0_t                    header;
      logic           [FILL_COUNT_W-1:0] soft_words;
      logic           [FILL_COUNT_W-1:0] hard_words;
      logic                              unused_header;

      assign header = prof_hdr[p][b].hdr0;
      assign unused_header = ^{header.reserved, header.meta_bytes, header.user_bytes, header.kb,
                               header.nb, header.mb, header.z_sel};

      // clamped to the list region, so an unchecked header cannot run past it
      assign soft_words = FILL_COUNT_W'((header.soft_count + 11'd3) >> 2);
      assign hard_words = FILL_COUNT_W'(header.hard_words);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          soft_length[p][b] <= '0;
          hard_length[p][b] <= '0;
        end else begin
          soft_length[p][b] <= FILL_COUNT_W'(HEADER_WORDS) +
              ((soft_words > FILL_COUNT_W'(MAX_SOFT_WORDS)) ? FILL_COUNT_W'(MAX_SOFT_WORDS) :
               soft_words);
          hard_length[p][b] <= FILL_COUNT_W'(HEADER_WORDS) +
              ((hard_words > FILL_COUNT_W'(MAX_HARD_WORDS)) ? FILL_COUNT_W'(MAX_HARD_WORDS) :
               hard_words);
        end
      end
    end
  end

  assign start_words = start_req.soft_list ? soft_length[start_req.profile][start_req.bank] :
      hard_length[start_req.profile][start_req.bank];

  // a table write takes the ram for its cycle and the fill resumes after it
  assign fill_issue = fill_active && !store_ram;
  assign fill_last = (fill_remaining == FILL_COUNT_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active    <= 1'b0;
      fill_core      <= '0;
      fill_profile   <= '0;
      fill_bank      <= 1'b0;
      fill_index     <= '0;
      fill_list_base <= '0;
      fill_remaining <= '0;
    end else begin
      // the later if wins, with no else-if, so the equivalence reference has no unknown default
      if (fill_issue) begin
        fill_active    <= !fill_last;
        fill_index     <= (fill_index == HEADER_LAST) ? fill_list_base : fill_index + 1'b1;
        fill_remaining <= fill_remaining - 1'b1;
      end
      if (start_fill) begin
        fill_active <= 1'b1;
        fill_core <= start_core;
        fill_profile <= start_req.profile;
        fill_bank <= start_req.bank;
        fill_index <= PS_INDEX_W'(PS_HDR_BASE);
        fill_list_base <= start_req.soft_list ? PS_INDEX_W'(PS_SOFT_BASE) :
            PS_INDEX_W'(PS_HARD_BASE);
        fill_remaining <= start_words;
      end
    end
  end

  // profile ram
  assign ram_enable = store_ram || fill_issue;
  assign ram_address = store_ram ? {store_profile, store.bank, store.index} :
      {fill_profile, fill_bank, fill_index};

  kyl_ram_1p #(
      .WIDTH(PS_WORD_W),
      .DEPTH(PS_DEPTH)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (ram_enable),
      .write     (store_ram),
      .address   (ram_address),
      .write_data(store.data),
      .read_data (ram_read_data)
  );

  // read data registered once more before the broadcast
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid      <= 1'b0;
      read_core       <= '0;
      read_index      <= '0;
      read_last       <= 1'b0;
      fill_word_valid <= 1'b0;
    end else begin
      read_valid      <= fill_issue;
      fill_word_valid <= read_valid;
      if (fill_issue) begin
        read_core  <= fill_core;
        read_index <= fill_index;
        read_last  <= fill_last;
      end
    end
  end

  // One copy of the word for each core. A single register drives about 50 loads spread over the
  // whole block, and its own hold path then misses the clock without the buffers of layout.
  kyl_fill_word_t [NUM_CORES-1:0] word_copy;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      for (int core = 0; core < NUM_CORES; core++) begin
        word_copy[core].dest  <= read_core;
        word_copy[core].index <= read_index;
        word_copy[core].last  <= read_last;
        word_copy[core].data  <= ram_read_data;
      end
    end
  end

  assign fill_word = word_copy;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
    store_valid |-> (store.table_id != TABLE_SCHED) && !$isunknown(
      store.index
  ))
  else $error("kyl_profile_store: scheduling word or unknown index in a table write");
  assert property (@(posedge clk) disable iff (!rst_n)
    store_valid && (store.table_id == TABLE_LLR) |-> store.index < PS_INDEX_W'(NUM_LLR_MAPS))
  else $error("kyl_profile_store: llr map index out of range");
  assert property (@(posedge clk) disable iff (!rst_n)
    store_valid && (store.table_id == TABLE_RETRY) |-> store.index < PS_INDEX_W'(2 * NUM_RETRY))
  else $error("kyl_profile_store: retry word index out of range");

  // A hard line holds until answered. A soft line can fall before its answer, and then stays low
  // for two cycles, in which an answer from the registered copy is still allowed.
  for (genvar line = 0; line < FILL_LINES; line++) begin : g_line_checks
    if (line < NUM_HARD) begin : g_hard
      assert property (@(posedge clk) disable iff (!rst_n)
        fill_req_valid[line] && !fill_req_ready[line] |=> fill_req_valid[line] && $stable(
          fill_req[line]
      ))
      else $error("kyl_profile_store: fill request of line %0d dropped before its answer", line);
      assert property (@(posedge clk) disable iff (!rst_n)
        fill_req_ready[line] |-> fill_req_valid[line])
      else $error("kyl_profile_store: fill granted without a request on line %0d", line);
    end else begin : g_soft
      assert property (@(posedge clk) disable iff (!rst_n)
        fill_req_valid[line] && !fill_req_ready[line] ##1 fill_req_valid[line] |-> $stable(
          fill_req[line]
      ))
      else $error("kyl_profile_store: fill request of line %0d changed before its answer", line);
      assert property (@(posedge clk) disable iff (!rst_n)
        fill_req_valid[line] && !fill_req_ready[line] ##1 !fill_req_valid[line] |=>
          !fill_req_valid[line])
      else $error("kyl_profile_store: line %0d raised again in the cycle after its drop", line);
      assert property (@(posedge clk) disable iff (!rst_n)
        fill_req_ready[line] && !fill_req_valid[line] |->
          $past(fill_req_valid[line]) || $past(fill_req_valid[line], 2))
      else $error("kyl_profile_store: line %0d answered more than two cycles after its drop",
                  line);
    end
  end
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(fill_req_ready))
  else $error("kyl_profile_store: two lines answered at once");

  // fills as each core sees them
  logic [NUM_CORES-1:0] core_answer;
  logic [NUM_CORES-1:0] core_word;
  logic [NUM_CORES-1:0] core_end;
  logic [NUM_CORES-1:0] core_open;

  always_comb begin
    core_answer = '0;
    for (int line = 0; line < FILL_LINES; line++) begin
      if (fill_req_ready[line]) begin
        core_answer[line_core[line]] = 1'b1;
      end
    end
  end

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_checks
    assign core_word[core] = fill_word_valid && (fill_word[core].dest == CORE_W'(core));
    assign core_end[core]  = core_word[core] && fill_word[core].last;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        core_open[core] <= 1'b0;
      end else begin
        core_open[core] <= core_answer[core] || (core_open[core] && !core_end[core]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
      core_answer[core] && core_open[core] |-> core_end[core])
    else $error("kyl_profile_store: core %0d answered before the last word of its open fill", core);
    assert property (@(posedge clk) disable iff (!rst_n) core_word[core] |-> core_open[core])
    else $error("kyl_profile_store: fill word for core %0d without an open fill", core);
    assert property (@(posedge clk) disable iff (!rst_n) core_answer[core] |=> !core_word[core])
    else $error("kyl_profile_store: fill word for core %0d in the cycle after its answer", core);
  end

  assert property (@(posedge clk) disable iff (!rst_n) start_fill |-> !fill_active)
  else $error("kyl_profile_store: fill granted while another streams");
  assert property (@(posedge clk) disable iff (!rst_n) (fill_req_ready != '0) == $past(start_fill))
  else $error("kyl_profile_store: fill answered outside the cycle after its grant");
  logic [FILL_LINES-1:0] answered_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answered_before <= '0;
    end else begin
      answered_before <= fill_req_ready;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    start_fill |-> (arb_grant & (fill_req_ready | answered_before)) == '0)
  else $error("kyl_profile_store: fill granted again from a request that was already answered");
  assert property (@(posedge clk) disable iff (!rst_n) fill_active |-> fill_remaining != '0)
  else $error("kyl_profile_store: fill active with no words left");
  assert property (@(posedge clk) disable iff (!rst_n)
    (host_soft != '0) && start_fill |-> (arb_grant & host_soft) != '0)
  else $error("kyl_profile_store: host soft fill passed over");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {store_valid, fill_req_valid, fill_word_valid}
  ))
  else $error("kyl_profile_store: unknown control");
`endif

endmodule
