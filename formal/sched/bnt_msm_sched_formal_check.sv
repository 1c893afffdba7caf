module bnt_msm_sched_formal_check #(
    parameter QUEUE_DEPTH = 3
) (
    input        i_clk,
    input        i_valid,
    input [ 3:0] i_x,
    input [ 3:0] i_y,
    input [ 1:0] i_window,
    input        i_bucket,
    input        i_negative,
    input [11:0] i_rd_point,
    input        i_return,
    input [ 2:0] i_return_addr,
    input        i_other,
    input [ 1:0] i_other_kind,
    input [13:0] i_other_target,
    input [11:0] i_sum,
    input [ 3:0] i_class_x,
    input [ 3:0] i_class_y,
    input [ 2:0] i_class_addr,
    input        i_watch
);

  wire rst_n;
  wire env_window;
  wire env_return;
  wire ok_bucket;
  wire ok_once;
  wire ok_wait;
  wire ok_state;

  bnt_msm_sched_formal u_harness (
      .i_clk         (i_clk),
      .i_valid       (i_valid),
      .i_x           (i_x),
      .i_y           (i_y),
      .i_window      (i_window),
      .i_bucket      (i_bucket),
      .i_negative    (i_negative),
      .i_rd_point    (i_rd_point),
      .i_return      (i_return),
      .i_return_addr (i_return_addr),
      .i_other       (i_other),
      .i_other_kind  (i_other_kind),
      .i_other_target(i_other_target),
      .i_sum         (i_sum),
      .i_class_x     (i_class_x),
      .i_class_y     (i_class_y),
      .i_class_addr  (i_class_addr),
      .i_watch       (i_watch),
      .o_rst_n       (rst_n),
      .o_env_window  (env_window),
      .o_env_return  (env_return),
      .o_ok_bucket   (ok_bucket),
      .o_ok_once     (ok_once),
      .o_ok_wait     (ok_wait),
      .o_ok_state    (ok_state)
  );

  always @(posedge i_clk) begin
    recoder_window_in_pass : assume (env_window);
    adder_returns_issued : assume (env_return);
    sched_one_per_bucket : assert (ok_bucket);
    sched_once : assert (ok_once);
    sched_wait : assert (ok_wait);
    sched_state : assert (ok_state);
  end

endmodule
