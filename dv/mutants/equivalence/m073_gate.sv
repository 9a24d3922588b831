module m073_issue #(
    parameter int unsigned INDEX_W = 4,
    parameter int unsigned POS_W = 3,
    parameter int unsigned FBUSY_W = 3
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic               start_decode,
    input  logic [INDEX_W-1:0] start_count,
    input  logic               start_last_in_layer,
    input  logic               next_last_in_layer,
    input  logic               hazard,
    output logic               issue_valid,
    output logic               issue_last_taken,
    output logic [  POS_W-1:0] position = '0,
    output logic [INDEX_W-1:0] index = '0,
    output logic [        3:0] layer = '0
);

  localparam logic [POS_W-1:0] LAYER_LAST_POS = '1;

  logic               hold_last;
  logic [INDEX_W-1:0] next_index;
  logic [  POS_W-1:0] next_position;

  // the proof starts from the reset state
  logic               active = 1'b0;
  logic               decode = 1'b1;
  logic [INDEX_W-1:0] last_index = '0;
  logic               entry_last = 1'b1;
  logic [FBUSY_W-1:0] fbusy = '0;

  // the check pipeline, the only reader of issue_last, takes it with issue_valid
  assign hold_last = decode && entry_last && (fbusy != '0);
  assign issue_valid = active && !hazard && !hold_last;
  assign issue_last_taken = issue_valid && entry_last;
  assign next_index = index + 1'b1;
  assign next_position = entry_last ? '0 : position + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      decode     <= 1'b1;
      index      <= '0;
      last_index <= '0;
      position   <= '0;
      layer      <= '0;
      entry_last <= 1'b1;
      fbusy      <= '0;
    end else begin
      if (fbusy != '0) begin
        fbusy <= fbusy - 1'b1;
      end
      if (start) begin
        active     <= 1'b1;
        decode     <= start_decode;
        index      <= '0;
        last_index <= INDEX_W'(start_count - 1'b1);
        position   <= '0;
        layer      <= '0;
        entry_last <= start_last_in_layer || (start_count == INDEX_W'(1));
      end else if (issue_valid) begin
        if (index == last_index) begin
          active <= 1'b0;
        end
        index <= next_index;
        position <= next_position;
        layer <= entry_last ? layer + 1'b1 : layer;
        entry_last <= next_last_in_layer || (next_index == last_index) ||
            (next_position == LAYER_LAST_POS);
        if (decode && entry_last) begin
          fbusy <= FBUSY_W'(position) + 1'b1;
        end
      end
    end
  end

endmodule
