module bnt_msm_loader_formal_sva
  import bnt_msm_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_started,
    input logic                   i_pop,
    input logic [MSM_INDEX_W-1:0] i_index,
    input logic                   i_done,
    input logic [    MSM_N_W-1:0] i_n,
    input logic [    MSM_N_W-1:0] i_popped,
    input logic [    MSM_N_W-1:0] i_issued,
    input logic [    MSM_N_W-1:0] i_queued,
    input logic                   i_bad_valid,
    input logic [MSM_INDEX_W-1:0] i_bad_index,
    input logic                   i_bad_point,
    input logic                   i_bad_scalar,
    input logic [MSM_INDEX_W-1:0] i_watch,
    input logic                   i_arrived,
    input logic                   i_error,
    input logic                   i_point_bad,
    input logic                   i_scalar_bad
);

  logic clean;

  assign clean = i_arrived && !i_error && !i_point_bad && !i_scalar_bad;

  loader_release_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop |-> i_started && MSM_N_W'(i_index) == i_popped && i_popped < i_n);

  loader_done_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> i_popped == i_n);

  loader_issued_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_started |-> 32'(i_issued) >= 32'(i_popped) + 32'(i_queued));

  loader_report_watched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_started && i_bad_valid && i_bad_index == i_watch |->
      i_arrived && !i_error && (i_point_bad || i_scalar_bad) && i_bad_point == i_point_bad &&
      i_bad_scalar == i_scalar_bad);

  loader_report_lowest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_started && i_bad_valid && i_watch < i_bad_index |-> clean);

  loader_stop_at_bad :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_started && i_pop && i_index >= i_watch |-> clean);

  loader_done_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_started && i_done && MSM_N_W'(i_watch) < i_n |-> clean);

endmodule

bind bnt_msm_loader_formal bnt_msm_loader_formal_sva u_sva (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_started   (started_r),
    .i_pop       (pop),
    .i_index     (index),
    .i_done      (done),
    .i_n         (n_r),
    .i_popped    (popped_r),
    .i_issued    (issued),
    .i_queued    (fifo_count + s1),
    .i_bad_valid (bad_valid),
    .i_bad_index (bad_index),
    .i_bad_point (bad_point),
    .i_bad_scalar(bad_scalar),
    .i_watch     (watch_r),
    .i_arrived   (arrived),
    .i_error     (error_r),
    .i_point_bad (point_bad),
    .i_scalar_bad(scalar_bad_r)
);
