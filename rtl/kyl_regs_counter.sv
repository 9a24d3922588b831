module kyl_regs_counter
  import kyl_pkg::*;
#(
    parameter int unsigned INC_W = 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [     INC_W-1:0] increment,
    input  logic                  clear,
    output logic [APB_DATA_W-1:0] value
);

  logic [APB_DATA_W:0] sum;

  assign sum = {1'b0, value} + (APB_DATA_W + 1)'(increment);

  // a read clears the count but keeps the events of its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      value <= '0;
    end else if (clear) begin
      value <= APB_DATA_W'(increment);
    end else if (sum[APB_DATA_W]) begin
      value <= '1;
    end else begin
      value <= sum[APB_DATA_W-1:0];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !clear && (value == '1) |=> (value == '1))
  else $error("kyl_regs_counter: saturated count moved without a read");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear, increment}))
  else $error("kyl_regs_counter: unknown input");
`endif

endmodule
