module bnt_msm_sched_formal_sva
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 4,
    parameter int unsigned ADDR_W = 3,
    parameter int unsigned QUEUE_WAIT_MAX = 3,
    parameter int unsigned STREAM_WAIT_MAX = 3,
    localparam int unsigned POINT_W = 3 * FIELD_W
) (
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_rd_valid,
    input logic      [       ADDR_W-1:0] i_rd_addr,
    input logic                          i_wr_valid,
    input logic      [       ADDR_W-1:0] i_wr_addr,
    input logic      [(1 << ADDR_W)-1:0] i_owned,
    input logic                          i_add_valid,
    input padd_tag_t                     i_add_tag,
    input logic      [      POINT_W-1:0] i_add_p1,
    input logic      [      POINT_W-1:0] i_add_p2,
    input logic      [      POINT_W-1:0] i_rd_point,
    input logic      [      FIELD_W-1:0] i_r_mod,
    input logic                          i_out_class,
    input logic      [              7:0] i_held,
    input logic      [              7:0] i_held_class,
    input logic      [              7:0] i_occupancy,
    input logic                          i_idle,
    input logic      [              7:0] i_track_wait,
    input logic      [              7:0] i_stream_wait,
    input logic                          i_track_issue,
    input logic      [       ADDR_W-1:0] i_head_addr,
    input logic      [       ADDR_W-1:0] i_track_addr
);

  sched_read_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> !i_owned[i_rd_addr] && !(i_wr_valid && i_wr_addr == i_rd_addr));

  sched_add_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##2 i_add_valid == $past(
      i_rd_valid, 2
  ) && (!i_add_valid || (i_add_tag.kind == PADD_ACCUMULATE && ADDR_W'(i_add_tag.target) == $past(
      i_rd_addr, 2
  ) && i_add_p1 == i_rd_point && i_add_p2[3*FIELD_W-1:2*FIELD_W] == i_r_mod)));

  sched_class_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_add_valid && i_out_class |-> i_held_class != '0);

  sched_idle_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_idle |-> i_held == '0 && i_held_class == '0);

  sched_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_held == i_occupancy);

  sched_queue_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_track_wait <= QUEUE_WAIT_MAX && (!i_track_issue || i_head_addr == i_track_addr));

  sched_stream_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stream_wait <= STREAM_WAIT_MAX);

endmodule

bind bnt_msm_sched_formal bnt_msm_sched_formal_sva #(
    .FIELD_W        (FIELD_W),
    .ADDR_W         (ADDR_W),
    .QUEUE_WAIT_MAX (QUEUE_WAIT_MAX),
    .STREAM_WAIT_MAX(STREAM_WAIT_MAX)
) u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_rd_valid   (rd_valid),
    .i_rd_addr    (rd_addr),
    .i_wr_valid   (wr_valid),
    .i_wr_addr    (wr_addr),
    .i_owned      (owned_r),
    .i_add_valid  (add_valid),
    .i_add_tag    (add_tag),
    .i_add_p1     (add_p1),
    .i_add_p2     (add_p2),
    .i_rd_point   (i_rd_point),
    .i_r_mod      (R_MOD),
    .i_out_class  (out_class),
    .i_held       (held_r),
    .i_held_class (held_class_r),
    .i_occupancy  (occupancy),
    .i_idle       (idle),
    .i_track_wait (track_wait_r),
    .i_stream_wait(stream_wait_r),
    .i_track_issue(track_issue),
    .i_head_addr  ({u_dut.head.window, u_dut.head.bucket}),
    .i_track_addr (track_addr_r)
);
