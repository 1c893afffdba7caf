module bnt_cmd_queue_formal_check (
    input       i_clk,
    input       i_enable,
    input       i_abort,
    input       i_head_step,
    input       i_dfetch_ready,
    input       i_desc_go,
    input       i_desc_err,
    input [9:0] i_desc_ctrl,
    input       i_job_ready,
    input       i_result_go,
    input [1:0] i_result_slot,
    input [1:0] i_result_code,
    input       i_swr_ready,
    input       i_swr_done_go,
    input       i_swr_err,
    input       i_swr_decerr
);

  wire rst_n;
  wire ok_order;
  wire ok_status;
  wire ok_in_flight;
  wire ok_jobs;
  wire ok_dispatch;
  wire ok_rewrite;
  wire ok_held;
  wire ok_fetch_order;
  wire ok_fetch_enable;
  wire ok_fetch_held;
  wire ok_fetch_quiet;
  wire rewritten;
  wire fetch_resumed;

  bnt_cmd_queue_formal u_harness (
      .i_clk            (i_clk),
      .i_enable         (i_enable),
      .i_abort          (i_abort),
      .i_head_step      (i_head_step),
      .i_dfetch_ready   (i_dfetch_ready),
      .i_desc_go        (i_desc_go),
      .i_desc_err       (i_desc_err),
      .i_desc_ctrl      (i_desc_ctrl),
      .i_job_ready      (i_job_ready),
      .i_result_go      (i_result_go),
      .i_result_slot    (i_result_slot),
      .i_result_code    (i_result_code),
      .i_swr_ready      (i_swr_ready),
      .i_swr_done_go    (i_swr_done_go),
      .i_swr_err        (i_swr_err),
      .i_swr_decerr     (i_swr_decerr),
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

  always @(posedge i_clk) begin
    cmdq_order : assert (ok_order);
    cmdq_status : assert (ok_status);
    cmdq_in_flight : assert (ok_in_flight);
    cmdq_jobs : assert (ok_jobs);
    cmdq_dispatch : assert (ok_dispatch);
    cmdq_rewrite : assert (ok_rewrite);
    cmdq_held : assert (ok_held);
    cmdq_fetch_order : assert (ok_fetch_order);
    cmdq_fetch_enable : assert (ok_fetch_enable);
    cmdq_fetch_held : assert (ok_fetch_held);
    cmdq_fetch_quiet : assert (ok_fetch_quiet);
`ifdef CMDQ_REACH
    cmdq_rewritten : cover (rewritten);
    cmdq_fetch_resumed : cover (fetch_resumed);
`endif
  end

endmodule
