module kyl_credit_progress_formal
  import kyl_pkg::*;
(
    input logic                clk,
    input logic [         7:0] soft_share,
    input logic [         7:0] credit_window,
    input logic [NUM_SOFT-1:0] iteration_done,
    input logic [NUM_SOFT-1:0] iteration_host,
    input logic                background_waiting,
    input logic [NUM_SOFT-1:0] background_runnable,
    input logic [NUM_SOFT-1:0] protectable
);

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  kyl_sched_credit u_credit (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .soft_share                    (soft_share),
      .credit_window                 (credit_window),
      .iteration_done                (iteration_done),
      .iteration_host                (iteration_host),
      .background_waiting            (background_waiting),
      .background_runnable           (background_runnable),
      .protectable                   (protectable),
      .credit                        (),
      .credit_positive               (),
      .protectable_kept              (),
      .protect_limit                 (),
      .core_positive                 (),
      .core_positive_after_host      (),
      .core_positive_after_background()
  );

  // one scheduling table and one set of protectable cores throughout
  logic [7:0]          share_first;
  logic [NUM_SOFT-1:0] protectable_first;

  always_ff @(posedge clk) begin
    share_first       <= soft_share;
    protectable_first <= protectable;
  end

  always_comb begin
    if (rst_n) assume ((soft_share == share_first) && (protectable == protectable_first));
  end

  // target and the background iterations m that spend a full core credit
  int target;
  int cost;
  int spend;

  int protected_cores;

  always_comb begin
    protected_cores = $countones(protectable);
    if ((soft_share <= 8'd128) && (protected_cores > 1)) protected_cores = 1;
    if (protected_cores == 2) target = int'(soft_share);
    else target = (2 * int'(soft_share) > 255) ? 255 : 2 * int'(soft_share);
    cost  = 256 - target;
    spend = (256 + cost - 1) / cost;
  end

  // background iterations of each core since its last host iteration, counted once their step
  // has reached the core credit two cycles after the pulse
  logic [NUM_SOFT-1:0] background_pulse;
  logic [NUM_SOFT-1:0] host_pulse;
  logic [NUM_SOFT-1:0] background_1;
  logic [NUM_SOFT-1:0] host_1;
  logic [NUM_SOFT-1:0] runnable_1;
  logic [NUM_SOFT-1:0][8:0] landed;

  assign background_pulse = iteration_done & ~iteration_host;
  assign host_pulse       = iteration_done & iteration_host;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      background_1 <= '0;
      host_1       <= '0;
      runnable_1   <= '0;
      landed       <= '0;
    end else begin
      background_1 <= background_pulse;
      host_1       <= host_pulse;
      runnable_1   <= background_runnable;
      for (int core = 0; core < NUM_SOFT; core++) begin
        if (host_1[core]) landed[core] <= '0;
        else if (background_1[core] && (landed[core] != 9'd511)) landed[core] <= landed[core] + 1'b1;
      end
    end
  end

  // no iteration ends in the first cycle after reset, since a pass needs a load before it
  logic started;

  always_ff @(posedge clk) started <= rst_n;

  always_comb begin
    if (rst_n && !started) assume (iteration_done == '0);
  end

  always_comb begin
    if (rst_n && started) begin
      for (int core = 0; core < NUM_SOFT; core++) begin
        // after m background iterations since its last host iteration, a core's credit is spent,
        // so a host context beside a protected background context is chosen at the next point
        assert (!(int'(landed[core]) >= spend) || (int'(u_credit.core_credit[core]) <= 0));
        // helpers: the credit falls by the cost of every landed background iteration from at
        // most 256, and the step on its way is that of the last pulse
        assert (int'(u_credit.core_credit[core]) <=
                ((256 - int'(landed[core]) * cost < -256) ? -256 :
                 256 - int'(landed[core]) * cost));
        assert (int'(u_credit.core_credit[core]) >= -256);
        assert (int'(u_credit.core_delta[core]) ==
                (background_1[core] ? -cost : ((host_1[core] && runnable_1[core]) ? target : 0)));
      end
      assert (int'(u_credit.host_step) == target);
      assert (int'(u_credit.background_step) == -cost);
      cover (int'(landed[0]) >= spend);
    end
  end

endmodule
