module kyl_sense_buf
  import kyl_pkg::*;
#(
    parameter int unsigned PORTS = 4
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic        [PORTS-1:0] req_valid,
    output logic        [PORTS-1:0] req_ready,
    input  kyl_sb_req_t [PORTS-1:0] req,
    output logic        [PORTS-1:0] rsp_valid,
    output beat_t       [PORTS-1:0] rsp_data
);

  localparam int unsigned READERS = PORTS - 1;
  localparam int unsigned READER_W = $clog2(READERS);
  localparam int unsigned BANK_W = $clog2(SB_BANKS);
  localparam int unsigned WORDS = NUM_SLOTS * SLOT_BEATS;
  localparam int unsigned ADDR_W = $clog2(WORDS);
  localparam int unsigned BANK_ROWS = WORDS / SB_BANKS;
  localparam int unsigned BANK_ROW_W = $clog2(BANK_ROWS);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ROW_W-1:0] row_t;

  typedef struct packed {
    slot_t     slot;
    beat_idx_t word;
  } read_t;

  // every request enters a flop, and every ready pin leaves one
  logic        [PORTS-1:0] queued_valid;
  logic        [PORTS-1:0] queued_ready;
  kyl_sb_req_t [PORTS-1:0] queued;
  logic                    writer_ready;
  logic                    writer_valid;
  kyl_sb_req_t             writer_req;

  // The writer is never refused, so its request is registered as it comes and its ready is a flop
  // that is high from the first cycle after reset. A write reaches its bank a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_ready <= 1'b0;
      writer_valid <= 1'b0;
    end else begin
      writer_ready <= 1'b1;
      writer_valid <= req_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    writer_req <= req[0];
  end

  assign req_ready[0]    = writer_ready;
  assign queued_valid[0] = writer_valid;
  assign queued[0]       = writer_req;

  // readers wait in receive slices
  for (genvar p = 1; p < PORTS; p++) begin : g_slice
    read_t read_in;
    read_t read_out;

    assign read_in.slot = req[p].slot;
    assign read_in.word = req[p].word;

    kyl_rx_slice #(
        .T    (read_t),
        .DEPTH(2)
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (req_valid[p]),
        .in_ready (req_ready[p]),
        .in_data  (read_in),
        .out_valid(queued_valid[p]),
        .out_ready(queued_ready[p]),
        .out_data (read_out)
    );

    always_comb begin
      queued[p]      = '0;
      queued[p].slot = read_out.slot;
      queued[p].word = read_out.word;
    end
  end

  // word address split into bank and row
  bank_t [PORTS-1:0] port_bank;
  row_t  [PORTS-1:0] port_row;

  for (genvar p = 0; p < PORTS; p++) begin : g_addr
    logic [ADDR_W-1:0] address;

    assign address = ADDR_W'(queued[p].slot) * ADDR_W'(SLOT_BEATS) + ADDR_W'(queued[p].word);
    assign port_bank[p] = address[BANK_W-1:0];
    assign port_row[p] = address[ADDR_W-1:BANK_W];
  end

  // per-bank arbitration and memories
  logic  [SB_BANKS-1:0][PORTS-1:0] bank_grant;
  beat_t [SB_BANKS-1:0]            bank_read_data;

  for (genvar b = 0; b < SB_BANKS; b++) begin : g_bank
    logic                   bank_writer_hit;
    logic [    READERS-1:0] reader_request;
    logic [    READERS-1:0] reader_grant;
    logic [   READER_W-1:0] reader_index;
    logic                   reader_valid;
    logic                   enable;
    logic                   write;
    row_t                   row;
    row_t [2**READER_W-1:0] reader_row;

    assign bank_writer_hit = queued_valid[0] && (port_bank[0] == bank_t'(b));

    for (genvar r = 0; r < READERS; r++) begin : g_reader
      assign reader_request[r] = queued_valid[r+1] && (port_bank[r+1] == bank_t'(b));
    end

    kyl_rr_arb #(
        .N(READERS)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (reader_request),
        .advance    (reader_valid && !bank_writer_hit),
        .grant      (reader_grant),
        .grant_index(reader_index),
        .grant_valid(reader_valid)
    );

    assign bank_grant[b] = bank_writer_hit ? PORTS'(1) : {reader_grant, 1'b0};

    assign enable = bank_writer_hit || reader_valid;
    assign write = bank_writer_hit && queued[0].write;
    // padded to a power of two so that no index reads past the end
    always_comb begin
      reader_row = '0;
      reader_row[READERS-1:0] = port_row[PORTS-1:1];
    end

    assign row = bank_writer_hit ? port_row[0] : reader_row[reader_index];

    kyl_ram_1p #(
        .WIDTH(BEAT_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .enable    (enable),
        .write     (write),
        .address   (row),
        .write_data(queued[0].wdata),
        .read_data (bank_read_data[b])
    );
  end

  always_comb begin
    queued_ready = '0;
    for (int b = 0; b < SB_BANKS; b++) queued_ready |= bank_grant[b];
  end

  // read return, two cycles after the bank grant
  logic  [PORTS-1:0] read_issued;
  bank_t [PORTS-1:0] read_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued <= '0;
      read_bank   <= '0;
      rsp_valid   <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        read_issued[p] <= queued_valid[p] && queued_ready[p] && !queued[p].write;
        read_bank[p]   <= port_bank[p];
      end
      rsp_valid <= read_issued;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (read_issued[p]) rsp_data[p] <= bank_read_data[read_bank[p]];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (WORDS % SB_BANKS == 0);
    assert (PORTS >= 2);
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes and invariants
  a_writer_never_waits :
  assert property (req_valid[0] |-> req_ready[0]);

  for (genvar p = 0; p < PORTS; p++) begin : g_port_checks
    logic [$clog2(SLOT_BEATS+1)-1:0] reads_open;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_open <= '0;
      end else begin
        reads_open <= reads_open + (req_valid[p] && req_ready[p] && !req[p].write) - rsp_valid[p];
      end
    end

    a_word_in_slot :
    assert property (req_valid[p] |-> req[p].word < BEAT_IDX_W'(SLOT_BEATS));

    a_request_held :
    assert property (req_valid[p] && !req_ready[p] |=> req_valid[p] && $stable(req[p]));

    a_read_latency :
    assert property (queued_valid[p] && queued_ready[p] && !queued[p].write |-> ##2 rsp_valid[p]);

    a_no_stray_grant :
    assert property (rsp_valid[p] |-> $past(
        queued_valid[p] && queued_ready[p] && !queued[p].write, 2
    ));

    a_no_stray_response :
    assert property (rsp_valid[p] |-> reads_open != '0);
  end

  for (genvar p = 1; p < PORTS; p++) begin : g_reader_checks
    a_reader_reads_only :
    assert property (req_valid[p] |-> !req[p].write);
  end

  for (genvar b = 0; b < SB_BANKS; b++) begin : g_bank_checks
    a_one_grant_per_bank :
    assert property ($onehot0(bank_grant[b]));
  end
`endif

endmodule
