module kyl_cells_tb;

  import kyl_pkg::*;

  typedef struct packed {
    logic [3:0] tag;
    logic [8:0] value;
  } entry_t;

  typedef struct packed {
    logic [1:0]   kind;
    logic [127:0] payload;
  } wide_entry_t;

  logic        clk;
  logic        rst_n;

  // fifo of four
  logic        fifo4_push_valid;
  logic        fifo4_push_ready;
  logic [15:0] fifo4_push_data;
  logic        fifo4_pop_valid;
  logic        fifo4_pop_ready;
  logic [15:0] fifo4_pop_data;
  logic [ 2:0] fifo4_level;

  kyl_fifo #(
      .T    (logic [15:0]),
      .DEPTH(4)
  ) u_fifo4 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo4_push_valid),
      .push_ready(fifo4_push_ready),
      .push_data (fifo4_push_data),
      .pop_valid (fifo4_pop_valid),
      .pop_ready (fifo4_pop_ready),
      .pop_data  (fifo4_pop_data),
      .level     (fifo4_level)
  );

  // fifo of one
  logic       fifo1_push_valid;
  logic       fifo1_push_ready;
  logic [7:0] fifo1_push_data;
  logic       fifo1_pop_valid;
  logic       fifo1_pop_ready;
  logic [7:0] fifo1_pop_data;
  logic       fifo1_level;

  kyl_fifo #(
      .T    (logic [7:0]),
      .DEPTH(1)
  ) u_fifo1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo1_push_valid),
      .push_ready(fifo1_push_ready),
      .push_data (fifo1_push_data),
      .pop_valid (fifo1_pop_valid),
      .pop_ready (fifo1_pop_ready),
      .pop_data  (fifo1_pop_data),
      .level     (fifo1_level)
  );

  // fifo of five structs
  logic         fifo5_push_valid;
  logic         fifo5_push_ready;
  entry_t       fifo5_push_data;
  logic         fifo5_pop_valid;
  logic         fifo5_pop_ready;
  entry_t       fifo5_pop_data;
  logic   [2:0] fifo5_level;

  kyl_fifo #(
      .T    (entry_t),
      .DEPTH(5)
  ) u_fifo5 (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifo5_push_valid),
      .push_ready(fifo5_push_ready),
      .push_data (fifo5_push_data),
      .pop_valid (fifo5_pop_valid),
      .pop_ready (fifo5_pop_ready),
      .pop_data  (fifo5_pop_data),
      .level     (fifo5_level)
  );

  // fifos past the flop limit, built on the two-port RAM
  logic        fifor_push_valid;
  logic        fifor_push_ready;
  logic [15:0] fifor_push_data;
  logic        fifor_pop_valid;
  logic        fifor_pop_ready;
  logic [15:0] fifor_pop_data;
  logic [ 8:0] fifor_level;

  kyl_fifo #(
      .T    (logic [15:0]),
      .DEPTH(300)
  ) u_fifor (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifor_push_valid),
      .push_ready(fifor_push_ready),
      .push_data (fifor_push_data),
      .pop_valid (fifor_pop_valid),
      .pop_ready (fifor_pop_ready),
      .pop_data  (fifor_pop_data),
      .level     (fifor_level)
  );

  logic              fifow_push_valid;
  logic              fifow_push_ready;
  wide_entry_t       fifow_push_data;
  logic              fifow_pop_valid;
  logic              fifow_pop_ready;
  wide_entry_t       fifow_pop_data;
  logic        [5:0] fifow_level;

  kyl_fifo #(
      .T    (wide_entry_t),
      .DEPTH(33)
  ) u_fifow (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(fifow_push_valid),
      .push_ready(fifow_push_ready),
      .push_data (fifow_push_data),
      .pop_valid (fifow_pop_valid),
      .pop_ready (fifow_pop_ready),
      .pop_data  (fifow_pop_data),
      .level     (fifow_level)
  );

  // skid buffer
  logic        skid_in_valid;
  logic        skid_in_ready;
  logic [31:0] skid_in_data;
  logic        skid_out_valid;
  logic        skid_out_ready;
  logic [31:0] skid_out_data;

  kyl_skid #(
      .T(logic [31:0])
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

  // receive slice
  logic        rx_in_valid;
  logic        rx_in_ready;
  logic [31:0] rx_in_data;
  logic        rx_out_valid;
  logic        rx_out_ready;
  logic [31:0] rx_out_data;

  kyl_rx_slice #(
      .T(logic [31:0])
  ) u_rx (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rx_in_valid),
      .in_ready (rx_in_ready),
      .in_data  (rx_in_data),
      .out_valid(rx_out_valid),
      .out_ready(rx_out_ready),
      .out_data (rx_out_data)
  );

  // arbiter of five
  logic [4:0] arb_request;
  logic       arb_advance;
  logic [4:0] arb_grant;
  logic [2:0] arb_grant_index;
  logic       arb_grant_valid;

  kyl_rr_arb #(
      .N(5)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (arb_request),
      .advance    (arb_advance),
      .grant      (arb_grant),
      .grant_index(arb_grant_index),
      .grant_valid(arb_grant_valid)
  );

  // one-port RAMs, in flops and tiled
  logic        ram1s_enable;
  logic        ram1s_write;
  logic [ 4:0] ram1s_address;
  logic [15:0] ram1s_write_data;
  logic [15:0] ram1s_read_data;

  kyl_ram_1p #(
      .WIDTH(16),
      .DEPTH(32)
  ) u_ram1s (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (ram1s_enable),
      .write     (ram1s_write),
      .address   (ram1s_address),
      .write_data(ram1s_write_data),
      .read_data (ram1s_read_data)
  );

  logic        ram1t_enable;
  logic        ram1t_write;
  logic [ 6:0] ram1t_address;
  logic [71:0] ram1t_write_data;
  logic [71:0] ram1t_read_data;

  kyl_ram_1p #(
      .WIDTH(72),
      .DEPTH(100)
  ) u_ram1t (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (ram1t_enable),
      .write     (ram1t_write),
      .address   (ram1t_address),
      .write_data(ram1t_write_data),
      .read_data (ram1t_read_data)
  );

  // two-port RAMs, in flops and tiled
  logic        ram2s_write_enable;
  logic [ 3:0] ram2s_write_address;
  logic [11:0] ram2s_write_data;
  logic        ram2s_read_enable;
  logic [ 3:0] ram2s_read_address;
  logic [11:0] ram2s_read_data;

  kyl_ram_2p #(
      .WIDTH(12),
      .DEPTH(16)
  ) u_ram2s (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (ram2s_write_enable),
      .write_address(ram2s_write_address),
      .write_data   (ram2s_write_data),
      .read_enable  (ram2s_read_enable),
      .read_address (ram2s_read_address),
      .read_data    (ram2s_read_data)
  );

  logic        ram2t_write_enable;
  logic [ 8:0] ram2t_write_address;
  logic [99:0] ram2t_write_data;
  logic        ram2t_read_enable;
  logic [ 8:0] ram2t_read_address;
  logic [99:0] ram2t_read_data;

  kyl_ram_2p #(
      .WIDTH(100),
      .DEPTH(300)
  ) u_ram2t (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_enable (ram2t_write_enable),
      .write_address(ram2t_write_address),
      .write_data   (ram2t_write_data),
      .read_enable  (ram2t_read_enable),
      .read_address (ram2t_read_address),
      .read_data    (ram2t_read_data)
  );

  // bare macro models
  logic        regfile_ren;
  logic [ 4:0] regfile_raddr;
  logic [45:0] regfile_rdata;
  logic        regfile_wen;
  logic [ 4:0] regfile_waddr;
  logic [45:0] regfile_wdata;
  logic [45:0] regfile_wmask;

  fakeregfile_32x46 u_regfile (
      .rclk     (clk),
      .wclk     (clk),
      .ren_in   (regfile_ren),
      .raddr_in (regfile_raddr),
      .rdata_out(regfile_rdata),
      .wen_in   (regfile_wen),
      .waddr_in (regfile_waddr),
      .wdata_in (regfile_wdata),
      .wmask_in (regfile_wmask)
  );

  logic        sram_ce;
  logic        sram_we;
  logic [ 5:0] sram_addr;
  logic [20:0] sram_wd;
  logic [20:0] sram_rd;

  fakeram7_64x21 u_sram (
      .clk    (clk),
      .ce_in  (sram_ce),
      .we_in  (sram_we),
      .addr_in(sram_addr),
      .wd_in  (sram_wd),
      .rd_out (sram_rd)
  );


  // drains of the configuration manager, its table ports idle
  logic          [   NUM_CORES-1:0]                drain_core_enable;
  logic          [   NUM_CORES-1:0]                drain_core_idle;
  logic          [   NUM_CORES-1:0]                drain_dispatch_pending;
  logic          [   NUM_CORES-1:0]                drain_load_pending;
  logic          [   NUM_CORES-1:0]                drain_core_enabled;
  logic          [   NUM_CORES-1:0]                drain_core_online;
  logic          [   NUM_CORES-1:0]                drain_core_draining;
  logic          [   NUM_CORES-1:0]                drain_done;
  kyl_prof_hdr_t [NUM_PROFILES-1:0][NUM_BANKS-1:0] drain_prof_hdr;

  assign drain_prof_hdr = '0;

  kyl_cfg_mgr u_cfg_mgr (
      .clk               (clk),
      .rst_n             (rst_n),
      .tbl_req_valid     (1'b0),
      .tbl_req           ('0),
      .tbl_req_ack       (),
      .tbl_req_refused   (),
      .commit_req_valid  (1'b0),
      .commit_req_table  ('0),
      .commit_req_ack    (),
      .commit_req_refused(),
      .refcount_table    ('0),
      .refcount_bank     (1'b0),
      .refcount_value    (),
      .cur_bank          (),
      .cur_gen           (),
      .prof_valid        (),
      .ref_inc_valid     (1'b0),
      .ref_inc_profile   ('0),
      .ref_inc_binding   ('0),
      .ref_dec_valid     (1'b0),
      .ref_dec_profile   ('0),
      .ref_dec_binding   ('0),
      .store_valid       (),
      .store             (),
      .prof_hdr          (drain_prof_hdr),
      .commit_valid      (),
      .commit_profile    (),
      .commit_bank       (),
      .class_weight      (),
      .aging_shift       (),
      .soft_share        (),
      .credit_window     (),
      .class_mask        (),
      .core_enable       (drain_core_enable),
      .core_enabled      (drain_core_enabled),
      .core_idle         (drain_core_idle),
      .dispatch_pending  (drain_dispatch_pending),
      .load_pending      (drain_load_pending),
      .core_online       (drain_core_online),
      .core_draining     (drain_core_draining),
      .drain_done        (drain_done)
  );

endmodule
