module m105_host_rank #(
    parameter int unsigned NUM_SOFT = 2
) (
    input  logic [NUM_SOFT-1:0]      idle,
    input  logic [NUM_SOFT-1:0]      has_background,
    input  logic [NUM_SOFT-1:0]      protect_seen,
    output logic [NUM_SOFT-1:0][1:0] host_rank
);

  typedef enum logic [1:0] {
    RANK_IDLE       = 2'd0,
    RANK_BACKGROUND = 2'd1,
    RANK_HOST       = 2'd2,
    RANK_PROTECTED  = 2'd3
  } rank_e;

  rank_e [NUM_SOFT-1:0] rank;

  always_comb begin
    for (int core = 0; core < NUM_SOFT; core++) begin
      if (idle[core]) begin
        rank[core] = '0;
      end else if (has_background[core]) begin
        rank[core] = protect_seen[core] ? RANK_PROTECTED : RANK_BACKGROUND;
      end else begin
        rank[core] = RANK_HOST;
      end
    end
  end

  assign host_rank = rank;

endmodule
