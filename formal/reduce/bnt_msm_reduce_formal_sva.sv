module bnt_msm_reduce_formal_sva
  import bnt_msm_reduce_pkg::*;
#(
    parameter int unsigned A_DEPTH = 10,
    parameter int unsigned B_DEPTH = 8,
    parameter int unsigned C_DEPTH = 4,
    parameter int unsigned WINDOW_DEPTH = 3,
    parameter int unsigned CHAINS = 8,
    parameter int unsigned K = 2
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_read_a,
    input logic           [ DEST_ADDR_W-1:0] i_read_a_addr,
    input logic                              i_read_b,
    input logic           [ DEST_ADDR_W-1:0] i_read_b_addr,
    input logic                              i_read_c,
    input logic           [ DEST_ADDR_W-1:0] i_read_c_addr,
    input logic                              i_read_window,
    input logic           [ DEST_ADDR_W-1:0] i_read_window_addr,
    input logic           [     A_DEPTH-1:0] i_decided_a,
    input logic           [     B_DEPTH-1:0] i_decided_b,
    input logic           [     C_DEPTH-1:0] i_decided_c,
    input logic           [WINDOW_DEPTH-1:0] i_decided_window,
    input logic                              i_operand_valid,
    input reduce_target_t                    i_target,
    input logic                              i_r_step,
    input logic                              i_t_step,
    input logic                              i_u_step,
    input logic                              i_v_step,
    input logic           [ DEST_ADDR_W-1:0] i_step_chain,
    input logic           [ DEST_ADDR_W-1:0] i_step_window,
    input logic           [      CHAINS-1:0] i_t_due,
    input logic           [           K-1:0] i_v_due,
    input logic                              i_reduce_done
);

  // the operand stage is passed in so that the assertions use its sampled value
  function automatic logic staged(input logic valid, input reduce_target_t target,
                                  input dest_e dest, input logic [DEST_ADDR_W-1:0] addr);
    return valid && target.dest == dest && target.addr == addr;
  endfunction

  reduce_read_a_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_a |-> i_read_a_addr < A_DEPTH && !i_decided_a[i_read_a_addr] &&
      !staged(
      i_operand_valid, i_target, DEST_A, i_read_a_addr
  ));

  reduce_read_b_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_b |-> i_read_b_addr < B_DEPTH && !i_decided_b[i_read_b_addr] &&
      !staged(
      i_operand_valid, i_target, DEST_B, i_read_b_addr
  ));

  reduce_read_c_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_c |-> i_read_c_addr < C_DEPTH && !i_decided_c[i_read_c_addr] &&
      !staged(
      i_operand_valid, i_target, DEST_C, i_read_c_addr
  ));

  reduce_read_window_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read_window |-> i_read_window_addr < WINDOW_DEPTH &&
      !i_decided_window[i_read_window_addr] && !staged(
      i_operand_valid, i_target, DEST_WINDOW, i_read_window_addr
  ));

  reduce_r_after_t :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_r_step |-> !i_t_due[i_step_chain]) and
      (i_t_step |-> i_step_chain < CHAINS && i_t_due[i_step_chain]));

  reduce_u_after_v :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_u_step |-> i_step_window < K && !i_v_due[i_step_window]) and
      (i_v_step |-> i_step_window < K && i_v_due[i_step_window]));

  reduce_pass_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reduce_done |-> i_t_due == '0 && i_v_due == '0);

endmodule

bind bnt_msm_reduce_formal bnt_msm_reduce_formal_sva #(
    .A_DEPTH     (A_DEPTH),
    .B_DEPTH     (B_DEPTH),
    .C_DEPTH     (C_DEPTH),
    .WINDOW_DEPTH(WINDOW_DEPTH),
    .CHAINS      (CHAINS),
    .K           (K)
) u_sva (
    .i_clk             (i_clk),
    .i_rst_n           (rst_n),
    .i_read_a          (u_dut.u_chain_a.i_re),
    .i_read_a_addr     (DEST_ADDR_W'(u_dut.u_chain_a.i_raddr)),
    .i_read_b          (u_dut.u_chain_b.i_re),
    .i_read_b_addr     (DEST_ADDR_W'(u_dut.u_chain_b.i_raddr)),
    .i_read_c          (u_dut.u_chain_c.i_re),
    .i_read_c_addr     (DEST_ADDR_W'(u_dut.u_chain_c.i_raddr)),
    .i_read_window     (u_dut.u_windows.i_re),
    .i_read_window_addr(DEST_ADDR_W'(u_dut.u_windows.i_raddr)),
    .i_decided_a       (decided_a_r),
    .i_decided_b       (decided_b_r),
    .i_decided_c       (decided_c_r),
    .i_decided_window  (decided_window_r),
    .i_operand_valid   (operand_valid),
    .i_target          (target),
    .i_r_step          (r_step),
    .i_t_step          (t_step),
    .i_u_step          (u_step),
    .i_v_step          (v_step),
    .i_step_chain      (step_chain),
    .i_step_window     (step_window),
    .i_t_due           (t_due_r),
    .i_v_due           (v_due_r),
    .i_reduce_done     (reduce_done)
);
