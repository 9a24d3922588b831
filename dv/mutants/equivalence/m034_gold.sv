module m034_post_write #(
    parameter int unsigned CONTEXTS = 2,
    parameter int unsigned CTX_W = 1,
    parameter int unsigned COL_W = 8,
    parameter int unsigned MAX_NB = 160
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               load_write,
    input  logic [   CTX_W-1:0]                load_ctx,
    input  logic [   COL_W-1:0]                load_column,
    input  logic                               update_write_next,
    input  logic [   CTX_W-1:0]                update_ctx,
    input  logic [   COL_W-1:0]                update_column_next,
    output logic [CONTEXTS-1:0]                write_copy,
    output logic [CONTEXTS-1:0]                load_copy,
    output logic [CONTEXTS-1:0][   COL_W-1:0] address_copy
);

  logic [CONTEXTS-1:0] context_loading;
  logic [CONTEXTS-1:0] context_updating;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic loading;
    logic updating;
    logic [COL_W-1:0] next_column;

    assign loading = load_write && (load_ctx == CTX_W'(c)) && (load_column < COL_W'(MAX_NB));
    assign updating = update_write_next && (update_ctx == CTX_W'(c)) &&
        (update_column_next < COL_W'(MAX_NB));
    assign next_column = loading ? load_column : update_column_next;
    assign context_loading[c] = loading;
    assign context_updating[c] = updating;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_copy[c] <= 1'b0;
      end else begin
        write_copy[c] <= loading || updating;
      end
    end

    always_ff @(posedge clk) begin
      load_copy[c]    <= loading;
      address_copy[c] <= next_column;
    end
  end

endmodule
