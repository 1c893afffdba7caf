module bnt_cmd_queue_formal_sva
  import bnt_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] RING_BASE = 64'h1000,
    parameter int unsigned           RING_SIZE = 5
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_enable,
    input logic                  i_swr_valid,
    input logic                  i_swr_fire,
    input logic                  i_swr_owed,
    input logic [AXI_ADDR_W-1:0] i_swr_addr,
    input logic [          95:0] i_swr_data,
    input logic [RING_IDX_W-1:0] i_expect,
    input logic [RING_IDX_W-1:0] i_head,
    input logic                  i_own_code,
    input logic [           2:0] i_in_flight,
    input logic [           2:0] i_jobs,
    input logic                  i_busy,
    input logic [ JOB_SLOTS-1:0] i_running,
    input logic                  i_job_fire,
    input logic [RING_IDX_W-1:0] i_dispatch_index,
    input logic [RING_IDX_W-1:0] i_last_dispatch,
    input logic [ RING_SIZE-1:0] i_unreported,
    input logic                  i_retry,
    input logic [          95:0] i_failed_word,
    input logic                  i_held,
    input logic                  i_dfetch_valid,
    input logic                  i_dfetch_fire,
    input logic [RING_IDX_W-1:0] i_fetch_index,
    input logic [RING_IDX_W-1:0] i_fetch_expect,
    input logic                  i_kept,
    input logic                  i_kept_low,
    input logic                  i_kept_prev
);

  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);

  int unsigned running_count;
  int unsigned dispatch_distance;
  int unsigned last_distance;
  int unsigned head_distance;

  assign running_count = $countones(i_running);

  // ring distances from the oldest entry without an OKAY status
  assign dispatch_distance = (int'(i_dispatch_index) - int'(i_expect) + RING_SIZE) % RING_SIZE;
  assign last_distance = (int'(i_last_dispatch) - int'(i_expect) + RING_SIZE) % RING_SIZE;
  assign head_distance = (int'(i_head) - int'(i_expect) + RING_SIZE) % RING_SIZE;

  cmdq_order :
  assert property (@(posedge i_clk)
      i_rst_n && i_swr_fire |->
      i_swr_addr == RING_BASE + (AXI_ADDR_W'(i_expect) << DESC_SHIFT) && i_expect != i_head);

  cmdq_status :
  assert property (@(posedge i_clk)
      i_rst_n && i_swr_fire && !i_own_code |-> i_swr_data[31:8] == INDEX_W'(i_expect));

  cmdq_in_flight :
  assert property (@(posedge i_clk)
      i_rst_n |-> i_in_flight <= JOBS_IN_FLIGHT && i_jobs <= JOBS_IN_FLIGHT &&
      running_count <= JOBS_IN_FLIGHT);

  cmdq_jobs :
  assert property (@(posedge i_clk)
      i_rst_n |-> i_jobs == i_in_flight &&
      i_busy == (i_in_flight != 0 || i_swr_valid || i_swr_owed));

  cmdq_dispatch :
  assert property (@(posedge i_clk)
      i_rst_n && i_job_fire |-> dispatch_distance < head_distance &&
      !i_unreported[i_dispatch_index] &&
      (!i_unreported[i_last_dispatch] || dispatch_distance > last_distance));

  cmdq_rewrite :
  assert property (@(posedge i_clk)
      i_rst_n && i_swr_fire && i_retry |-> i_swr_data == i_failed_word);

  cmdq_held :
  assert property (@(posedge i_clk) i_rst_n && i_held |-> !i_swr_valid);

  cmdq_fetch_order :
  assert property (@(posedge i_clk)
      i_rst_n && i_dfetch_fire |-> i_fetch_index == i_fetch_expect && i_fetch_expect != i_head);

  cmdq_fetch_enable :
  assert property (@(posedge i_clk) i_rst_n && i_dfetch_valid |-> i_enable);

  cmdq_fetch_enable_past :
  assert property (@(posedge i_clk) i_rst_n && !i_enable |=> !i_dfetch_valid);

  cmdq_fetch_held :
  assert property (@(posedge i_clk) i_rst_n && i_kept && i_kept_low |-> !i_dfetch_valid);

  cmdq_fetch_quiet :
  assert property (@(posedge i_clk) i_rst_n && i_kept && i_kept_prev |-> !i_dfetch_fire);

endmodule

bind bnt_cmd_queue_formal bnt_cmd_queue_formal_sva #(
    .RING_BASE(RING_BASE),
    .RING_SIZE(RING_SIZE)
) u_sva (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_enable        (queue_enable),
    .i_swr_valid     (swr_valid),
    .i_swr_fire      (swr_fire),
    .i_swr_owed      (swr_owed_r),
    .i_swr_addr      (swr_addr),
    .i_swr_data      (swr_data),
    .i_expect        (expect_r),
    .i_head          (head_r),
    .i_own_code      (own_code),
    .i_in_flight     (in_flight_r),
    .i_jobs          (jobs),
    .i_busy          (busy),
    .i_running       (running_r),
    .i_job_fire      (job_fire),
    .i_dispatch_index(dispatch_index),
    .i_last_dispatch (last_dispatch_r),
    .i_unreported    (unreported_r),
    .i_retry         (retry_r),
    .i_failed_word   (failed_word_r),
    .i_held          (held_r),
    .i_dfetch_valid  (dfetch_valid),
    .i_dfetch_fire   (dfetch_fire),
    .i_fetch_index   (fetch_index),
    .i_fetch_expect  (fetch_expect_r),
    .i_kept          (kept),
    .i_kept_low      (kept_low_r),
    .i_kept_prev     (kept_prev_r)
);
