module kyl_regs_irq
  import kyl_pkg::*;
#(
    localparam int unsigned IRQ_W = 4,
    localparam int unsigned COAL_COUNT_W = 8,
    localparam int unsigned COAL_TIMER_W = 24
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    completion,
    input  logic                    error,
    input  logic                    drain,
    input  logic                    track,
    input  logic [       IRQ_W-1:0] status_clear,
    input  logic [       IRQ_W-1:0] enable,
    input  logic [COAL_COUNT_W-1:0] coal_count,
    input  logic [COAL_TIMER_W-1:0] coal_timer,
    output logic [       IRQ_W-1:0] status,
    output logic                    irq
);

  localparam int unsigned BIT_CPL = 0;
  localparam int unsigned BIT_ERROR = 1;
  localparam int unsigned BIT_DRAIN = 2;
  localparam int unsigned BIT_TRACK = 3;

  logic [COAL_COUNT_W-1:0] pending;
  logic [COAL_COUNT_W-1:0] pending_base;
  logic [COAL_COUNT_W-1:0] pending_next;
  logic [COAL_COUNT_W-1:0] threshold;
  logic                    timer_run;
  logic                    timer_run_next;
  logic [COAL_TIMER_W-1:0] elapsed;
  logic [COAL_TIMER_W-1:0] elapsed_next;
  logic                    first_completion;
  logic                    count_hit;
  logic                    timer_hit;
  logic [       IRQ_W-1:0] status_set;

  // completions since CPL was last cleared
  assign pending_base = status_clear[BIT_CPL] ? '0 : pending;
  assign pending_next = (completion && (pending_base != '1)) ? pending_base + 1'b1 : pending_base;
  assign threshold = (coal_count == '0) ? COAL_COUNT_W'(1) : coal_count;
  assign count_hit = completion && (pending_next >= threshold);

  // timer from the first of them
  assign first_completion = completion && (pending_base == '0);
  assign timer_run_next = first_completion || (timer_run && !status_clear[BIT_CPL]);

  always_comb begin
    if (first_completion) begin
      elapsed_next = COAL_TIMER_W'(1);
    end else if (elapsed == '1) begin
      elapsed_next = elapsed;
    end else begin
      elapsed_next = elapsed + 1'b1;
    end
  end

  assign timer_hit = timer_run_next && (coal_timer != '0) && (elapsed_next >= coal_timer);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending   <= '0;
      timer_run <= 1'b0;
      elapsed   <= '0;
    end else begin
      pending   <= pending_next;
      timer_run <= timer_run_next;
      if (timer_run_next) begin
        elapsed <= elapsed_next;
      end
    end
  end

  // status bits, a set beats a clear of the same cycle
  assign status_set[BIT_CPL]   = count_hit || timer_hit;
  assign status_set[BIT_ERROR] = error;
  assign status_set[BIT_DRAIN] = drain;
  assign status_set[BIT_TRACK] = track;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status <= '0;
    end else begin
      status <= (status & ~status_clear) | status_set;
    end
  end

  assign irq = |(status & enable);

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) !timer_run |-> (pending == '0))
  else $error("kyl_regs_irq: completions pending without a running timer");
  assert property (@(posedge clk) disable iff (!rst_n) status_set[BIT_CPL] |=> status[BIT_CPL])
  else $error("kyl_regs_irq: CPL set was lost");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {completion, error, drain, track, status_clear}
  ))
  else $error("kyl_regs_irq: unknown event input");
`endif

endmodule
