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
    input       i_swr_done_go
);

  wire rst_n;
  wire ok_order;
  wire ok_status;
  wire ok_in_flight;

  bnt_cmd_queue_formal u_harness (
      .i_clk         (i_clk),
      .i_enable      (i_enable),
      .i_abort       (i_abort),
      .i_head_step   (i_head_step),
      .i_dfetch_ready(i_dfetch_ready),
      .i_desc_go     (i_desc_go),
      .i_desc_err    (i_desc_err),
      .i_desc_ctrl   (i_desc_ctrl),
      .i_job_ready   (i_job_ready),
      .i_result_go   (i_result_go),
      .i_result_slot (i_result_slot),
      .i_result_code (i_result_code),
      .i_swr_ready   (i_swr_ready),
      .i_swr_done_go (i_swr_done_go),
      .o_rst_n       (rst_n),
      .o_ok_order    (ok_order),
      .o_ok_status   (ok_status),
      .o_ok_in_flight(ok_in_flight)
  );

  always @(posedge i_clk) begin
    cmdq_order : assert (ok_order);
    cmdq_status : assert (ok_status);
    cmdq_in_flight : assert (ok_in_flight);
  end

endmodule
