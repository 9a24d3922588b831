module m150_write (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            stream_valid,
    input  logic            stream_last,
    input  logic            stream_member,
    input  logic            stream_acc,
    input  logic [1:0]      stream_data,
    input  logic            verdict_valid,
    input  logic            verdict_acc,
    input  logic            verdict_pass,
    input  logic            open_valid,
    input  logic            open_acc,
    input  logic            rd_valid,
    input  logic            rd_acc,
    input  logic            rd_word,
    output logic            settle_valid = 1'b0,
    output logic            settle_commit = 1'b0,
    output logic [1:0]      acc_fresh = 2'b11,
    output logic [1:0][1:0] acc_words = '0,
    output logic            rd_data_valid = 1'b0,
    output logic [1:0]      rd_data_defined
);

  localparam int unsigned ACC_WORDS = 2;

  function automatic logic [1:0] address_of(logic copy, logic [1:0] word);
    return copy ? 2'(ACC_WORDS) + word : word;
  endfunction

  // the proof starts from the reset state
  logic            beat_valid = 1'b0;
  logic [1:0]      beat_word = '0;
  logic            write_valid = 1'b1;
  logic            read_valid = 1'b0;
  logic [1:0]      acc_current = '0;
  logic [1:0]      acc_pending = '0;
  logic [1:0]      acc_streaming = '0;

  logic            beat_last;
  logic [1:0]      beat_data;
  logic            beat_member_in;
  logic            beat_acc_in;
  logic            held_member;
  logic            held_acc;
  logic            beat_member;
  logic            beat_acc;
  logic            beat_end;
  logic            beat_read;
  logic [1:0][1:0] entry_words;
  logic            verdict_hold;
  logic            member;
  logic            length_ok;
  logic            commit;
  logic            open_taken;
  logic            rd_taken;
  logic            write_acc;
  logic            write_zero;
  logic [1:0]      write_beat;
  logic            read_acc;
  logic            read_zero;
  logic            read_defined;
  logic            data_defined;
  logic [1:0]      rd_data;

  logic [1:0][3:0][1:0] memory;
  logic [1:0][1:0]      write_address_copy;
  logic [1:0]           stream_read;
  logic [1:0]           ram_read;
  logic [1:0][1:0]      ram_read_address;
  logic [1:0]           ram_write;
  logic [1:0][1:0]      ram_write_data;
  logic [1:0][1:0]      ram_read_data;

  // beat in from the stream
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= stream_valid;
    end
  end

  always_ff @(posedge clk) begin
    beat_last      <= stream_last;
    beat_data      <= stream_data;
    beat_member_in <= stream_member;
    beat_acc_in    <= stream_acc;
  end

  // stream rules of the unit's assertions
  // A header holds for its whole stream, a member stream starts only on an accumulator with no
  // verdict pending, and a member stream ends by the last word of the accumulator.
  always_ff @(posedge clk) begin
    if (beat_valid && (beat_word == '0)) begin
      held_member <= beat_member;
      held_acc    <= beat_acc;
    end
  end

  assign beat_member = (beat_word == '0) ? beat_member_in && !acc_pending[beat_acc_in] : held_member;
  assign beat_acc    = (beat_word == '0) ? beat_acc_in : held_acc;
  assign beat_end    = beat_last || (beat_member && (beat_word == 2'(ACC_WORDS - 1)));
  assign beat_read   = beat_valid && beat_member && (beat_word < 2'(ACC_WORDS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_word <= '0;
    end else if (beat_valid) begin
      beat_word <= beat_end ? '0 : beat_word + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_streaming <= '0;
    end else if (beat_valid && beat_member) begin
      acc_streaming[beat_acc] <= !beat_end;
    end
  end

  // verdict of any pending stream, held while its last word is still to be written
  assign verdict_hold = write_valid && (write_acc == verdict_acc);
  assign member       = verdict_valid && acc_pending[verdict_acc] && !verdict_hold;
  assign length_ok    = acc_fresh[verdict_acc] || (acc_words[verdict_acc] == entry_words[verdict_acc]);
  assign commit       = member && length_ok && verdict_pass;

  always_ff @(posedge clk) begin
    if (beat_valid && beat_end && beat_member) begin
      entry_words[beat_acc] <= beat_word + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_pending   <= '0;
      settle_valid  <= 1'b0;
      settle_commit <= 1'b0;
    end else begin
      if (member) begin
        acc_pending[verdict_acc] <= 1'b0;
      end else if (beat_valid && beat_end && beat_member) begin
        acc_pending[beat_acc] <= 1'b1;
      end
      settle_valid  <= member;
      settle_commit <= commit;
    end
  end

  // open and read of an accumulator with no member stream in flight
  assign open_taken = open_valid && !acc_pending[open_acc] && !acc_streaming[open_acc] &&
                      !(member && (verdict_acc == open_acc));
  assign rd_taken   = rd_valid && !acc_pending[rd_acc] && !acc_streaming[rd_acc] &&
                      !(beat_valid && beat_member && (beat_acc == rd_acc));

  // accumulator state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_current <= '0;
      acc_fresh   <= '1;
      acc_words   <= '0;
    end else begin
      for (int a = 0; a < 2; a++) begin
        if (commit && (verdict_acc == 1'(a))) begin
          acc_current[a] <= !acc_current[a];
          acc_fresh[a]   <= 1'b0;
          if (acc_fresh[a]) begin
            acc_words[a] <= entry_words[a];
          end
        end
        if (open_taken && (open_acc == 1'(a))) begin
          acc_fresh[a] <= 1'b1;
          acc_words[a] <= '0;
        end
      end
    end
  end

  // write of the other copy, one cycle after the read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b1;
    end else begin
      write_valid <= beat_read;
    end
  end

  always_ff @(posedge clk) begin
    write_acc  <= beat_acc;
    write_zero <= acc_fresh[beat_acc];
    write_beat <= beat_data;
  end

  // accumulator RAMs
  for (genvar a = 0; a < 2; a++) begin : g_acc
    always_ff @(posedge clk) begin
      write_address_copy[a] <= address_of(!acc_current[a], beat_word);
    end

    assign stream_read[a]      = beat_read && (beat_acc == 1'(a));
    assign ram_read[a]         = stream_read[a] || (rd_taken && (rd_acc == 1'(a)));
    assign ram_read_address[a] = stream_read[a] ? address_of(acc_current[a], beat_word) :
                                                  address_of(acc_current[a], {1'b0, rd_word});
    assign ram_write[a]        = write_valid && (write_acc == 1'(a));
    assign ram_write_data[a]   = write_zero ? write_beat : write_beat ^ ram_read_data[a];

    always_ff @(posedge clk) begin
      if (ram_write[a]) begin
        memory[a][write_address_copy[a]] <= ram_write_data[a];
      end
      if (ram_read[a]) begin
        ram_read_data[a] <= memory[a][ram_read_address[a]];
      end
    end
  end

  // combining read, two cycles from request to data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid    <= 1'b0;
      rd_data_valid <= 1'b0;
    end else begin
      read_valid    <= rd_taken;
      rd_data_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    read_acc     <= rd_acc;
    read_zero    <= acc_fresh[rd_acc];
    read_defined <= acc_fresh[rd_acc] || ({1'b0, rd_word} < acc_words[rd_acc]);
    rd_data      <= read_zero ? '0 : ram_read_data[read_acc];
    data_defined <= read_defined;
  end

  // a read at or above the word count returns undefined data
  assign rd_data_defined = (rd_data_valid && data_defined) ? rd_data : '0;

endmodule
