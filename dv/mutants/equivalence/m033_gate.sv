module m033_pass_end (
    input  logic clk,
    input  logic rst_n,
    input  logic start,
    input  logic pass_busy,
    output logic running,
    output logic pass_end
);

  logic pipe_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_busy <= '1;
    end else begin
      pipe_busy <= pass_busy || start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
    end else if (pass_end) begin
      running <= 1'b0;
    end
  end

  assign pass_end = running && !pipe_busy;

endmodule
