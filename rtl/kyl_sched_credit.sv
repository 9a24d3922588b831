module kyl_sched_credit
  import kyl_pkg::*;
#(
    localparam int unsigned SHARE_W  = 8,
    localparam int unsigned WINDOW_W = 8,
    // 256 · W with W up to 255, its sign, and room for one step past the limit
    localparam int unsigned CREDIT_W = SHARE_W + WINDOW_W + 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic        [ SHARE_W-1:0] soft_share,
    input  logic        [WINDOW_W-1:0] credit_window,
    input  logic        [NUM_SOFT-1:0] iteration_done,
    input  logic        [NUM_SOFT-1:0] iteration_host,
    input  logic                       background_waiting,
    output logic signed [CREDIT_W-1:0] credit,
    output logic                       credit_positive
);

  localparam int unsigned SHARE_STEP_W = SHARE_W + 2;
  localparam int unsigned DELTA_W = SHARE_STEP_W + $clog2(NUM_SOFT);

  typedef logic signed [DELTA_W-1:0] delta_t;
  typedef logic signed [CREDIT_W-1:0] credit_t;

  // steps of the iterations that ended this cycle
  delta_t delta;
  delta_t delta_sum;

  always_comb begin
    delta_sum = '0;
    for (int core = 0; core < NUM_SOFT; core++) begin
      if (iteration_done[core] && !iteration_host[core]) begin
        delta_sum = delta_sum - delta_t'({1'b0, 9'd256 - {1'b0, soft_share}});
      end else if (iteration_done[core] && background_waiting) begin
        delta_sum = delta_sum + delta_t'({1'b0, soft_share});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delta <= '0;
    end else begin
      delta <= delta_sum;
    end
  end

  // accumulate and hold within ±256 · W, also when the window shrinks
  credit_t limit;
  credit_t sum;

  assign limit = credit_t'({credit_window, 8'd0});
  assign sum   = credit + credit_t'(delta);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit <= '0;
    end else if (sum > limit) begin
      credit <= limit;
    end else if (sum < -limit) begin
      credit <= -limit;
    end else begin
      credit <= sum;
    end
  end

  assign credit_positive = (credit > 0);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) (credit <= credit_t'({$past(
      credit_window
  ), 8'd0})) && (credit >= -credit_t'({$past(
      credit_window
  ), 8'd0})))
  else $error("kyl_sched_credit: credit %0d outside the window", credit);
`endif

endmodule
