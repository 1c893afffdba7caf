module bnt_msm_loader_formal_check (
    input         i_clk,
    input         i_start,
    input [ 26:0] i_n,
    input [ 63:0] i_points,
    input [ 63:0] i_scalars,
    input         i_abort,
    input         i_chunk_ready,
    input         i_beat_valid,
    input [  2:0] i_beat_slot,
    input         i_beat_points,
    input [  4:0] i_beat_beat,
    input         i_beat_error,
    input [511:0] i_beat_data,
    input         i_ready,
    input [ 25:0] i_watch
);

  wire rst_n;
  wire env_start;
  wire env_beat;
  wire ok_order;
  wire ok_state;
  wire ok_bad;
  wire pop;
  wire [25:0] index;
  wire bad_valid;
  wire [25:0] bad_index;

  bnt_msm_loader_formal u_harness (
      .i_clk        (i_clk),
      .i_start      (i_start),
      .i_n          (i_n),
      .i_points     (i_points),
      .i_scalars    (i_scalars),
      .i_abort      (i_abort),
      .i_chunk_ready(i_chunk_ready),
      .i_beat_valid (i_beat_valid),
      .i_beat_slot  (i_beat_slot),
      .i_beat_points(i_beat_points),
      .i_beat_beat  (i_beat_beat),
      .i_beat_error (i_beat_error),
      .i_beat_data  (i_beat_data),
      .i_ready      (i_ready),
      .i_watch      (i_watch),
      .o_rst_n      (rst_n),
      .o_env_start  (env_start),
      .o_env_beat   (env_beat),
      .o_ok_order   (ok_order),
      .o_ok_state   (ok_state),
      .o_ok_bad     (ok_bad),
      .o_pop        (pop),
      .o_index      (index),
      .o_bad_valid  (bad_valid),
      .o_bad_index  (bad_index)
  );

  always @(posedge i_clk) begin
    controller_starts_idle : assume (env_start);
    dma_beat_requested : assume (env_beat);
    loader_order : assert (ok_order);
    loader_state : assert (ok_state);
`ifndef LOADER_ORDER_ONLY
    loader_lowest_bad : assert (ok_bad);
`endif
`ifdef LOADER_REACH
    loader_second_released : cover (rst_n && pop && index == 1);
    loader_second_reported : cover (rst_n && bad_valid && bad_index == 1);
`endif
  end

endmodule
