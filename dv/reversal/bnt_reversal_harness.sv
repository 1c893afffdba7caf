module bnt_reversal_harness
  import bnt_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 8,
    parameter int unsigned FIELD_W = 32,
    parameter logic [255:0] MODULUS = 256'h7f000001
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  bnt_tb_pkg::cycle_t                  i_cycle,
    input  logic                                i_start,
    input  logic               [  JOB_ID_W-1:0] i_slot,
    input  logic               [   LOG_N_W-1:0] i_log_n,
    input  logic               [AXI_ADDR_W-1:0] i_src,
    input  logic               [AXI_ADDR_W-1:0] i_dst,
    input  logic                                i_check,
    input  logic                                i_stop,
    output logic                                o_busy,
    output logic                                o_done,
    output job_status_t                         o_status,
    output logic                                o_ld_valid,
    output logic                                o_ld_done_valid,
    output logic                                o_st_valid,
    output logic                                o_st_done_valid
);

  // load and store requests
  dma_req_t ld;
  logic ld_ready;
  dma_done_t ld_done;
  dma_req_t st;
  logic st_ready;
  logic st_read_done;
  dma_done_t st_done;
  logic rd_err_valid;
  logic [JOB_ID_W-1:0] rd_err_slot;
  logic rd_err_first;
  logic wr_err_valid;
  logic [JOB_ID_W-1:0] wr_err_slot;
  logic wr_err_first;

  // scratchpad ports
  logic sp_wr_valid;
  logic sp_wr_buf;
  logic [1:0][LOG_ONCHIP-1:0] sp_wr_addr;
  logic [1:0][FIELD_W-1:0] sp_wr_data;
  logic sp_rd_valid;
  logic sp_rd_buf;
  logic [1:0][LOG_ONCHIP-1:0] sp_rd_addr;
  logic [1:0][FIELD_W-1:0] sp_rd_data;
  logic [1:0][FIELD_W-1:0] crd_data;

  // bus
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  // unused side ports
  logic dfetch_ready;
  logic desc_valid;
  logic [AXI_DATA_W-1:0] desc_data;
  logic desc_last;
  logic [1:0] desc_resp;
  logic tw_wr_valid;
  logic tw_wr_buf;
  logic [1:0][LOG_ONCHIP-1:0] tw_wr_addr;
  logic [1:0][FIELD_W-1:0] tw_wr_data;
  logic swr_ready;
  logic swr_done_valid;
  logic [1:0] swr_done_resp;

  bnt_seq_bitrev #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_bitrev (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (i_start),
      .i_slot         (i_slot),
      .i_log_n        (i_log_n),
      .i_src          (i_src),
      .i_dst          (i_dst),
      .i_check        (i_check),
      .i_stop         (i_stop),
      .o_busy         (o_busy),
      .o_done         (o_done),
      .o_status       (o_status),
      .o_ld_valid     (o_ld_valid),
      .o_ld           (ld),
      .i_ld_ready     (ld_ready),
      .i_ld_done_valid(o_ld_done_valid),
      .i_ld_done      (ld_done),
      .o_st_valid     (o_st_valid),
      .o_st           (st),
      .i_st_ready     (st_ready),
      .i_st_read_done (st_read_done),
      .i_st_done_valid(o_st_done_valid),
      .i_st_done      (st_done)
  );

  bnt_seq_first_error u_first_error (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_start_slot  (i_slot),
      .i_rd_err_valid(rd_err_valid),
      .i_rd_err_slot (rd_err_slot),
      .o_rd_err_first(rd_err_first),
      .i_wr_err_valid(wr_err_valid),
      .i_wr_err_slot (wr_err_slot),
      .o_wr_err_first(wr_err_first)
  );

  bnt_dma_rd #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_dma_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (arready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .i_dfetch_valid (1'b0),
      .i_dfetch_addr  ('0),
      .o_dfetch_ready (dfetch_ready),
      .o_desc_valid   (desc_valid),
      .o_desc_data    (desc_data),
      .o_desc_last    (desc_last),
      .o_desc_resp    (desc_resp),
      .i_ld_valid     (o_ld_valid),
      .i_ld           (ld),
      .o_ld_ready     (ld_ready),
      .o_ld_done_valid(o_ld_done_valid),
      .o_ld_done      (ld_done),
      .o_err_valid    (rd_err_valid),
      .o_err_slot     (rd_err_slot),
      .i_err_first    (rd_err_first),
      .o_sp_wr_valid  (sp_wr_valid),
      .o_sp_wr_buf    (sp_wr_buf),
      .o_sp_wr_addr   (sp_wr_addr),
      .o_sp_wr_data   (sp_wr_data),
      .o_tw_wr_valid  (tw_wr_valid),
      .o_tw_wr_buf    (tw_wr_buf),
      .o_tw_wr_addr   (tw_wr_addr),
      .o_tw_wr_data   (tw_wr_data)
  );

  bnt_dma_wr #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_dma_wr (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_axi_awid      (awid),
      .o_axi_awaddr    (awaddr),
      .o_axi_awlen     (awlen),
      .o_axi_awsize    (awsize),
      .o_axi_awburst   (awburst),
      .o_axi_awvalid   (awvalid),
      .i_axi_awready   (awready),
      .o_axi_wdata     (wdata),
      .o_axi_wstrb     (wstrb),
      .o_axi_wlast     (wlast),
      .o_axi_wvalid    (wvalid),
      .i_axi_wready    (wready),
      .i_axi_bid       (bid),
      .i_axi_bresp     (bresp),
      .i_axi_bvalid    (bvalid),
      .o_axi_bready    (bready),
      .i_st_valid      (o_st_valid),
      .i_st            (st),
      .o_st_ready      (st_ready),
      .o_st_read_done  (st_read_done),
      .o_st_done_valid (o_st_done_valid),
      .o_st_done       (st_done),
      .o_err_valid     (wr_err_valid),
      .o_err_slot      (wr_err_slot),
      .i_err_first     (wr_err_first),
      .o_sp_rd_valid   (sp_rd_valid),
      .o_sp_rd_buf     (sp_rd_buf),
      .o_sp_rd_addr    (sp_rd_addr),
      .i_sp_rd_data    (sp_rd_data),
      .i_swr_valid     (1'b0),
      .i_swr_addr      ('0),
      .i_swr_data      ('0),
      .o_swr_ready     (swr_ready),
      .o_swr_done_valid(swr_done_valid),
      .o_swr_done_resp (swr_done_resp)
  );

  bnt_spad #(
      .LANES     (1),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_spad (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cmp_buf  (1'b0),
      .i_crd_valid('0),
      .i_crd_addr ('0),
      .o_crd_data (crd_data),
      .i_cwr_valid('0),
      .i_cwr_addr ('0),
      .i_cwr_data ('0),
      .i_dwr_valid(sp_wr_valid),
      .i_dwr_buf  (sp_wr_buf),
      .i_dwr_addr (sp_wr_addr),
      .i_dwr_data (sp_wr_data),
      .i_drd_valid(sp_rd_valid),
      .i_drd_buf  (sp_rd_buf),
      .i_drd_addr (sp_rd_addr),
      .o_drd_data (sp_rd_data)
  );

  bnt_axi_mem u_mem (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cycle      (i_cycle),
      .i_axi_awid   (awid),
      .i_axi_awaddr (awaddr),
      .i_axi_awlen  (awlen),
      .i_axi_awsize (awsize),
      .i_axi_awburst(awburst),
      .i_axi_awvalid(awvalid),
      .o_axi_awready(awready),
      .i_axi_wdata  (wdata),
      .i_axi_wstrb  (wstrb),
      .i_axi_wlast  (wlast),
      .i_axi_wvalid (wvalid),
      .o_axi_wready (wready),
      .o_axi_bid    (bid),
      .o_axi_bresp  (bresp),
      .o_axi_bvalid (bvalid),
      .i_axi_bready (bready),
      .i_axi_arid   (arid),
      .i_axi_araddr (araddr),
      .i_axi_arlen  (arlen),
      .i_axi_arsize (arsize),
      .i_axi_arburst(arburst),
      .i_axi_arvalid(arvalid),
      .o_axi_arready(arready),
      .o_axi_rid    (rid),
      .o_axi_rdata  (rdata),
      .o_axi_rresp  (rresp),
      .o_axi_rlast  (rlast),
      .o_axi_rvalid (rvalid),
      .i_axi_rready (rready)
  );

  // bursts at the ports
  int unsigned ar_count = 0;
  int unsigned aw_count = 0;

  always @(posedge i_clk) begin
    if (arvalid && arready) ar_count++;
    if (awvalid && awready) aw_count++;
  end

  // first error response of a job as seen at the ports, a read ahead of a write in one cycle
  logic [AXI_ADDR_W-1:0] ar_addr_by_id[1 << AXI_ID_W];
  logic [AXI_ADDR_W-1:0] aw_addr_queue[$];
  bit port_error_seen;
  job_status_t port_error;
  int unsigned port_errors;

  always @(posedge i_clk) begin
    if (arvalid && arready) ar_addr_by_id[arid] = araddr;
    if (awvalid && awready) aw_addr_queue.push_back(awaddr);
    if (rvalid && rready && rresp[1]) begin
      port_errors++;
      if (!port_error_seen) begin
        port_error_seen = 1'b1;
        port_error = '0;
        port_error.code = ST_AXI_ERROR;
        port_error.axi_resp = rresp;
        port_error.err_addr = ar_addr_by_id[rid];
      end
    end
    if (bvalid && bready) begin
      if (bresp[1]) begin
        port_errors++;
        if (!port_error_seen) begin
          port_error_seen = 1'b1;
          port_error = '0;
          port_error.code = ST_AXI_ERROR;
          port_error.axi_write = 1'b1;
          port_error.axi_resp = bresp;
          port_error.err_addr = aw_addr_queue[0];
        end
      end
      void'(aw_addr_queue.pop_front());
    end
  end

  function automatic bit bus_busy();
    return u_mem.read_bursts.size() != 0 || u_mem.write_addrs.size() != 0 ||
        u_mem.write_resps.size() != 0 || u_mem.write_beats.size() != 0 || bvalid;
  endfunction

  function automatic void clear_port_errors();
    port_error_seen = 1'b0;
    port_errors = 0;
  endfunction

endmodule
