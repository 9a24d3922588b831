module kyl_soft_post
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // channel LLRs of one block column
    input logic                        load_write,
    input logic [CTX_W-1:0]            load_ctx,
    input logic [COL_W-1:0]            load_column,
    input logic [LANES-1:0][LLR_W-1:0] load_llr,

    // write-back of the running context, decisions into one bank
    input logic                  update_write,
    input logic      [CTX_W-1:0] update_ctx,
    input logic                  update_bank,
    input logic      [COL_W-1:0] update_column,
    input post_vec_t             update_post,

    // read of the running context, data one cycle later: posteriors, and the kept decisions of
    // the other bank
    input  logic                  read,
    input  logic      [CTX_W-1:0] read_ctx,
    input  logic                  read_bank,
    input  logic      [COL_W-1:0] read_column,
    output post_vec_t             read_data,
    output lane_vec_t             read_kept,

    // decisions of two neighbouring columns, data one cycle later
    input  logic                           unload_read,
    input  logic [   CTX_W-1:0]            unload_ctx,
    input  logic                           unload_bank,
    input  logic [X_ADDR_W-1:0]            unload_pair,
    output logic [ X_BANKS-1:0][LANES-1:0] unload_data
);

  post_vec_t load_post;
  lane_vec_t load_negative;
  lane_vec_t update_negative;
  logic [CTX_W-1:0] read_ctx_q;
  logic read_bank_q;
  logic read_odd_q;
  logic [CTX_W-1:0] unload_ctx_q;
  logic unload_bank_q;
  post_vec_t [CONTEXTS-1:0] post_data;
  logic [CONTEXTS-1:0][WORD_BANKS-1:0][X_BANKS-1:0][LANES-1:0] x_data;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      load_post[lane]       = POST_W'($signed(load_llr[lane]));
      load_negative[lane]   = load_llr[lane][LLR_W-1];
      update_negative[lane] = update_post[lane][POST_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (read) begin
      read_ctx_q  <= read_ctx;
      read_bank_q <= read_bank;
      read_odd_q  <= read_column[0];
    end
    if (unload_read) begin
      unload_ctx_q  <= unload_ctx;
      unload_bank_q <= unload_bank;
    end
  end

  assign read_data   = post_data[read_ctx_q];
  assign read_kept   = x_data[read_ctx_q][read_bank_q][read_odd_q];
  assign unload_data = x_data[unload_ctx_q][unload_bank_q];

  // a context is written by its load or by its own write-back, never both in one cycle
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic loading;
    logic updating;
    logic post_write;
    logic [COL_W-1:0] write_column;
    post_vec_t write_post;
    lane_vec_t write_negative;
    logic post_read;

    assign loading = load_write && (load_ctx == CTX_W'(c)) && (load_column < COL_W'(MAX_NB));
    assign updating = update_write && (update_ctx == CTX_W'(c)) && (update_column < COL_W'(MAX_NB));
    assign post_write = loading || updating;
    assign write_column = loading ? load_column : update_column;
    assign write_post = loading ? load_post : update_post;
    assign write_negative = loading ? load_negative : update_negative;
    assign post_read = read && (read_ctx == CTX_W'(c)) && (read_column < COL_W'(MAX_NB));

    kyl_ram_2p #(
        .WIDTH(POST_ROW_W),
        .DEPTH(MAX_NB)
    ) u_post (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (post_write),
        .write_address(write_column[POST_ADDR_W-1:0]),
        .write_data   (write_post),
        .read_enable  (post_read),
        .read_address (read_column[POST_ADDR_W-1:0]),
        .read_data    (post_data[c])
    );

    // decisions: a load writes both banks, a write-back its own; even and odd columns apart
    for (genvar bank = 0; bank < WORD_BANKS; bank++) begin : g_bank
      for (genvar half = 0; half < X_BANKS; half++) begin : g_half
        logic x_write;
        logic kept_read;
        logic pair_read;
        logic x_read;
        logic [X_ADDR_W-1:0] x_address;

        assign x_write = (loading || (updating && (update_bank == 1'(bank)))) &&
            (write_column[0] == 1'(half));
        assign kept_read = post_read && (read_bank == 1'(bank)) && (read_column[0] == 1'(half));
        assign pair_read = unload_read && (unload_ctx == CTX_W'(c)) && (unload_bank == 1'(bank));
        assign x_read = kept_read || pair_read;
        assign x_address = pair_read ? unload_pair : read_column[X_ADDR_W:1];

        kyl_ram_2p #(
            .WIDTH(LANES),
            .DEPTH(X_DEPTH)
        ) u_x (
            .clk          (clk),
            .rst_n        (rst_n),
            .write_enable (x_write),
            .write_address(write_column[X_ADDR_W:1]),
            .write_data   (write_negative),
            .read_enable  (x_read),
            .read_address (x_address),
            .read_data    (x_data[c][bank][half])
        );
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n)
    load_write && update_write |-> (load_ctx != update_ctx))
  else $error("kyl_soft_post: load and write-back of context %0d in one cycle", load_ctx);
  assert property (@(posedge clk) disable iff (!rst_n)
    read && update_write |-> (read_ctx == update_ctx))
  else $error("kyl_soft_post: read and write-back of different contexts");
  assert property (@(posedge clk) disable iff (!rst_n)
    read && unload_read |-> (read_ctx != unload_ctx))
  else $error("kyl_soft_post: kept word and output of context %0d read in one cycle", read_ctx);
  assert property (@(posedge clk) disable iff (!rst_n)
    read && update_write |-> (read_bank != update_bank))
  else $error("kyl_soft_post: kept decisions read from the bank being written");
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_read |-> (unload_pair < X_ADDR_W'(X_DEPTH)))
  else $error("kyl_soft_post: decision pair %0d beyond the memory", unload_pair);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load_write, update_write, read, unload_read}
  ))
  else $error("kyl_soft_post: unknown control input");
`endif

endmodule
