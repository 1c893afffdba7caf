module bnt_cmd_queue_formal_sva
  import bnt_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] RING_BASE = 64'h1000
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_swr_fire,
    input logic [AXI_ADDR_W-1:0] i_swr_addr,
    input logic [          95:0] i_swr_data,
    input logic [RING_IDX_W-1:0] i_expect,
    input logic [RING_IDX_W-1:0] i_head,
    input logic                  i_own_code,
    input logic [           2:0] i_in_flight,
    input logic [           2:0] i_jobs,
    input logic [ JOB_SLOTS-1:0] i_running
);

  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);

  int unsigned running_count;

  assign running_count = $countones(i_running);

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

endmodule

bind bnt_cmd_queue_formal bnt_cmd_queue_formal_sva #(
    .RING_BASE(RING_BASE)
) u_sva (
    .i_clk      (i_clk),
    .i_rst_n    (rst_n),
    .i_swr_fire (swr_fire),
    .i_swr_addr (swr_addr),
    .i_swr_data (swr_data),
    .i_expect   (expect_r),
    .i_head     (head_r),
    .i_own_code (own_code),
    .i_in_flight(in_flight_r),
    .i_jobs     (jobs),
    .i_running  (running_r)
);
