module bnt_cmd_queue_formal_tb
  import bnt_pkg::*;
#(
    parameter int unsigned RING_SIZE = 5,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned PHASE_CYCLES = 500;

  logic clk = 1'b0;
  logic enable;
  logic abort;
  logic head_step;
  logic dfetch_ready;
  logic desc_go;
  logic desc_err;
  logic [9:0] desc_ctrl;
  logic job_ready;
  logic result_go;
  logic [JOB_ID_W-1:0] result_slot;
  logic [1:0] result_code;
  logic swr_ready;
  logic swr_done_go;
  logic swr_err;
  logic swr_decerr;
  logic rst_n;
  logic ok_order;
  logic ok_status;
  logic ok_in_flight;
  logic ok_jobs;
  logic ok_dispatch;
  logic ok_rewrite;
  logic ok_held;
  logic ok_fetch_order;
  logic ok_fetch_enable;
  logic ok_fetch_held;
  logic ok_fetch_quiet;
  logic rewritten;
  logic fetch_resumed;
  int unsigned ready_percent;
  int unsigned result_percent;
  int unsigned statuses;
  int unsigned sequenced;
  int unsigned full_cycles;
  int unsigned failed_writes;
  int unsigned rewrites;
  int unsigned resumed;

  always #5 clk = !clk;

  bnt_cmd_queue_formal #(
      .RING_SIZE   (RING_SIZE),
      .RESET_CYCLES(3)
  ) u_harness (
      .i_clk            (clk),
      .i_enable         (enable),
      .i_abort          (abort),
      .i_head_step      (head_step),
      .i_dfetch_ready   (dfetch_ready),
      .i_desc_go        (desc_go),
      .i_desc_err       (desc_err),
      .i_desc_ctrl      (desc_ctrl),
      .i_job_ready      (job_ready),
      .i_result_go      (result_go),
      .i_result_slot    (result_slot),
      .i_result_code    (result_code),
      .i_swr_ready      (swr_ready),
      .i_swr_done_go    (swr_done_go),
      .i_swr_err        (swr_err),
      .i_swr_decerr     (swr_decerr),
      .o_rst_n          (rst_n),
      .o_ok_order       (ok_order),
      .o_ok_status      (ok_status),
      .o_ok_in_flight   (ok_in_flight),
      .o_ok_jobs        (ok_jobs),
      .o_ok_dispatch    (ok_dispatch),
      .o_ok_rewrite     (ok_rewrite),
      .o_ok_held        (ok_held),
      .o_ok_fetch_order (ok_fetch_order),
      .o_ok_fetch_enable(ok_fetch_enable),
      .o_ok_fetch_held  (ok_fetch_held),
      .o_ok_fetch_quiet (ok_fetch_quiet),
      .o_rewritten      (rewritten),
      .o_fetch_resumed  (fetch_resumed)
  );

  // mostly good descriptors: forward or inverse, 2 to 16 elements
  function automatic logic [9:0] pick_ctrl();
    logic [9:0] ctrl;
    ctrl = 10'($urandom);
    if ($urandom_range(7, 0) != 0) begin
      ctrl[1:0] = 2'($urandom_range(1, 0));
      ctrl[2]   = 1'b0;
      ctrl[8:4] = LOG_N_W'($urandom_range(4, 1));
    end
    return ctrl;
  endfunction

  initial begin
    enable = 1'b0;
    abort = 1'b0;
    head_step = 1'b0;
    dfetch_ready = 1'b0;
    desc_go = 1'b0;
    desc_err = 1'b0;
    desc_ctrl = '0;
    job_ready = 1'b0;
    result_go = 1'b0;
    result_slot = '0;
    result_code = '0;
    swr_ready = 1'b0;
    swr_done_go = 1'b0;
    swr_err = 1'b0;
    swr_decerr = 1'b0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        ready_percent  = $urandom_range(20, 100);
        result_percent = $urandom_range(5, 60);
      end
      @(negedge clk);
      enable = ($urandom_range(49, 0) != 0);
      abort = ($urandom_range(299, 0) == 0);
      head_step = ($urandom_range(3, 0) == 0);
      dfetch_ready = ($urandom_range(99, 0) < ready_percent);
      desc_go = ($urandom_range(99, 0) < ready_percent);
      desc_err = ($urandom_range(199, 0) == 0);
      desc_ctrl = pick_ctrl();
      job_ready = ($urandom_range(99, 0) < ready_percent);
      result_go = ($urandom_range(99, 0) < result_percent);
      result_slot = JOB_ID_W'($urandom);
      result_code = 2'($urandom);
      swr_ready = ($urandom_range(99, 0) < ready_percent);
      swr_done_go = ($urandom_range(99, 0) < ready_percent);
      swr_err = ($urandom_range(15, 0) == 0);
      swr_decerr = 1'($urandom);
    end
    @(negedge clk);
    if (statuses == 0 || sequenced == 0 || full_cycles == 0 || rewrites == 0 || resumed == 0) begin
      $error("cmdq: too little traffic, or no failed status word written again");
    end
    $display("cmdq: %0d status words, %0d sequenced jobs, %0d cycles with three in flight",
             statuses, sequenced, full_cycles);
    $display("cmdq: %0d failed and %0d rewritten status words, %0d fetches after them",
             failed_writes, rewrites, resumed);
    $finish;
  end

  initial begin
    statuses = 0;
    sequenced = 0;
    full_cycles = 0;
    failed_writes = 0;
    rewrites = 0;
    resumed = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.swr_fire) statuses <= statuses + 1;
      if (u_harness.swr_fire && !u_harness.own_code) sequenced <= sequenced + 1;
      if (u_harness.jobs == 3'(JOBS_IN_FLIGHT)) full_cycles <= full_cycles + 1;
      if (u_harness.swr_fail) failed_writes <= failed_writes + 1;
      if (rewritten) rewrites <= rewrites + 1;
      if (fetch_resumed) resumed <= resumed + 1;
      if (!(ok_order && ok_status && ok_in_flight && ok_jobs && ok_dispatch && ok_rewrite &&
            ok_held && ok_fetch_order && ok_fetch_enable && ok_fetch_held && ok_fetch_quiet)) begin
        $error("cmdq: harness flag low");
      end
    end
  end

endmodule
