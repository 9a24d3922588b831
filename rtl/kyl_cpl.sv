module kyl_cpl
  import kyl_pkg::*;
#(
    parameter kyl_cfg_t CFG = KYL_CFG_DEFAULT,
    parameter type cpl_t = kyl_cpl_t,
    localparam int unsigned RING_IDX_W = 17,
    localparam int unsigned RING_ENTRY_W = 16
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     entry_valid,
    output logic                     entry_ready,
    input  cpl_t                     entry_data,
    output logic                     evt_completion,
    output logic                     cpl_valid,
    input  logic                     cpl_ready,
    output cpl_t                     cpl_data,
    input  logic                     ring_en,
    input  logic  [  AXI_ADDR_W-1:0] ring_base,
    input  logic  [  RING_IDX_W-1:0] ring_size,
    input  logic  [  RING_IDX_W-1:0] ring_head,
    output logic  [  RING_IDX_W-1:0] ring_tail,
    output logic                     ring_stopped,
    output logic                     ring_error,
    output logic  [RING_ENTRY_W-1:0] ring_error_entry,
    output logic                     ring_wr_valid,
    input  logic                     ring_wr_ready,
    output logic  [  AXI_ADDR_W-1:0] ring_wr_addr,
    output beat_t                    ring_wr_data,
    input  logic                     ring_rsp_valid,
    input  logic                     ring_rsp_error
);

  localparam int unsigned DEPTH = int'(CFG.cpl_fifo_depth);
  localparam int unsigned IN_FLIGHT = 4;
  localparam int unsigned IN_FLIGHT_W = $clog2(IN_FLIGHT + 1);
  localparam int unsigned RECORD_SHIFT = $clog2(CPL_RECORD_BYTES);
  localparam int unsigned BASE_HIGH_SHIFT = RECORD_SHIFT + RING_ENTRY_W;
  localparam int unsigned CPL_W = $bits(cpl_t);

  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [IN_FLIGHT_W-1:0] in_flight_t;

  if (CPL_W > 8 * (CPL_RECORD_BYTES - 1)) begin : g_bad_width
    $error("kyl_cpl: completion record does not fit in 63 bytes");
  end

  // completion queue
  logic                       head_valid;
  logic [$clog2(DEPTH+1)-1:0] queue_level;
  logic                       head_leave;
  cpl_t                       head;
  logic                       queue_ready;
  logic                       room;

  // The room for an entry is registered, counting the entry of this cycle but not the one that
  // leaves, so the job table's release path starts at a register. A full queue takes its next
  // entry one cycle after a record leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room <= 1'b0;
    end else begin
      room <= ({1'b0, queue_level} + ($clog2(DEPTH + 1) + 1)'(entry_valid && room)) <
          ($clog2(DEPTH + 1) + 1)'(DEPTH);
    end
  end

  assign entry_ready = room;

  kyl_fifo #(
      .T    (cpl_t),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(entry_valid && room),
      .push_ready(queue_ready),
      .push_data (entry_data),
      .pop_valid (head_valid),
      .pop_ready (head_leave),
      .pop_data  (head),
      .level     (queue_level)
  );

  assign evt_completion = entry_valid && entry_ready;

  // Ring responses are registered on entry, so the ring sees each one a cycle after its
  // handshake and may offer one more write after a failed response.
  logic response_valid;
  logic response_error;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid <= 1'b0;
      response_error <= 1'b0;
    end else begin
      response_valid <= ring_rsp_valid;
      response_error <= ring_rsp_error;
    end
  end

  // ring state
  ring_idx_t  issue;
  in_flight_t pending;
  in_flight_t stale;
  logic       ring_live;
  logic       ring_full;
  logic       offer_fire;
  logic       fail;

  assign ring_live = ring_en && !ring_stopped;
  assign ring_full = ((issue - ring_head) == ring_size);
  assign fail      = response_valid && (stale == '0) && response_error;

  // head progress
  logic port_done;
  logic port_waiting;
  logic ring_done;
  logic ring_blocks;
  logic ring_clear;
  logic cpl_fire;

  assign ring_blocks = ring_live && !ring_done && !ring_wr_valid && ring_full;
  assign cpl_valid   = head_valid && !port_done && (port_waiting || !ring_blocks);
  assign cpl_data    = head;
  assign cpl_fire    = cpl_valid && cpl_ready;
  assign offer_fire  = ring_wr_valid && ring_wr_ready;
  assign ring_clear  = ring_done || offer_fire || (!ring_live && !ring_wr_valid);
  assign head_leave  = head_valid && (port_done || cpl_fire) && ring_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_done    <= 1'b0;
      port_waiting <= 1'b0;
      ring_done    <= 1'b0;
    end else if (head_leave) begin
      port_done    <= 1'b0;
      port_waiting <= 1'b0;
      ring_done    <= 1'b0;
    end else begin
      port_done    <= port_done || cpl_fire;
      port_waiting <= cpl_valid && !cpl_ready;
      ring_done    <= ring_done || offer_fire;
    end
  end

  // ring write of the head, held until the dma takes it
  logic                    offer_start;
  logic [RING_ENTRY_W-1:0] entry_index;
  logic                    phase;

  assign offer_start = head_valid && !ring_done && !ring_wr_valid && ring_live && !fail &&
      (stale == '0) && !ring_full && (pending < in_flight_t'(IN_FLIGHT));

  // The ring's base and size refuse writes while the ring is enabled, so the index mask and the
  // upper part of the base plus one are registered beside them, and an offer adds only the low
  // bits of the base to the index.
  logic [              RING_IDX_W-1:0] ring_mask;
  logic [AXI_ADDR_W-1:BASE_HIGH_SHIFT] base_high_up;
  logic [              RING_ENTRY_W:0] address_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_mask    <= '0;
      base_high_up <= '0;
    end else begin
      ring_mask    <= ring_size - 1'b1;
      base_high_up <= ring_base[AXI_ADDR_W-1:BASE_HIGH_SHIFT] + 1'b1;
    end
  end

  assign entry_index = RING_ENTRY_W'(issue & ring_mask);
  assign phase = ((issue & ring_size) == '0);
  assign address_low = {1'b0, ring_base[BASE_HIGH_SHIFT-1:RECORD_SHIFT]} + {1'b0, entry_index};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr_valid <= 1'b0;
    end else if (offer_start) begin
      ring_wr_valid <= 1'b1;
    end else if (ring_wr_ready) begin
      ring_wr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_start) begin
      ring_wr_addr <= {
        address_low[RING_ENTRY_W] ? base_high_up : ring_base[AXI_ADDR_W-1:BASE_HIGH_SHIFT],
        address_low[RING_ENTRY_W-1:0],
        RECORD_SHIFT'(0)
      };
      ring_wr_data <= {phase, (BEAT_W - 1 - CPL_W)'(0), head};
    end
  end

  // an offer still waiting when a write fails goes out stale
  logic offer_dead;
  logic live_fire;
  logic dead_fire;
  logic stale_rsp;

  assign live_fire = offer_fire && !offer_dead;
  assign dead_fire = offer_fire && offer_dead;
  assign stale_rsp = response_valid && (stale != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_dead <= 1'b0;
    end else if (offer_fire) begin
      offer_dead <= 1'b0;
    end else if (fail && ring_wr_valid) begin
      offer_dead <= 1'b1;
    end
  end

  // pointers and responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue            <= '0;
      ring_tail        <= '0;
      pending          <= '0;
      stale            <= '0;
      ring_stopped     <= 1'b0;
      ring_error       <= 1'b0;
      ring_error_entry <= '0;
    end else begin
      pending    <= pending + in_flight_t'(offer_fire) - in_flight_t'(response_valid);
      ring_error <= fail;
      if (fail) begin
        // writes issued behind the failed one are answered but never counted
        issue            <= ring_tail;
        stale            <= pending - 1'b1 + in_flight_t'(offer_fire);
        ring_error_entry <= RING_ENTRY_W'(ring_tail & (ring_size - 1'b1));
      end else begin
        issue <= issue + ring_idx_t'(live_fire);
        stale <= stale + in_flight_t'(dead_fire) - in_flight_t'(stale_rsp);
        if (response_valid && !stale_rsp) begin
          ring_tail <= ring_tail + 1'b1;
        end
      end
      if (!ring_en) begin
        ring_stopped <= 1'b0;
      end else if (fail) begin
        ring_stopped <= 1'b1;
      end
    end
  end

  // read only by the assertions
  logic unused_checks;

  assign unused_checks = ^{ring_base[RECORD_SHIFT-1:0], queue_ready};

`ifndef SYNTHESIS
  // queue input
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid && !entry_ready |=> entry_valid)
  else $error("kyl_cpl: entry_valid dropped while waiting");

  // completion port
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_valid && !cpl_ready |=> cpl_valid && $stable(
      cpl_data
  ))
  else $error("kyl_cpl: completion changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) port_done |-> !cpl_valid)
  else $error("kyl_cpl: record offered twice on the port");

  assert property (@(posedge clk) disable iff (!rst_n) port_done || ring_done |-> queue_level != '0)
  else $error("kyl_cpl: head progress without a head");

  // ring writes
  assert property (@(posedge clk) disable iff (!rst_n) ring_base[RECORD_SHIFT-1:0] == '0)
  else $error("kyl_cpl: ring base not 64-byte aligned");
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_wr_valid && !ring_wr_ready |=> ring_wr_valid && $stable(
      {ring_wr_addr, ring_wr_data}
  ))
  else $error("kyl_cpl: ring write changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) ring_done |-> !ring_wr_valid)
  else $error("kyl_cpl: record written to the ring twice");
  assert property (@(posedge clk) disable iff (!rst_n) response_valid |-> pending != '0)
  else $error("kyl_cpl: ring response without a write");
  assert property (@(posedge clk) disable iff (!rst_n) pending <= in_flight_t'(IN_FLIGHT))
  else $error("kyl_cpl: too many ring writes in flight");
  assert property (@(posedge clk) disable iff (!rst_n)
    (pending == in_flight_t'(IN_FLIGHT)) || fail |=> !$rose(ring_wr_valid))
  else $error("kyl_cpl: ring write offered at the in-flight limit or at a failed response");
  assert property (@(posedge clk) disable iff (!rst_n) stale <= pending)
  else $error("kyl_cpl: stale count above pending writes");
  assert property (@(posedge clk) disable iff (!rst_n)
    (stale == '0) && !offer_dead |-> (issue - ring_tail) == ring_idx_t'(pending))
  else $error("kyl_cpl: issue pointer out of step with the tail");
  assert property (@(posedge clk) disable iff (!rst_n) !ring_en |=> !ring_stopped)
  else $error("kyl_cpl: ring stopped while disabled");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {entry_valid, cpl_ready, ring_en, ring_wr_ready, ring_rsp_valid}
  ))
  else $error("kyl_cpl: unknown handshake input");

  // the registered room never admits an entry that the queue cannot take
  assert property (@(posedge clk) disable iff (!rst_n) room |-> queue_ready)
  else $error("kyl_cpl: room registered for a full queue");

  // the registered ring geometry is current whenever a record is offered
  assert property (@(posedge clk) disable iff (!rst_n)
    offer_start |-> ring_mask == ring_size - 1'b1 &&
    base_high_up == ring_base[AXI_ADDR_W-1:BASE_HIGH_SHIFT] + 1'b1)
  else $error("kyl_cpl: ring geometry changed within a cycle of an offer");
`endif

endmodule
