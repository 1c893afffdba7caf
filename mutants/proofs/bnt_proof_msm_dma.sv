module bnt_proof_msm_dma
  import bnt_pkg::*;
  import bnt_dma_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 64
) (
    input logic i_clk,
    input logic i_rst_n,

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

    input  logic                  i_desc_valid,
    output logic                  o_desc_ready,
    input  logic [AXI_ADDR_W-1:0] i_desc_addr,
    output logic                  o_desc_rvalid,
    output logic [AXI_DATA_W-1:0] o_desc_data,
    output logic [           1:0] o_desc_resp,

    input  logic        i_chunk_valid,
    output logic        o_chunk_ready,
    input  chunk_req_t  i_chunk,
    output logic        o_beat_valid,
    output chunk_beat_t o_beat,

    input  logic                  i_result_valid,
    output logic                  o_result_ready,
    input  logic [AXI_ADDR_W-1:0] i_result_addr,
    input  logic [ 3*FIELD_W-1:0] i_result,
    output logic                  o_result_done,
    output logic [           1:0] o_result_resp,

    input  logic                  i_status_valid,
    output logic                  o_status_ready,
    input  logic [AXI_ADDR_W-1:0] i_status_addr,
    input  logic [AXI_DATA_W-1:0] i_status_data,
    output logic                  o_status_done,
    output logic [           1:0] o_status_resp,

    output logic       o_error_valid,
    output axi_error_t o_error,
    output logic       o_reads_idle,
    output logic       o_writes_idle
);

  // A write response arrives only for the burst in flight, once its address and data have
  // left, as the unit asserts (a_b_expected). The response is masked here by the outputs
  // that show that state, so no response reaches the unit without a write.
  logic axi_bvalid;

  assign axi_bvalid = i_axi_bvalid && !o_writes_idle && !o_axi_awvalid && !o_axi_wvalid;

  bnt_msm_dma #(
      .FIELD_W(FIELD_W)
  ) u_dma (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .i_axi_bvalid  (axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .o_axi_arid    (o_axi_arid),
      .o_axi_araddr  (o_axi_araddr),
      .o_axi_arlen   (o_axi_arlen),
      .o_axi_arsize  (o_axi_arsize),
      .o_axi_arburst (o_axi_arburst),
      .o_axi_arvalid (o_axi_arvalid),
      .i_axi_arready (i_axi_arready),
      .i_axi_rid     (i_axi_rid),
      .i_axi_rdata   (i_axi_rdata),
      .i_axi_rresp   (i_axi_rresp),
      .i_axi_rlast   (i_axi_rlast),
      .i_axi_rvalid  (i_axi_rvalid),
      .o_axi_rready  (o_axi_rready),
      .i_desc_valid  (i_desc_valid),
      .o_desc_ready  (o_desc_ready),
      .i_desc_addr   (i_desc_addr),
      .o_desc_rvalid (o_desc_rvalid),
      .o_desc_data   (o_desc_data),
      .o_desc_resp   (o_desc_resp),
      .i_chunk_valid (i_chunk_valid),
      .o_chunk_ready (o_chunk_ready),
      .i_chunk       (i_chunk),
      .o_beat_valid  (o_beat_valid),
      .o_beat        (o_beat),
      .i_result_valid(i_result_valid),
      .o_result_ready(o_result_ready),
      .i_result_addr (i_result_addr),
      .i_result      (i_result),
      .o_result_done (o_result_done),
      .o_result_resp (o_result_resp),
      .i_status_valid(i_status_valid),
      .o_status_ready(o_status_ready),
      .i_status_addr (i_status_addr),
      .i_status_data (i_status_data),
      .o_status_done (o_status_done),
      .o_status_resp (o_status_resp),
      .o_error_valid (o_error_valid),
      .o_error       (o_error),
      .o_reads_idle  (o_reads_idle),
      .o_writes_idle (o_writes_idle)
  );

endmodule
