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

  // word address split into bank and row
  bank_t [PORTS-1:0] port_bank;
  row_t  [PORTS-1:0] port_row;

  for (genvar p = 0; p < PORTS; p++) begin : g_addr
    logic [ADDR_W-1:0] address;

    assign address = ADDR_W'(req[p].slot) * ADDR_W'(SLOT_BEATS) + ADDR_W'(req[p].word);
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

    assign bank_writer_hit = req_valid[0] && (port_bank[0] == bank_t'(b));

    for (genvar r = 0; r < READERS; r++) begin : g_reader
      assign reader_request[r] = req_valid[r+1] && (port_bank[r+1] == bank_t'(b));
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
    assign write = bank_writer_hit && req[0].write;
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
        .write_data(req[0].wdata),
        .read_data (bank_read_data[b])
    );
  end

  always_comb begin
    req_ready = '0;
    for (int b = 0; b < SB_BANKS; b++) req_ready |= bank_grant[b];
  end

  // read return, two cycles after acceptance
  logic  [PORTS-1:0] read_issued;
  bank_t [PORTS-1:0] read_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_issued <= '0;
      read_bank   <= '0;
      rsp_valid   <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        read_issued[p] <= req_valid[p] && req_ready[p] && !req[p].write;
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
    a_word_in_slot :
    assert property (req_valid[p] |-> req[p].word < BEAT_IDX_W'(SLOT_BEATS));

    a_request_held :
    assert property (req_valid[p] && !req_ready[p] |=> req_valid[p] && $stable(req[p]));

    a_read_latency :
    assert property (req_valid[p] && req_ready[p] && !req[p].write |-> ##2 rsp_valid[p]);

    a_no_stray_response :
    assert property (rsp_valid[p] |-> $past(req_valid[p] && req_ready[p] && !req[p].write, 2));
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
