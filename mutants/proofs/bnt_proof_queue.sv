module bnt_proof_queue
  import bnt_pkg::*;
#(
    parameter int unsigned  LANES      = 1,
    parameter int unsigned  LOG_ONCHIP = 4,
    parameter int unsigned  FIELD_W    = 16,
    parameter logic [255:0] MODULUS    = 256'h3001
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
    output logic                  o_irq,

    input logic [2:0] i_lane_ops,
    input logic [2:0] i_scale_ops,
    input logic       i_ar_stall,
    input logic       i_r_stall,
    input logic       i_aw_stall,
    input logic       i_w_stall,
    input logic       i_b_stall,

    output logic                  o_dfetch_valid,
    output logic [AXI_ADDR_W-1:0] o_dfetch_addr,
    input  logic                  i_dfetch_ready,
    input  logic                  i_desc_valid,
    input  logic [AXI_DATA_W-1:0] i_desc_data,
    input  logic                  i_desc_last,
    input  logic [           1:0] i_desc_resp,

    output logic o_job_valid,
    output job_t o_job,
    input  logic i_job_ready,
    output logic o_abort,

    input logic                       i_result_valid,
    input logic        [JOB_ID_W-1:0] i_result_slot,
    input job_status_t                i_result,

    output logic                  o_swr_valid,
    output logic [AXI_ADDR_W-1:0] o_swr_addr,
    output logic [          95:0] o_swr_data,
    input  logic                  i_swr_ready,
    input  logic                  i_swr_done_valid,
    input  logic [           1:0] i_swr_done_resp
);

  localparam int unsigned MAX_LOG_N = max_log_n(MODULUS, LOG_ONCHIP);

  // The first cycle is always a reset, because the check starts both designs from zero.
  logic started_r;
  logic rst_n;

  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = i_rst_n && started_r;

  // The inputs from the read DMA, the sequencer and the write DMA keep the rules that those
  // units assert: descriptor beats follow an accepted fetch, a result names a job that was
  // handed over and has no result yet, and a status write done follows an accepted status
  // write. Free inputs would complete jobs that were never fetched and move RING_TAIL.
  logic fetch_open_r;
  logic status_open_r;
  logic [JOB_SLOTS-1:0] running_r;
  logic desc_valid;
  logic result_valid;
  logic swr_done_valid;

  // Descriptors carry their control field alone, with addresses, root and generator at zero,
  // and APB write data its three lowest bits, so the ring base stays 0 and RING_SIZE and
  // RING_HEAD stay below 8. This keeps the descriptor, address and upper index bits out of
  // the proof, which did not end with them.
  localparam int unsigned DESC_CTRL_W = 10;
  localparam int unsigned PWDATA_W = 3;

  logic [AXI_DATA_W-1:0] desc_data;
  logic [APB_DATA_W-1:0] pwdata;

  assign desc_data = AXI_DATA_W'(i_desc_data[DESC_CTRL_W-1:0]);
  assign pwdata = APB_DATA_W'(i_pwdata[PWDATA_W-1:0]);
  assign desc_valid = i_desc_valid && fetch_open_r;
  assign result_valid = i_result_valid && running_r[i_result_slot];
  assign swr_done_valid = i_swr_done_valid && status_open_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      fetch_open_r <= 1'b0;
      status_open_r <= 1'b0;
      running_r <= '0;
    end else begin
      if (o_dfetch_valid && i_dfetch_ready) fetch_open_r <= 1'b1;
      else if (desc_valid && i_desc_last) fetch_open_r <= 1'b0;
      if (o_swr_valid && i_swr_ready) status_open_r <= 1'b1;
      else if (swr_done_valid) status_open_r <= 1'b0;
      for (int unsigned slot = 0; slot < JOB_SLOTS; slot++) begin
        if (o_job_valid && i_job_ready && o_job.slot == JOB_ID_W'(slot)) running_r[slot] <= 1'b1;
        else if (result_valid && i_result_slot == JOB_ID_W'(slot)) running_r[slot] <= 1'b0;
      end
    end
  end

  // queue and registers as bnt_top connects them
  logic enable;
  logic csr_abort;
  logic [AXI_ADDR_W-1:0] ring_base;
  logic [RING_IDX_W-1:0] ring_size;
  logic [RING_IDX_W-1:0] ring_head;
  logic ring_reset;
  logic [RING_IDX_W-1:0] ring_tail;
  logic busy;
  logic [2:0] jobs;
  logic complete_valid;
  logic [31:0] complete_status;
  logic [RING_IDX_W-1:0] complete_index;
  logic complete_irq;
  logic qerr_valid;
  logic qerr_channel;
  logic [1:0] qerr_resp;
  logic [RING_IDX_W-1:0] qerr_index;
  logic [AXI_ADDR_W-1:0] qerr_addr;

  bnt_csr #(
      .LANES(LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_csr (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(pwdata),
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
      .i_lane_ops(i_lane_ops),
      .i_scale_ops(i_scale_ops),
      .i_ar_stall(i_ar_stall),
      .i_r_stall(i_r_stall),
      .i_aw_stall(i_aw_stall),
      .i_w_stall(i_w_stall),
      .i_b_stall(i_b_stall),
      .o_irq(o_irq)
  );

  bnt_cmd_queue #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .MAX_LOG_N(MAX_LOG_N)
  ) u_cmd_queue (
      .i_clk(i_clk),
      .i_rst_n(rst_n),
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
      .o_dfetch_valid(o_dfetch_valid),
      .o_dfetch_addr(o_dfetch_addr),
      .i_dfetch_ready(i_dfetch_ready),
      .i_desc_valid(desc_valid),
      .i_desc_data(desc_data),
      .i_desc_last(i_desc_last),
      .i_desc_resp(i_desc_resp),
      .o_job_valid(o_job_valid),
      .o_job(o_job),
      .i_job_ready(i_job_ready),
      .o_abort(o_abort),
      .i_result_valid(result_valid),
      .i_result_slot(i_result_slot),
      .i_result(i_result),
      .o_swr_valid(o_swr_valid),
      .o_swr_addr(o_swr_addr),
      .o_swr_data(o_swr_data),
      .i_swr_ready(i_swr_ready),
      .i_swr_done_valid(swr_done_valid),
      .i_swr_done_resp(i_swr_done_resp)
  );

endmodule
