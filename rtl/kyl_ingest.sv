module kyl_ingest
  import kyl_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           s_axis_tvalid,
    output logic           s_axis_tready,
    input  beat_t          s_axis_tdata,
    input  kyl_beat_tag_t  s_axis_tuser,
    input  logic           s_axis_tlast,
    input  logic           arm_valid,
    input  kyl_slot_arm_t  arm,
    output logic           done_valid,
    output kyl_slot_done_t done,
    output logic           sb_req_valid,
    input  logic           sb_req_ready,
    output kyl_sb_req_t    sb_req,
    output logic           evt_tag_drop,
    output logic           evt_read_error
);

  typedef logic [BEAT_IDX_W:0] beat_count_t;

  typedef struct packed {
    logic               open;
    logic [SEQ_W-1:0]   seq;
    logic [EPOCH_W-1:0] epoch;
    logic [1:0]         sense_idx;
    beat_count_t        beats;
    beat_idx_t          count;
    logic               failed;
  } slot_state_t;

  // the whole pipe stops only when the buffer refuses a write
  logic stall;
  logic advance;

  assign stall = sb_req_valid && !sb_req_ready;
  assign advance = !stall;
  assign s_axis_tready = rst_n && advance;

  // input register
  logic          beat_valid;
  beat_t         beat_data;
  kyl_beat_tag_t beat_tag;
  logic          beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) beat_valid <= 1'b0;
    else if (advance) beat_valid <= s_axis_tvalid;
  end

  always_ff @(posedge clk) begin
    if (advance && s_axis_tvalid) begin
      beat_data <= s_axis_tdata;
      beat_tag  <= s_axis_tuser;
      beat_last <= s_axis_tlast;
    end
  end

  // arm register, so the arm enters flops only
  logic          armed_valid;
  kyl_slot_arm_t armed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) armed_valid <= 1'b0;
    else armed_valid <= arm_valid;
  end

  always_ff @(posedge clk) begin
    armed <= arm;
  end

  // tag check, every slot against its own open request
  slot_state_t                 slot_state    [NUM_SLOTS];
  beat_idx_t                   current_count;
  logic        [NUM_SLOTS-1:0] slot_match;
  logic        [NUM_SLOTS-1:0] slot_last;
  logic        [NUM_SLOTS-1:0] slot_error;
  logic                        match;
  logic                        packet_end;
  logic                        packet_error;
  logic                        update;

  assign current_count = slot_state[beat_tag.slot].count;

  // Each slot compares the tag with its own state and the results are or-reduced. Reading the
  // state through a mux by the beat's slot first puts the mux, the compare and a net of 64 loads
  // in series on the way back to the state.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_match[s] = beat_valid && (beat_tag.slot == slot_t'(s)) && slot_state[s].open &&
          (slot_state[s].seq == beat_tag.seq) && (slot_state[s].sense_idx == beat_tag.sense_idx) &&
          (beat_tag.epoch == slot_state[s].epoch);
      slot_last[s] = ({1'b0, slot_state[s].count} + 1'b1) == slot_state[s].beats;

      // short, long or flagged
      slot_error[s] = (beat_last != slot_last[s]) || slot_state[s].failed || beat_tag.read_fail;
    end
  end

  assign match = |slot_match;
  assign packet_end = beat_last || |(slot_match & slot_last);
  assign packet_error = |(slot_match & slot_error);

  assign update = advance && match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) slot_state[s] <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (armed_valid && (armed.slot == slot_t'(s))) begin
          slot_state[s].open      <= 1'b1;
          slot_state[s].seq       <= armed.seq;
          slot_state[s].epoch     <= armed.epoch;
          slot_state[s].sense_idx <= armed.sense_idx;
          slot_state[s].beats     <= armed.beats;
          slot_state[s].count     <= '0;
          slot_state[s].failed    <= 1'b0;
        end else if (advance && slot_match[s]) begin
          slot_state[s].open   <= !(beat_last || slot_last[s]);
          slot_state[s].count  <= slot_state[s].count + 1'b1;
          slot_state[s].failed <= slot_state[s].failed || beat_tag.read_fail;
        end
      end
    end
  end

  // buffer write and packet report
  logic write_valid;
  logic end_valid;
  logic drop_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      end_valid   <= 1'b0;
      drop_valid  <= 1'b0;
      done        <= '0;
    end else if (advance) begin
      write_valid <= match;
      end_valid <= match && packet_end;
      drop_valid <= beat_valid && !match;
      done.slot <= beat_tag.slot;
      done.read_error <= packet_error;
    end
  end

  // The end is reported from a flop in the first cycle of its write, so a write that port 0 refused
  // would not report it twice. Port 0 never refuses, so the write always goes in that cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_valid <= 1'b0;
    else done_valid <= advance && match && packet_end;
  end

  always_ff @(posedge clk) begin
    if (update) begin
      sb_req.write <= 1'b1;
      sb_req.slot  <= beat_tag.slot;
      sb_req.word  <= current_count;
      sb_req.wdata <= beat_data;
    end
  end

  assign sb_req_valid   = write_valid;
  assign evt_read_error = end_valid && advance && done.read_error;
  assign evt_tag_drop   = drop_valid && advance;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // handshakes and invariants
  a_write_taken :
  assert property (sb_req_valid |-> sb_req_ready);

  a_arm_closed_slot :
  assert property (armed_valid |-> !slot_state[armed.slot].open);

  a_arm_length :
  assert property (armed_valid |-> armed.beats != '0 && armed.beats <= beat_count_t'(SLOT_BEATS));

  a_arm_not_beside_beat :
  assert property (armed_valid && update |-> armed.slot != beat_tag.slot);

  a_count_in_range :
  assert property (update |-> {1'b0, current_count} < slot_state[beat_tag.slot].beats);

  a_write_held :
  assert property (sb_req_valid && !sb_req_ready |=> sb_req_valid && $stable(sb_req));

  a_end_with_write :
  assert property (done_valid |-> sb_req_valid);

  a_end_once :
  assert property (done_valid == (end_valid && $past(advance)));
`endif

endmodule
