module kyl_soft_update
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // pass parameters
    input z_sel_e pass_z,

    // layer closed by the check stage, record held until its last write-back
    input logic                  layer_done_next,
    input logic                  layer_done,
    input logic      [POS_W-1:0] layer_degree,
    input record_t               layer_record,
    input lane_vec_t             layer_signs,

    // q buffer, the pop a cycle ahead
    output logic       qbuf_pop_next,
    input  qbuf_data_t qbuf_data,
    input  circ_t      qbuf_circ,

    // edge signs
    output logic                    sign_write,
    output logic      [INDEX_W-1:0] sign_write_index,
    output lane_vec_t               sign_write_data,

    // posterior and decisions of the column, the write and its column also a cycle ahead
    output logic                  post_write_next,
    output logic      [COL_W-1:0] post_write_next_column,
    output logic                  post_write,
    output logic      [COL_W-1:0] post_write_column,
    output post_vec_t             post_write_data,

    output logic busy
);

  localparam logic [POST_W:0] SUM_MAX = (POST_W + 1)'(POST_MAX);
  localparam logic [POST_W:0] SUM_MIN = -(POST_W + 1)'(POST_MAX);

  // w0: q buffer read, one circulant a cycle from the layer's close
  logic [POS_W-1:0] remaining;
  logic [POS_W-1:0] remaining_next;
  logic qbuf_pop;

  always_comb begin
    if (layer_done) begin
      remaining_next = layer_degree - 1'b1;
    end else if (remaining != '0) begin
      remaining_next = remaining - 1'b1;
    end else begin
      remaining_next = '0;
    end
  end

  assign qbuf_pop = layer_done || (remaining != '0);
  assign qbuf_pop_next = layer_done_next || (remaining_next != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remaining <= '0;
    end else begin
      remaining <= remaining_next;
    end
  end

  // w1: q buffer data in flops
  logic w1_valid;
  logic w2_valid;
  qbuf_data_t w2_data;
  circ_t w2_circ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
      w2_valid <= 1'b0;
    end else begin
      w1_valid <= qbuf_pop;
      w2_valid <= w1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid) begin
      w2_data <= qbuf_data;
      w2_circ <= qbuf_circ;
    end
  end

  // w2: new message and posterior in check order
  logic w3_valid;
  logic [COL_W-1:0] w3_column;
  logic [SHIFT_W-1:0] w3_shift;
  logic [INDEX_W-1:0] w3_index;
  post_vec_t w3_post;
  lane_vec_t w3_message_negative;
  post_vec_t new_post;
  lane_vec_t message_negative;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [ MAG_W-1:0] size;
      logic [POST_W-1:0] message;
      logic [  POST_W:0] sum;
      size = (w2_circ.position == layer_record.position[lane]) ? layer_record.second[lane] :
          layer_record.lowest[lane];
      message_negative[lane] = layer_signs[lane] ^ w2_data.q[lane][POST_W-1];
      message = message_negative[lane] ? -POST_W'(size) : POST_W'(size);
      sum = {w2_data.q[lane][POST_W-1], w2_data.q[lane]} + {message[POST_W-1], message};
      if ($signed(sum) > $signed(SUM_MAX)) begin
        new_post[lane] = POST_W'(POST_MAX);
      end else if ($signed(sum) < $signed(SUM_MIN)) begin
        new_post[lane] = -POST_W'(POST_MAX);
      end else begin
        new_post[lane] = sum[POST_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w3_valid <= 1'b0;
    end else begin
      w3_valid <= w2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w2_valid) begin
      w3_column           <= w2_circ.column;
      w3_shift            <= w2_circ.shift;
      w3_index            <= w2_circ.index;
      w3_post             <= new_post;
      w3_message_negative <= message_negative;
    end
  end

  // w3: back to column order, edge signs
  logic w4_valid;
  logic [COL_W-1:0] w4_column;
  post_vec_t w4_post;
  post_vec_t column_post;

  kyl_soft_rotate #(
      .ELEM_W(POST_W),
      .UP    (1'b1)
  ) u_rotate (
      .data_z  (pass_z),
      .amount  (w3_shift),
      .data_in (w3_post),
      .data_out(column_post)
  );

  assign post_write_next        = w3_valid;
  assign post_write_next_column = w3_column;

  assign sign_write             = w3_valid;
  assign sign_write_index       = w3_index;
  assign sign_write_data        = w3_message_negative;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w4_valid <= 1'b0;
    end else begin
      w4_valid <= w3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (w3_valid) begin
      w4_column <= w3_column;
      w4_post   <= column_post;
    end
  end

  // w4: memory write, and the column's scoreboard bit clears with it
  assign post_write        = w4_valid;
  assign post_write_column = w4_column;
  assign post_write_data   = w4_post;

  assign busy              = (remaining != '0) || w1_valid || w2_valid || w3_valid || w4_valid;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) qbuf_pop == $past(qbuf_pop_next))
  else $error("kyl_soft_update: q buffer pop differs from its announcement");
  assert property (@(posedge clk) disable iff (!rst_n) layer_done |-> (remaining == '0))
  else $error("kyl_soft_update: layer closed while the last one is still being written back");
  assert property (@(posedge clk) disable iff (!rst_n) layer_done |-> (layer_degree != '0))
  else $error("kyl_soft_update: empty layer");
  assert property (@(posedge clk) disable iff (!rst_n) w3_valid |-> !$isunknown(w3_post))
  else $error("kyl_soft_update: unknown posterior");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {layer_done, w1_valid, w2_valid, w3_valid, w4_valid}
  ))
  else $error("kyl_soft_update: unknown pipeline valid");
`endif

endmodule
