module kyl_fifo_jobs
  import kyl_pkg::*;
#(
    parameter  int unsigned DEPTH        = 4,
    localparam int unsigned RING_DEPTH   = (DEPTH > 1) ? DEPTH - 1 : 1,
    localparam int unsigned PTR_W        = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1,
    localparam int unsigned RING_LEVEL_W = $clog2(RING_DEPTH + 1),
    localparam int unsigned FIFO_LEVEL_W      = $clog2(DEPTH + 1)
) (
    input  logic                                rst_n,
    input  logic        [     FIFO_LEVEL_W-1:0]      level,
    input  logic                                head_valid,
    input  job_id_t                             head_job,
    input  logic        [RING_LEVEL_W-1:0]      ring_level,
    input  logic        [       PTR_W-1:0]      read_ptr,
    input  logic        [       PTR_W-1:0]      write_ptr,
    input  job_id_t     [    2**PTR_W-1:0]      ring_job,
    output logic        [    NUM_JOBS-1:0][3:0] count
);

  // ids in the head register and the live part of the ring
  always_comb begin
    count = '0;
    if (head_valid) count[head_job] += 4'd1;
    for (int entry = 0; entry < RING_DEPTH; entry++) begin
      if (RING_LEVEL_W'(entry) < ring_level) begin
        count[ring_job[(int'(read_ptr) + entry) % RING_DEPTH]] += 4'd1;
      end
    end
  end

  // level and pointers agree, as the induction needs
  always_comb begin
    if (rst_n) begin
      assert (int'(level) == int'(ring_level) + int'(head_valid));
      assert (int'(ring_level) <= RING_DEPTH);
      assert (int'(read_ptr) < RING_DEPTH);
      assert (int'(write_ptr) == (int'(read_ptr) + int'(ring_level)) % RING_DEPTH);
      assert (head_valid || (ring_level == '0));
    end
  end

endmodule
