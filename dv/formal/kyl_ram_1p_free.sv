module kyl_ram_1p #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // every read returns a free word, registered as the real memory does
  (* anyseq *) logic [WIDTH-1:0] any_word;
  logic unused;

  assign unused = ^{rst_n, address, write_data};

  always_ff @(posedge clk) begin
    if (enable && !write) read_data <= any_word;
  end

endmodule
