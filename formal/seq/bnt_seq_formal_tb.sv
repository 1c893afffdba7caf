module bnt_seq_formal_tb
  import bnt_pkg::*;
#(
    parameter int unsigned CYCLES = 20000,
    parameter bit ANY_SLOT = 1'b0
);

  localparam int unsigned PHASE_CYCLES = 500;

  logic clk = 1'b0;
  logic job_req;
  logic [JOB_ID_W-1:0] job_slot;
  logic [1:0] job_op;
  logic job_coset;
  logic [LOG_N_W-1:0] job_log_n;
  logic [JOB_SLOTS-1:0] job_wait_load;
  logic [JOB_SLOTS-1:0] job_wait_store;
  logic abort;
  logic tw_ready;
  logic tw_go;
  logic [JOB_ID_W-1:0] tw_slot;
  logic tw_bad_root;
  logic ld_ready;
  logic ld_go;
  logic [JOB_ID_W-1:0] ld_slot;
  logic ld_err;
  logic cmp_ready;
  logic cmp_go;
  logic st_ready;
  logic read_go;
  logic st_go;
  logic [JOB_ID_W-1:0] st_slot;
  logic rst_n;
  logic ok_sp;
  logic ok_tw;
  int unsigned ready_percent;
  int unsigned done_percent;
  int unsigned computes;
  int unsigned both_held;

  always #5 clk = !clk;

  bnt_seq_formal #(
      .RESET_CYCLES(3),
      .ANY_SLOT    (ANY_SLOT)
  ) u_harness (
      .i_clk           (clk),
      .i_job_req       (job_req),
      .i_job_slot      (job_slot),
      .i_job_op        (job_op),
      .i_job_coset     (job_coset),
      .i_job_log_n     (job_log_n),
      .i_job_wait_load (job_wait_load),
      .i_job_wait_store(job_wait_store),
      .i_abort         (abort),
      .i_tw_ready      (tw_ready),
      .i_tw_go         (tw_go),
      .i_tw_slot       (tw_slot),
      .i_tw_bad_root   (tw_bad_root),
      .i_ld_ready      (ld_ready),
      .i_ld_go         (ld_go),
      .i_ld_slot       (ld_slot),
      .i_ld_err        (ld_err),
      .i_cmp_ready     (cmp_ready),
      .i_cmp_go        (cmp_go),
      .i_st_ready      (st_ready),
      .i_read_go       (read_go),
      .i_st_go         (st_go),
      .i_st_slot       (st_slot),
      .o_rst_n         (rst_n),
      .o_ok_sp         (ok_sp),
      .o_ok_tw         (ok_tw)
  );

  // a random slot among those set in a mask, so that replies come in any order
  function automatic logic [JOB_ID_W-1:0] pick(input logic [JOB_SLOTS-1:0] mask);
    int unsigned start;
    start = $urandom_range(JOB_SLOTS - 1, 0);
    for (int unsigned step = 0; step < JOB_SLOTS; step++) begin
      if (mask[(start+step)%JOB_SLOTS]) return JOB_ID_W'((start + step) % JOB_SLOTS);
    end
    return JOB_ID_W'(start);
  endfunction

  function automatic logic [JOB_SLOTS-1:0] loads_owed();
    logic [JOB_SLOTS-1:0] mask;
    for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
      mask[slot] = u_harness.ld_owed_r[slot] != '0;
    end
    return mask;
  endfunction

  initial begin
    job_req = 1'b0;
    job_slot = '0;
    job_op = '0;
    job_coset = 1'b0;
    job_log_n = '0;
    job_wait_load = '0;
    job_wait_store = '0;
    abort = 1'b0;
    tw_ready = 1'b0;
    tw_go = 1'b0;
    tw_slot = '0;
    tw_bad_root = 1'b0;
    ld_ready = 1'b0;
    ld_go = 1'b0;
    ld_slot = '0;
    ld_err = 1'b0;
    cmp_ready = 1'b0;
    cmp_go = 1'b0;
    st_ready = 1'b0;
    read_go = 1'b0;
    st_go = 1'b0;
    st_slot = '0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        ready_percent = $urandom_range(20, 100);
        done_percent  = $urandom_range(5, 60);
      end
      @(negedge clk);
      job_req = ($urandom_range(3, 0) == 0);
      job_slot = pick(~u_harness.u_dut.u_resident.active_r);
      job_op = 2'($urandom);
      job_coset = 1'($urandom);
      job_log_n = LOG_N_W'($urandom_range(4, 1));
      job_wait_load = JOB_SLOTS'($urandom) & JOB_SLOTS'($urandom);
      job_wait_store = JOB_SLOTS'($urandom) & JOB_SLOTS'($urandom);
      abort = ($urandom_range(999, 0) == 0);
      tw_ready = ($urandom_range(99, 0) < ready_percent);
      tw_go = ($urandom_range(99, 0) < done_percent);
      tw_slot = pick(u_harness.tw_owed_r);
      tw_bad_root = ($urandom_range(49, 0) == 0);
      ld_ready = ($urandom_range(99, 0) < ready_percent);
      ld_go = ($urandom_range(99, 0) < done_percent);
      ld_slot = pick(loads_owed());
      ld_err = ($urandom_range(49, 0) == 0);
      cmp_ready = ($urandom_range(99, 0) < ready_percent);
      cmp_go = ($urandom_range(99, 0) < done_percent);
      st_ready = ($urandom_range(99, 0) < ready_percent);
      read_go = ($urandom_range(99, 0) < done_percent);
      st_go = ($urandom_range(99, 0) < done_percent);
      st_slot = pick(u_harness.st_owed_r & u_harness.st_read_r);
    end
    @(negedge clk);
    if (computes == 0 || both_held == 0) begin
      $error("seq: no compute or never both scratchpad buffers held");
    end
    $display("seq: %0d computes, %0d cycles with both scratchpad buffers held", computes,
             both_held);
    $finish;
  end

  initial begin
    computes  = 0;
    both_held = 0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.cmp_fire) computes <= computes + 1;
      if (u_harness.sp_held_r == '1) both_held <= both_held + 1;
      if (!(ok_sp && ok_tw)) $error("seq: harness flag low");
    end
  end

endmodule
