module bnt_seq_formal_sva
  import bnt_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_ld_fire,
    input dma_req_t                     i_ld,
    input logic                         i_tw_fire,
    input tw_req_t                      i_tw_req,
    input logic                         i_cmp_fire,
    input cmp_req_t                     i_cmp,
    input logic                         i_st_fire,
    input dma_req_t                     i_st,
    input logic     [1:0]               i_sp_held,
    input logic     [1:0][JOB_ID_W-1:0] i_sp_owner,
    input logic     [1:0]               i_tw_held,
    input logic     [1:0][JOB_ID_W-1:0] i_tw_owner
);

  seq_sp_take :
  assert property (@(posedge i_clk)
      i_rst_n && i_ld_fire && !i_ld.to_twiddle |-> !i_sp_held[i_ld.buf_sel]);

  seq_sp_compute :
  assert property (@(posedge i_clk)
      i_rst_n && i_cmp_fire |->
      i_sp_held[i_cmp.buf_sel] && i_sp_owner[i_cmp.buf_sel] == i_cmp.slot);

  seq_sp_store :
  assert property (@(posedge i_clk)
      i_rst_n && i_st_fire |-> i_sp_held[i_st.buf_sel] && i_sp_owner[i_st.buf_sel] == i_st.slot);

  seq_tw_take :
  assert property (@(posedge i_clk)
      i_rst_n && i_tw_fire |-> !i_tw_held[i_tw_req.stage_buf] &&
      (!i_tw_req.factor_en || !i_tw_held[i_tw_req.factor_buf]));

  seq_tw_load :
  assert property (@(posedge i_clk)
      i_rst_n && i_ld_fire && i_ld.to_twiddle |-> !i_tw_held[i_ld.buf_sel]);

  seq_tw_stages :
  assert property (@(posedge i_clk)
      i_rst_n && i_cmp_fire && !i_cmp.skip_stages |->
      i_tw_held[i_cmp.stage_buf] && i_tw_owner[i_cmp.stage_buf] == i_cmp.slot);

  seq_tw_factors :
  assert property (@(posedge i_clk)
      i_rst_n && i_cmp_fire && i_cmp.scale_table |->
      i_tw_held[i_cmp.factor_buf] && i_tw_owner[i_cmp.factor_buf] == i_cmp.slot);

endmodule

bind bnt_seq_formal bnt_seq_formal_sva u_sva (
    .i_clk     (i_clk),
    .i_rst_n   (rst_n),
    .i_ld_fire (ld_fire),
    .i_ld      (ld),
    .i_tw_fire (tw_fire),
    .i_tw_req  (tw_req),
    .i_cmp_fire(cmp_fire),
    .i_cmp     (cmp),
    .i_st_fire (st_fire),
    .i_st      (st),
    .i_sp_held (sp_held_r),
    .i_sp_owner(sp_owner_r),
    .i_tw_held (tw_held_r),
    .i_tw_owner(tw_owner_r)
);
