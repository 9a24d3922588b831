module m031_fill (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       fill_req_ready,
    input  logic       fill_mine,
    input  logic       fill_word_last,
    input  logic [1:0] cache_fill_needed,
    output logic       fill_req_valid = 1'b0,
    output logic       fill_req_buf = 1'b0,
    output logic       fill_take,
    output logic       fill_target
);

  logic fill_accept;

  // the proof starts from the reset state
  logic fill_open = 1'b0;
  logic fill_buf = 1'b0;

  assign fill_accept = fill_req_valid && fill_req_ready;
  assign fill_take   = fill_mine && (fill_open || fill_accept);
  assign fill_target = fill_open ? fill_buf : fill_req_buf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_req_valid <= 1'b0;
      fill_req_buf   <= 1'b0;
      fill_open      <= 1'b0;
      fill_buf       <= 1'b0;
    end else begin
      if (fill_accept) begin
        fill_req_valid <= 1'b0;
        fill_open      <= !(fill_take && fill_word_last);
        fill_buf       <= fill_req_buf;
      end else if (fill_take && fill_word_last) begin
        fill_open <= 1'b0;
      end
      if (!fill_req_valid && !fill_open && (cache_fill_needed != '0)) begin
        fill_req_valid <= 1'b1;
        fill_req_buf   <= !cache_fill_needed[0];
      end
    end
  end

endmodule
