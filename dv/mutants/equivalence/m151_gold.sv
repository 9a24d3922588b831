module m151_select #(
    parameter int unsigned CONTEXTS = 2,
    localparam int unsigned CTX_W = (CONTEXTS > 1) ? $clog2(CONTEXTS) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [CONTEXTS-1:0] answer,
    input  logic [CONTEXTS-1:0] orphan_start,
    input  logic                fill_mine,
    input  logic                word_last,
    output logic [CONTEXTS-1:0] fill_write,
    output logic [   CTX_W-1:0] fill_ctx
);

  logic             fill_answer;
  logic             fill_take;
  logic             fill_end;
  logic             fill_keep;
  logic             fill_open;
  logic             fill_orphan;
  logic [CTX_W-1:0] fill_answer_ctx;

  always_comb begin
    fill_answer_ctx = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (answer[c]) begin
        fill_answer_ctx = CTX_W'(c);
      end
    end
  end

  assign fill_answer = (answer != '0);
  assign fill_take   = fill_mine && fill_open;
  assign fill_end    = fill_take && word_last;
  assign fill_keep   = fill_take && !fill_orphan;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_open   <= 1'b0;
      fill_orphan <= 1'b0;
      fill_ctx    <= '0;
    end else begin
      fill_open <= fill_answer || (fill_open && !fill_end);
      if (fill_answer) begin
        fill_orphan <= (orphan_start != '0);
        fill_ctx    <= fill_answer_ctx;
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_write
    assign fill_write[c] = fill_keep && (fill_ctx == CTX_W'(c));
  end

endmodule

// the cache's two contexts, and four to show that the width does not matter
module m151_fill (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] answer_two,
    input  logic [1:0] orphan_two,
    input  logic [3:0] answer_four,
    input  logic [3:0] orphan_four,
    input  logic       fill_mine,
    input  logic       word_last,
    output logic [1:0] write_two,
    output logic [0:0] ctx_two,
    output logic [3:0] write_four,
    output logic [1:0] ctx_four
);

  m151_select #(
      .CONTEXTS(2)
  ) u_two (
      .clk         (clk),
      .rst_n       (rst_n),
      .answer      (answer_two),
      .orphan_start(orphan_two),
      .fill_mine   (fill_mine),
      .word_last   (word_last),
      .fill_write  (write_two),
      .fill_ctx    (ctx_two)
  );

  m151_select #(
      .CONTEXTS(4)
  ) u_four (
      .clk         (clk),
      .rst_n       (rst_n),
      .answer      (answer_four),
      .orphan_start(orphan_four),
      .fill_mine   (fill_mine),
      .word_last   (word_last),
      .fill_write  (write_four),
      .fill_ctx    (ctx_four)
  );

endmodule
