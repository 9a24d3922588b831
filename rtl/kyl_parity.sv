module kyl_parity
  import kyl_pkg::*;
  import kyl_par_pkg::*;
#(
    parameter type hdr_t   = kyl_par_hdr_t,
    parameter type check_t = kyl_check_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         stream_valid,
    input  logic                         stream_ready,
    input  logic                         stream_last,
    input  beat_t                        stream_data,
    input  hdr_t                         stream_hdr,
    input  logic                         check_in_valid,
    output logic                         check_in_ready,
    input  check_t                       check_in_data,
    output logic                         check_out_valid,
    input  logic                         check_out_ready,
    output check_t                       check_out_data,
    output logic                         settle_valid,
    output acc_idx_t                     settle_acc,
    input  logic                         free_valid,
    input  job_id_t                      free_job,
    input  acc_idx_t                     free_acc,
    input  logic                         open_valid,
    input  acc_idx_t                     open_acc,
    input  logic                         rd_valid,
    input  acc_idx_t                     rd_acc,
    input  beat_idx_t                    rd_word,
    output logic                         rd_data_valid,
    output beat_t                        rd_data,
    output logic       [    NUM_ACC-1:0] acc_fresh,
    output acc_words_t [    NUM_ACC-1:0] acc_words,
    output par_count_t [    NUM_ACC-1:0] acc_added,
    output par_count_t [    NUM_ACC-1:0] acc_failed,
    output par_count_t [    NUM_ACC-1:0] acc_lost,
    output logic                         evt_commit,
    output logic                         evt_drop
);

  localparam int unsigned ADDR_W = $clog2(ACC_DEPTH);

  typedef logic [ADDR_W-1:0] address_t;

  function automatic address_t address_of(logic copy, beat_idx_t word);
    return copy ? address_t'(ACC_WORDS) + address_t'(word) : address_t'(word);
  endfunction

  logic [NUM_ACC-1:0] acc_current;
  logic [NUM_ACC-1:0] acc_pending;

  // beat in from the stream
  logic      beat_valid;
  logic      beat_last;
  beat_t     beat_data;
  hdr_t      beat_hdr;
  beat_idx_t beat_word;
  logic      beat_member;
  logic      beat_in_range;
  logic      beat_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= stream_valid && stream_ready;
    end
  end

  always_ff @(posedge clk) begin
    beat_last <= stream_last;
    beat_data <= stream_data;
    beat_hdr  <= stream_hdr;
  end

  // word index within the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_word <= '0;
    end else if (beat_valid) begin
      beat_word <= beat_last ? '0 : beat_word + 1'b1;
    end
  end

  assign beat_member   = beat_hdr.par_role == PAR_MEMBER;
  assign beat_in_range = beat_word < beat_idx_t'(ACC_WORDS);
  assign beat_read     = beat_valid && beat_member && beat_in_range;

  // stream entry at the last beat
  logic           push_valid;
  kyl_par_entry_t push_entry;

  assign push_valid       = beat_valid && beat_last;
  assign push_entry       = '{
          member: beat_member,
          acc: beat_hdr.par_acc,
          job: beat_hdr.job,
          last_step: beat_hdr.step == STEP_SOFT,
          failed: beat_hdr.failed,
          words: acc_words_t'(beat_word) + 1'b1
      };

  // write of the other copy, one cycle after the read
  logic     write_valid;
  acc_idx_t write_acc;
  logic     write_zero;
  beat_t    write_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= beat_read;
    end
  end

  always_ff @(posedge clk) begin
    write_acc  <= beat_hdr.par_acc;
    write_zero <= acc_fresh[beat_hdr.par_acc];
    write_beat <= beat_data;
  end

  // combining read, two cycles from request to data
  logic     read_valid;
  acc_idx_t read_acc;
  logic     read_zero;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid    <= 1'b0;
      rd_data_valid <= 1'b0;
    end else begin
      read_valid    <= rd_valid;
      rd_data_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_acc  <= rd_acc;
    read_zero <= acc_fresh[rd_acc];
  end

  // accumulator RAMs
  beat_t ram_read_data[NUM_ACC];

  for (genvar a = 0; a < int'(NUM_ACC); a++) begin : g_acc
    logic     stream_read;
    logic     ram_read;
    address_t ram_read_address;
    logic     ram_write;
    address_t write_address_copy;
    beat_t    ram_write_data;

    // Each accumulator takes its write address from a register of its own, named *_copy so that
    // synthesis keeps the four apart. Bits 0 and 1 are equal in all four, and one shared register
    // would drive the 64 tiles of every RAM.
    always_ff @(posedge clk) begin
      write_address_copy <= address_of(!acc_current[a], beat_word);
    end

    assign stream_read      = beat_read && (beat_hdr.par_acc == acc_idx_t'(a));
    assign ram_read         = stream_read || (rd_valid && (rd_acc == acc_idx_t'(a)));
    assign ram_read_address = stream_read ? address_of(acc_current[a], beat_word) :
                                            address_of(acc_current[a], rd_word);
    assign ram_write        = write_valid && (write_acc == acc_idx_t'(a));
    assign ram_write_data   = write_zero ? write_beat : write_beat ^ ram_read_data[a];

    kyl_ram_2p #(
        .WIDTH(BEAT_W),
        .DEPTH(ACC_DEPTH)
    ) u_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_enable (ram_write),
        .write_address(write_address_copy),
        .write_data   (ram_write_data),
        .read_enable  (ram_read),
        .read_address (ram_read_address),
        .read_data    (ram_read_data[a])
    );
  end

  always_ff @(posedge clk) begin
    rd_data <= read_zero ? '0 : ram_read_data[read_acc];
  end

  // check channel, verdicts, records and counts
  kyl_parity_verdict #(
      .check_t(check_t)
  ) u_verdict (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .write_busy     (write_valid),
      .write_acc      (write_acc),
      .check_in_valid (check_in_valid),
      .check_in_ready (check_in_ready),
      .check_in_data  (check_in_data),
      .check_out_valid(check_out_valid),
      .check_out_ready(check_out_ready),
      .check_out_data (check_out_data),
      .settle_valid   (settle_valid),
      .settle_acc     (settle_acc),
      .free_valid     (free_valid),
      .free_job       (free_job),
      .free_acc       (free_acc),
      .open_valid     (open_valid),
      .open_acc       (open_acc),
      .acc_current    (acc_current),
      .acc_pending    (acc_pending),
      .acc_fresh      (acc_fresh),
      .acc_words      (acc_words),
      .acc_added      (acc_added),
      .acc_failed     (acc_failed),
      .acc_lost       (acc_lost),
      .evt_commit     (evt_commit),
      .evt_drop       (evt_drop)
  );

  // member streams in progress, for the checks
  logic [NUM_ACC-1:0] acc_streaming;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_streaming <= '0;
    end else begin
      for (int a = 0; a < int'(NUM_ACC); a++) begin
        if (beat_valid && beat_member && (beat_hdr.par_acc == acc_idx_t'(a))) begin
          acc_streaming[a] <= !beat_last;
        end
      end
    end
  end

  // header of the previous beat, for the checks
  hdr_t last_hdr;

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      last_hdr <= beat_hdr;
    end
  end

  // read only by the assertions
  logic unused_checks;

  assign unused_checks = ^{acc_pending, acc_streaming, last_hdr};

`ifndef SYNTHESIS
`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat_member && (beat_word == '0) |-> !acc_pending[beat_hdr.par_acc])
  else $error("kyl_parity: member stream of accumulator %0d before the verdict of the last one",
              beat_hdr.par_acc);
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && beat_member |-> beat_in_range)
  else $error("kyl_parity: member stream longer than %0d words", ACC_WORDS);
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && (beat_word != '0) |-> (beat_hdr.par_role == last_hdr.par_role) &&
    (beat_hdr.par_acc == last_hdr.par_acc) && (beat_hdr.job == last_hdr.job))
  else $error("kyl_parity: stream header changed within a stream");
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid |-> !acc_pending[rd_acc] && !acc_streaming[rd_acc] &&
    !(beat_valid && beat_member && (beat_hdr.par_acc == rd_acc)))
  else $error("kyl_parity: combining read of accumulator %0d during a member stream", rd_acc);
  for (genvar a = 0; a < int'(NUM_ACC); a++) begin : g_acc_checks
    assert property (@(posedge clk) disable iff (!rst_n)
      g_acc[a].ram_read && g_acc[a].ram_write |->
      g_acc[a].ram_read_address != g_acc[a].write_address_copy)
    else $error("kyl_parity: read of accumulator %0d at the word written in the same cycle", a);
  end
  assert property (@(posedge clk) disable iff (!rst_n)
    open_valid |-> !acc_streaming[open_acc])
  else $error("kyl_parity: accumulator %0d opened during a member stream", open_acc);
`endif
`endif

endmodule
