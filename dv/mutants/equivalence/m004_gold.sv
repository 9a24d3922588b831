module m004_room #(
    parameter int unsigned LAUNCH_DEPTH = 8,
    localparam int unsigned LAUNCH_LEVEL_W = $clog2(LAUNCH_DEPTH + 1)
) (
    input  logic [LAUNCH_LEVEL_W-1:0] launch_level,
    input  logic                      s1_may_launch,
    input  logic                      s2_may_launch,
    output logic                      launch_room
);

  assign launch_room = ({1'b0, launch_level} + (LAUNCH_LEVEL_W + 1)'(s1_may_launch) +
      (LAUNCH_LEVEL_W + 1)'(s2_may_launch)) < (LAUNCH_LEVEL_W + 1)'(LAUNCH_DEPTH);

endmodule
