module bnt_top
  import bnt_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,

    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    output logic o_irq
);

  localparam int unsigned MAX_LOG_N = max_log_n(MODULUS, LOG_ONCHIP);
  localparam int unsigned TAG_W = 2 * LOG_ONCHIP + 1;
  localparam int unsigned PORTS = 2 * LANES;

  // handshake outputs before the reset gate
  logic                                         axi_awvalid;
  logic                                         axi_wvalid;
  logic                                         axi_bready;
  logic                                         axi_arvalid;
  logic                                         axi_rready;

  // registers
  logic                                         enable;
  logic                                         csr_abort;
  logic        [AXI_ADDR_W-1:0]                 ring_base;
  logic        [RING_IDX_W-1:0]                 ring_size;
  logic        [RING_IDX_W-1:0]                 ring_head;
  logic                                         ring_reset;
  logic        [RING_IDX_W-1:0]                 ring_tail;
  logic                                         busy;
  logic        [           2:0]                 jobs;
  logic                                         complete_valid;
  logic        [          31:0]                 complete_status;
  logic        [RING_IDX_W-1:0]                 complete_index;
  logic                                         complete_irq;
  logic                                         qerr_valid;
  logic                                         qerr_channel;
  logic        [           1:0]                 qerr_resp;
  logic        [RING_IDX_W-1:0]                 qerr_index;
  logic        [AXI_ADDR_W-1:0]                 qerr_addr;
  logic        [           2:0]                 lane_ops;
  logic        [           2:0]                 scale_ops;
  logic                                         ar_stall;
  logic                                         r_stall;
  logic                                         aw_stall;
  logic                                         w_stall;
  logic                                         b_stall;

  // descriptor fetch and status write
  logic                                         dfetch_valid;
  logic        [AXI_ADDR_W-1:0]                 dfetch_addr;
  logic                                         dfetch_ready;
  logic                                         desc_valid;
  logic        [AXI_DATA_W-1:0]                 desc_data;
  logic                                         desc_last;
  logic        [           1:0]                 desc_resp;
  logic                                         swr_valid;
  logic        [AXI_ADDR_W-1:0]                 swr_addr;
  logic        [          95:0]                 swr_data;
  logic                                         swr_ready;
  logic                                         swr_done_valid;
  logic        [           1:0]                 swr_done_resp;

  // jobs
  logic                                         job_valid;
  job_t                                         job;
  logic                                         job_ready;
  logic                                         seq_abort;
  logic                                         result_valid;
  logic        [  JOB_ID_W-1:0]                 result_slot;
  job_status_t                                  result;

  // sequencer requests
  logic                                         tw_req_valid;
  tw_req_t                                      tw_req;
  logic                                         tw_req_ready;
  logic                                         tw_done_valid;
  logic        [  JOB_ID_W-1:0]                 tw_done_slot;
  logic                                         tw_done_bad_root;
  logic                                         tw_cancel;
  logic                                         factor_ready;
  logic                                         factor_used;
  logic                                         ld_valid;
  dma_req_t                                     ld;
  logic                                         ld_ready;
  logic                                         ld_done_valid;
  dma_done_t                                    ld_done;
  logic                                         cmp_valid;
  cmp_req_t                                     cmp;
  logic                                         cmp_ready;
  logic                                         cmp_done;
  logic                                         st_valid;
  dma_req_t                                     st;
  logic                                         st_ready;
  logic                                         st_read_done;
  logic                                         st_done_valid;
  dma_done_t                                    st_done;
  logic                                         rd_err_valid;
  logic        [  JOB_ID_W-1:0]                 rd_err_slot;
  logic                                         rd_err_first;
  logic                                         wr_err_valid;
  logic        [  JOB_ID_W-1:0]                 wr_err_slot;
  logic                                         wr_err_first;

  // scratchpad and twiddle ports
  logic                                         sp_wr_valid;
  logic                                         sp_wr_buf;
  logic        [           1:0][LOG_ONCHIP-1:0] sp_wr_addr;
  logic        [           1:0][   FIELD_W-1:0] sp_wr_data;
  logic                                         sp_rd_valid;
  logic                                         sp_rd_buf;
  logic        [           1:0][LOG_ONCHIP-1:0] sp_rd_addr;
  logic        [           1:0][   FIELD_W-1:0] sp_rd_data;
  logic                                         tw_wr_valid;
  logic                                         tw_wr_buf;
  logic        [           1:0][LOG_ONCHIP-1:0] tw_wr_addr;
  logic        [           1:0][   FIELD_W-1:0] tw_wr_data;
  logic                                         cmp_buf;
  logic        [     PORTS-1:0]                 crd_valid;
  logic        [     PORTS-1:0][LOG_ONCHIP-1:0] crd_addr;
  logic        [     PORTS-1:0][   FIELD_W-1:0] crd_data;
  logic        [     PORTS-1:0]                 cwr_valid;
  logic        [     PORTS-1:0][LOG_ONCHIP-1:0] cwr_addr;
  logic        [     PORTS-1:0][   FIELD_W-1:0] cwr_data;
  logic        [     LANES-1:0]                 twr_valid;
  logic                                         twr_buf;
  logic        [     LANES-1:0][LOG_ONCHIP-1:0] twr_addr;
  logic        [     LANES-1:0][   FIELD_W-1:0] twr_data;

  // lanes
  logic        [     LANES-1:0]                 lane_in_valid;
  lane_mode_e                                   lane_mode;
  logic        [     LANES-1:0][   FIELD_W-1:0] lane_in_a;
  logic        [     LANES-1:0][   FIELD_W-1:0] lane_in_b;
  logic        [     LANES-1:0][   FIELD_W-1:0] lane_in_w;
  logic        [     LANES-1:0][     TAG_W-1:0] lane_in_tag;
  logic        [     LANES-1:0]                 lane_out_valid;
  logic        [     LANES-1:0][   FIELD_W-1:0] lane_out_a;
  logic        [     LANES-1:0][   FIELD_W-1:0] lane_out_b;
  logic        [     LANES-1:0][     TAG_W-1:0] lane_out_tag;

  bnt_csr #(
      .LANES(LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_csr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .o_prdata(o_prdata),
      .o_pready(o_pready),
      .o_pslverr(o_pslverr),
      .o_enable(enable),
      .o_abort(csr_abort),
      .o_ring_base(ring_base),
      .o_ring_size(ring_size),
      .o_ring_head(ring_head),
      .o_ring_reset(ring_reset),
      .i_ring_tail(ring_tail),
      .i_busy(busy),
      .i_jobs(jobs),
      .i_complete_valid(complete_valid),
      .i_complete_status(complete_status),
      .i_complete_index(complete_index),
      .i_complete_irq(complete_irq),
      .i_qerr_valid(qerr_valid),
      .i_qerr_channel(qerr_channel),
      .i_qerr_resp(qerr_resp),
      .i_qerr_index(qerr_index),
      .i_qerr_addr(qerr_addr),
      .i_lane_ops(lane_ops),
      .i_scale_ops(scale_ops),
      .i_ar_stall(ar_stall),
      .i_r_stall(r_stall),
      .i_aw_stall(aw_stall),
      .i_w_stall(w_stall),
      .i_b_stall(b_stall),
      .o_irq(o_irq)
  );

  bnt_cmd_queue #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_cmd_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_enable(enable),
      .i_abort(csr_abort),
      .i_ring_reset(ring_reset),
      .i_ring_base(ring_base),
      .i_ring_size(ring_size),
      .i_ring_head(ring_head),
      .o_ring_tail(ring_tail),
      .o_busy(busy),
      .o_jobs(jobs),
      .o_complete_valid(complete_valid),
      .o_complete_status(complete_status),
      .o_complete_index(complete_index),
      .o_complete_irq(complete_irq),
      .o_qerr_valid(qerr_valid),
      .o_qerr_channel(qerr_channel),
      .o_qerr_resp(qerr_resp),
      .o_qerr_index(qerr_index),
      .o_qerr_addr(qerr_addr),
      .o_dfetch_valid(dfetch_valid),
      .o_dfetch_addr(dfetch_addr),
      .i_dfetch_ready(dfetch_ready),
      .i_desc_valid(desc_valid),
      .i_desc_data(desc_data),
      .i_desc_last(desc_last),
      .i_desc_resp(desc_resp),
      .o_job_valid(job_valid),
      .o_job(job),
      .i_job_ready(job_ready),
      .o_abort(seq_abort),
      .i_result_valid(result_valid),
      .i_result_slot(result_slot),
      .i_result(result),
      .o_swr_valid(swr_valid),
      .o_swr_addr(swr_addr),
      .o_swr_data(swr_data),
      .i_swr_ready(swr_ready),
      .i_swr_done_valid(swr_done_valid),
      .i_swr_done_resp(swr_done_resp)
  );

  bnt_seq #(
      .LANES(LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS)
  ) u_seq (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_job_valid(job_valid),
      .i_job(job),
      .o_job_ready(job_ready),
      .i_abort(seq_abort),
      .o_result_valid(result_valid),
      .o_result_slot(result_slot),
      .o_result(result),
      .o_tw_req_valid(tw_req_valid),
      .o_tw_req(tw_req),
      .i_tw_req_ready(tw_req_ready),
      .o_tw_cancel(tw_cancel),
      .i_tw_done_valid(tw_done_valid),
      .i_tw_done_slot(tw_done_slot),
      .i_tw_done_bad_root(tw_done_bad_root),
      .o_ld_valid(ld_valid),
      .o_ld(ld),
      .i_ld_ready(ld_ready),
      .i_ld_done_valid(ld_done_valid),
      .i_ld_done(ld_done),
      .o_cmp_valid(cmp_valid),
      .o_cmp(cmp),
      .i_cmp_ready(cmp_ready),
      .i_cmp_done(cmp_done),
      .o_st_valid(st_valid),
      .o_st(st),
      .i_st_ready(st_ready),
      .i_st_read_done(st_read_done),
      .i_st_done_valid(st_done_valid),
      .i_st_done(st_done),
      .i_rd_err_valid(rd_err_valid),
      .i_rd_err_slot(rd_err_slot),
      .o_rd_err_first(rd_err_first),
      .i_wr_err_valid(wr_err_valid),
      .i_wr_err_slot(wr_err_slot),
      .o_wr_err_first(wr_err_first)
  );

  bnt_dma_rd #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS)
  ) u_dma_rd (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_axi_arid(o_axi_arid),
      .o_axi_araddr(o_axi_araddr),
      .o_axi_arlen(o_axi_arlen),
      .o_axi_arsize(o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid(i_axi_rid),
      .i_axi_rdata(i_axi_rdata),
      .i_axi_rresp(i_axi_rresp),
      .i_axi_rlast(i_axi_rlast),
      .i_axi_rvalid(i_axi_rvalid),
      .o_axi_rready(axi_rready),
      .i_dfetch_valid(dfetch_valid),
      .i_dfetch_addr(dfetch_addr),
      .o_dfetch_ready(dfetch_ready),
      .o_desc_valid(desc_valid),
      .o_desc_data(desc_data),
      .o_desc_last(desc_last),
      .o_desc_resp(desc_resp),
      .i_ld_valid(ld_valid),
      .i_ld(ld),
      .o_ld_ready(ld_ready),
      .o_ld_done_valid(ld_done_valid),
      .o_ld_done(ld_done),
      .o_err_valid(rd_err_valid),
      .o_err_slot(rd_err_slot),
      .i_err_first(rd_err_first),
      .o_sp_wr_valid(sp_wr_valid),
      .o_sp_wr_buf(sp_wr_buf),
      .o_sp_wr_addr(sp_wr_addr),
      .o_sp_wr_data(sp_wr_data),
      .o_tw_wr_valid(tw_wr_valid),
      .o_tw_wr_buf(tw_wr_buf),
      .o_tw_wr_addr(tw_wr_addr),
      .o_tw_wr_data(tw_wr_data)
  );

  bnt_dma_wr #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W)
  ) u_dma_wr (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_axi_awid(o_axi_awid),
      .o_axi_awaddr(o_axi_awaddr),
      .o_axi_awlen(o_axi_awlen),
      .o_axi_awsize(o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata(o_axi_wdata),
      .o_axi_wstrb(o_axi_wstrb),
      .o_axi_wlast(o_axi_wlast),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(i_axi_wready),
      .i_axi_bid(i_axi_bid),
      .i_axi_bresp(i_axi_bresp),
      .i_axi_bvalid(i_axi_bvalid),
      .o_axi_bready(axi_bready),
      .i_st_valid(st_valid),
      .i_st(st),
      .o_st_ready(st_ready),
      .o_st_read_done(st_read_done),
      .o_st_done_valid(st_done_valid),
      .o_st_done(st_done),
      .o_err_valid(wr_err_valid),
      .o_err_slot(wr_err_slot),
      .i_err_first(wr_err_first),
      .o_sp_rd_valid(sp_rd_valid),
      .o_sp_rd_buf(sp_rd_buf),
      .o_sp_rd_addr(sp_rd_addr),
      .i_sp_rd_data(sp_rd_data),
      .i_swr_valid(swr_valid),
      .i_swr_addr(swr_addr),
      .i_swr_data(swr_data),
      .o_swr_ready(swr_ready),
      .o_swr_done_valid(swr_done_valid),
      .o_swr_done_resp(swr_done_resp)
  );

  bnt_spad #(
      .LANES(LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W)
  ) u_spad (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmp_buf(cmp_buf),
      .i_crd_valid(crd_valid),
      .i_crd_addr(crd_addr),
      .o_crd_data(crd_data),
      .i_cwr_valid(cwr_valid),
      .i_cwr_addr(cwr_addr),
      .i_cwr_data(cwr_data),
      .i_dwr_valid(sp_wr_valid),
      .i_dwr_buf(sp_wr_buf),
      .i_dwr_addr(sp_wr_addr),
      .i_dwr_data(sp_wr_data),
      .i_drd_valid(sp_rd_valid),
      .i_drd_buf(sp_rd_buf),
      .i_drd_addr(sp_rd_addr),
      .o_drd_data(sp_rd_data)
  );

  bnt_agen #(
      .LANES(LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W)
  ) u_agen (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_cmp_valid(cmp_valid),
      .i_cmp(cmp),
      .o_cmp_ready(cmp_ready),
      .o_cmp_done(cmp_done),
      .o_cmp_buf(cmp_buf),
      .o_crd_valid(crd_valid),
      .o_crd_addr(crd_addr),
      .i_crd_data(crd_data),
      .o_cwr_valid(cwr_valid),
      .o_cwr_addr(cwr_addr),
      .o_cwr_data(cwr_data),
      .o_twr_valid(twr_valid),
      .o_twr_buf(twr_buf),
      .o_twr_addr(twr_addr),
      .i_twr_data(twr_data),
      .o_lane_valid(lane_in_valid),
      .o_lane_mode(lane_mode),
      .o_lane_a(lane_in_a),
      .o_lane_b(lane_in_b),
      .o_lane_w(lane_in_w),
      .o_lane_tag(lane_in_tag),
      .i_lane_valid(lane_out_valid),
      .i_lane_a(lane_out_a),
      .i_lane_b(lane_out_b),
      .i_lane_tag(lane_out_tag),
      .o_lane_ops(lane_ops),
      .o_scale_ops(scale_ops),
      .i_factor_ready(factor_ready),
      .o_factor_used(factor_used)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bnt_lane #(
        .FIELD_W(FIELD_W),
        .MODULUS(MODULUS),
        .TAG_W  (TAG_W)
    ) u_lane (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(lane_in_valid[lane]),
        .i_mode(lane_mode),
        .i_a(lane_in_a[lane]),
        .i_b(lane_in_b[lane]),
        .i_w(lane_in_w[lane]),
        .i_tag(lane_in_tag[lane]),
        .o_valid(lane_out_valid[lane]),
        .o_a(lane_out_a[lane]),
        .o_b(lane_out_b[lane]),
        .o_tag(lane_out_tag[lane])
    );
  end

  bnt_twiddle #(
      .LANES(LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS)
  ) u_twiddle (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_req_valid(tw_req_valid),
      .i_req(tw_req),
      .o_req_ready(tw_req_ready),
      .o_done_valid(tw_done_valid),
      .o_done_slot(tw_done_slot),
      .o_done_bad_root(tw_done_bad_root),
      .o_factor_ready(factor_ready),
      .i_factor_used(factor_used),
      .i_cancel(tw_cancel),
      .i_rd_valid(twr_valid),
      .i_rd_buf(twr_buf),
      .i_rd_addr(twr_addr),
      .o_rd_data(twr_data),
      .i_dwr_valid(tw_wr_valid),
      .i_dwr_buf(tw_wr_buf),
      .i_dwr_addr(tw_wr_addr),
      .i_dwr_data(tw_wr_data)
  );

  // gate the handshakes with reset because the registers behind them start unknown
  assign o_axi_awvalid = axi_awvalid && i_rst_n;
  assign o_axi_wvalid = axi_wvalid && i_rst_n;
  assign o_axi_bready = axi_bready && i_rst_n;
  assign o_axi_arvalid = axi_arvalid && i_rst_n;
  assign o_axi_rready = axi_rready && i_rst_n;

  // axi stalls at the ports
  assign ar_stall = o_axi_arvalid && !i_axi_arready;
  assign r_stall = i_axi_rvalid && !o_axi_rready;
  assign aw_stall = o_axi_awvalid && !i_axi_awready;
  assign w_stall = o_axi_wvalid && !i_axi_wready;
  assign b_stall = i_axi_bvalid && !o_axi_bready;

  // assertions
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready && !o_irq && !o_axi_arvalid &&
      !o_axi_awvalid && !o_axi_wvalid && !o_axi_rready && !o_axi_bready);

endmodule
