module kyl_track_formal
  import kyl_pkg::*;
(
    input logic              clk,
    input logic              sample_valid,
    input kyl_track_sample_t sample,
    input kyl_track_cfg_t    cfg,
    input logic              shift_wr_valid,
    input group_t            shift_wr_group,
    input level_t            shift_wr_shift,
    input logic              acc_rd_valid,
    input group_t            acc_rd_group,
    input logic              lvl_ready
);

  localparam int unsigned GROUPS = 4;
  localparam int unsigned INDEX_W = $clog2(GROUPS);
  localparam int unsigned HISTORY = 8;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [LEVEL_W:0] wide_level_t;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  level_t [GROUPS-1:0] group_shift;
  logic                evt_sample;
  logic                evt_stale;
  logic                evt_change;

  kyl_track #(
      .GROUPS(GROUPS)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .sample_valid  (sample_valid),
      .sample        (sample),
      .group_shift   (group_shift),
      .cfg           (cfg),
      .shift_wr_valid(shift_wr_valid),
      .shift_wr_group(shift_wr_group),
      .shift_wr_shift(shift_wr_shift),
      .acc_rd_valid  (acc_rd_valid),
      .acc_rd_group  (acc_rd_group),
      .acc_rd_done   (),
      .acc_rd_data   (),
      .evt_sample    (evt_sample),
      .evt_stale     (evt_stale),
      .evt_change    (evt_change),
      .lvl_valid     (),
      .lvl_ready     (lvl_ready),
      .lvl_data      ()
  );

  // groups of the proof and register values that the register file accepts
  always_comb begin
    assume ({1'b0, sample.group} < (GROUP_W + 1)'(GROUPS));
    assume ({1'b0, shift_wr_group} < (GROUP_W + 1)'(GROUPS));
    assume ({1'b0, acc_rd_group} < (GROUP_W + 1)'(GROUPS));
    assume (cfg.window != '0);
    assume (cfg.fraction <= 5'd16);
    assume (cfg.step != '0);
    assume ($signed(cfg.lower) <= $signed(cfg.upper));
  end

  // changes at the end of the previous cycle
  logic   [GROUPS-1:0] written;
  level_t [GROUPS-1:0] last_shift;
  logic   [GROUPS-1:0] last_written;
  level_t              last_write_shift;
  logic   [GROUPS-1:0] changed_before;
  logic   [GROUPS-1:0] engine_moved;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      written[g] = shift_wr_valid && (shift_wr_group == group_t'(g));
      changed_before[g] = last_written[g] || (group_shift[g] != last_shift[g]);
      engine_moved[g] = !last_written[g] && (group_shift[g] != last_shift[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_shift   <= '0;
      last_written <= '0;
    end else begin
      last_shift   <= group_shift;
      last_written <= written;
    end
    last_write_shift <= shift_wr_shift;
  end

  // Step and limits of the last cycles. A decision may use the registers of any cycle from three
  // before its sample's entry to its own, because a write is only ordered against samples that
  // enter four or more cycles after it.
  logic        [HISTORY-1:0][3:0] step_history;
  wide_level_t [HISTORY-1:0]      upper_history;
  wide_level_t [HISTORY-1:0]      lower_history;
  wide_level_t                    step_most;
  wide_level_t                    upper_most;
  wide_level_t                    lower_least;

  always_ff @(posedge clk) begin
    step_history  <= {step_history[HISTORY-2:0], cfg.step};
    upper_history <= {upper_history[HISTORY-2:0], wide_level_t'($signed(cfg.upper))};
    lower_history <= {lower_history[HISTORY-2:0], wide_level_t'($signed(cfg.lower))};
  end

  always_comb begin
    step_most   = '0;
    upper_most  = wide_level_t'(-(2 ** (LEVEL_W - 1)));
    lower_least = wide_level_t'(2 ** (LEVEL_W - 1) - 1);
    for (int cycle = 0; cycle < int'(HISTORY); cycle++) begin
      if (wide_level_t'({1'b0, step_history[cycle]}) > step_most) begin
        step_most = wide_level_t'({1'b0, step_history[cycle]});
      end
      if (upper_history[cycle] > upper_most) upper_most = upper_history[cycle];
      if (lower_history[cycle] < lower_least) lower_least = lower_history[cycle];
    end
  end

  // samples as the rules place them, stage k holding a sample in cycle e + k
  logic   [5:1] flight_valid;
  index_t [5:1] flight_group;
  level_t [5:1] flight_shift;
  logic   [4:2] flight_stale;
  logic         flight_added;
  logic         check_stale;
  logic   [4:2] stale_now;
  logic         expect_add;

  assign check_stale = (flight_shift[1] != group_shift[flight_group[1]]);

  always_comb begin
    for (int stage = 2; stage <= 4; stage++) begin
      stale_now[stage] = flight_stale[stage] || changed_before[flight_group[stage]];
    end
  end

  assign expect_add = flight_valid[4] && !stale_now[4] && !written[flight_group[4]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flight_valid <= '0;
    end else begin
      flight_valid <= {flight_valid[4:2], flight_valid[1] && cfg.enable, sample_valid};
    end
    flight_group <= {flight_group[4:1], index_t'(sample.group)};
    flight_shift <= {flight_shift[4:1], sample.read_shift};
    flight_stale <= {stale_now[3:2], check_stale};
    flight_added <= expect_add;
  end

  // samples sent less those resolved, per group
  logic [GROUPS-1:0][2:0] outstanding;
  logic [GROUPS-1:0][2:0] in_flight;
  logic                   engine_ignore;
  logic                   engine_stale;

  assign engine_ignore = u_track.check_valid && !cfg.enable;
  assign engine_stale  = u_track.decide_valid && !u_track.ram_write;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      in_flight[g] = 3'(u_track.check_valid && (u_track.check_group == index_t'(g))) +
          3'(u_track.add_valid && (u_track.add_group == index_t'(g))) +
          3'(u_track.scale_valid && (u_track.scale_group == index_t'(g))) +
          3'(u_track.decide_valid && (u_track.decide_group == index_t'(g)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        outstanding[g] <= outstanding[g] + 3'(sample_valid && (sample.group == group_t'(g))) -
            3'(engine_ignore && (u_track.check_group == index_t'(g))) -
            3'(u_track.decide_valid && (u_track.decide_group == index_t'(g)));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // sent, ignored, added and stale against the stages
      for (int g = 0; g < int'(GROUPS); g++) begin
        assert (outstanding[g] == in_flight[g]);
      end

      // ignored with the engine off
      assert (engine_ignore == (flight_valid[1] && !cfg.enable));

      // added exactly when the rules keep it
      assert (u_track.ram_write == expect_add);
      assert (!u_track.ram_write || (u_track.decide_group == flight_group[4]));
      assert (engine_stale == (flight_valid[4] && !expect_add));

      // counted once
      assert (evt_sample == (flight_valid[5] && flight_added));
      assert (evt_stale == (flight_valid[5] && !flight_added));

      // firmware writes win
      for (int g = 0; g < int'(GROUPS); g++) begin
        assert (!last_written[g] || (group_shift[g] == last_write_shift));
      end

      // The engine moves a shift only for the sample added in the cycle before, from the shift
      // that sample was checked at, by one step at most and towards a limit not yet reached.
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (engine_moved[g]) begin
          assert (flight_valid[5] && flight_added && (flight_group[5] == index_t'(g)));
          assert (last_shift[g] == flight_shift[5]);
          assert (wide_level_t'(group_shift[g]) - wide_level_t'(last_shift[g]) <= step_most);
          assert (wide_level_t'(last_shift[g]) - wide_level_t'(group_shift[g]) <= step_most);
          if (group_shift[g] > last_shift[g]) begin
            assert (wide_level_t'(last_shift[g]) < upper_most);
            assert (wide_level_t'(group_shift[g]) <= upper_most);
          end else begin
            assert (wide_level_t'(last_shift[g]) > lower_least);
            assert (wide_level_t'(group_shift[g]) >= lower_least);
          end
        end
      end
      assert (evt_change == (engine_moved != '0));
    end
  end

  // helper invariants: the stages hold the samples of the rules, and a live sample is at its
  // group's shift
  always_comb begin
    if (rst_n) begin
      assert (u_track.check_valid == flight_valid[1]);
      assert (u_track.add_valid == flight_valid[2]);
      assert (u_track.scale_valid == flight_valid[3]);
      assert (u_track.decide_valid == flight_valid[4]);
      if (flight_valid[1]) begin
        assert (u_track.check_group == flight_group[1]);
        assert (u_track.check_sample.read_shift == flight_shift[1]);
      end
      if (flight_valid[2]) begin
        assert (u_track.add_group == flight_group[2]);
        assert (u_track.add_sample.read_shift == flight_shift[2]);
        assert (u_track.add_killed == stale_now[2]);
      end
      if (flight_valid[3]) begin
        assert (u_track.scale_group == flight_group[3]);
        assert (u_track.scale_read_shift == flight_shift[3]);
        assert (u_track.scale_killed == stale_now[3]);
      end
      if (flight_valid[4]) begin
        assert (u_track.decide_group == flight_group[4]);
        assert (u_track.decide_read_shift == flight_shift[4]);
        assert (u_track.decide_killed == stale_now[4]);
      end
      for (int stage = 2; stage <= 4; stage++) begin
        if (flight_valid[stage] && !stale_now[stage]) begin
          assert (group_shift[flight_group[stage]] == flight_shift[stage]);
        end
      end
    end
  end

`ifdef KYL_PROVE_VALUES
  // values of each group as the rules build them, with the real memory under the engine
  logic           [4:1][CORR_W-1:0]        flight_0to1;
  logic           [4:1][CORR_W-1:0]        flight_1to0;
  logic           [HISTORY-1:0][TRACK_COUNT_W-1:0] window_history;
  logic           [TRACK_COUNT_W-1:0]      window_most;
  logic           [TRACK_COUNT_W-1:0]      window_least;
  kyl_track_acc_t [GROUPS-1:0]             values;
  kyl_track_acc_t                          base;
  kyl_track_acc_t                          sum;
  logic           [TRACK_ACC_W:0]          sum_0to1;
  logic           [TRACK_ACC_W:0]          sum_1to0;

  always_ff @(posedge clk) begin
    flight_0to1    <= {flight_0to1[3:1], sample.corr_0to1};
    flight_1to0    <= {flight_1to0[3:1], sample.corr_1to0};
    window_history <= {window_history[HISTORY-2:0], cfg.window};
  end

  always_comb begin
    window_most  = cfg.window;
    window_least = cfg.window;
    for (int cycle = 0; cycle < int'(HISTORY) - 1; cycle++) begin
      if (window_history[cycle] > window_most) window_most = window_history[cycle];
      if (window_history[cycle] < window_least) window_least = window_history[cycle];
    end
  end

  // saturating sums of the sample in its last stage
  assign base = values[flight_group[4]];
  assign sum_0to1 = (TRACK_ACC_W + 1)'(base.acc_0to1) + (TRACK_ACC_W + 1)'(flight_0to1[4]);
  assign sum_1to0 = (TRACK_ACC_W + 1)'(base.acc_1to0) + (TRACK_ACC_W + 1)'(flight_1to0[4]);
  assign sum.acc_0to1 = sum_0to1[TRACK_ACC_W] ? '1 : sum_0to1[TRACK_ACC_W-1:0];
  assign sum.acc_1to0 = sum_1to0[TRACK_ACC_W] ? '1 : sum_1to0[TRACK_ACC_W-1:0];
  assign sum.count = (base.count == '1) ? '1 : base.count + 1'b1;

  // A group restarts at every decision, so an engine move leaves it at zero as a change does.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      values <= '0;
    end else begin
      if (expect_add) values[flight_group[4]] <= u_track.decide_restart ? '0 : sum;
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (written[g]) values[g] <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // each add starts from the values left by every add before it
      if (expect_add) begin
        assert (u_track.decide_acc == sum);
        assert (!u_track.decide_restart || (sum.count >= window_least));
        assert (u_track.decide_restart || (sum.count < window_most));
        assert (u_track.ram_write_data == (u_track.decide_restart ? '0 : sum));
      end

      // a fresh group is zero, and any other is in the memory
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (u_track.fresh[g]) begin
          assert (values[g] == '0);
        end else begin
          assert (u_track.u_acc.g_flops.memory[g] == values[g]);
        end
      end
    end
  end

`ifdef KYL_PROVE_DECISIONS
  // The decision of the rules, checked for a sample whose registers held still from three cycles
  // before its entry to its decision, so that no order of a register write is in question.
  localparam int unsigned SCALED_W = TRACK_ACC_W + 8;

  typedef logic signed [SCALED_W-1:0] scaled_t;

  kyl_track_cfg_t [HISTORY-1:0] cfg_history;
  kyl_track_cfg_t               settings;
  logic                         steady;
  scaled_t                      excess;
  scaled_t                      product;
  logic                         floor_met;
  logic                         rule_restart;
  logic                         rule_up;
  logic                         rule_down;
  wide_level_t                  rule_raised;
  wide_level_t                  rule_lowered;
  level_t                       rule_shift;
  logic                         rule_steady;
  level_t                       rule_next;

  always_comb begin
    settings = cfg;
    settings.enable = 1'b0;
    steady = 1'b1;
    for (int cycle = 0; cycle < int'(HISTORY) - 1; cycle++) begin
      if (cfg_history[cycle] != settings) steady = 1'b0;
    end
  end

  always_ff @(posedge clk) cfg_history <= {cfg_history[HISTORY-2:0], settings};

  assign excess = settings.polarity ?
      (scaled_t'(sum.acc_1to0) - scaled_t'(sum.acc_0to1)) <<< 4 :
      (scaled_t'(sum.acc_0to1) - scaled_t'(sum.acc_1to0)) <<< 4;
  assign product = scaled_t'(settings.fraction) *
      (scaled_t'(sum.acc_0to1) + scaled_t'(sum.acc_1to0));
  assign floor_met = (scaled_t'(sum.acc_0to1) + scaled_t'(sum.acc_1to0) >=
      scaled_t'(settings.floor_bits));
  assign rule_restart = (sum.count >= settings.window);
  assign rule_up = rule_restart && floor_met && (excess > product);
  assign rule_down = rule_restart && floor_met && (-excess > product);
  assign rule_raised = wide_level_t'(flight_shift[4]) + wide_level_t'({1'b0, settings.step});
  assign rule_lowered = wide_level_t'(flight_shift[4]) - wide_level_t'({1'b0, settings.step});

  always_comb begin
    rule_shift = flight_shift[4];
    if (rule_up && ($signed(flight_shift[4]) < $signed(settings.upper))) begin
      rule_shift = (rule_raised > wide_level_t'($signed(settings.upper))) ? settings.upper :
          level_t'(rule_raised);
    end else if (rule_down && ($signed(flight_shift[4]) > $signed(settings.lower))) begin
      rule_shift = (rule_lowered < wide_level_t'($signed(settings.lower))) ? settings.lower :
          level_t'(rule_lowered);
    end
  end

  always_ff @(posedge clk) begin
    rule_steady <= steady;
    rule_next   <= rule_shift;
  end

  always_comb begin
    if (rst_n) begin
      if (expect_add && steady) begin
        assert (u_track.decide_restart == rule_restart);
      end
      if (flight_valid[5] && flight_added && rule_steady) begin
        assert (group_shift[flight_group[5]] == rule_next);
      end
      cover (expect_add && steady && rule_up && settings.polarity && (settings.fraction == 5'd15));
      cover (expect_add && steady && rule_restart && !rule_up && !rule_down && floor_met);
      cover (expect_add && steady && rule_down && (rule_shift == settings.lower) &&
             (settings.step > 4'd1));
    end
  end

`endif
  // adds one, two and three cycles after one of the same group, saturation and a restart
  logic   [3:1] added_before;
  index_t [3:1] added_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      added_before <= '0;
    end else begin
      added_before <= {added_before[2:1], expect_add};
    end
    added_group <= {added_group[2:1], flight_group[4]};
  end

  always_comb begin
    if (rst_n) begin
      for (int distance = 1; distance <= 3; distance++) begin
        cover (expect_add && added_before[distance] && (added_group[distance] == flight_group[4]) &&
               (base.count != '0));
      end
      cover (expect_add && sum_0to1[TRACK_ACC_W] && (base.count == 8'd1));
      cover (expect_add && u_track.decide_restart && (sum.count == 8'd2));
    end
  end

`endif
  // each rule that makes a sample stale, a move, a burst of one group and an ignored sample
  always_comb begin
    if (rst_n) begin
      cover (flight_valid[1] && cfg.enable && check_stale);
      for (int stage = 2; stage <= 4; stage++) begin
        cover (flight_valid[stage] && !flight_stale[stage] && changed_before[flight_group[stage]]);
      end
      cover (flight_valid[4] && !stale_now[4] && written[flight_group[4]]);
      cover (evt_change);
      cover (evt_change && flight_valid[4] && !expect_add && !flight_stale[4] &&
             (flight_group[4] == flight_group[5]));
      cover (engine_ignore);
    end
  end

endmodule
