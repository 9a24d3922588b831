module kyl_track
  import kyl_pkg::*;
#(
    parameter int unsigned GROUPS = NUM_GROUPS,
    parameter type lvl_t = kyl_level_update_t,
    localparam int unsigned INDEX_W = $clog2(GROUPS)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           sample_valid,
    input  kyl_track_sample_t              sample,
    output level_t            [GROUPS-1:0] group_shift,
    input  kyl_track_cfg_t                 cfg,
    input  logic                           shift_wr_valid,
    input  group_t                         shift_wr_group,
    input  level_t                         shift_wr_shift,
    input  logic                           acc_rd_valid,
    input  group_t                         acc_rd_group,
    output logic                           acc_rd_done,
    output kyl_track_acc_t                 acc_rd_data,
    output logic                           evt_sample,
    output logic                           evt_stale,
    output logic                           evt_change,
    output logic                           lvl_valid,
    input  logic                           lvl_ready,
    output lvl_t                           lvl_data
);

  localparam int unsigned ACC_BITS = $bits(kyl_track_acc_t);
  localparam int unsigned FRACTION_W = $bits(cfg.fraction);
  localparam int unsigned TOTAL_W = TRACK_ACC_W + 1;
  localparam int unsigned PRODUCT_W = TOTAL_W + FRACTION_W;
  localparam int unsigned COMPARE_W = PRODUCT_W + 1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [TOTAL_W-1:0] difference_t;
  typedef logic signed [LEVEL_W:0] wide_level_t;

  if (GROUPS < 4 || GROUPS > NUM_GROUPS || (GROUPS & (GROUPS - 1)) != 0) begin : g_bad_groups
    $error("kyl_track: GROUPS must be a power of two from 4 to NUM_GROUPS");
  end

  // A register write applies only to samples that enter 4 cycles after it, so every field but
  // the enable, which the check reads in its own cycle, is taken from a copy one cycle later.
  kyl_track_cfg_t settings;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings <= '0;
    end else begin
      settings <= cfg;
    end
  end

  // changes of a shift at the end of this cycle
  logic   write_change;
  index_t write_group;
  logic   engine_change;
  logic   engine_decides;
  level_t engine_shift;
  index_t decide_group;

  assign write_change = shift_wr_valid;
  assign write_group  = shift_wr_group[INDEX_W-1:0];

  // accumulator ram
  logic                           ram_write;
  kyl_track_acc_t                 ram_write_data;
  logic                           ram_request;
  logic                           ram_read;
  index_t                         ram_read_address;
  kyl_track_acc_t                 ram_read_data;
  kyl_track_acc_t                 written_value;

  // per-group state
  logic              [GROUPS-1:0] fresh;
  logic              [GROUPS-1:0] changed;

  // check, cycle e + 1
  logic                           check_valid;
  kyl_track_sample_t              check_sample;
  index_t                         check_group;
  logic                           check_take;
  logic                           check_match;
  logic                           check_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= sample_valid;
    end
  end

  // The sample is copied in every cycle, so the port sees only flops, and read behind check_valid.
  always_ff @(posedge clk) begin
    check_sample <= sample;
  end

  assign check_group = check_sample.group[INDEX_W-1:0];
  assign check_take = check_valid && cfg.enable;
  assign check_match = (group_shift[check_group] == check_sample.read_shift);
  assign check_hit = (write_change && (write_group == check_group)) ||
      (engine_decides && (decide_group == check_group));

  // add, cycle e + 2
  logic                            add_valid;
  logic                            add_killed;
  logic                            add_fresh;
  logic                            add_hit_scale;
  logic                            add_hit_decide;
  logic                            add_hit_write;
  kyl_track_sample_t               add_sample;
  index_t                          add_group;
  logic                            add_hit;
  kyl_track_acc_t                  add_base;
  kyl_track_acc_t                  add_sum;
  logic              [TOTAL_W-1:0] add_0to1;
  logic              [TOTAL_W-1:0] add_1to0;

  // scale, cycle e + 3
  logic                            scale_valid;
  logic                            scale_killed;
  logic                            scale_alive;
  index_t                          scale_group;
  level_t                          scale_read_shift;
  kyl_track_acc_t                  scale_acc;
  logic                            scale_restart;
  logic                            scale_hit;

  // decide, cycle e + 4
  logic                            decide_valid;
  logic                            decide_killed;
  logic                            decide_alive;
  logic                            decide_add;
  level_t                          decide_read_shift;
  kyl_track_acc_t                  decide_acc;
  kyl_track_acc_t                  decide_value;
  logic                            decide_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid <= 1'b0;
    end else begin
      add_valid <= check_take;
    end
  end

  // Each sample learns in its check cycle which older sample of its group will still be ahead of
  // it when it adds, so the add stage only selects. The sample one stage ahead is taken only if it
  // is still alive then, which its kill in this cycle already tells.
  always_ff @(posedge clk) begin
    if (check_take) begin
      add_sample     <= check_sample;
      add_killed     <= !check_match || check_hit;
      add_fresh      <= fresh[check_group];
      add_hit_scale  <= add_valid && (add_group == check_group) && !add_killed && !add_hit;
      add_hit_decide <= scale_valid && (scale_group == check_group);
      add_hit_write  <= ram_write && (decide_group == check_group);
    end
  end

  assign add_group = add_sample.group[INDEX_W-1:0];
  assign add_hit = (write_change && (write_group == add_group)) ||
      (engine_decides && (decide_group == add_group));

  // A killed sample is never forwarded. A younger sample of its group is then either killed by
  // the same change or was checked after it, when the group had become fresh.
  always_comb begin
    if (add_hit_scale) begin
      add_base = scale_restart ? '0 : scale_acc;
    end else if (add_hit_decide && decide_alive) begin
      add_base = decide_value;
    end else if (add_hit_write) begin
      add_base = written_value;
    end else if (add_fresh) begin
      add_base = '0;
    end else begin
      add_base = ram_read_data;
    end
  end

  assign add_0to1 = TOTAL_W'(add_base.acc_0to1) + TOTAL_W'(add_sample.corr_0to1);
  assign add_1to0 = TOTAL_W'(add_base.acc_1to0) + TOTAL_W'(add_sample.corr_1to0);
  assign add_sum.acc_0to1 = add_0to1[TOTAL_W-1] ? '1 : add_0to1[TRACK_ACC_W-1:0];
  assign add_sum.acc_1to0 = add_1to0[TOTAL_W-1] ? '1 : add_1to0[TRACK_ACC_W-1:0];
  assign add_sum.count = (add_base.count == '1) ? '1 : add_base.count + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else begin
      scale_valid <= add_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      scale_killed     <= add_killed || add_hit;
      scale_group      <= add_group;
      scale_read_shift <= add_sample.read_shift;
      scale_acc        <= add_sum;
    end
  end

  // scale: totals, the fraction's product and the candidate shifts
  difference_t                 scale_excess;
  difference_t                 scale_deficit;
  logic        [  TOTAL_W-1:0] scale_total;
  logic        [PRODUCT_W-1:0] scale_product;
  logic                        scale_floor_ok;
  wide_level_t                 scale_shift_wide;
  wide_level_t                 scale_raised_wide;
  wide_level_t                 scale_lowered_wide;
  wide_level_t                 upper_wide;
  wide_level_t                 lower_wide;
  level_t                      scale_raised;
  level_t                      scale_lowered;
  logic                        scale_can_raise;
  logic                        scale_can_lower;

  assign scale_alive = scale_valid && !scale_killed;
  assign scale_hit = (write_change && (write_group == scale_group)) ||
      (engine_decides && (decide_group == scale_group));
  assign scale_restart = (scale_acc.count >= settings.window);

  assign scale_total = TOTAL_W'(scale_acc.acc_0to1) + TOTAL_W'(scale_acc.acc_1to0);
  assign scale_product = PRODUCT_W'(settings.fraction) * PRODUCT_W'(scale_total);
  assign scale_floor_ok = (scale_total >= TOTAL_W'(settings.floor_bits));

  // with the polarity set, an excess of 1-to-0 corrections raises the shift
  always_comb begin
    if (settings.polarity) begin
      scale_excess  = difference_t'(scale_acc.acc_1to0) - difference_t'(scale_acc.acc_0to1);
      scale_deficit = difference_t'(scale_acc.acc_0to1) - difference_t'(scale_acc.acc_1to0);
    end else begin
      scale_excess  = difference_t'(scale_acc.acc_0to1) - difference_t'(scale_acc.acc_1to0);
      scale_deficit = difference_t'(scale_acc.acc_1to0) - difference_t'(scale_acc.acc_0to1);
    end
  end

  assign scale_shift_wide = wide_level_t'(scale_read_shift);
  assign upper_wide = wide_level_t'(settings.upper);
  assign lower_wide = wide_level_t'(settings.lower);
  assign scale_raised_wide = scale_shift_wide + wide_level_t'({1'b0, settings.step});
  assign scale_lowered_wide = scale_shift_wide - wide_level_t'({1'b0, settings.step});
  // the register file refuses a step of 0, which would be a change that moves nothing
  assign scale_can_raise = (scale_shift_wide < upper_wide) && (settings.step != '0);
  assign scale_can_lower = (scale_shift_wide > lower_wide) && (settings.step != '0);
  assign scale_raised = (scale_raised_wide > upper_wide) ? settings.upper :
      level_t'(scale_raised_wide);
  assign scale_lowered = (scale_lowered_wide < lower_wide) ? settings.lower :
      level_t'(scale_lowered_wide);

  // decide
  difference_t                 decide_excess;
  difference_t                 decide_deficit;
  logic        [PRODUCT_W-1:0] decide_product;
  logic                        decide_floor_ok;
  level_t                      decide_raised;
  level_t                      decide_lowered;
  logic                        decide_can_raise;
  logic                        decide_can_lower;
  logic signed [COMPARE_W-1:0] decide_excess_scaled;
  logic signed [COMPARE_W-1:0] decide_deficit_scaled;
  logic signed [COMPARE_W-1:0] decide_product_wide;
  logic                        decide_raise;
  logic                        decide_lower;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_valid <= 1'b0;
    end else begin
      decide_valid <= scale_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      decide_killed     <= scale_killed || scale_hit;
      decide_group      <= scale_group;
      decide_read_shift <= scale_read_shift;
      decide_acc        <= scale_acc;
      decide_restart    <= scale_restart;
      decide_excess     <= scale_excess;
      decide_deficit    <= scale_deficit;
      decide_product    <= scale_product;
      decide_floor_ok   <= scale_floor_ok;
      decide_raised     <= scale_raised;
      decide_lowered    <= scale_lowered;
      decide_can_raise  <= scale_can_raise;
      decide_can_lower  <= scale_can_lower;
    end
  end

  assign decide_alive = decide_valid && !decide_killed;
  assign decide_add = decide_alive && !(write_change && (write_group == decide_group));
  assign decide_value = decide_restart ? '0 : decide_acc;

  assign decide_excess_scaled = COMPARE_W'(decide_excess) <<< 4;
  assign decide_deficit_scaled = COMPARE_W'(decide_deficit) <<< 4;
  assign decide_product_wide = $signed({1'b0, decide_product});

  assign decide_raise = decide_restart && decide_floor_ok && decide_can_raise &&
      (decide_excess_scaled > decide_product_wide);
  assign decide_lower = decide_restart && decide_floor_ok && decide_can_lower &&
      (decide_deficit_scaled > decide_product_wide);
  assign engine_change = decide_add && (decide_raise || decide_lower);

  // A firmware write of the group being decided marks that group itself and wins over the engine,
  // so the hit checks and the per-group updates take the decision without the write's compare,
  // which would otherwise lie in front of every group's enable.
  assign engine_decides = decide_alive && (decide_raise || decide_lower);
  assign engine_shift = decide_raise ? decide_raised : decide_lowered;

  // shifts and fresh flags; a firmware write wins over the engine, whose sample is then stale
  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      changed[g] = (write_change && (write_group == index_t'(g))) ||
          (engine_decides && (decide_group == index_t'(g)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_shift <= '0;
      fresh       <= '1;
    end else begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (write_change && (write_group == index_t'(g))) begin
          group_shift[g] <= shift_wr_shift;
        end else if (engine_decides && (decide_group == index_t'(g))) begin
          group_shift[g] <= engine_shift;
        end
        fresh[g] <= changed[g] || (fresh[g] && !(decide_alive && (decide_group == index_t'(g))));
      end
    end
  end

  // window read, on the ram port in a cycle without a check
  logic window_issue;
  logic window_stage;
  logic window_served;
  index_t window_group;
  logic window_hit_scale;
  logic window_hit_decide;
  logic window_hit_write;
  kyl_track_acc_t window_value;

  assign window_issue = acc_rd_valid && !window_stage && !window_served && !check_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_stage  <= 1'b0;
      window_served <= 1'b0;
      acc_rd_done   <= 1'b0;
      acc_rd_data   <= '0;
    end else begin
      window_stage  <= window_issue;
      window_served <= acc_rd_valid && (window_served || window_stage);
      acc_rd_done   <= window_stage;
      if (window_stage) begin
        acc_rd_data <= window_value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window_issue) begin
      window_group      <= acc_rd_group[INDEX_W-1:0];
      window_hit_scale  <= add_valid && (add_group == acc_rd_group[INDEX_W-1:0]);
      window_hit_decide <= scale_valid && (scale_group == acc_rd_group[INDEX_W-1:0]);
      window_hit_write  <= ram_write && (decide_group == acc_rd_group[INDEX_W-1:0]);
    end
  end

  // The read sees every add up to the end of the cycle of acc_rd_done, so the registers may
  // complete the access in that cycle or the next.
  always_comb begin
    if (window_hit_scale && scale_alive && !scale_hit) begin
      window_value = scale_restart ? '0 : scale_acc;
    end else if (window_hit_decide && ram_write) begin
      window_value = decide_value;
    end else if (window_hit_write) begin
      window_value = written_value;
    end else if (fresh[window_group]) begin
      window_value = '0;
    end else begin
      window_value = ram_read_data;
    end
  end

  // A read of the group written in the same cycle is left out, because the register-file
  // macros return undefined data for it. The written value is forwarded instead.
  assign ram_write        = decide_add;
  assign ram_write_data   = decide_value;
  assign ram_request      = check_valid || window_issue;
  assign ram_read_address = check_valid ? check_group : acc_rd_group[INDEX_W-1:0];
  assign ram_read         = ram_request && !(ram_write && (decide_group == ram_read_address));

  always_ff @(posedge clk) begin
    if (ram_write) begin
      written_value <= ram_write_data;
    end
  end

  kyl_ram_2p #(
      .WIDTH(ACC_BITS),
      .DEPTH(GROUPS)
  ) u_acc (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (ram_write),
      .write_address(decide_group),
      .write_data   (ram_write_data),
      .read_enable  (ram_read),
      .read_address (ram_read_address),
      .read_data    (ram_read_data)
  );

  // events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_sample <= 1'b0;
      evt_stale  <= 1'b0;
      evt_change <= 1'b0;
    end else begin
      evt_sample <= decide_add;
      evt_stale  <= decide_valid && !decide_add;
      evt_change <= engine_change;
    end
  end

  // level-update port
  kyl_track_update #(
      .GROUPS(GROUPS),
      .lvl_t (lvl_t)
  ) u_update (
      .clk        (clk),
      .rst_n      (rst_n),
      .mark       (changed),
      .group_shift(group_shift),
      .lvl_valid  (lvl_valid),
      .lvl_ready  (lvl_ready),
      .lvl_data   (lvl_data)
  );

  // the copy's enable, and the group bits above a smaller GROUPS, go unread
  logic unused_checks;

  assign unused_checks = ^{
      check_sample.group, add_sample.group, shift_wr_group, acc_rd_group, settings.enable
  };

`ifndef SYNTHESIS
  // The properties up to the FORMAL guard are clocked assertions of one expression, which the
  // prover also takes. The rest use implications, unknowns or cycle stamps.

  // samples in flight, one per stage
  logic [2:0] flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight <= '0;
    end else begin
      flight <= flight + 3'(sample_valid) - 3'(check_valid && !cfg.enable) - 3'(decide_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    flight == 3'(check_valid) + 3'(add_valid) + 3'(scale_valid) + 3'(decide_valid))
  else $error("kyl_track: sample lost or doubled between stages");

  assert property (@(posedge clk) disable iff (!rst_n) !(evt_sample && evt_stale))
  else $error("kyl_track: sample both added and stale");

  // forwarding: the values a sample adds to are those its group holds at its add
  kyl_track_acc_t [GROUPS-1:0] shadow;
  kyl_track_acc_t              scale_base;
  kyl_track_acc_t              decide_base;

  always_ff @(posedge clk) begin
    if (add_valid) begin
      scale_base <= add_base;
    end
    if (scale_valid) begin
      decide_base <= scale_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        shadow[g] <= '0;
      end
    end else begin
      if (decide_add) begin
        shadow[decide_group] <= decide_value;
      end
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (changed[g]) begin
          shadow[g] <= '0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    !decide_add || (decide_base == shadow[decide_group]))
  else
    $error(
        "kyl_track: group %0d added to %h, holds %h",
        decide_group,
        decide_base,
        shadow[decide_group]
    );

  // a window read returns the values after every add up to the end of its done cycle
  kyl_track_acc_t window_expected;

  always_comb begin
    window_expected = shadow[window_group];
    if (decide_add && (decide_group == window_group)) begin
      window_expected = decide_value;
    end
    if (changed[window_group]) begin
      window_expected = '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    !acc_rd_done || (write_change && (write_group == window_group)) ||
    (acc_rd_data == window_expected))
  else
    $error(
        "kyl_track: window read of group %0d returns %h, holds %h",
        window_group,
        acc_rd_data,
        window_expected
    );

  // a decision moves a shift by at most one step, from the shift its sample was checked at
  wide_level_t engine_move;
  wide_level_t decide_step;

  always_ff @(posedge clk) begin
    if (scale_valid) begin
      decide_step <= wide_level_t'({1'b0, settings.step});
    end
  end

  assign engine_move = wide_level_t'(engine_shift) - wide_level_t'(decide_read_shift);

  assert property (@(posedge clk) disable iff (!rst_n)
    !engine_change || ((group_shift[decide_group] == decide_read_shift) && (engine_move != '0) &&
      (engine_move <= decide_step) && (engine_move >= -decide_step)))
  else
    $error(
        "kyl_track: group %0d moved from %0d to %0d",
        decide_group,
        group_shift[decide_group],
        engine_shift
    );

  assert property (@(posedge clk) disable iff (!rst_n)
    !(engine_change && write_change && (write_group == decide_group)))
  else $error("kyl_track: engine change beside a firmware write of its group");

  // window read
  assert property (@(posedge clk) disable iff (!rst_n) !(window_issue && check_valid))
  else $error("kyl_track: window read beside a check");

`ifndef FORMAL
  // Every sample that leaves the check is added or stale, once. The reference stamps each
  // group's last change by cycle and each sample by its check cycle, and holds a sample stale
  // when its check failed or its group changed from the end of its check cycle on.
  logic [31:0] cycle;
  logic [31:0] change_cycle[GROUPS];
  logic [GROUPS-1:0] ever_changed;
  logic [31:0] add_cycle;
  logic [31:0] scale_cycle;
  logic [31:0] decide_cycle;
  logic add_matched;
  logic scale_matched;
  logic decide_matched;
  logic decide_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle        <= '0;
      ever_changed <= '0;
    end else begin
      cycle <= cycle + 1'b1;
      for (int g = 0; g < int'(GROUPS); g++) begin
        if (changed[g]) begin
          change_cycle[g] <= cycle;
          ever_changed[g] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (check_take) begin
      add_cycle   <= cycle;
      add_matched <= check_match;
    end
    if (add_valid) begin
      scale_cycle   <= add_cycle;
      scale_matched <= add_matched;
    end
    if (scale_valid) begin
      decide_cycle   <= scale_cycle;
      decide_matched <= scale_matched;
    end
  end

  assign decide_expected = decide_matched &&
      !(ever_changed[decide_group] && (change_cycle[decide_group] >= decide_cycle)) &&
      !(write_change && (write_group == decide_group));

  assert property (@(posedge clk) disable iff (!rst_n)
    !decide_valid || (decide_add == decide_expected))
  else $error("kyl_track: sample of group %0d added or dropped against its changes", decide_group);

  assert property (@(posedge clk) disable iff (!rst_n) add_valid && !add_killed |-> !$isunknown(
      add_base
  ))
  else $error("kyl_track: unknown accumulator of group %0d", add_group);

  assert property (@(posedge clk) disable iff (!rst_n) window_stage |-> !$isunknown(window_value))
  else $error("kyl_track: unknown window read of group %0d", window_group);

  // the register file holds a read until it is done
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_rd_valid && !acc_rd_done && !window_served |=> acc_rd_valid && $stable(
      acc_rd_group
  ))
  else $error("kyl_track: window read dropped or moved before it was done");
  assert property (@(posedge clk) disable iff (!rst_n) acc_rd_done |-> acc_rd_valid)
  else $error("kyl_track: window read done without a request");

  // groups beyond the parameter are not given
  assert property (@(posedge clk) disable iff (!rst_n)
    sample_valid |-> {1'b0, sample.group} < (GROUP_W + 1)'(GROUPS))
  else $error("kyl_track: sample of group %0d beyond %0d groups", sample.group, GROUPS);
  assert property (@(posedge clk) disable iff (!rst_n)
    shift_wr_valid |-> {1'b0, shift_wr_group} < (GROUP_W + 1)'(GROUPS))
  else $error("kyl_track: write of group %0d beyond %0d groups", shift_wr_group, GROUPS);
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_rd_valid |-> {1'b0, acc_rd_group} < (GROUP_W + 1)'(GROUPS))
  else $error("kyl_track: read of group %0d beyond %0d groups", acc_rd_group, GROUPS);

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sample_valid, shift_wr_valid, acc_rd_valid, lvl_ready, cfg}
  ))
  else $error("kyl_track: unknown control input");

  // The decision of the rules. A register write is ordered only against samples that enter four
  // or more cycles after it, so every field may take any value that it held in the eight cycles
  // from three before the sample's entry to its decision, each field on its own.
  localparam int unsigned HISTORY = 8;
  localparam int unsigned SCALED_W = TRACK_ACC_W + 8;

  typedef logic signed [SCALED_W-1:0] scaled_t;

  kyl_track_cfg_t [HISTORY-1:0] cfg_history;
  logic [CORR_W-1:0] scale_0to1;
  logic [CORR_W-1:0] scale_1to0;
  logic [CORR_W-1:0] decide_0to1;
  logic [CORR_W-1:0] decide_1to0;
  kyl_track_acc_t rule_sum;
  logic [31:0] rule_sum_0to1;
  logic [31:0] rule_sum_1to0;
  logic rule_added;
  index_t rule_group;
  level_t rule_from;
  logic rule_restart;
  kyl_track_acc_t rule_acc;

  always_ff @(posedge clk) begin
    cfg_history <= {cfg_history[HISTORY-2:0], cfg};
    if (add_valid) begin
      scale_0to1 <= add_sample.corr_0to1;
      scale_1to0 <= add_sample.corr_1to0;
    end
    if (scale_valid) begin
      decide_0to1 <= scale_0to1;
      decide_1to0 <= scale_1to0;
    end
    rule_group   <= decide_group;
    rule_from    <= decide_read_shift;
    rule_restart <= decide_restart;
    rule_acc     <= rule_sum;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rule_added <= 1'b0;
    end else begin
      rule_added <= decide_add;
    end
  end

  // the saturating sums of the sample on the values its group held
  assign rule_sum_0to1 = 32'(decide_base.acc_0to1) + 32'(decide_0to1);
  assign rule_sum_1to0 = 32'(decide_base.acc_1to0) + 32'(decide_1to0);
  assign rule_sum.acc_0to1 = (rule_sum_0to1 > 32'(2 ** TRACK_ACC_W - 1)) ? '1 :
      rule_sum_0to1[TRACK_ACC_W-1:0];
  assign rule_sum.acc_1to0 = (rule_sum_1to0 > 32'(2 ** TRACK_ACC_W - 1)) ? '1 :
      rule_sum_1to0[TRACK_ACC_W-1:0];
  assign rule_sum.count = (decide_base.count == '1) ? '1 : decide_base.count + 1'b1;

  // range of each field over the flight, read in the age after the decision
  logic polarity_clear;
  logic polarity_set;
  logic [4:0] fraction_least;
  logic [4:0] fraction_most;
  logic [TRACK_ACC_W-1:0] floor_least;
  logic [TRACK_ACC_W-1:0] floor_most;
  logic [TRACK_COUNT_W-1:0] window_least;
  logic [TRACK_COUNT_W-1:0] window_most;
  wide_level_t upper_low;
  wide_level_t upper_high;
  wide_level_t lower_low;
  wide_level_t lower_high;
  wide_level_t step_high;
  wide_level_t rule_to;
  wide_level_t rule_move;
  logic raised_allowed;
  logic lowered_allowed;

  assign rule_to   = wide_level_t'(group_shift[rule_group]);
  assign rule_move = rule_to - wide_level_t'(rule_from);

  always_comb begin
    polarity_clear  = 1'b0;
    polarity_set    = 1'b0;
    fraction_least  = cfg_history[0].fraction;
    fraction_most   = cfg_history[0].fraction;
    floor_least     = cfg_history[0].floor_bits;
    floor_most      = cfg_history[0].floor_bits;
    window_least    = cfg_history[0].window;
    window_most     = cfg_history[0].window;
    upper_low       = wide_level_t'($signed(cfg_history[0].upper));
    upper_high      = upper_low;
    lower_low       = wide_level_t'($signed(cfg_history[0].lower));
    lower_high      = lower_low;
    step_high       = '0;
    raised_allowed  = 1'b0;
    lowered_allowed = 1'b0;
    for (int age = 0; age < int'(HISTORY); age++) begin
      if (cfg_history[age].polarity) polarity_set = 1'b1;
      else polarity_clear = 1'b1;
      if (cfg_history[age].fraction < fraction_least) fraction_least = cfg_history[age].fraction;
      if (cfg_history[age].fraction > fraction_most) fraction_most = cfg_history[age].fraction;
      if (cfg_history[age].floor_bits < floor_least) floor_least = cfg_history[age].floor_bits;
      if (cfg_history[age].floor_bits > floor_most) floor_most = cfg_history[age].floor_bits;
      if (cfg_history[age].window < window_least) window_least = cfg_history[age].window;
      if (cfg_history[age].window > window_most) window_most = cfg_history[age].window;
      if (wide_level_t'($signed(cfg_history[age].upper)) < upper_low) begin
        upper_low = wide_level_t'($signed(cfg_history[age].upper));
      end
      if (wide_level_t'($signed(cfg_history[age].upper)) > upper_high) begin
        upper_high = wide_level_t'($signed(cfg_history[age].upper));
      end
      if (wide_level_t'($signed(cfg_history[age].lower)) < lower_low) begin
        lower_low = wide_level_t'($signed(cfg_history[age].lower));
      end
      if (wide_level_t'($signed(cfg_history[age].lower)) > lower_high) begin
        lower_high = wide_level_t'($signed(cfg_history[age].lower));
      end
      if (wide_level_t'({1'b0, cfg_history[age].step}) > step_high) begin
        step_high = wide_level_t'({1'b0, cfg_history[age].step});
      end
    end
    // a raise gives min(s + step, u) for a step and an upper limit u above s, each of the flight
    for (int age = 0; age < int'(HISTORY); age++) begin
      if ((rule_move == wide_level_t'({1'b0, cfg_history[age].step})) && (rule_to <= upper_high))
      begin
        raised_allowed = 1'b1;
      end
      if ((rule_to == wide_level_t'($signed(
              cfg_history[age].upper
          ))) && (rule_move > 0) && (rule_move <= step_high)) begin
        raised_allowed = 1'b1;
      end
      if ((-rule_move == wide_level_t'({1'b0, cfg_history[age].step})) && (rule_to >= lower_low))
      begin
        lowered_allowed = 1'b1;
      end
      if ((rule_to == wide_level_t'($signed(
              cfg_history[age].lower
          ))) && (rule_move < 0) && (-rule_move <= step_high)) begin
        lowered_allowed = 1'b1;
      end
    end
  end

  scaled_t rule_total;
  scaled_t rule_excess;
  logic    restart_allowed;
  logic    up_allowed;
  logic    down_allowed;
  logic    still_allowed;

  assign rule_total = scaled_t'(rule_acc.acc_0to1) + scaled_t'(rule_acc.acc_1to0);
  assign rule_excess = (scaled_t'(rule_acc.acc_0to1) - scaled_t'(rule_acc.acc_1to0)) <<< 4;
  assign restart_allowed = (rule_acc.count >= window_least);
  assign up_allowed = restart_allowed && (rule_total >= scaled_t'(floor_least)) &&
      ((polarity_clear && (rule_excess > scaled_t'(fraction_least) * rule_total)) ||
       (polarity_set && (-rule_excess > scaled_t'(fraction_least) * rule_total)));
  assign down_allowed = restart_allowed && (rule_total >= scaled_t'(floor_least)) &&
      ((polarity_clear && (-rule_excess > scaled_t'(fraction_least) * rule_total)) ||
       (polarity_set && (rule_excess > scaled_t'(fraction_least) * rule_total)));
  assign still_allowed = (rule_total < scaled_t'(floor_most)) ||
      ((rule_excess <= scaled_t'(fraction_most) * rule_total) &&
       (-rule_excess <= scaled_t'(fraction_most) * rule_total)) ||
      (up_allowed && (wide_level_t'(rule_from) >= upper_low)) ||
      (down_allowed && (wide_level_t'(rule_from) <= lower_high));

  assert property (@(posedge clk) disable iff (!rst_n)
    rule_added |-> (rule_restart ? rule_acc.count >= window_least : rule_acc.count < window_most))
  else
    $error(
        "kyl_track: group %0d restarted against its window at count %0d", rule_group, rule_acc.count
    );
  assert property (@(posedge clk) disable iff (!rst_n)
    rule_added && (rule_move > 0) |-> up_allowed && raised_allowed)
  else
    $error(
        "kyl_track: group %0d raised from %0d to %0d against the rules",
        rule_group,
        rule_from,
        rule_to
    );
  assert property (@(posedge clk) disable iff (!rst_n)
    rule_added && (rule_move < 0) |-> down_allowed && lowered_allowed)
  else
    $error(
        "kyl_track: group %0d lowered from %0d to %0d against the rules",
        rule_group,
        rule_from,
        rule_to
    );
  assert property (@(posedge clk) disable iff (!rst_n)
    rule_added && (rule_move == 0) && rule_restart |-> still_allowed)
  else $error("kyl_track: group %0d left at %0d against the rules", rule_group, rule_from);

  // Level-update port against the dirty marks of the rules. A group is marked at the end of a
  // age in which firmware writes it or its shift changes, and reset marks every group.
  logic [GROUPS-1:0] level_written;
  level_t [GROUPS-1:0] level_before;
  logic [GROUPS-1:0] level_marked;
  logic [GROUPS-1:0] level_pending;
  logic [GROUPS-1:0] level_dirty;
  logic [GROUPS-1:0] level_clean;
  logic [GROUPS-1:0] level_clean_now;
  logic [GROUPS-1:0][INDEX_W:0] level_passed;
  index_t level_last;
  index_t level_next;
  logic level_free;
  logic level_free_before;
  logic level_new;

  assign level_free = !lvl_valid || lvl_ready;
  assign level_new  = level_free_before && lvl_valid;

  always_comb begin
    for (int g = 0; g < int'(GROUPS); g++) begin
      level_marked[g] = level_written[g] || (group_shift[g] != level_before[g]);
    end
    level_dirty = level_pending | level_marked;
    level_next  = '0;
    for (int distance = GROUPS; distance >= 1; distance--) begin
      if (level_dirty[index_t'(level_last+index_t'(distance))]) begin
        level_next = index_t'(level_last + index_t'(distance));
      end
    end
    for (int g = 0; g < int'(GROUPS); g++) begin
      level_clean_now[g] = (level_clean[g] ||
                            (level_new && (lvl_data.group == group_t'(g)))) && !level_marked[g];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_written     <= '0;
      level_before      <= '0;
      level_pending     <= '1;
      level_clean       <= '0;
      level_passed      <= '0;
      level_last        <= index_t'(GROUPS - 1);
      level_free_before <= 1'b1;
    end else begin
      for (int g = 0; g < int'(GROUPS); g++) begin
        level_written[g] <= write_change && (write_group == index_t'(g));
        if (!level_dirty[g] || (level_new && (lvl_data.group == group_t'(g)))) begin
          level_passed[g] <= '0;
        end else if (level_new) begin
          level_passed[g] <= level_passed[g] + 1'b1;
        end
      end
      level_before      <= group_shift;
      level_pending     <= level_dirty;
      level_clean       <= level_clean_now;
      level_free_before <= level_free;
      if (level_free && (level_dirty != '0)) begin
        level_pending[level_next] <= 1'b0;
        level_last                <= level_next;
      end
    end
  end

  // the offer due for the next cycle
  index_t level_due_group;
  level_t level_due_shift;
  logic   level_started;

  always_ff @(posedge clk) begin
    level_due_group <= level_next;
    level_due_shift <= group_shift[level_next];
  end

  // The checks of a free port start one cycle after reset, because a reset that ends at a clock
  // edge is seen by the port and by the disable of the assertion in different cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_started <= 1'b0;
    end else begin
      level_started <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    level_started && level_free && (level_dirty == '0) |=> !lvl_valid)
  else $error("kyl_track: level update offered with no group dirty");
  assert property (@(posedge clk) disable iff (!rst_n)
    level_started && level_free && (level_dirty != '0) |=> lvl_valid &&
    (lvl_data.group == group_t'(level_due_group)) && (lvl_data.shift == level_due_shift))
  else
    $error(
        "kyl_track: level update of group %0d with %0d, group %0d due with %0d",
        lvl_data.group,
        lvl_data.shift,
        level_due_group,
        level_due_shift
    );
  assert property (@(posedge clk) disable iff (!rst_n)
    level_new |-> !level_clean[index_t'(lvl_data.group)])
  else $error("kyl_track: group %0d offered again with no change", lvl_data.group);
  for (genvar g = 0; g < int'(GROUPS); g++) begin : g_level_checks
    assert property (@(posedge clk) disable iff (!rst_n) level_passed[g] < (INDEX_W + 1)'(GROUPS))
    else $error("kyl_track: dirty group %0d passed over by %0d offers", g, GROUPS);
  end
`endif
`endif

endmodule
