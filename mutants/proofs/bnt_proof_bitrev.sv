module bnt_proof_bitrev
  import bnt_pkg::*;
#(
    parameter int unsigned  LOG_ONCHIP = 4,
    parameter int unsigned  FIELD_W    = 16,
    parameter logic [255:0] MODULUS    = 256'h3001
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_start,
    input logic [  JOB_ID_W-1:0] i_slot,
    input logic [   LOG_N_W-1:0] i_log_n,
    input logic [AXI_ADDR_W-1:0] i_src,
    input logic [AXI_ADDR_W-1:0] i_dst,
    input logic                  i_check,
    input logic                  i_stop,

    output logic        o_busy,
    output logic        o_done,
    output job_status_t o_status,

    output logic      o_ld_valid,
    output dma_req_t  o_ld,
    input  logic      i_ld_ready,
    input  logic      i_ld_done_valid,
    input  dma_done_t i_ld_done,

    output logic      o_st_valid,
    output dma_req_t  o_st,
    input  logic      i_st_ready,
    input  logic      i_st_read_done,
    input  logic      i_st_done_valid,
    input  dma_done_t i_st_done
);

  // The first cycle is always a reset, because the check starts both designs from zero.
  logic started_r;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = i_rst_n && started_r;

  bnt_seq_bitrev #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS)
  ) u_bitrev (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_start(i_start),
      .i_slot(i_slot),
      .i_log_n(i_log_n),
      .i_src(i_src),
      .i_dst(i_dst),
      .i_check(i_check),
      .i_stop(i_stop),
      .o_busy(o_busy),
      .o_done(o_done),
      .o_status(o_status),
      .o_ld_valid(o_ld_valid),
      .o_ld(o_ld),
      .i_ld_ready(i_ld_ready),
      .i_ld_done_valid(i_ld_done_valid),
      .i_ld_done(i_ld_done),
      .o_st_valid(o_st_valid),
      .o_st(o_st),
      .i_st_ready(i_st_ready),
      .i_st_read_done(i_st_read_done),
      .i_st_done_valid(i_st_done_valid),
      .i_st_done(i_st_done)
  );

endmodule
