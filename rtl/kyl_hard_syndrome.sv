module kyl_hard_syndrome
  import kyl_pkg::*;
  import kyl_hard_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input z_sel_e z_sel,
    input logic   clear,

    // rows of one hard word, copied to period Z
    input  logic [PAIRS-1:0]            read_valid,
    input  logic [PAIRS-1:0][ROW_W-1:0] read_row,
    output logic [PAIRS-1:0][LANES-1:0] read_data,
    output logic                        zero,

    // flips of one column, copied to period Z, and the shift of each row it covers
    input logic [LANES-1:0]              land_flips,
    input logic [ ROWS-1:0]              land_rows,
    input logic [ ROWS-1:0][SHIFT_W-1:0] land_shift,

    // one row for the weight count
    input  logic [ROW_W-1:0] count_row,
    output logic [LANES-1:0] count_data
);

  logic [ ROWS-1:0][LANES-1:0] syndrome;
  logic [ ROWS-1:0][LANES-1:0] landing;
  logic [LANES-1:0]            active_lanes;
  logic                        cleared;

  assign active_lanes = lane_mask(z_sel);

  // one rotator per row, so a column of any weight lands in one cycle
  for (genvar row = 0; row < ROWS; row++) begin : g_row
    logic [LANES-1:0] rotated;

    kyl_hard_rotate #(
        .WIDTH(LANES),
        .UP   (1'b0)
    ) u_rotate (
        .data_in (land_flips),
        .amount  (land_shift[row]),
        .data_out(rotated)
    );

    assign landing[row] = land_rows[row] ? (rotated & active_lanes) : '0;

    always_ff @(posedge clk) begin
      if (clear) begin
        syndrome[row] <= '0;
      end else begin
        syndrome[row] <= syndrome[row] ^ landing[row];
      end
    end
  end

  // the zero flag means nothing until the first clear after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared <= 1'b0;
    end else if (clear) begin
      cleared <= 1'b1;
    end
  end

  assign zero = cleared && (syndrome == '0);

  // row selects
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_read
    logic [LANES-1:0] selected;

    always_comb begin
      selected = '0;
      for (int row = 0; row < ROWS; row++) begin
        selected |= syndrome[row] & {LANES{read_valid[pair] && (read_row[pair] == ROW_W'(row))}};
      end
    end

    assign read_data[pair] = replicate(selected, z_sel);
  end

  always_comb begin
    count_data = '0;
    for (int row = 0; row < ROWS; row++) begin
      count_data |= syndrome[row] & {LANES{count_row == ROW_W'(row)}};
    end
  end

`ifndef SYNTHESIS
  // lanes at and above Z never hold a check
  assert property (@(posedge clk) disable iff (!rst_n)
    cleared |-> ((syndrome & {ROWS{~active_lanes}}) == '0))
  else $error("kyl_hard_syndrome: check bit set above Z");
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> (land_rows == '0))
  else $error("kyl_hard_syndrome: landing in the cycle of a clear");
  assert property (@(posedge clk) disable iff (!rst_n) (land_rows != '0) |-> cleared)
  else $error("kyl_hard_syndrome: landing before the first clear");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({clear, land_rows}))
  else $error("kyl_hard_syndrome: unknown control input");
`endif

endmodule
