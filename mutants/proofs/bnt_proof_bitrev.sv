module bnt_proof_bitrev
  import bnt_pkg::*;
#(
    parameter int unsigned  LOG_ONCHIP = 4,
    parameter int unsigned  FIELD_W    = 16,
    parameter logic [255:0] MODULUS    = 256'h3001,
    parameter int unsigned  MAX_LOG_N  = max_log_n(MODULUS, LOG_ONCHIP)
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

  // The inputs keep the rules that the unit asserts and the sequencer and the DMA keep: a
  // pass starts with a size above LOG_ONCHIP, and every done event answers a request that was
  // accepted. The slot, the addresses and the index and address fields of the done events
  // only travel through to the outputs, so they are held at zero to keep the proof small.
  localparam int unsigned OPEN_W = 4;

  logic [OPEN_W-1:0] loads_open_r;
  logic [OPEN_W-1:0] reads_open_r;
  logic [OPEN_W-1:0] stores_open_r;
  logic [LOG_N_W-1:0] log_n;
  logic ld_done_valid;
  logic st_read_done;
  logic st_done_valid;
  dma_done_t ld_done;
  dma_done_t st_done;

  assign log_n = i_log_n > LOG_N_W'(LOG_ONCHIP) && i_log_n <= LOG_N_W'(MAX_LOG_N) ?
      i_log_n : LOG_N_W'(LOG_ONCHIP + 1);
  assign ld_done_valid = i_ld_done_valid && loads_open_r != '0;
  assign st_read_done = i_st_read_done && reads_open_r != '0;
  assign st_done_valid = i_st_done_valid && stores_open_r != '0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      loads_open_r  <= '0;
      reads_open_r  <= '0;
      stores_open_r <= '0;
    end else begin
      loads_open_r <= loads_open_r + OPEN_W'(o_ld_valid && i_ld_ready) - OPEN_W'(ld_done_valid);
      reads_open_r <= reads_open_r + OPEN_W'(o_st_valid && i_st_ready) - OPEN_W'(st_read_done);
      stores_open_r <= stores_open_r + OPEN_W'(o_st_valid && i_st_ready) - OPEN_W'(st_done_valid);
    end
  end

  always_comb begin
    ld_done = i_ld_done;
    ld_done.slot = '0;
    ld_done.status.index = '0;
    ld_done.status.err_addr = '0;
    st_done = i_st_done;
    st_done.slot = '0;
    st_done.status.index = '0;
    st_done.status.err_addr = '0;
  end

  bnt_seq_bitrev #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_bitrev (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_start(i_start),
      .i_slot('0),
      .i_log_n(log_n),
      .i_src('0),
      .i_dst('0),
      .i_check(i_check),
      .i_stop(i_stop),
      .o_busy(o_busy),
      .o_done(o_done),
      .o_status(o_status),
      .o_ld_valid(o_ld_valid),
      .o_ld(o_ld),
      .i_ld_ready(i_ld_ready),
      .i_ld_done_valid(ld_done_valid),
      .i_ld_done(ld_done),
      .o_st_valid(o_st_valid),
      .o_st(o_st),
      .i_st_ready(i_st_ready),
      .i_st_read_done(st_read_done),
      .i_st_done_valid(st_done_valid),
      .i_st_done(st_done)
  );

endmodule
