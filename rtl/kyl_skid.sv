module kyl_skid #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic in_fire;
  logic main_load;
  logic spare_valid;
  T     spare_data;

  // ready is low in reset and high in the first cycle after it
  assign in_ready  = rst_n && !spare_valid;
  assign in_fire   = in_valid && in_ready;
  assign main_load = !out_valid || out_ready;

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (main_load) begin
        out_valid   <= spare_valid || in_fire;
        spare_valid <= 1'b0;
      end else if (in_fire) begin
        spare_valid <= 1'b1;
      end
    end
  end

  // data
  always_ff @(posedge clk) begin
    if (main_load && (spare_valid || in_fire)) begin
      out_data <= in_fire ? in_data : spare_data;
    end
    if (!main_load && in_fire) begin
      spare_data <= in_data;
    end
  end

`ifndef SYNTHESIS
  // input side protocol
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("kyl_skid: in_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(in_data))
  else $error("kyl_skid: in_data changed while waiting");

  // output side holds while waiting
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("kyl_skid: out_valid dropped while waiting");
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ))
  else $error("kyl_skid: out_data changed while waiting");

  // spare only holds data behind a full output
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> out_valid)
  else $error("kyl_skid: spare full with empty output");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_ready}))
  else $error("kyl_skid: unknown handshake input");
`endif

endmodule
