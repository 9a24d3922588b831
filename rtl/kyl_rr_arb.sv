module kyl_rr_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] request,
    input  logic               advance,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] grant_index,
    output logic               grant_valid
);

  if (N < 1) begin : g_bad_n
    $error("kyl_rr_arb: N must be at least 1");
  end

  logic [      N-1:0] priority_mask;
  logic [      N-1:0] masked_request;
  logic [INDEX_W-1:0] masked_index;
  logic               masked_valid;
  logic [INDEX_W-1:0] plain_index;
  logic [INDEX_W-1:0] pointer;

  // requesters at or above the pointer come first
  always_comb begin
    for (int i = 0; i < N; i++) begin
      priority_mask[i] = (INDEX_W'(i) >= pointer);
    end
  end

  assign masked_request = request & priority_mask;

  always_comb begin
    masked_index = '0;
    masked_valid = 1'b0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_request[i]) begin
        masked_index = INDEX_W'(i);
        masked_valid = 1'b1;
      end
    end
  end

  always_comb begin
    plain_index = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (request[i]) begin
        plain_index = INDEX_W'(i);
      end
    end
  end

  assign grant_valid = |request;
  assign grant_index = masked_valid ? masked_index : plain_index;

  always_comb begin
    grant = '0;
    if (grant_valid) begin
      grant[grant_index] = 1'b1;
    end
  end

  // pointer moves past the winner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer <= '0;
    end else if (advance && grant_valid) begin
      pointer <= (grant_index == INDEX_W'(N - 1)) ? '0 : grant_index + 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("kyl_rr_arb: grant is not one-hot");
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0)
  else $error("kyl_rr_arb: grant without request");
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid == (grant != '0))
  else $error("kyl_rr_arb: grant_valid disagrees with grant");
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_index])
  else $error("kyl_rr_arb: grant_index disagrees with grant");
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, pointer} < (INDEX_W + 1)'(N))
  else $error("kyl_rr_arb: pointer out of range");

  // an advanced winner yields to every requester that waited beside it
  assert property (@(posedge clk) disable iff (!rst_n) advance && grant_valid |=> ((($past(
      request
  ) & ~$past(
      grant
  ) & request) == '0) || ((grant & $past(
      grant
  )) == '0)))
  else $error("kyl_rr_arb: advanced winner granted again ahead of a waiting requester");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({request, advance}))
  else $error("kyl_rr_arb: unknown request or advance");
`endif

endmodule
