module kyl_ram_2p
  import kyl_job_pkg::*;
#(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 2,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data
);

  // Read data is loaded from a free word into a register. With the output left undriven instead,
  // the prover reported an event outcome that no single read value gives.
  (* anyseq *) logic [WIDTH-1:0] any_word;
  logic [WIDTH-1:0] memory[DEPTH];
  logic [WIDTH-1:0] kept;
  logic             unused;

  // fields stored for the reference proof, the rest of a read is free
  if (WIDTH == $bits(job_entry_t)) begin : g_payload
    job_entry_t payload_kept;

    always_comb begin
      payload_kept = '0;
`ifdef KYL_PROVE_REFERENCES
      payload_kept.profile  = '1;
      payload_kept.binding  = '1;
      payload_kept.rejected = 1'b1;
`endif
    end

    assign kept = payload_kept;
  end else if (WIDTH == $bits(job_totals_t)) begin : g_totals
    // no proof reads the time totals
    assign kept = '0;
  end else begin : g_bad_width
    $error("kyl_ram_2p: the proof model holds only the job payload and the time totals");
  end

  assign unused = rst_n;

  always_ff @(posedge clk) begin
    if (write_enable) memory[write_address] <= write_data & kept;
  end

  always_ff @(posedge clk) begin
    if (read_enable) read_data <= (memory[read_address] & kept) | (any_word & ~kept);
  end

endmodule
