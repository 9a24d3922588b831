module kyl_soft_check
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pass parameters, held for the whole pass
    input pass_e        pass_kind,
    input logic         pass_zero_messages,
    input z_sel_e       pass_z,
    input logic   [2:0] pass_offset,
    input logic         pass_start,

    // circulant issued this cycle
    input logic                issue_valid,
    input circ_t               issue_circ,
    input logic                issue_first,
    input logic                issue_last,
    input logic  [LAYER_W-1:0] issue_layer,

    // memory data, one cycle after the issue
    input post_vec_t post_data,
    input lane_vec_t kept_data,
    input lane_vec_t sign_data,
    input record_t   record_data,

    // q buffer, the push a cycle ahead of its data
    output logic       qbuf_push_next,
    output qbuf_data_t qbuf_data,
    output circ_t      qbuf_circ,

    // layer record for the update stage and the message memory, the close also a cycle ahead
    output logic                    layer_done_next,
    output logic                    layer_done,
    output logic      [  POS_W-1:0] layer_degree,
    output record_t                 layer_record,
    output lane_vec_t               layer_signs,
    output logic                    record_write,
    output logic      [LAYER_W-1:0] record_layer,

    // syndrome of the kept word: a failed check, and the weight of the count pass
    output logic             kept_fail,
    output logic [SYN_W-1:0] weight,
    output logic             busy
);

  localparam int unsigned SUM_GROUP_W = 32;
  localparam int unsigned GROUPS = LANES / SUM_GROUP_W;
  localparam int unsigned GROUP_SUM_W = $clog2(SUM_GROUP_W + 1);
  localparam int unsigned LAYER_SUM_W = $clog2(LANES + 1);
  localparam int unsigned WEIGHT_SUM_W = SYN_W + 1;
  localparam logic [SYN_W-1:0] WEIGHT_MAX = '1;
  localparam logic [POST_W:0] SUM_MAX = (POST_W + 1)'(POST_MAX);
  localparam logic [POST_W:0] SUM_MIN = -(POST_W + 1)'(POST_MAX);

  lane_vec_t active_lanes;
  logic decode;

  assign decode = (pass_kind == PASS_DECODE);

  // a register takes the pass's Z off the path into the population count; the mask is one cycle
  // late, and first used five cycles into a pass
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_lanes <= '0;
    end else begin
      active_lanes <= lane_mask(pass_z);
    end
  end

  // s1: memory read in flight
  logic s1_valid;
  circ_t s1_circ;
  logic s1_first;
  logic s1_last;
  logic [LAYER_W-1:0] s1_layer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      s1_circ  <= issue_circ;
      s1_first <= issue_first;
      s1_last  <= issue_last;
      s1_layer <= issue_layer;
    end
  end

  // s2: memory data in flops, old record of the layer at its first circulant
  logic s2_valid;
  circ_t s2_circ;
  logic s2_first;
  logic s2_last;
  logic [LAYER_W-1:0] s2_layer;
  post_vec_t s2_post;
  lane_vec_t s2_kept;
  lane_vec_t s2_sign;
  record_t old_record;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_circ  <= s1_circ;
      s2_first <= s1_first;
      s2_last  <= s1_last;
      s2_layer <= s1_layer;
      s2_post  <= post_data;
      s2_kept  <= kept_data;
      s2_sign  <= sign_data;
      if (s1_first && decode && !pass_zero_messages) begin
        old_record <= record_data;
      end
    end
  end

  // s3: rotation into check order and the old message
  logic s3_valid;
  circ_t s3_circ;
  logic s3_first;
  logic s3_last;
  logic [LAYER_W-1:0] s3_layer;
  post_vec_t s3_post;
  post_vec_t s3_old;
  lane_vec_t s3_kept;
  post_vec_t rotated;
  lane_vec_t kept_rotated;
  post_vec_t old_message;

  kyl_soft_rotate #(
      .ELEM_W(POST_W),
      .UP    (1'b0)
  ) u_rotate (
      .data_z  (pass_z),
      .amount  (s2_circ.shift),
      .data_in (s2_post),
      .data_out(rotated)
  );

  kyl_soft_rotate #(
      .ELEM_W(1),
      .UP    (1'b0)
  ) u_kept_rotate (
      .data_z  (pass_z),
      .amount  (s2_circ.shift),
      .data_in (s2_kept),
      .data_out(kept_rotated)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [MAG_W-1:0] size;
      size = (s2_circ.position == old_record.position[lane]) ? old_record.second[lane] :
          old_record.lowest[lane];
      if (pass_zero_messages || !decode) begin
        old_message[lane] = '0;
      end else if (s2_sign[lane]) begin
        old_message[lane] = -POST_W'(size);
      end else begin
        old_message[lane] = POST_W'(size);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_circ  <= s2_circ;
      s3_first <= s2_first;
      s3_last  <= s2_last;
      s3_layer <= s2_layer;
      s3_post  <= rotated;
      s3_old   <= old_message;
      s3_kept  <= kept_rotated;
    end
  end

  // s4: q, its capped magnitude and the signs; a saturated posterior keeps its value, because it
  // stands for a larger sum and taking the old message off would make a strong bit weak
  logic s4_valid;
  circ_t s4_circ;
  logic s4_first;
  logic s4_last;
  logic [LAYER_W-1:0] s4_layer;
  post_vec_t s4_q;
  mag_vec_t s4_magnitude;
  lane_vec_t s4_q_negative;
  lane_vec_t s4_kept;
  post_vec_t q;
  mag_vec_t magnitude;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [  POST_W:0] difference;
      logic [POST_W-2:0] size;
      difference = {s3_post[lane][POST_W-1], s3_post[lane]} -
          {s3_old[lane][POST_W-1], s3_old[lane]};
      if ((s3_post[lane] == POST_W'(POST_MAX)) || (s3_post[lane] == -POST_W'(POST_MAX))) begin
        q[lane] = s3_post[lane];
      end else if ($signed(difference) > $signed(SUM_MAX)) begin
        q[lane] = POST_W'(POST_MAX);
      end else if ($signed(difference) < $signed(SUM_MIN)) begin
        q[lane] = -POST_W'(POST_MAX);
      end else begin
        q[lane] = difference[POST_W-1:0];
      end
      size = q[lane][POST_W-1] ? (POST_W - 1)'(-q[lane]) : q[lane][POST_W-2:0];
      magnitude[lane] = (size > (POST_W - 1)'(MAG_MAX)) ? MAG_W'(MAG_MAX) : MAG_W'(size);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_circ      <= s3_circ;
      s4_first     <= s3_first;
      s4_last      <= s3_last;
      s4_layer     <= s3_layer;
      s4_q         <= q;
      s4_magnitude <= magnitude;
      s4_kept      <= s3_kept;
      for (int lane = 0; lane < LANES; lane++) begin
        s4_q_negative[lane] <= q[lane][POST_W-1];
      end
    end
  end

  // min-finder: the first of equal minima keeps the position
  mag_vec_t  min_lowest;
  mag_vec_t  min_second;
  pos_vec_t  min_position;
  lane_vec_t min_signs;
  lane_vec_t kept_parity;

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [MAG_W-1:0] lowest;
        logic [MAG_W-1:0] second;
        logic [POS_W-1:0] position;
        logic signs;
        logic parity;
        lowest    = s4_first ? MAG_W'(MAG_MAX) : min_lowest[lane];
        second   = s4_first ? MAG_W'(MAG_MAX) : min_second[lane];
        position = s4_first ? '0 : min_position[lane];
        signs    = s4_first ? 1'b0 : min_signs[lane];
        parity   = s4_first ? 1'b0 : kept_parity[lane];
        if (s4_magnitude[lane] < lowest) begin
          min_lowest[lane]   <= s4_magnitude[lane];
          min_second[lane]   <= lowest;
          min_position[lane] <= s4_circ.position;
        end else begin
          min_lowest[lane]   <= lowest;
          min_second[lane]   <= (s4_magnitude[lane] < second) ? s4_magnitude[lane] : second;
          min_position[lane] <= position;
        end
        min_signs[lane]   <= signs ^ s4_q_negative[lane];
        kept_parity[lane] <= parity ^ s4_kept[lane];
      end
    end
  end

  // a pass starts only when this stage is empty, so decode holds from s3 to s4
  assign qbuf_push_next = s3_valid && decode;
  assign qbuf_data.q    = s4_q;
  assign qbuf_circ      = s4_circ;

  // s5: layer closed, min-finder complete
  logic s5_done;
  logic [POS_W-1:0] s5_degree;
  logic [LAYER_W-1:0] s5_layer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_done <= 1'b0;
    end else begin
      s5_done <= s4_valid && s4_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid && s4_last) begin
      s5_degree <= s4_circ.position + 1'b1;
      s5_layer  <= s4_layer;
    end
  end

  // layer record after the offset, held for the update stage
  logic f_write;
  logic f_fail;
  logic f_count;
  logic [GROUPS-1:0][GROUP_SUM_W-1:0] f_group_sum;
  lane_vec_t syndrome;

  assign syndrome = kept_parity & active_lanes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_write <= 1'b0;
      f_fail  <= 1'b0;
      f_count <= 1'b0;
    end else begin
      f_write <= s5_done && decode;
      f_fail  <= s5_done && decode && (syndrome != '0);
      f_count <= s5_done && !decode;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_done && decode) begin
      record_layer <= s5_layer;
      layer_signs  <= min_signs;
      for (int lane = 0; lane < LANES; lane++) begin
        layer_record.lowest[lane] <= (min_lowest[lane] > MAG_W'(pass_offset)) ?
            min_lowest[lane] - MAG_W'(pass_offset) : '0;
        layer_record.second[lane] <= (min_second[lane] > MAG_W'(pass_offset)) ?
            min_second[lane] - MAG_W'(pass_offset) : '0;
        layer_record.position[lane] <= min_position[lane];
      end
    end
    if (s5_done && !decode) begin
      for (int group = 0; group < GROUPS; group++) begin
        f_group_sum[group] <= GROUP_SUM_W'($countones(syndrome[group*SUM_GROUP_W+:SUM_GROUP_W]));
      end
    end
  end

  assign layer_done_next = s4_valid && s4_last && decode;
  assign layer_done   = s5_done && decode;
  assign layer_degree = s5_degree;
  assign record_write = f_write;
  assign kept_fail    = f_fail;

  // unsatisfied checks of the count pass
  logic [ LAYER_SUM_W-1:0] layer_sum;
  logic [WEIGHT_SUM_W-1:0] weight_sum;

  always_comb begin
    layer_sum = '0;
    for (int group = 0; group < GROUPS; group++) begin
      layer_sum = layer_sum + LAYER_SUM_W'(f_group_sum[group]);
    end
  end

  assign weight_sum = WEIGHT_SUM_W'(weight) + WEIGHT_SUM_W'(layer_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight <= '0;
    end else if (pass_start) begin
      weight <= '0;
    end else if (f_count) begin
      weight <= weight_sum[SYN_W] ? WEIGHT_MAX : weight_sum[SYN_W-1:0];
    end
  end

  assign busy = s1_valid || s2_valid || s3_valid || s4_valid || s5_done || f_write || f_count;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) ((s4_valid && decode) == $past(
      qbuf_push_next
  )) && (layer_done == $past(
      layer_done_next
  )))
  else $error("kyl_soft_check: q buffer push or layer close differs from its announcement");
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !busy)
  else $error("kyl_soft_check: pass started before the last one drained");
  assert property (@(posedge clk) disable iff (!rst_n)
    s4_valid && s4_first |-> (s4_circ.position == '0))
  else $error("kyl_soft_check: layer opened away from position 0");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {issue_valid, s1_valid, s2_valid, s3_valid, s4_valid, s5_done}
  ))
  else $error("kyl_soft_check: unknown pipeline valid");
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid |-> !$isunknown(s4_q))
  else $error("kyl_soft_check: unknown q, a posterior or message was read before it was written");
`endif

endmodule
