module kyl_dma
  import kyl_pkg::*;
#(
    parameter kyl_cfg_t CFG = KYL_CFG_DEFAULT
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           wr_valid,
    output logic                           wr_ready,
    input  beat_t                          wr_data,
    input  logic          [BEAT_BYTES-1:0] wr_strb,
    input  logic                           wr_last,
    input  logic          [  BEAT_IDX_W:0] wr_beats,
    input  kyl_dec_hdr_t                   wr_hdr,
    input  logic                           check_valid,
    output logic                           check_ready,
    input  kyl_check_t                     check_data,
    input  logic                           ring_wr_valid,
    output logic                           ring_wr_ready,
    input  logic          [AXI_ADDR_W-1:0] ring_wr_addr,
    input  beat_t                          ring_wr_data,
    output logic                           ring_rsp_valid,
    output logic                           ring_rsp_error,
    output logic                           out_done_valid,
    input  logic                           out_done_ready,
    output kyl_out_done_t                  out_done,
    output logic                           evt_dma_error,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic          [  AXI_ID_W-1:0] m_axi_awid,
    output logic          [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic          [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic          [           2:0] m_axi_awsize,
    output logic          [           1:0] m_axi_awburst,
    output logic          [           3:0] m_axi_awcache,
    output logic          [           2:0] m_axi_awprot,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output beat_t                          m_axi_wdata,
    output logic          [BEAT_BYTES-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic          [  AXI_ID_W-1:0] m_axi_bid,
    input  logic          [           1:0] m_axi_bresp
);

  localparam int unsigned OUTSTANDING = int'(CFG.dma_outstanding);
  localparam int unsigned STEP_DEPTH = (OUTSTANDING > 2) ? OUTSTANDING : 2;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned STEP_LEVEL_W = $clog2(STEP_DEPTH + 1);
  localparam int unsigned SLICE_DEPTH = 2;
  localparam int unsigned MAX_BURST = 16;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_BEATS_W = $clog2(PAGE_BEATS + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_SHIFT = 12;
  localparam int unsigned PAGE_NUMBER_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int unsigned PAGE_LOW_W = PAGE_NUMBER_W / 2;
  localparam int unsigned BURST_W = $clog2(MAX_BURST + 1);
  localparam logic [AXI_ID_W-1:0] DATA_ID = AXI_ID_W'(0);
  localparam logic [AXI_ID_W-1:0] RING_ID = AXI_ID_W'(1);

  typedef logic [BEAT_IDX_W:0] beat_count_t;
  typedef logic [BURST_W-1:0] burst_len_t;
  typedef logic [AXI_ADDR_W-1:PAGE_SHIFT] page_t;
  typedef logic [PAGE_SHIFT-1:BEAT_SHIFT] offset_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
  } aw_t;

  typedef struct packed {
    beat_t                 data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
  } w_t;

  typedef struct packed {
    job_id_t           job;
    decoder_e          decoder;
    logic [ITER_W-1:0] iterations;
    stamp_t            suspended;
    beat_count_t       bursts;
  } step_entry_t;

  if (OUTSTANDING < 1) begin : g_bad_outstanding
    $error("kyl_dma: dma_outstanding must be at least 1");
  end

  // queues toward the bus
  logic aw_push_valid;
  logic aw_push_ready;
  aw_t  aw_push_data;
  aw_t  aw_head;
  logic w_push_valid;
  logic w_push_ready;
  w_t   w_push_data;
  w_t   w_head;

  kyl_skid #(
      .T(aw_t)
  ) u_aw_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push_valid),
      .in_ready (aw_push_ready),
      .in_data  (aw_push_data),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (aw_head)
  );

  kyl_skid #(
      .T(w_t)
  ) u_w_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push_valid),
      .in_ready (w_push_ready),
      .in_data  (w_push_data),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (w_head)
  );

  assign m_axi_awid    = aw_head.id;
  assign m_axi_awaddr  = aw_head.addr;
  assign m_axi_awlen   = aw_head.len;
  assign m_axi_awsize  = 3'(BEAT_SHIFT);
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wdata   = w_head.data;
  assign m_axi_wstrb   = w_head.strb;
  assign m_axi_wlast   = w_head.last;

  // position of the step and burst
  beat_count_t                              beat_index;
  burst_len_t                               burst_left;
  beat_count_t                              step_bursts;
  logic                                     first_beat;
  page_t                                    next_page;
  logic                                     up_from_header;
  logic                                     up_from_page;
  page_t                                    header_page_up;
  page_t                                    next_page_up;
  offset_t                                  next_offset;
  page_t                                    beat_page;
  offset_t                                  beat_offset;
  logic        [            AXI_ADDR_W-1:0] beat_addr;
  logic                                     burst_start;
  logic                                     skip;
  beat_count_t                              beats_left;
  logic        [          PAGE_BEATS_W-1:0] page_left;
  burst_len_t                               burst_len;

  // The page number of the beat after a page end is taken from an increment registered in the
  // cycle before, so no beat waits for a 52-bit carry. The header holds for the whole step, so the
  // increment of its page is ready for the second beat, and that of next_page for any later one.
  // Both increments are registered in two halves with the carry between them, because a 52-bit
  // carry chain alone fills the stage.
  logic        [              PAGE_LOW_W:0] next_low_up;
  logic        [PAGE_NUMBER_W-1:PAGE_LOW_W] next_high_up;
  logic        [              PAGE_LOW_W:0] header_low_up;
  logic        [PAGE_NUMBER_W-1:PAGE_LOW_W] header_high;
  logic        [PAGE_NUMBER_W-1:PAGE_LOW_W] header_high_up;

  always_ff @(posedge clk) begin
    header_low_up  <= {1'b0, wr_hdr.buf_addr[PAGE_SHIFT+:PAGE_LOW_W]} + 1'b1;
    header_high    <= wr_hdr.buf_addr[AXI_ADDR_W-1:PAGE_SHIFT+PAGE_LOW_W];
    header_high_up <= wr_hdr.buf_addr[AXI_ADDR_W-1:PAGE_SHIFT+PAGE_LOW_W] + 1'b1;
    next_low_up    <= {1'b0, next_page[PAGE_SHIFT+:PAGE_LOW_W]} + 1'b1;
    next_high_up   <= next_page[AXI_ADDR_W-1:PAGE_SHIFT+PAGE_LOW_W] + 1'b1;
  end

  assign next_page_up = {
    next_low_up[PAGE_LOW_W] ? next_high_up : next_page[AXI_ADDR_W-1:PAGE_SHIFT+PAGE_LOW_W],
    next_low_up[PAGE_LOW_W-1:0]
  };

  assign header_page_up = {
    header_low_up[PAGE_LOW_W] ? header_high_up : header_high, header_low_up[PAGE_LOW_W-1:0]
  };

  always_comb begin
    beat_offset = first_beat ? wr_hdr.buf_addr[PAGE_SHIFT-1:BEAT_SHIFT] : next_offset;
    if (first_beat) begin
      beat_page = wr_hdr.buf_addr[AXI_ADDR_W-1:PAGE_SHIFT];
    end else if (up_from_header) begin
      beat_page = header_page_up;
    end else if (up_from_page) begin
      beat_page = next_page_up;
    end else begin
      beat_page = next_page;
    end
  end

  assign beat_addr   = {beat_page, beat_offset, BEAT_SHIFT'(0)};
  assign burst_start = (burst_left == '0);
  assign skip        = (wr_beats == '0);
  assign beats_left  = wr_beats - beat_index;
  assign page_left   = PAGE_BEATS_W'(PAGE_BEATS) - PAGE_BEATS_W'(beat_offset);

  // a burst stops at 16 beats, the end of the step or the 4 KB page
  always_comb begin
    burst_len = burst_len_t'(MAX_BURST);
    if (beats_left < beat_count_t'(burst_len)) begin
      burst_len = burst_len_t'(beats_left);
    end
    if (PAGE_BEATS_W'(page_left) < PAGE_BEATS_W'(burst_len)) begin
      burst_len = burst_len_t'(page_left);
    end
  end

  // issue, ring writes between bursts
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [OUTSTANDING_W-1:0] outstanding_next;
  logic                     step_push_ready;
  logic [ STEP_LEVEL_W-1:0] step_level;
  logic                     data_fire;
  logic                     ring_fire;
  logic                     b_fire;
  logic                     data_b;
  logic                     out_done_fire;

  assign data_fire        = wr_valid && wr_ready;
  assign ring_fire        = ring_wr_valid && ring_wr_ready;
  assign outstanding_next = outstanding + OUTSTANDING_W'(aw_push_valid) - OUTSTANDING_W'(b_fire);

  // Both readies are flops, set for the next cycle from the room that the address and data skid
  // buffers, the write credit and the step queue keep after this cycle. A data beat waits for
  // step queue room even when it is not the last of its step, because the flop cannot see it.
  burst_len_t                    burst_left_next;
  logic                          burst_start_next;
  logic                          aw_room_next;
  logic                          w_room_next;
  logic                          credit_next;
  logic       [STEP_LEVEL_W-1:0] step_level_next;
  logic                          ring_turn_next;

  always_comb begin
    burst_left_next = burst_left;
    if (data_fire && !skip) begin
      burst_left_next = burst_start ? burst_len - 1'b1 : burst_left - 1'b1;
    end
  end

  assign burst_start_next = (burst_left_next == '0);
  assign aw_room_next = !m_axi_awvalid || m_axi_awready || (aw_push_ready && !aw_push_valid);
  assign w_room_next = !m_axi_wvalid || m_axi_wready || (w_push_ready && !w_push_valid);
  assign credit_next = (outstanding_next < OUTSTANDING_W'(OUTSTANDING));
  assign step_level_next = step_level + STEP_LEVEL_W'(data_fire && wr_last) -
      STEP_LEVEL_W'(out_done_valid && out_done_ready);

  // a ring write offered in the cycle before a burst boundary goes ahead of the data there
  assign ring_turn_next = ring_wr_valid && !ring_fire && burst_start_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_ready <= 1'b0;
      wr_ready      <= 1'b0;
    end else begin
      ring_wr_ready <= ring_turn_next && aw_room_next && w_room_next && credit_next;
      wr_ready <= !ring_turn_next && w_room_next &&
          (step_level_next != STEP_LEVEL_W'(STEP_DEPTH)) &&
          (!burst_start_next || (aw_room_next && credit_next));
    end
  end

  always_comb begin
    aw_push_valid = 1'b0;
    aw_push_data  = '0;
    w_push_valid  = 1'b0;
    w_push_data   = '0;
    if (ring_fire) begin
      aw_push_valid     = 1'b1;
      aw_push_data.id   = RING_ID;
      aw_push_data.addr = ring_wr_addr;
      aw_push_data.len  = '0;
      w_push_valid      = 1'b1;
      w_push_data.data  = ring_wr_data;
      w_push_data.strb  = '1;
      w_push_data.last  = 1'b1;
    end else if (data_fire && !skip) begin
      aw_push_valid = burst_start;
      aw_push_data.id = DATA_ID;
      aw_push_data.addr = beat_addr;
      aw_push_data.len = AXI_LEN_W'(burst_len - 1'b1);
      w_push_valid = 1'b1;
      w_push_data.data = wr_data;
      w_push_data.strb = wr_strb;
      w_push_data.last  = burst_start ? (burst_len == burst_len_t'(1)) :
          (burst_left == burst_len_t'(1));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index  <= '0;
      first_beat  <= 1'b1;
      burst_left  <= '0;
      step_bursts <= '0;
    end else if (data_fire) begin
      beat_index  <= wr_last ? '0 : beat_index + 1'b1;
      first_beat  <= wr_last;
      step_bursts <= wr_last ? '0 : step_bursts + beat_count_t'(burst_start && !skip);
      burst_left  <= burst_left_next;
    end
  end

  always_ff @(posedge clk) begin
    if (data_fire) begin
      next_page      <= beat_page;
      next_offset    <= beat_offset + 1'b1;
      up_from_header <= first_beat && (beat_offset == '1);
      up_from_page   <= !first_beat && (beat_offset == '1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding_next;
    end
  end

  // steps waiting for their responses
  step_entry_t step_push_data;
  logic        step_valid;
  step_entry_t step_head;

  always_comb begin
    step_push_data.job        = wr_hdr.job;
    step_push_data.decoder    = wr_hdr.decoder;
    step_push_data.iterations = wr_hdr.iterations;
    step_push_data.suspended  = wr_hdr.suspended;
    step_push_data.bursts     = step_bursts + beat_count_t'(burst_start && !skip);
  end

  kyl_fifo #(
      .T    (step_entry_t),
      .DEPTH(STEP_DEPTH)
  ) u_step_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(data_fire && wr_last),
      .push_ready(step_push_ready),
      .push_data (step_push_data),
      .pop_valid (step_valid),
      .pop_ready (out_done_fire),
      .pop_data  (step_head),
      .level     (step_level)
  );

  // Responses come back in order per id. bready stays high, so the memory never stops taking W
  // beats while a complete step waits for out_done. Each data burst leaves a mark in a queue that
  // says whether it ends its step, and the response that takes a step-ending mark closes the step
  // with its error bit, so steps behind a waiting head keep collecting their responses.
  logic burst_push;
  logic burst_end;
  logic burst_mark_valid;
  logic burst_mark;
  logic burst_push_ready;
  logic [OUTSTANDING_W-1:0] burst_level;
  logic step_error;
  logic answer_push;
  logic answer_push_ready;
  logic answer_valid;
  logic answer_error;
  logic [STEP_LEVEL_W-1:0] answer_level;
  logic head_empty;
  logic head_complete;

  assign burst_push    = aw_push_valid && !ring_fire;
  assign burst_end     = (beat_count_t'(burst_len) == beats_left);
  assign m_axi_bready  = rst_n;
  assign b_fire        = m_axi_bvalid && m_axi_bready;
  assign data_b        = b_fire && (m_axi_bid == DATA_ID);
  assign answer_push   = data_b && burst_mark;
  assign head_empty    = (step_head.bursts == '0);
  assign head_complete = step_valid && (head_empty || answer_valid);
  assign out_done_fire = out_done_valid && out_done_ready;

  kyl_fifo #(
      .T    (logic),
      .DEPTH(OUTSTANDING)
  ) u_burst_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(burst_push),
      .push_ready(burst_push_ready),
      .push_data (burst_end),
      .pop_valid (burst_mark_valid),
      .pop_ready (data_b),
      .pop_data  (burst_mark),
      .level     (burst_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_error <= 1'b0;
    end else if (data_b) begin
      step_error <= !burst_mark && (step_error || m_axi_bresp[1]);
    end
  end

  // steps whose responses are all in, with their error bit
  kyl_fifo #(
      .T    (logic),
      .DEPTH(STEP_DEPTH)
  ) u_answer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(answer_push),
      .push_ready(answer_push_ready),
      .push_data (step_error || m_axi_bresp[1]),
      .pop_valid (answer_valid),
      .pop_ready (out_done_fire && !head_empty),
      .pop_data  (answer_error),
      .level     (answer_level)
  );

  // Checks arrive in step order, usually well before the last response, and wait in a receive
  // slice, so check_ready leaves a flop and a check can meet its step in any cycle.
  logic       held_check_valid;
  logic       held_check_ready;
  kyl_check_t held_check;

  kyl_rx_slice #(
      .T    (kyl_check_t),
      .DEPTH(SLICE_DEPTH)
  ) u_check_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_valid),
      .in_ready (check_ready),
      .in_data  (check_data),
      .out_valid(held_check_valid),
      .out_ready(held_check_ready),
      .out_data (held_check)
  );

  assign out_done_valid      = head_complete && held_check_valid;
  assign held_check_ready    = out_done_fire;
  assign out_done.job        = step_head.job;
  assign out_done.crc_ok     = held_check.crc_ok;
  assign out_done.dma_error  = !head_empty && answer_error;
  assign out_done.decoder    = step_head.decoder;
  assign out_done.iterations = step_head.iterations;
  assign out_done.suspended  = step_head.suspended;
  assign out_done.corr_0to1  = held_check.corr_0to1;
  assign out_done.corr_1to0  = held_check.corr_1to0;

  assign evt_dma_error       = data_b && m_axi_bresp[1];
  assign ring_rsp_valid      = b_fire && (m_axi_bid == RING_ID);
  assign ring_rsp_error      = m_axi_bresp[1];

  // header fields of the core and slot, and what only the assertions read
  logic unused_fields;

  assign unused_fields = ^{wr_hdr.core, wr_hdr.slot, wr_hdr.profile, wr_hdr.bank, wr_hdr.step,
                           m_axi_bresp[0], burst_push_ready, burst_mark_valid, burst_level,
                           answer_push_ready, answer_level};

`ifndef SYNTHESIS
  // data input
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> wr_valid)
  else $error("kyl_dma: wr_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && !wr_ready |=> $stable(
      {wr_data, wr_strb, wr_last, wr_beats, wr_hdr}
  ))
  else $error("kyl_dma: data beat changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    data_fire && !skip |-> wr_last == (beat_index == wr_beats - 1'b1))
  else $error("kyl_dma: step length differs from its beat count");
  assert property (@(posedge clk) disable iff (!rst_n) data_fire && skip |-> wr_last)
  else $error("kyl_dma: empty step with more than one beat");
  assert property (@(posedge clk) disable iff (!rst_n)
    data_fire && beat_index == '0 |-> wr_hdr.buf_addr[BEAT_SHIFT-1:0] == '0)
  else $error("kyl_dma: buffer not 64-byte aligned");
  assert property (@(posedge clk) disable iff (!rst_n) first_beat == (beat_index == '0))
  else $error("kyl_dma: first-beat flag disagrees with the beat index");

  // every beat after the first of a step is one beat above the last
  logic [AXI_ADDR_W-1:0] last_beat_addr;

  always_ff @(posedge clk) begin
    if (data_fire) begin
      last_beat_addr <= beat_addr;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    data_fire && !first_beat |-> beat_addr == last_beat_addr + AXI_ADDR_W'(BEAT_BYTES))
  else $error("kyl_dma: beat address is not one beat above the last");

  // ring input
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_wr_valid && !ring_wr_ready |=> ring_wr_valid && $stable(
      {ring_wr_addr, ring_wr_data}
  ))
  else $error("kyl_dma: ring write changed while waiting");

  // registered readies
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_ready && ring_wr_ready))
  else $error("kyl_dma: data and ring readies high together");
  assert property (@(posedge clk) disable iff (!rst_n) ring_wr_ready |-> ring_wr_valid)
  else $error("kyl_dma: ring ready without a waiting ring write");
  assert property (@(posedge clk) disable iff (!rst_n) ring_fire |-> burst_start)
  else $error("kyl_dma: ring write taken inside a burst");
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_start && $past(ring_wr_valid && !ring_fire) |-> !data_fire)
  else $error("kyl_dma: data beat ahead of a ring write waiting at a burst boundary");
  assert property (@(posedge clk) disable iff (!rst_n) data_fire && wr_last |-> step_push_ready)
  else $error("kyl_dma: step queue overflow");

  // check input and its slice
  assert property (@(posedge clk) disable iff (!rst_n)
    check_valid && !check_ready |=> check_valid && $stable(
      check_data
  ))
  else $error("kyl_dma: check changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    held_check_valid && held_check_ready |-> head_complete && out_done_ready)
  else $error("kyl_dma: check taken without the out_done of its step");

  // bursts
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_push_valid |->
    {1'b0, aw_push_data.addr[11:BEAT_SHIFT]} + 7'(aw_push_data.len) < 7'(PAGE_BEATS))
  else $error("kyl_dma: burst crosses a 4 KB boundary");
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_push_valid |-> aw_push_data.len < AXI_LEN_W'(MAX_BURST))
  else $error("kyl_dma: burst longer than 16 beats");
  assert property (@(posedge clk) disable iff (!rst_n) aw_push_valid |-> aw_push_ready)
  else $error("kyl_dma: address queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) w_push_valid |-> w_push_ready)
  else $error("kyl_dma: data queue overflow");
  assert property (@(posedge clk) disable iff (!rst_n) !(ring_fire && data_fire))
  else $error("kyl_dma: ring write inside a data beat");
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_push_valid |-> outstanding < OUTSTANDING_W'(OUTSTANDING))
  else $error("kyl_dma: burst issued without a write credit");
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= OUTSTANDING_W'(OUTSTANDING))
  else $error("kyl_dma: outstanding count out of range");

  // axi channels hold while waiting
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_head
  ))
  else $error("kyl_dma: aw changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_head
  ))
  else $error("kyl_dma: w changed while waiting");

  // responses
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid |-> (m_axi_bid == DATA_ID) || (m_axi_bid == RING_ID))
  else $error("kyl_dma: response with an unknown id");
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> outstanding != '0)
  else $error("kyl_dma: response without an outstanding write");
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bresp != 2'b01)
  else $error("kyl_dma: exclusive okay on a normal write");
  assert property (@(posedge clk) disable iff (!rst_n)
    out_done_valid && !out_done_ready |=> out_done_valid && $stable(
      out_done
  ))
  else $error("kyl_dma: out_done changed while waiting");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        wr_valid,
        check_valid,
        ring_wr_valid,
        out_done_ready,
        m_axi_awready,
        m_axi_wready,
        m_axi_bvalid
      }
  ))
  else $error("kyl_dma: unknown handshake input");

  // response counting
  localparam int unsigned COUNT_W = BEAT_IDX_W + STEP_LEVEL_W + 2;

  logic [COUNT_W-1:0] issued_bursts;
  logic [COUNT_W-1:0] answered;

  // data bursts of steps without out_done, and the responses that came back for them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_bursts <= '0;
      answered      <= '0;
    end else begin
      issued_bursts <= issued_bursts + COUNT_W'(burst_push) -
          (out_done_fire ? COUNT_W'(step_head.bursts) : '0);
      answered <= answered + COUNT_W'(data_b) -
          (out_done_fire ? COUNT_W'(step_head.bursts) : '0);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) burst_push |-> burst_push_ready)
  else $error("kyl_dma: more data bursts in flight than write credits");
  assert property (@(posedge clk) disable iff (!rst_n) data_b |-> burst_mark_valid)
  else $error("kyl_dma: data response without a burst in flight");
  assert property (@(posedge clk) disable iff (!rst_n) answer_push |-> answer_push_ready)
  else $error("kyl_dma: answered steps overflow");
  assert property (@(posedge clk) disable iff (!rst_n) answer_level <= step_level)
  else $error("kyl_dma: a step answered before its last beat");
  assert property (@(posedge clk) disable iff (!rst_n)
    issued_bursts == answered + COUNT_W'(burst_level))
  else $error("kyl_dma: a data response lost or counted twice");
  assert property (@(posedge clk) disable iff (!rst_n) answered <= issued_bursts)
  else $error("kyl_dma: more responses than bursts");
  assert property (@(posedge clk) disable iff (!rst_n)
    head_complete |-> answered >= COUNT_W'(step_head.bursts))
  else $error("kyl_dma: out_done before the last response of its step");
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid && !head_complete |-> answered < COUNT_W'(step_head.bursts))
  else $error("kyl_dma: step with every response in but not complete");
  assert property (@(posedge clk) disable iff (!rst_n)
    step_level == '0 |-> answered <= COUNT_W'(step_bursts))
  else $error("kyl_dma: responses ahead of the bursts of the streaming step");
`endif

endmodule
