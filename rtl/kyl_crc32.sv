module kyl_crc32
  import kyl_crc32_table::*;
#(
    localparam int unsigned BYTES_W = $clog2(DATA_W / 8) + 1,
    localparam int unsigned PAD_W   = $clog2(DATA_W / 8)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               beat_valid,
    input  logic [ DATA_W-1:0] beat_data,
    input  logic [BYTES_W-1:0] beat_bytes,
    input  logic               beat_first,
    input  logic               beat_last,
    output logic               result_valid,
    output logic               result_match
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned CHUNK_W = DATA_W / CHUNKS;

  typedef logic [CRC_W-1:0][CRC_W-1:0] crc_matrix_t;

  function automatic logic [CRC_W-1:0] apply(crc_matrix_t rows, logic [CRC_W-1:0] value);
    logic [CRC_W-1:0] result;
    for (int j = 0; j < CRC_W; j++) begin
      result[j] = ^(rows[j] & value);
    end
    return result;
  endfunction

  logic [      DATA_W-1:0]             byte_mask;
  logic [      DATA_W-1:0]             masked_data;
  logic [       CRC_W-1:0][CHUNKS-1:0] partial_next;

  logic                                partial_valid;
  logic                                partial_first;
  logic                                partial_last;
  logic [       PAD_W-1:0]             partial_pad;
  logic [       CRC_W-1:0][CHUNKS-1:0] partial;

  logic                                term_valid;
  logic                                term_first;
  logic                                term_last;
  logic [       PAD_W-1:0]             term_pad;
  logic [       CRC_W-1:0]             data_term;

  logic                                state_last;
  logic [       PAD_W-1:0]             state_pad;
  logic [       CRC_W-1:0]             state;
  logic [       CRC_W-1:0]             history;

  logic [  UNDO_STEPS/3:0]             undo_valid;
  logic [UNDO_STEPS/3-1:0][ PAD_W-1:0] undo_pad;
  logic [  UNDO_STEPS/3:0][ CRC_W-1:0] undo_value;
  logic [       CRC_W-1:0]             undo_high;
  logic [       CRC_W-1:0]             undo_mid;
  logic [       CRC_W-1:0]             undo_low;

  // byte mask and partial parities
  always_comb begin
    for (int b = 0; b < BEAT_BYTES; b++) begin
      byte_mask[b*8+:8] = {8{BYTES_W'(b) < beat_bytes}};
    end
  end

  assign masked_data = beat_data & byte_mask;

  always_comb begin
    for (int j = 0; j < CRC_W; j++) begin
      for (int c = 0; c < CHUNKS; c++) begin
        partial_next[j][c] = ^(masked_data[c*CHUNK_W+:CHUNK_W] & DATA_TERMS[j][c*CHUNK_W+:CHUNK_W]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_valid <= 1'b0;
      term_valid    <= 1'b0;
    end else begin
      partial_valid <= beat_valid;
      term_valid    <= partial_valid;
    end
  end

  always_ff @(posedge clk) begin
    partial_first <= beat_first;
    partial_last  <= beat_last;
    partial_pad   <= PAD_W'(BEAT_BYTES - 32'(beat_bytes));
    partial       <= partial_next;
  end

  // data term of the beat
  always_ff @(posedge clk) begin
    term_first <= partial_first;
    term_last  <= partial_last;
    term_pad   <= partial_pad;
    for (int j = 0; j < CRC_W; j++) begin
      data_term[j] <= ^partial[j];
    end
  end

  // register recurrence, the only loop
  assign history = term_first ? INIT_NEXT : apply(STATE_TERMS, state);

  always_ff @(posedge clk) begin
    if (term_valid) begin
      state <= history ^ data_term;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_last <= 1'b0;
    end else begin
      state_last <= term_valid && term_last;
    end
  end

  always_ff @(posedge clk) begin
    state_pad <= term_pad;
  end

  // take back the zero padding of the last beat, two steps a stage
  always_comb begin
    undo_high = state;
    for (int k = UNDO_STEPS - 1; k >= UNDO_STEPS - 2; k--) begin
      if (state_pad[k]) begin
        undo_high = apply(UNDO_TERMS[k], undo_high);
      end
    end
  end

  always_comb begin
    undo_mid = undo_value[0];
    for (int k = UNDO_STEPS - 3; k >= UNDO_STEPS - 4; k--) begin
      if (undo_pad[0][k]) begin
        undo_mid = apply(UNDO_TERMS[k], undo_mid);
      end
    end
  end

  always_comb begin
    undo_low = undo_value[1];
    for (int k = UNDO_STEPS - 5; k >= 0; k--) begin
      if (undo_pad[1][k]) begin
        undo_low = apply(UNDO_TERMS[k], undo_low);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      undo_valid <= '0;
    end else begin
      undo_valid <= {undo_valid[UNDO_STEPS/3-1:0], state_last};
    end
  end

  always_ff @(posedge clk) begin
    undo_pad[0]   <= state_pad;
    undo_value[0] <= undo_high;
    undo_pad[1]   <= undo_pad[0];
    undo_value[1] <= undo_mid;
    undo_value[2] <= undo_low;
  end

  assign result_valid = undo_valid[UNDO_STEPS/3];
  assign result_match = (undo_value[UNDO_STEPS/3] == RESIDUE);

`ifndef SYNTHESIS
  // beat byte count
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid |-> (beat_bytes != '0) && (beat_bytes <= BYTES_W'(BEAT_BYTES)))
  else $error("kyl_crc32: beat byte count out of range");

  // only the last beat may be partial
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && !beat_last |-> beat_bytes == BYTES_W'(BEAT_BYTES))
  else $error("kyl_crc32: partial beat before the last");

  // messages open with a first beat and close with a last one
  logic in_message;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_message <= 1'b0;
    end else if (beat_valid) begin
      in_message <= !beat_last;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> beat_first == !in_message)
  else $error("kyl_crc32: first beat flag out of order");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({beat_valid, result_valid}))
  else $error("kyl_crc32: unknown valid");
`endif

endmodule
