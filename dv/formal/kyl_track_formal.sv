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

  level_t            [GROUPS-1:0] group_shift;
  logic                           evt_sample;
  logic                           evt_stale;
  logic                           evt_change;
  logic                           lvl_valid;
  kyl_level_update_t              lvl_data;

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
      .lvl_valid     (lvl_valid),
      .lvl_ready     (lvl_ready),
      .lvl_data      (lvl_data)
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
  logic           [              4:1][       CORR_W-1:0] flight_0to1;
  logic           [              4:1][       CORR_W-1:0] flight_1to0;
  logic           [      HISTORY-1:0][TRACK_COUNT_W-1:0] window_history;
  logic           [TRACK_COUNT_W-1:0]                    window_most;
  logic           [TRACK_COUNT_W-1:0]                    window_least;
  kyl_track_acc_t [       GROUPS-1:0]                    values;
  kyl_track_acc_t                                        base;
  kyl_track_acc_t                                        sum;
  logic           [    TRACK_ACC_W:0]                    sum_0to1;
  logic           [    TRACK_ACC_W:0]                    sum_1to0;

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
  // The decision of the rules with the registers free in every cycle. A write is ordered only
  // against samples that enter four or more cycles after it, so each field may take any value
  // that it held from three cycles before the sample's entry to its decision, independently of
  // the other fields. The sample decided in the cycle before is checked against every such
  // choice, with the eight cycles of its flight in the history.
  localparam int unsigned SCALED_W = TRACK_ACC_W + 8;

  typedef logic signed [SCALED_W-1:0] scaled_t;

  kyl_track_cfg_t [HISTORY-1:0] cfg_history;
  kyl_track_acc_t               decided_sum;
  logic                         decided_restart;

  always_ff @(posedge clk) begin
    cfg_history     <= {cfg_history[HISTORY-2:0], cfg};
    decided_sum     <= sum;
    decided_restart <= u_track.decide_restart;
  end

  // range of each field over the flight
  logic                            polarity_clear;
  logic                            polarity_set;
  logic        [              4:0] fraction_least;
  logic        [              4:0] fraction_most;
  logic        [  TRACK_ACC_W-1:0] floor_least;
  logic        [  TRACK_ACC_W-1:0] floor_most;
  logic        [TRACK_COUNT_W-1:0] window_first;
  wide_level_t                     upper_low;
  wide_level_t                     upper_high;
  wide_level_t                     lower_low;
  wide_level_t                     lower_high;
  wide_level_t                     step_high;

  always_comb begin
    polarity_clear = 1'b0;
    polarity_set   = 1'b0;
    fraction_least = cfg_history[0].fraction;
    fraction_most  = cfg_history[0].fraction;
    floor_least    = cfg_history[0].floor_bits;
    floor_most     = cfg_history[0].floor_bits;
    window_first   = cfg_history[0].window;
    upper_low      = wide_level_t'($signed(cfg_history[0].upper));
    upper_high     = upper_low;
    lower_low      = wide_level_t'($signed(cfg_history[0].lower));
    lower_high     = lower_low;
    step_high      = '0;
    for (int cycle = 0; cycle < int'(HISTORY); cycle++) begin
      if (cfg_history[cycle].polarity) polarity_set = 1'b1;
      else polarity_clear = 1'b1;
      if (cfg_history[cycle].fraction < fraction_least)
        fraction_least = cfg_history[cycle].fraction;
      if (cfg_history[cycle].fraction > fraction_most) fraction_most = cfg_history[cycle].fraction;
      if (cfg_history[cycle].floor_bits < floor_least) floor_least = cfg_history[cycle].floor_bits;
      if (cfg_history[cycle].floor_bits > floor_most) floor_most = cfg_history[cycle].floor_bits;
      if (cfg_history[cycle].window < window_first) window_first = cfg_history[cycle].window;
      if (wide_level_t'($signed(cfg_history[cycle].upper)) < upper_low) begin
        upper_low = wide_level_t'($signed(cfg_history[cycle].upper));
      end
      if (wide_level_t'($signed(cfg_history[cycle].upper)) > upper_high) begin
        upper_high = wide_level_t'($signed(cfg_history[cycle].upper));
      end
      if (wide_level_t'($signed(cfg_history[cycle].lower)) < lower_low) begin
        lower_low = wide_level_t'($signed(cfg_history[cycle].lower));
      end
      if (wide_level_t'($signed(cfg_history[cycle].lower)) > lower_high) begin
        lower_high = wide_level_t'($signed(cfg_history[cycle].lower));
      end
      if (wide_level_t'({1'b0, cfg_history[cycle].step}) > step_high) begin
        step_high = wide_level_t'({1'b0, cfg_history[cycle].step});
      end
    end
  end

  // outcomes that some choice of the fields allows
  scaled_t     total;
  scaled_t     excess;
  scaled_t     least_product;
  scaled_t     most_product;
  logic        restart_allowed;
  logic        up_allowed;
  logic        down_allowed;
  logic        still_allowed;
  wide_level_t old_shift;
  wide_level_t new_shift;
  wide_level_t move;
  logic        raised_allowed;
  logic        lowered_allowed;

  assign total = scaled_t'(decided_sum.acc_0to1) + scaled_t'(decided_sum.acc_1to0);
  assign excess = (scaled_t'(decided_sum.acc_0to1) - scaled_t'(decided_sum.acc_1to0)) <<< 4;
  assign least_product = scaled_t'(fraction_least) * total;
  assign most_product = scaled_t'(fraction_most) * total;

  assign restart_allowed = (decided_sum.count >= window_first);
  assign up_allowed = restart_allowed && (total >= scaled_t'(floor_least)) &&
      ((polarity_clear && (excess > least_product)) || (polarity_set && (-excess > least_product)));
  assign down_allowed = restart_allowed && (total >= scaled_t'(floor_least)) &&
      ((polarity_clear && (-excess > least_product)) || (polarity_set && (excess > least_product)));
  assign still_allowed = (total < scaled_t'(floor_most)) ||
      ((excess <= most_product) && (-excess <= most_product)) ||
      (up_allowed && (old_shift >= upper_low)) || (down_allowed && (old_shift <= lower_high));

  assign old_shift = wide_level_t'(flight_shift[5]);
  assign new_shift = wide_level_t'(group_shift[flight_group[5]]);
  assign move = new_shift - old_shift;

  // a raise gives min(s + step, u) for a step and an upper limit u above s, each of the flight
  always_comb begin
    raised_allowed  = 1'b0;
    lowered_allowed = 1'b0;
    for (int cycle = 0; cycle < int'(HISTORY); cycle++) begin
      if ((move == wide_level_t'({1'b0, cfg_history[cycle].step})) && (new_shift <= upper_high)) begin
        raised_allowed = 1'b1;
      end
      if ((new_shift == wide_level_t'($signed(
              cfg_history[cycle].upper
          ))) && (move > 0) && (move <= step_high)) begin
        raised_allowed = 1'b1;
      end
      if ((-move == wide_level_t'({1'b0, cfg_history[cycle].step})) && (new_shift >= lower_low)) begin
        lowered_allowed = 1'b1;
      end
      if ((new_shift == wide_level_t'($signed(
              cfg_history[cycle].lower
          ))) && (move < 0) && (-move <= step_high)) begin
        lowered_allowed = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (flight_valid[5] && flight_added) begin
        if (move > 0) begin
          assert (up_allowed && raised_allowed);
        end else if (move < 0) begin
          assert (down_allowed && lowered_allowed);
        end else begin
          assert (!decided_restart || still_allowed);
        end
      end
      cover (flight_valid[5] && flight_added && (move > 0) && polarity_set && !polarity_clear &&
             (fraction_least == 5'd15));
      cover (flight_valid[5] && flight_added && (move == 0) && decided_restart &&
             (total >= scaled_t'(floor_most)));
      cover (flight_valid[5] && flight_added && (move < 0) && (new_shift == lower_high) &&
             (step_high > 1));
      // a decision while a write of each kind of field is in flight
      cover (flight_valid[5] && flight_added && (move != 0) && polarity_set && polarity_clear);
      cover (flight_valid[5] && flight_added && (move != 0) && (fraction_least != fraction_most));
      cover (flight_valid[5] && flight_added && (move > 0) && (upper_low != upper_high) &&
             (new_shift == upper_low));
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
`ifdef KYL_PROVE_LEVELS
  // Level-update port against the dirty marks of the rules. A group is marked at the end of a
  // cycle in which firmware writes it or the engine moves its shift, and reset marks every group.
  // The port makes a new offer whenever it is free and a group is dirty, of the first dirty group
  // after the last one offered, with the group's shift of the cycle before.
  logic              [GROUPS-1:0]      pending;
  logic              [GROUPS-1:0]      dirty;
  logic                                port_free;
  index_t                              last_offered;
  index_t                              next_group;
  logic                                next_found;
  logic                                offer_due;
  logic                                offer_new;
  logic                                free_before;
  logic                                due_before;
  index_t                              due_group;
  level_t                              due_shift;
  kyl_level_update_t                   held_offer;
  logic              [GROUPS-1:0]      sent_clean;
  logic              [GROUPS-1:0]      clean_now;
  logic              [GROUPS-1:0][2:0] passed;

  // the port's pointer, kept decoded as the offsets of its block at or after it, its block and
  // the blocks after it
  localparam int unsigned BLOCK_W = INDEX_W / 2;
  localparam int unsigned BLOCK = 2 ** BLOCK_W;
  localparam int unsigned BLOCKS = 2 ** (INDEX_W - BLOCK_W);

  index_t              pointer;
  logic   [ BLOCK-1:0] pointer_from;
  logic   [BLOCKS-1:0] pointer_at;
  logic   [BLOCKS-1:0] pointer_past;

  always_comb begin
    pointer = index_t'(last_offered + 1'b1);
    for (int i = 0; i < int'(BLOCK); i++) begin
      pointer_from[i] = (i >= int'(pointer[BLOCK_W-1:0]));
    end
    for (int b = 0; b < int'(BLOCKS); b++) begin
      pointer_at[b]   = (b == int'(pointer[INDEX_W-1:BLOCK_W]));
      pointer_past[b] = (b > int'(pointer[INDEX_W-1:BLOCK_W]));
    end
  end

  assign dirty = pending | changed_before;
  assign port_free = !lvl_valid || lvl_ready;
  assign offer_due = port_free && (dirty != '0);
  assign offer_new = free_before && lvl_valid;

  // round robin from the group after the last offer
  always_comb begin
    next_group = '0;
    next_found = 1'b0;
    for (int distance = GROUPS; distance >= 1; distance--) begin
      if (dirty[index_t'(last_offered+index_t'(distance))]) begin
        next_group = index_t'(last_offered + index_t'(distance));
        next_found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending      <= '1;
      last_offered <= index_t'(GROUPS - 1);
      free_before  <= 1'b1;
      due_before   <= 1'b0;
      sent_clean   <= '0;
      passed       <= '0;
    end else begin
      pending     <= dirty;
      free_before <= port_free;
      due_before  <= offer_due;
      if (offer_due) begin
        pending[next_group] <= 1'b0;
        last_offered        <= next_group;
      end
      sent_clean <= clean_now;
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (!dirty[g] || (offer_new && (lvl_data.group == group_t'(g)))) begin
          passed[g] <= '0;
        end else if (offer_new) begin
          passed[g] <= passed[g] + 1'b1;
        end
      end
    end
    due_group  <= next_group;
    due_shift  <= group_shift[next_group];
    held_offer <= lvl_data;
  end

  // an offer clears its group's mark at the end of the cycle before it, and a change at the end
  // of that cycle marks the group again
  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      clean_now[g] = (sent_clean[g] || (offer_new && (lvl_data.group == group_t'(g)))) &&
          !changed_before[g];
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (next_found == (dirty != '0));
      // an offer waits unchanged for lvl_ready
      assert (free_before || (lvl_valid && (lvl_data == held_offer)));
      // a free port offers exactly when a group is dirty, the next one in turn, with its shift
      assert (!free_before || (lvl_valid == due_before));
      assert (!offer_new || ((lvl_data.group == group_t'(due_group)) &&
                             (lvl_data.shift == due_shift)));
      assert (!lvl_valid || ({1'b0, lvl_data.group} < (GROUP_W + 1)'(GROUPS)));
      // no group is offered again without a change since its last offer
      for (int g = 0; g < int'(GROUPS); g++) begin
        assert (!(offer_new && (lvl_data.group == group_t'(g)) && sent_clean[g]));
      end
      // every dirty group is offered within GROUPS new offers
      for (int g = 0; g < int'(GROUPS); g++) begin
        assert (passed[g] < 3'(GROUPS));
      end
      // helpers: the marks and the pointer of the port
      assert (u_track.u_update.dirty == dirty);
      assert (u_track.u_update.from_pointer == pointer_from);
      assert (u_track.u_update.at_pointer == pointer_at);
      assert (u_track.u_update.past_pointer == pointer_past);
      assert (!lvl_valid || (lvl_data.group == group_t'(last_offered)));
      for (int g = 0; g < int'(GROUPS); g++) begin
        assert (!sent_clean[g] || !pending[g]);
        // each offer while a group waits brings the pointer closer to it
        if (dirty[g] && !(offer_new && (lvl_data.group == group_t'(g)))) begin
          assert (32'(passed[g]) + 32'(offer_new) +
                  32'(index_t'(index_t'(g) - last_offered - 1'b1)) < 32'(GROUPS));
        end
      end
    end
  end

  // a mark during a waiting offer, an offer in the cycle of a change and a full round
  always_comb begin
    if (rst_n) begin
      cover (lvl_valid && !lvl_ready && (changed_before != '0));
      cover (offer_due && written[next_group]);
      cover (offer_new && (passed[lvl_data.group] == '0) && (passed != '0));
      for (int g = 0; g < int'(GROUPS); g++) begin
        cover (passed[g] == 3'(GROUPS - 1));
      end
    end
  end

`endif
`ifdef KYL_PROVE_BINDING
  // Shifts that a submission binds. The job table takes group_shift of its submission's group in
  // the submission cycle, which must be the shift that the group holds in that cycle by the
  // rules. A shift changes only at the end of a cycle, to the written value after a firmware write
  // and to the engine's decision after an add of a sample of the group.
  (* anyseq *)logic                submit_valid;
  (* anyseq *)group_t              submit_group;
  (* anyseq *)logic                submit_track;

  level_t [GROUPS-1:0] held_before;
  level_t [GROUPS-1:0] held;
  level_t              bound;
  level_t              expected;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      held[g] = held_before[g];
      if (last_written[g]) begin
        held[g] = last_write_shift;
      end else if (flight_valid[5] && flight_added && (flight_group[5] == index_t'(g))) begin
        held[g] = group_shift[g];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_before <= '0;
    end else begin
      held_before <= held;
    end
  end

  assign bound    = submit_track ? group_shift[index_t'(submit_group)] : '0;
  assign expected = submit_track ? held[index_t'(submit_group)] : '0;

  always_comb begin
    if (rst_n) begin
      assume ({1'b0, submit_group} < (GROUP_W + 1)'(GROUPS));
      assert (!submit_valid || (bound == expected));
    end
  end

  // submissions in the cycle of a change and in the cycle after, by firmware and by the engine
  logic   [GROUPS-1:0] moved_now;
  logic                submit_before;
  index_t              submit_group_before;
  logic                submit_old;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      moved_now[g] = written[g] || (expect_add && (flight_group[4] == index_t'(g)));
    end
  end

  always_ff @(posedge clk) begin
    submit_before       <= submit_valid && submit_track && moved_now[index_t'(submit_group)];
    submit_group_before <= index_t'(submit_group);
  end

  assign submit_old = submit_before && (submit_group_before == index_t'(submit_group));

  always_comb begin
    if (rst_n) begin
      cover (submit_valid && submit_track && written[index_t'(submit_group)] &&
             (shift_wr_shift != group_shift[index_t'(submit_group)]));
      cover (submit_valid && submit_track && submit_old && last_written[index_t'(submit_group)]);
      cover (submit_valid && submit_track && submit_old && !last_written[index_t'(submit_group)] &&
             (group_shift[index_t'(submit_group)] != last_shift[index_t'(submit_group)]));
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
