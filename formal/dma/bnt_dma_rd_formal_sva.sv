module bnt_dma_rd_formal_sva
  import bnt_pkg::*;
#(
    parameter int unsigned PROGRESS_BOUND = 6
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_ar_fire,
    input logic [       AXI_ID_W-1:0] i_arid,
    input logic [(1 << AXI_ID_W)-1:0] i_owed,
    input logic [(1 << AXI_ID_W)-1:0] i_tag_busy,
    input logic [(1 << AXI_ID_W)-1:0] i_tag_free,
    input logic                       i_desc_busy,
    input logic                       i_quiet,
    input logic                       i_done_valid
);

  dma_unique :
  assert property (@(posedge i_clk) i_rst_n && i_ar_fire |-> !i_owed[i_arid]);

  dma_free :
  assert property (@(posedge i_clk) i_rst_n |-> i_tag_free == {1'b0, ~i_tag_busy[DESC_TAG-1:0]});

  dma_desc_busy :
  assert property (@(posedge i_clk) i_rst_n |-> i_desc_busy == i_tag_busy[DESC_TAG]);

  dma_progress :
  assert property (@(posedge i_clk)
      i_rst_n && i_quiet && !i_done_valid |->
      ##[1:PROGRESS_BOUND-1] !i_quiet || i_done_valid);

endmodule

bind bnt_dma_rd_formal bnt_dma_rd_formal_sva #(
    .PROGRESS_BOUND(PROGRESS_BOUND)
) u_sva (
    .i_clk       (i_clk),
    .i_rst_n     (rst_n),
    .i_ar_fire   (ar_fire),
    .i_arid      (arid),
    .i_owed      (owed_r),
    .i_tag_busy  (tag_busy),
    .i_tag_free  (u_dut.tag_free_r),
    .i_desc_busy (u_dut.desc_busy_r),
    .i_quiet     (quiet),
    .i_done_valid(done_valid)
);
