module kyl_job_env
  import kyl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    // job table outputs
    input logic             [NUM_JOBS-1:0]        hard_eligible,
    input logic             [NUM_JOBS-1:0]        soft_eligible,
    input logic                                   read_req_valid,
    input logic                                   read_req_ready,
    input kyl_read_req_t                          read_req,
    input logic                                   launch_valid,
    input logic                                   launch_ready,
    input kyl_hard_launch_t                       launch_data,
    input logic                                   soft_launch_valid,
    input logic                                   soft_launch_ready,
    input kyl_soft_launch_t                       soft_launch,
    // job table inputs that the units drive
    input logic                                   hard_dispatch_valid,
    input job_id_t                                hard_dispatch_job,
    input logic                                   soft_dispatch_valid,
    input job_id_t                                soft_dispatch_job,
    input logic                                   read_done_valid,
    input logic                                   read_done_ready,
    input kyl_read_done_t                         read_done,
    input logic             [NUM_HARD-1:0]        hard_result_valid,
    input logic             [NUM_HARD-1:0]        hard_result_ready,
    input kyl_dec_result_t  [NUM_HARD-1:0]        hard_result,
    input logic             [NUM_SOFT-1:0]        soft_result_valid,
    input logic             [NUM_SOFT-1:0]        soft_result_ready,
    input kyl_dec_result_t  [NUM_SOFT-1:0]        soft_result,
    input logic             [NUM_SOFT-1:0]        soft_return_valid,
    input logic             [NUM_SOFT-1:0]        soft_return_ready,
    input kyl_soft_return_t [NUM_SOFT-1:0]        soft_return,
    input logic                                   llr_return_valid,
    input logic                                   llr_return_ready,
    input kyl_soft_return_t                       llr_return,
    input logic                                   out_done_valid,
    input logic                                   out_done_ready,
    input kyl_out_done_t                          out_done
);

  // The table takes every event source into a register of its own, so two sources could hand it one
  // job in one cycle. A job is held in one place, so at most one source offers it.
  logic [NUM_JOBS-1:0][3:0] offers;

  always_comb begin
    offers = '0;
    for (int core = 0; core < NUM_HARD; core++) begin
      if (hard_result_valid[core]) offers[hard_result[core].job] += 4'd1;
    end
    for (int core = 0; core < NUM_SOFT; core++) begin
      if (soft_result_valid[core]) offers[soft_result[core].job] += 4'd1;
      if (soft_return_valid[core]) offers[soft_return[core].job] += 4'd1;
    end
    if (llr_return_valid) offers[llr_return.job] += 4'd1;
    if (out_done_valid) offers[out_done.job] += 4'd1;
  end

  always_comb begin
    if (rst_n) begin
      for (int job = 0; job < NUM_JOBS; job++) begin
        assume (offers[job] <= 4'd1);
      end
    end
  end

  // what the units hold of each job
  logic [NUM_JOBS-1:0] read_out;
  logic [NUM_JOBS-1:0] hard_held;
  logic [NUM_JOBS-1:0] soft_held;
  logic [NUM_JOBS-1:0] read_end;
  logic [NUM_JOBS-1:0] hard_end;
  logic [NUM_JOBS-1:0] soft_end;

  always_comb begin
    read_end = '0;
    hard_end = '0;
    soft_end = '0;
    if (read_done_valid && read_done_ready) read_end[read_done.job] = 1'b1;
    for (int core = 0; core < NUM_HARD; core++) begin
      if (hard_result_valid[core] && hard_result_ready[core]) hard_end[hard_result[core].job] = 1'b1;
    end
    for (int core = 0; core < NUM_SOFT; core++) begin
      if (soft_result_valid[core] && soft_result_ready[core]) soft_end[soft_result[core].job] = 1'b1;
      if (soft_return_valid[core] && soft_return_ready[core]) soft_end[soft_return[core].job] = 1'b1;
    end
    if (llr_return_valid && llr_return_ready) soft_end[llr_return.job] = 1'b1;
    if (out_done_valid && out_done_ready) begin
      if (out_done.decoder == DECODER_SOFT) soft_end[out_done.job] = 1'b1;
      else hard_end[out_done.job] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_out  <= '0;
      hard_held <= '0;
      soft_held <= '0;
    end else begin
      read_out  <= read_out & ~read_end;
      hard_held <= hard_held & ~hard_end;
      soft_held <= soft_held & ~soft_end;
      if (read_req_valid && read_req_ready) read_out[read_req.job] <= 1'b1;
      if (launch_valid && launch_ready) hard_held[launch_data.job] <= 1'b1;
      if (soft_launch_valid && soft_launch_ready) soft_held[soft_launch.job] <= 1'b1;
    end
  end

  // The scheduler's dispatch leaves a register, so it names a job that was eligible in the cycle
  // before and that it did not dispatch in that cycle.
  logic [NUM_JOBS-1:0] hard_eligible_last;
  logic [NUM_JOBS-1:0] soft_eligible_last;
  logic                hard_dispatch_last;
  job_id_t             hard_dispatch_last_job;
  logic                soft_dispatch_last;
  job_id_t             soft_dispatch_last_job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hard_eligible_last <= '0;
      soft_eligible_last <= '0;
      hard_dispatch_last <= 1'b0;
      soft_dispatch_last <= 1'b0;
    end else begin
      hard_eligible_last <= hard_eligible;
      soft_eligible_last <= soft_eligible;
      hard_dispatch_last <= hard_dispatch_valid;
      soft_dispatch_last <= soft_dispatch_valid;
    end
  end

  always_ff @(posedge clk) begin
    hard_dispatch_last_job <= hard_dispatch_job;
    soft_dispatch_last_job <= soft_dispatch_job;
  end

  // the scheduler dispatches a job eligible a cycle before, to one pool at a time
  // recovery answers each read once, a core or the generator ends each launch once
  always_comb begin
    if (rst_n) begin
      assume (!hard_dispatch_valid || (hard_eligible_last[hard_dispatch_job] &&
              !(hard_dispatch_last && (hard_dispatch_last_job == hard_dispatch_job))));
      assume (!soft_dispatch_valid || (soft_eligible_last[soft_dispatch_job] &&
              !(soft_dispatch_last && (soft_dispatch_last_job == soft_dispatch_job))));
      assume (!(hard_dispatch_valid && soft_dispatch_valid &&
                (hard_dispatch_job == soft_dispatch_job)));
      assume (!read_done_valid || read_out[read_done.job]);
      for (int core = 0; core < NUM_HARD; core++) begin
        assume (!hard_result_valid[core] ||
                (hard_held[hard_result[core].job] && !hard_result[core].success));
      end
      for (int core = 0; core < NUM_SOFT; core++) begin
        assume (!soft_result_valid[core] ||
                (soft_held[soft_result[core].job] && !soft_result[core].success));
        assume (!soft_return_valid[core] || soft_held[soft_return[core].job]);
      end
      assume (!llr_return_valid || soft_held[llr_return.job]);
      assume (!out_done_valid || ((out_done.decoder == DECODER_SOFT) ?
                                  soft_held[out_done.job] : hard_held[out_done.job]));
    end
  end

endmodule
