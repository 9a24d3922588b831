module m102_admit (
    input  logic [1:0] tag,
    input  logic       descriptor_ok,
    output logic [5:0] admitted
);

  typedef enum logic [1:0] {
    DECODER_NONE = 2'd0,
    DECODER_HARD = 2'd1,
    DECODER_SOFT = 2'd2
  } decoder_e;

  typedef struct packed {
    logic [1:0] tag;
    logic       rejected;
    decoder_e   decoder;
    logic       spare;
  } entry_t;

  entry_t entry;

  always_comb begin
    entry = '0;
    entry.tag = tag;
    entry.rejected = !descriptor_ok;
    entry.decoder = DECODER_NONE;
  end

  assign admitted = entry;

endmodule
