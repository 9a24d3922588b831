module kyl_hard_rotate #(
    parameter int unsigned WIDTH = 256,
    parameter bit UP = 1'b1,
    localparam int unsigned AMOUNT_W = $clog2(WIDTH)
) (
    input  logic [   WIDTH-1:0] data_in,
    input  logic [AMOUNT_W-1:0] amount,
    output logic [   WIDTH-1:0] data_out
);

  if (2 ** AMOUNT_W != WIDTH) begin : g_bad_width
    $error("kyl_hard_rotate: WIDTH must be a power of two");
  end

  // up moves lane (c - amount) mod WIDTH into lane c, down moves lane (c + amount) mod WIDTH
  logic [AMOUNT_W:0][WIDTH-1:0] stage;

  assign stage[0] = data_in;

  for (genvar level = 0; level < AMOUNT_W; level++) begin : g_level
    localparam int unsigned STEP = 2 ** level;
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
