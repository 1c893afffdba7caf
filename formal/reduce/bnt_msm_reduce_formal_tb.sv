module bnt_msm_reduce_formal_tb
  import bnt_msm_pkg::*;
  import bnt_msm_reduce_pkg::*;
#(
    parameter int unsigned WINDOWS_PER_PASS = 2,
    parameter int unsigned REDUCE_SEGMENTS = 4,
    parameter bit PRIORITY_T_FIRST = 1'b0,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned FIELD_W = 4;
  localparam int unsigned WINDOWS = msm_windows(SCALAR_W'(251), 4);
  localparam int unsigned PASSES = (WINDOWS + WINDOWS_PER_PASS - 1) / WINDOWS_PER_PASS;

  logic clk = 1'b0;
  logic reduce_start;
  logic [PASS_W-1:0] pass;
  logic combine_start;
  logic abort;
  logic [3*FIELD_W-1:0] rd_point;
  logic return_valid;
  logic [1:0] return_dest;
  logic [DEST_ADDR_W-1:0] return_addr;
  logic [3*FIELD_W-1:0] sum;
  logic rst_n;
  logic env_start;
  logic env_return;
  logic ok_settled;
  logic ok_order;
  logic ok_state;
  int unsigned reductions;
  int unsigned combinations;
  int unsigned aborts;
  int unsigned r_steps;
  int unsigned v_steps;

  always #5 clk = !clk;

  bnt_msm_reduce_formal #(
      .FIELD_W         (FIELD_W),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS (REDUCE_SEGMENTS),
      .PRIORITY_T_FIRST(PRIORITY_T_FIRST),
      .RESET_CYCLES    (3)
  ) u_harness (
      .i_clk          (clk),
      .i_reduce_start (reduce_start),
      .i_pass         (pass),
      .i_combine_start(combine_start),
      .i_abort        (abort),
      .i_rd_point     (rd_point),
      .i_return       (return_valid),
      .i_return_dest  (return_dest),
      .i_return_addr  (return_addr),
      .i_sum          (sum),
      .o_rst_n        (rst_n),
      .o_env_start    (env_start),
      .o_env_return   (env_return),
      .o_ok_settled   (ok_settled),
      .o_ok_order     (ok_order),
      .o_ok_state     (ok_state)
  );

  // the adder as a delay line of PADD_LATENCY, as the reducer's own assertions require
  logic [PADD_LATENCY-1:0] sent_valid;
  padd_tag_t sent_tag[PADD_LATENCY];

  always @(posedge clk) begin
    sent_valid  <= {sent_valid[PADD_LATENCY-2:0], u_harness.add_valid && rst_n};
    sent_tag[0] <= u_harness.add_tag;
    for (int stage = 1; stage < PADD_LATENCY; stage++) sent_tag[stage] <= sent_tag[stage-1];
  end

  always @(negedge clk) begin
    return_valid = sent_valid[PADD_LATENCY-1];
    {return_dest, return_addr} = sent_tag[PADD_LATENCY-1].target;
    rd_point = 12'($urandom);
    sum = 12'($urandom);
  end

  task automatic wait_idle();
    do @(negedge clk); while (!u_harness.idle);
  endtask

  // runs until done, or cut short by an abort at a random cycle
  task automatic run(input logic combine, input int unsigned abort_at);
    int unsigned cycle;
    wait_idle();
    reduce_start  = !combine;
    combine_start = combine;
    @(negedge clk);
    reduce_start = 1'b0;
    combine_start = 1'b0;
    cycle = 0;
    while (!(combine ? u_harness.combine_done : u_harness.reduce_done)) begin
      if (cycle == abort_at) begin
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        aborts++;
        break;
      end
      @(negedge clk);
      cycle++;
    end
    if (cycle != abort_at) begin
      if (combine) combinations++;
      else reductions++;
    end
  endtask

  initial begin
    reduce_start = 1'b0;
    combine_start = 1'b0;
    pass = '0;
    abort = 1'b0;
    sent_valid = '0;
    reductions = 0;
    combinations = 0;
    aborts = 0;
    repeat (4) @(negedge clk);
    while ($time < CYCLES * 10) begin
      for (int unsigned job_pass = 0; job_pass < PASSES; job_pass++) begin
        pass = PASS_W'(job_pass);
        run(1'b0, ($urandom_range(7, 0) == 0) ? $urandom_range(400, 1) : '1);
      end
      run(1'b1, ($urandom_range(7, 0) == 0) ? $urandom_range(600, 1) : '1);
    end
    wait_idle();
    if (reductions == 0 || combinations == 0 || aborts == 0 || v_steps == 0) begin
      $error("reduce: no reduction, combination, abort or V step");
    end
    $display("reduce: %0d reductions, %0d combinations, %0d aborts, %0d R steps, %0d V steps",
             reductions, combinations, aborts, r_steps, v_steps);
    $finish;
  end

  initial begin
    r_steps = 0;
    v_steps = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.r_step) r_steps <= r_steps + 1;
      if (u_harness.v_step) v_steps <= v_steps + 1;
      if (!(env_start && env_return)) $error("reduce: testbench broke a rule of the environment");
      if (!(ok_settled && ok_order && ok_state)) $error("reduce: harness flag low");
    end
  end

endmodule
