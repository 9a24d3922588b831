module kyl_parity_verdict
  import kyl_pkg::*;
  import kyl_par_pkg::*;
#(
    parameter type check_t = kyl_check_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             push_valid,
    input  kyl_par_entry_t                           push_entry,
    input  logic                             write_busy,
    input  acc_idx_t                         write_acc,
    input  logic                             check_in_valid,
    output logic                             check_in_ready,
    input  check_t                           check_in_data,
    output logic                             check_out_valid,
    input  logic                             check_out_ready,
    output check_t                           check_out_data,
    output logic                             settle_valid,
    output acc_idx_t                         settle_acc,
    input  logic                             free_valid,
    input  job_id_t                          free_job,
    input  acc_idx_t                         free_acc,
    input  logic                             open_valid,
    input  acc_idx_t                         open_acc,
    output logic       [      NUM_ACC-1:0]   acc_current,
    output logic       [      NUM_ACC-1:0]   acc_pending,
    output logic       [      NUM_ACC-1:0]   acc_fresh,
    output acc_words_t [      NUM_ACC-1:0]   acc_words,
    output par_count_t [      NUM_ACC-1:0]   acc_added,
    output par_count_t [      NUM_ACC-1:0]   acc_failed,
    output par_count_t [      NUM_ACC-1:0]   acc_lost,
    output logic                             evt_commit,
    output logic                             evt_drop
);

  localparam int unsigned QUEUE_LEVEL_W = $clog2(PAR_QUEUE + 1);

  // check input register
  logic   check_valid;
  logic   check_take;
  check_t check_data;

  kyl_rx_slice #(
      .T    (check_t),
      .DEPTH(2)
  ) u_check_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (check_in_valid),
      .in_ready (check_in_ready),
      .in_data  (check_in_data),
      .out_valid(check_valid),
      .out_ready(check_take),
      .out_data (check_data)
  );

  // streams waiting for their checks, in stream order
  logic                     queue_push_ready;
  logic                     head_valid;
  kyl_par_entry_t           head;
  logic [QUEUE_LEVEL_W-1:0] queue_level;

  kyl_fifo #(
      .T    (kyl_par_entry_t),
      .DEPTH(PAR_QUEUE)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(queue_push_ready),
      .push_data (push_entry),
      .pop_valid (head_valid),
      .pop_ready (check_take),
      .pop_data  (head),
      .level     (queue_level)
  );

  // verdict
  logic        out_free;
  logic        hold;
  logic        member;
  logic        length_ok;
  logic        commit;
  par_record_e kind;

  assign out_free   = !check_out_valid || check_out_ready;
  // the last word of the stream is written one cycle after its entry reaches the head
  assign hold       = head.member && write_busy && (write_acc == head.acc);
  assign check_take = check_valid && head_valid && out_free && !hold;
  assign member     = check_take && head.member;
  assign length_ok  = acc_fresh[head.acc] || (acc_words[head.acc] == head.words);
  assign commit     = length_ok && (check_data.crc_ok || head.last_step);
  assign kind       = (check_data.crc_ok && !head.failed) ? REC_ADDED : REC_FAILED;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_out_valid <= 1'b0;
    end else if (check_take) begin
      check_out_valid <= 1'b1;
    end else if (check_out_ready) begin
      check_out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (check_take) begin
      check_out_data <= check_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_valid <= 1'b0;
      settle_acc   <= '0;
      evt_commit   <= 1'b0;
      evt_drop     <= 1'b0;
    end else begin
      settle_valid <= member;
      settle_acc   <= head.acc;
      evt_commit   <= member && commit;
      evt_drop     <= member && !commit;
    end
  end

  // streams in flight per accumulator, from the entry push to the verdict
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_pending <= '0;
    end else begin
      for (int a = 0; a < int'(NUM_ACC); a++) begin
        if (member && (head.acc == acc_idx_t'(a))) begin
          acc_pending[a] <= 1'b0;
        end else if (push_valid && push_entry.member && (push_entry.acc == acc_idx_t'(a))) begin
          acc_pending[a] <= 1'b1;
        end
      end
    end
  end

  // records of member jobs
  par_record_e record     [NUM_JOBS];
  par_record_e free_record;

  assign free_record = record[free_job];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < int'(NUM_JOBS); j++) begin
        record[j] <= REC_NOTHING;
      end
    end else begin
      if (free_valid) begin
        record[free_job] <= REC_NOTHING;
      end
      if (member && commit) begin
        record[head.job] <= kind;
      end
    end
  end

  // accumulator state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_current <= '0;
      acc_fresh   <= '1;
      acc_words   <= '0;
      acc_added   <= '0;
      acc_failed  <= '0;
      acc_lost    <= '0;
    end else begin
      for (int a = 0; a < int'(NUM_ACC); a++) begin
        // commit
        if (member && commit && (head.acc == acc_idx_t'(a))) begin
          acc_current[a] <= !acc_current[a];
          acc_fresh[a]   <= 1'b0;
          if (acc_fresh[a]) begin
            acc_words[a] <= head.words;
          end
        end

        // counts at free
        if (free_valid && (free_acc == acc_idx_t'(a))) begin
          case (free_record)
            REC_ADDED: begin
              if (acc_added[a] != '1) acc_added[a] <= acc_added[a] + 1'b1;
            end
            REC_FAILED: begin
              if (acc_failed[a] != '1) acc_failed[a] <= acc_failed[a] + 1'b1;
            end
            default: begin
              if (acc_lost[a] != '1) acc_lost[a] <= acc_lost[a] + 1'b1;
            end
          endcase
        end

        // open
        if (open_valid && (open_acc == acc_idx_t'(a))) begin
          acc_fresh[a]  <= 1'b1;
          acc_words[a]  <= '0;
          acc_added[a]  <= '0;
          acc_failed[a] <= '0;
          acc_lost[a]   <= '0;
        end
      end
    end
  end

  // read only by the assertions
  logic unused_checks;

  assign unused_checks = ^{queue_push_ready, queue_level};

`ifndef SYNTHESIS
`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_push_ready)
  else $error("kyl_parity: stream queue full at the end of a stream");
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> head_valid)
  else $error("kyl_parity: check with no stream to pair with");
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && push_entry.member |-> !acc_pending[push_entry.acc])
  else $error("kyl_parity: second stream of accumulator %0d before its verdict", push_entry.acc);
  assert property (@(posedge clk) disable iff (!rst_n)
    check_out_valid && !check_out_ready |=> check_out_valid && $stable(check_out_data))
  else $error("kyl_parity: check offer changed while waiting");
  assert property (@(posedge clk) disable iff (!rst_n)
    free_valid && member && commit |-> free_job != head.job)
  else $error("kyl_parity: job %0d freed in the cycle of its commit", free_job);
  assert property (@(posedge clk) disable iff (!rst_n)
    open_valid |-> !acc_pending[open_acc] && !(member && (head.acc == open_acc)))
  else $error("kyl_parity: accumulator %0d opened with a stream in flight", open_acc);
  assert property (@(posedge clk) disable iff (!rst_n)
    open_valid && free_valid |-> open_acc != free_acc)
  else $error("kyl_parity: accumulator %0d opened in the cycle of a member's free", open_acc);
  assert property (@(posedge clk) disable iff (!rst_n) settle_valid |-> evt_commit != evt_drop)
  else $error("kyl_parity: settle without exactly one counter event");
`endif
`endif

endmodule
