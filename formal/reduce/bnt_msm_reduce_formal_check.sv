module bnt_msm_reduce_formal_check (
    input        i_clk,
    input        i_reduce_start,
    input [ 6:0] i_pass,
    input        i_combine_start,
    input        i_abort,
    input [11:0] i_rd_point,
    input        i_return,
    input [ 1:0] i_return_dest,
    input [11:0] i_return_addr,
    input [11:0] i_sum
);

  wire rst_n;
  wire env_start;
  wire env_return;
  wire ok_settled;
  wire ok_order;
  wire ok_state;

  bnt_msm_reduce_formal u_harness (
      .i_clk          (i_clk),
      .i_reduce_start (i_reduce_start),
      .i_pass         (i_pass),
      .i_combine_start(i_combine_start),
      .i_abort        (i_abort),
      .i_rd_point     (i_rd_point),
      .i_return       (i_return),
      .i_return_dest  (i_return_dest),
      .i_return_addr  (i_return_addr),
      .i_sum          (i_sum),
      .o_rst_n        (rst_n),
      .o_env_start    (env_start),
      .o_env_return   (env_return),
      .o_ok_settled   (ok_settled),
      .o_ok_order     (ok_order),
      .o_ok_state     (ok_state)
  );

  always @(posedge i_clk) begin
    controller_starts_idle : assume (env_start);
    adder_returns_issued : assume (env_return);
    reduce_read_settled : assert (ok_settled);
    reduce_chain_order : assert (ok_order);
    reduce_state : assert (ok_state);
  end

endmodule
