module m076_cancel (
    input  logic clk,
    input  logic rst_n,
    input  logic start_valid,
    input  logic loading_cancel,
    input  logic column_take,
    input  logic load_last,
    input  logic pipe_empty,
    output logic start_ready,
    output logic cancel_valid = 1'b0
);

  logic loading_done;
  logic cancel_finish;
  logic start;

  // the proof starts from the reset state
  logic load_active = 1'b0;
  logic cancelling = 1'b0;
  logic beat_sent = 1'b1;

  assign start_ready   = !load_active;
  assign start         = start_valid && start_ready;
  assign loading_done  = column_take && load_last;
  assign cancel_finish = cancelling && !loading_done && pipe_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active <= 1'b0;
      cancelling  <= 1'b0;
      beat_sent   <= '1;
    end else if (start) begin
      load_active <= 1'b1;
      cancelling  <= 1'b0;
      beat_sent   <= 1'b0;
    end else if (loading_done || cancel_finish) begin
      load_active <= 1'b0;
      cancelling  <= 1'b0;
    end else begin
      if (load_active && loading_cancel) cancelling <= 1'b1;
      if (column_take) beat_sent <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel_valid <= 1'b0;
    end else begin
      cancel_valid <= cancel_finish && beat_sent;
    end
  end

endmodule
