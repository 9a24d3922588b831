module kyl_soft_post
  import kyl_pkg::*;
  import kyl_soft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // channel LLRs of one block column, written in the next cycle
    input logic                        load_write,
    input logic [CTX_W-1:0]            load_ctx,
    input logic [COL_W-1:0]            load_column,
    input logic [LANES-1:0][LLR_W-1:0] load_llr,

    // write-back of the running context, decisions into one bank; the write and its column come
    // a cycle ahead of the posteriors
    input logic                  update_write_next,
    input logic      [COL_W-1:0] update_column_next,
    input logic      [CTX_W-1:0] update_ctx,
    input logic                  update_bank,
    input post_vec_t             update_post,

    // read of the running context, data one cycle later: posteriors, and the kept decisions of
    // the other bank; the memories read in every cycle in which the issue stage holds an entry
    input  logic                  read_open,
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

  logic [LANES-1:0][LLR_W-1:0] load_llr_q;
  post_vec_t load_post;
  lane_vec_t load_negative;
  lane_vec_t update_negative;
  logic [CONTEXTS-1:0] context_loading;
  logic [CONTEXTS-1:0] context_updating;
  logic [CONTEXTS-1:0][MEMORY_GROUPS-1:0] read_blocked;
  logic [CTX_W-1:0] read_ctx_q;
  logic read_bank_q;
  logic read_odd_q;
  logic [CTX_W-1:0] unload_ctx_q;
  logic unload_bank_q;
  post_vec_t [CONTEXTS-1:0] post_data;
  logic [CONTEXTS-1:0][WORD_BANKS-1:0][X_BANKS-1:0][LANES-1:0] x_data;

  // channel LLRs one cycle behind the write controls of their load
  always_ff @(posedge clk) begin
    load_llr_q <= load_llr;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      load_post[lane]       = POST_W'($signed(load_llr_q[lane]));
      load_negative[lane]   = load_llr_q[lane][LLR_W-1];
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

  // Every memory group takes its write enable, address and data select from registers of its
  // own, named *_copy. Synthesis must keep these apart, because one shared register would drive
  // every macro of a context.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    logic loading;
    logic updating;
    logic [COL_W-1:0] next_column;
    logic post_read;

    assign loading = load_write && (load_ctx == CTX_W'(c)) && (load_column < COL_W'(MAX_NB));
    assign updating = update_write_next && (update_ctx == CTX_W'(c)) &&
        (update_column_next < COL_W'(MAX_NB));
    assign next_column = loading ? load_column : update_column_next;
    assign post_read = read_open && (read_ctx == CTX_W'(c)) && (read_column < COL_W'(MAX_NB));
    assign context_loading[c] = loading;
    assign context_updating[c] = updating;

    // posteriors, 64 lanes a group
    for (genvar group = 0; group < MEMORY_GROUPS; group++) begin : g_group
      logic write_copy;
      logic load_copy;
      logic [POST_ADDR_W-1:0] address_copy;
      logic [GROUP_POST_W-1:0] write_data;
      logic group_read;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_copy <= 1'b0;
        end else begin
          write_copy <= loading || updating;
        end
      end

      // The read enable leaves out the stall's scoreboard lookup and so runs ahead of the issue.
      // A held entry whose column is written back in this cycle must not read it, because the
      // register file returns undefined data for that read.
      assign read_blocked[c][group] = write_copy && (address_copy == read_column[POST_ADDR_W-1:0]);
      assign group_read = post_read && !read_blocked[c][group];

      always_ff @(posedge clk) begin
        load_copy    <= loading;
        address_copy <= next_column[POST_ADDR_W-1:0];
      end

      assign write_data = load_copy ? load_post[group*GROUP_LANES+:GROUP_LANES] :
          update_post[group*GROUP_LANES+:GROUP_LANES];

      kyl_ram_2p #(
          .WIDTH(GROUP_POST_W),
          .DEPTH(MAX_NB)
      ) u_post (
          .clk          (clk),
          .rst_n        (rst_n),
          .write_enable (write_copy),
          .write_address(address_copy),
          .write_data   (write_data),
          .read_enable  (group_read),
          .read_address (read_column[POST_ADDR_W-1:0]),
          .read_data    (post_data[c][group*GROUP_LANES+:GROUP_LANES])
      );
    end

    // decisions: a load writes both banks, a write-back its own; even and odd columns apart
    for (genvar bank = 0; bank < WORD_BANKS; bank++) begin : g_bank
      for (genvar half = 0; half < X_BANKS; half++) begin : g_half
        logic write_copy;
        logic load_copy;
        logic [X_ADDR_W-1:0] address_copy;
        lane_vec_t write_data;
        logic kept_read;
        logic pair_read;
        logic x_read;
        logic [X_ADDR_W-1:0] x_address;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            write_copy <= 1'b0;
          end else begin
            write_copy <= (loading || (updating && (update_bank == 1'(bank)))) &&
                (next_column[0] == 1'(half));
          end
        end

        always_ff @(posedge clk) begin
          load_copy    <= loading;
          address_copy <= next_column[X_ADDR_W:1];
        end

        assign write_data = load_copy ? load_negative : update_negative;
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
            .write_enable (write_copy),
            .write_address(address_copy),
            .write_data   (write_data),
            .read_enable  (x_read),
            .read_address (x_address),
            .read_data    (x_data[c][bank][half])
        );
      end
    end
  end

`ifndef SYNTHESIS
  logic update_write_now;
  logic load_write_now;
  logic [CTX_W-1:0] load_ctx_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_write_now <= 1'b0;
      load_write_now   <= 1'b0;
    end else begin
      update_write_now <= update_write_next;
      load_write_now   <= load_write;
    end
  end

  always_ff @(posedge clk) begin
    load_ctx_now <= load_ctx;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (context_loading & context_updating) == '0)
  else $error("kyl_soft_post: load and write-back of context %0d in one cycle", load_ctx);
  assert property (@(posedge clk) disable iff (!rst_n)
    read && update_write_now |-> (read_ctx == update_ctx))
  else $error("kyl_soft_post: read and write-back of different contexts");
  assert property (@(posedge clk) disable iff (!rst_n)
    read && update_write_now |-> (read_bank != update_bank))
  else $error("kyl_soft_post: kept decisions read from the bank being written");
  assert property (@(posedge clk) disable iff (!rst_n)
    load_write_now |-> !(read_open && (read_ctx == load_ctx_now)) &&
      !(unload_read && (unload_ctx == load_ctx_now)))
  else $error("kyl_soft_post: context %0d read while its load is written", load_ctx_now);
  assert property (@(posedge clk) disable iff (!rst_n)
    read |-> read_open && (read_blocked[read_ctx] == '0))
  else $error("kyl_soft_post: column %0d issued in the cycle of its write-back", read_column);
  assert property (@(posedge clk) disable iff (!rst_n)
    read && unload_read |-> (read_ctx != unload_ctx))
  else $error("kyl_soft_post: kept word and output of context %0d read in one cycle", read_ctx);
  assert property (@(posedge clk) disable iff (!rst_n)
    unload_read |-> (unload_pair < X_ADDR_W'(X_DEPTH)))
  else $error("kyl_soft_post: decision pair %0d beyond the memory", unload_pair);
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {load_write, update_write_next, read_open, read, unload_read}
  ))
  else $error("kyl_soft_post: unknown control input");
`endif

endmodule
