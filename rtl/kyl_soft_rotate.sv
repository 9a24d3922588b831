module kyl_soft_rotate
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
#(
    parameter int unsigned ELEM_W = POST_W,
    parameter bit UP = 1'b0,
    localparam int unsigned AMOUNT_W = $clog2(LANES),
    localparam int unsigned WIDTH = LANES * ELEM_W
) (
    input  z_sel_e                data_z,
    input  logic   [AMOUNT_W-1:0] amount,
    input  logic   [   WIDTH-1:0] data_in,
    output logic   [   WIDTH-1:0] data_out
);

  // copies of the low Z lanes across all lanes make a rotation of the whole vector one mod Z
  logic [WIDTH-1:0] copies;

  always_comb begin
    case (data_z)
      Z_64: copies = {(LANES / MIN_Z) {data_in[MIN_Z*ELEM_W-1:0]}};
      Z_128: copies = {(LANES / (2 * MIN_Z)) {data_in[2*MIN_Z*ELEM_W-1:0]}};
      default: copies = data_in;
    endcase
  end

  // up: lane c takes lane (c - amount) mod Z; down: lane (c + amount) mod Z
  logic [AMOUNT_W:0][WIDTH-1:0] stage;

  assign stage[0] = copies;

  for (genvar level = 0; level < AMOUNT_W; level++) begin : g_level
    localparam int unsigned STEP = (2 ** level) * ELEM_W;
    logic [WIDTH-1:0] moved;

    if (UP) begin : g_up
      assign moved = {stage[level][WIDTH-1-STEP:0], stage[level][WIDTH-1-:STEP]};
    end else begin : g_down
      assign moved = {stage[level][STEP-1:0], stage[level][WIDTH-1:STEP]};
    end

    assign stage[level+1] = amount[level] ? moved : stage[level];
  end

  assign data_out = stage[AMOUNT_W];

endmodule
