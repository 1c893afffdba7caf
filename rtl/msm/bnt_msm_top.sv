module bnt_msm_top
  import bnt_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 384,
    parameter logic [MSM_MAX_W-1:0] MODULUS = BLS_BASE_Q,
    parameter int unsigned CURVE_B = BLS_CURVE_B,
    parameter logic [SCALAR_W-1:0] SCALAR_MODULUS = BLS_SCALAR_R,
    parameter int unsigned WINDOW_BITS = 10,
    parameter int unsigned WINDOWS_PER_PASS = 4,
    parameter int unsigned REDUCE_SEGMENTS = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // apb
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // axi write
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

    // axi read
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

  localparam int unsigned SCALAR_BITS = msm_scalar_bits(SCALAR_MODULUS);
  localparam int unsigned WINDOWS = msm_windows(SCALAR_MODULUS, WINDOW_BITS);
  localparam int unsigned PASSES = msm_passes(SCALAR_MODULUS, WINDOW_BITS, WINDOWS_PER_PASS);
  localparam int unsigned BUCKET_ADDR_W = PASS_WINDOW_W + WINDOW_BITS - 1;
  localparam int unsigned POINT_W = 3 * FIELD_W;

  if (WINDOW_BITS < 4 || WINDOW_BITS > WINDOW_BITS_MAX) begin : g_window_check
    $error("WINDOW_BITS %0d is outside 4 to %0d", WINDOW_BITS, WINDOW_BITS_MAX);
  end
  if (WINDOWS_PER_PASS < 1 || WINDOWS_PER_PASS > WINDOWS_PER_PASS_MAX) begin : g_pass_check
    $error("WINDOWS_PER_PASS %0d is outside 1 to %0d", WINDOWS_PER_PASS, WINDOWS_PER_PASS_MAX);
  end
  if (FIELD_W % 8 != 0 || FIELD_W < 64 || FIELD_W > MSM_MAX_W) begin : g_width_check
    $error("FIELD_W %0d is not a multiple of 8 from 64 to %0d", FIELD_W, MSM_MAX_W);
  end

  // csr and queue
  logic                            enable;
  logic                            abort;
  logic                            ring_reset;
  logic        [   AXI_ADDR_W-1:0] ring_base;
  logic        [   RING_IDX_W-1:0] ring_size;
  logic        [   RING_IDX_W-1:0] ring_head;
  logic        [   RING_IDX_W-1:0] ring_tail;
  logic                            busy;
  logic                            complete_valid;
  logic        [             31:0] complete_status;
  logic        [   RING_IDX_W-1:0] complete_index;
  logic                            complete_irq;
  logic                            complete_axi_error;
  logic        [   AXI_ADDR_W-1:0] complete_err_addr;
  logic                            qerr_valid;
  logic                            qerr_channel;
  logic        [              1:0] qerr_resp;
  logic        [   RING_IDX_W-1:0] qerr_index;
  logic        [   AXI_ADDR_W-1:0] qerr_addr;

  // descriptors and status
  logic                            desc_valid;
  logic                            desc_ready;
  logic        [   AXI_ADDR_W-1:0] desc_addr;
  logic                            desc_rvalid;
  logic        [   AXI_DATA_W-1:0] desc_data;
  logic        [              1:0] desc_resp;
  logic                            status_valid;
  logic                            status_ready;
  logic        [   AXI_ADDR_W-1:0] status_addr;
  logic        [   AXI_DATA_W-1:0] status_data;
  logic                            status_done;
  logic        [              1:0] status_resp;

  // jobs
  logic                            job_valid;
  logic                            job_ready;
  msm_job_t                        job;
  logic                            job_abort;
  logic                            done_valid;
  msm_status_t                     done_status;

  // loader
  logic                            bucket_clear;
  logic                            load_start;
  logic        [      MSM_N_W-1:0] load_n;
  logic        [   AXI_ADDR_W-1:0] load_points;
  logic        [   AXI_ADDR_W-1:0] load_scalars;
  logic                            load_abort;
  logic                            load_done;
  logic                            load_idle;
  logic                            bad_valid;
  logic        [  MSM_INDEX_W-1:0] bad_index;
  logic                            bad_point;
  logic                            bad_scalar;
  logic                            chunk_valid;
  logic                            chunk_ready;
  chunk_req_t                      chunk;
  logic                            beat_valid;
  chunk_beat_t                     beat;
  logic                            item_valid;
  logic                            item_ready;
  logic        [  MSM_INDEX_W-1:0] item_index;
  logic        [      FIELD_W-1:0] item_x;
  logic        [      FIELD_W-1:0] item_y;
  logic                            item_inf;
  logic        [     SCALAR_W-1:0] item_scalar;

  // recoder and scheduler
  logic        [       PASS_W-1:0] pass;
  logic                            recoder_idle;
  logic                            acc_valid;
  logic                            acc_ready;
  logic        [      FIELD_W-1:0] acc_x;
  logic        [      FIELD_W-1:0] acc_y;
  logic        [PASS_WINDOW_W-1:0] acc_window;
  logic        [  WINDOW_BITS-2:0] acc_bucket;
  logic                            acc_negative;
  logic                            sched_idle;
  logic                            sched_issue;
  logic                            sched_retry;

  // buckets
  logic                            sched_rd_valid;
  logic        [BUCKET_ADDR_W-1:0] sched_rd_addr;
  logic                            reduce_rd_valid;
  logic        [BUCKET_ADDR_W-1:0] reduce_rd_addr;
  logic                            bucket_rd_valid;
  logic        [BUCKET_ADDR_W-1:0] bucket_rd_addr;
  logic                            bucket_out_valid;
  logic        [      POINT_W-1:0] bucket_out_point;
  logic                            bucket_wr_valid;
  logic        [BUCKET_ADDR_W-1:0] bucket_wr_addr;
  logic        [      POINT_W-1:0] bucket_wr_point;

  // adder
  logic                            sched_add_valid;
  logic        [      POINT_W-1:0] sched_add_p1;
  logic        [      POINT_W-1:0] sched_add_p2;
  padd_tag_t                       sched_add_tag;
  logic                            reduce_add_valid;
  logic        [      POINT_W-1:0] reduce_add_p1;
  logic        [      POINT_W-1:0] reduce_add_p2;
  padd_tag_t                       reduce_add_tag;
  logic                            add_valid;
  logic        [      POINT_W-1:0] add_p1;
  logic        [      POINT_W-1:0] add_p2;
  padd_tag_t                       add_tag;
  logic                            sum_valid;
  logic        [      POINT_W-1:0] sum;
  padd_tag_t                       sum_tag;

  // reducer
  logic                            reduce_phase;
  logic                            reduce_start;
  logic                            reduce_done;
  logic                            combine_start;
  logic                            combine_done;
  logic        [      POINT_W-1:0] combine_result;
  logic                            reduce_abort;
  logic                            reduce_idle;

  // result and errors
  logic                            result_valid;
  logic                            result_ready;
  logic        [   AXI_ADDR_W-1:0] result_addr;
  logic        [      POINT_W-1:0] result;
  logic                            result_done;
  logic        [              1:0] result_resp;
  logic                            read_error_valid;
  axi_error_t                      read_error;
  logic                            reads_idle;
  logic                            writes_idle;
  logic                            acc_cycle;

  bnt_msm_csr #(
      .FIELD_W         (FIELD_W),
      .CURVE_B         (CURVE_B),
      .SCALAR_BITS     (SCALAR_BITS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS (REDUCE_SEGMENTS),
      .WINDOWS         (WINDOWS)
  ) u_csr (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_psel              (i_psel),
      .i_penable           (i_penable),
      .i_pwrite            (i_pwrite),
      .i_paddr             (i_paddr),
      .i_pwdata            (i_pwdata),
      .o_prdata            (o_prdata),
      .o_pready            (o_pready),
      .o_pslverr           (o_pslverr),
      .o_enable            (enable),
      .o_abort             (abort),
      .o_ring_base         (ring_base),
      .o_ring_size         (ring_size),
      .o_ring_head         (ring_head),
      .o_ring_reset        (ring_reset),
      .i_ring_tail         (ring_tail),
      .i_busy              (busy),
      .i_complete_valid    (complete_valid),
      .i_complete_status   (complete_status),
      .i_complete_index    (complete_index),
      .i_complete_irq      (complete_irq),
      .i_complete_axi_error(complete_axi_error),
      .i_complete_err_addr (complete_err_addr),
      .i_qerr_valid        (qerr_valid),
      .i_qerr_channel      (qerr_channel),
      .i_qerr_resp         (qerr_resp),
      .i_qerr_index        (qerr_index),
      .i_qerr_addr         (qerr_addr),
      .i_add               (add_valid),
      .i_acc_add           (add_valid && add_tag.kind == PADD_ACCUMULATE),
      .i_acc_cycle         (acc_cycle),
      .i_retry             (sched_retry),
      .i_ar_stall          (o_axi_arvalid && !i_axi_arready),
      .i_r_stall           (i_axi_rvalid && !o_axi_rready),
      .i_aw_stall          (o_axi_awvalid && !i_axi_awready),
      .i_w_stall           (o_axi_wvalid && !i_axi_wready),
      .i_b_stall           (i_axi_bvalid && !o_axi_bready),
      .o_irq               (o_irq)
  );

  bnt_msm_queue u_queue (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_enable            (enable),
      .i_abort             (abort),
      .i_ring_reset        (ring_reset),
      .i_ring_base         (ring_base),
      .i_ring_size         (ring_size),
      .i_ring_head         (ring_head),
      .o_ring_tail         (ring_tail),
      .o_busy              (busy),
      .o_complete_valid    (complete_valid),
      .o_complete_status   (complete_status),
      .o_complete_index    (complete_index),
      .o_complete_irq      (complete_irq),
      .o_complete_axi_error(complete_axi_error),
      .o_complete_err_addr (complete_err_addr),
      .o_qerr_valid        (qerr_valid),
      .o_qerr_channel      (qerr_channel),
      .o_qerr_resp         (qerr_resp),
      .o_qerr_index        (qerr_index),
      .o_qerr_addr         (qerr_addr),
      .o_desc_valid        (desc_valid),
      .i_desc_ready        (desc_ready),
      .o_desc_addr         (desc_addr),
      .i_desc_rvalid       (desc_rvalid),
      .i_desc_data         (desc_data),
      .i_desc_resp         (desc_resp),
      .o_job_valid         (job_valid),
      .i_job_ready         (job_ready),
      .o_job               (job),
      .o_job_abort         (job_abort),
      .i_done_valid        (done_valid),
      .i_done_status       (done_status),
      .o_status_valid      (status_valid),
      .i_status_ready      (status_ready),
      .o_status_addr       (status_addr),
      .o_status_data       (status_data),
      .i_status_done       (status_done),
      .i_status_resp       (status_resp)
  );

  bnt_msm_ctrl #(
      .FIELD_W(FIELD_W),
      .PASSES (PASSES)
  ) u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .i_job_abort       (job_abort),
      .o_done_valid      (done_valid),
      .o_done_status     (done_status),
      .o_bucket_clear    (bucket_clear),
      .o_load_start      (load_start),
      .o_load_n          (load_n),
      .o_load_points     (load_points),
      .o_load_scalars    (load_scalars),
      .o_load_abort      (load_abort),
      .i_load_done       (load_done),
      .i_load_idle       (load_idle),
      .i_bad_valid       (bad_valid),
      .i_bad_index       (bad_index),
      .i_bad_point       (bad_point),
      .i_bad_scalar      (bad_scalar),
      .o_pass            (pass),
      .i_recoder_idle    (recoder_idle),
      .i_sched_idle      (sched_idle),
      .o_reduce_phase    (reduce_phase),
      .o_reduce_start    (reduce_start),
      .i_reduce_done     (reduce_done),
      .o_combine_start   (combine_start),
      .i_combine_done    (combine_done),
      .i_combine_result  (combine_result),
      .o_reduce_abort    (reduce_abort),
      .i_reduce_idle     (reduce_idle),
      .o_result_valid    (result_valid),
      .i_result_ready    (result_ready),
      .o_result_addr     (result_addr),
      .o_result          (result),
      .i_result_done     (result_done),
      .i_result_resp     (result_resp),
      .i_read_error_valid(read_error_valid),
      .i_read_error      (read_error),
      .i_reads_idle      (reads_idle),
      .i_writes_idle     (writes_idle),
      .o_acc_cycle       (acc_cycle)
  );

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
      .i_axi_bvalid  (i_axi_bvalid),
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
      .i_desc_valid  (desc_valid),
      .o_desc_ready  (desc_ready),
      .i_desc_addr   (desc_addr),
      .o_desc_rvalid (desc_rvalid),
      .o_desc_data   (desc_data),
      .o_desc_resp   (desc_resp),
      .i_chunk_valid (chunk_valid),
      .o_chunk_ready (chunk_ready),
      .i_chunk       (chunk),
      .o_beat_valid  (beat_valid),
      .o_beat        (beat),
      .i_result_valid(result_valid),
      .o_result_ready(result_ready),
      .i_result_addr (result_addr),
      .i_result      (result),
      .o_result_done (result_done),
      .o_result_resp (result_resp),
      .i_status_valid(status_valid),
      .o_status_ready(status_ready),
      .i_status_addr (status_addr),
      .i_status_data (status_data),
      .o_status_done (status_done),
      .o_status_resp (status_resp),
      .o_error_valid (read_error_valid),
      .o_error       (read_error),
      .o_reads_idle  (reads_idle),
      .o_writes_idle (writes_idle)
  );

  bnt_msm_loader #(
      .FIELD_W       (FIELD_W),
      .MODULUS       (MODULUS),
      .SCALAR_MODULUS(SCALAR_MODULUS)
  ) u_loader (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (load_start),
      .i_n          (load_n),
      .i_points     (load_points),
      .i_scalars    (load_scalars),
      .i_abort      (load_abort),
      .o_done       (load_done),
      .o_idle       (load_idle),
      .o_chunk_valid(chunk_valid),
      .i_chunk_ready(chunk_ready),
      .o_chunk      (chunk),
      .i_beat_valid (beat_valid),
      .i_beat       (beat),
      .o_valid      (item_valid),
      .i_ready      (item_ready),
      .o_index      (item_index),
      .o_x          (item_x),
      .o_y          (item_y),
      .o_inf        (item_inf),
      .o_scalar     (item_scalar),
      .o_bad_valid  (bad_valid),
      .o_bad_index  (bad_index),
      .o_bad_point  (bad_point),
      .o_bad_scalar (bad_scalar)
  );

  bnt_msm_recoder #(
      .FIELD_W         (FIELD_W),
      .SCALAR_MODULUS  (SCALAR_MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS)
  ) u_recoder (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_pass    (pass),
      .i_valid   (item_valid),
      .o_ready   (item_ready),
      .i_x       (item_x),
      .i_y       (item_y),
      .i_inf     (item_inf),
      .i_scalar  (item_scalar),
      .o_valid   (acc_valid),
      .i_ready   (acc_ready),
      .o_x       (acc_x),
      .o_y       (acc_y),
      .o_window  (acc_window),
      .o_bucket  (acc_bucket),
      .o_negative(acc_negative),
      .o_idle    (recoder_idle)
  );

  bnt_msm_sched #(
      .FIELD_W         (FIELD_W),
      .MODULUS         (MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS)
  ) u_sched (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid    (acc_valid),
      .o_ready    (acc_ready),
      .i_x        (acc_x),
      .i_y        (acc_y),
      .i_window   (acc_window),
      .i_bucket   (acc_bucket),
      .i_negative (acc_negative),
      .o_rd_valid (sched_rd_valid),
      .o_rd_addr  (sched_rd_addr),
      .i_rd_valid (bucket_out_valid && !reduce_phase),
      .i_rd_point (bucket_out_point),
      .o_add_valid(sched_add_valid),
      .o_add_p1   (sched_add_p1),
      .o_add_p2   (sched_add_p2),
      .o_add_tag  (sched_add_tag),
      .i_sum_valid(sum_valid),
      .i_sum      (sum),
      .i_sum_tag  (sum_tag),
      .o_wr_valid (bucket_wr_valid),
      .o_wr_addr  (bucket_wr_addr),
      .o_wr_point (bucket_wr_point),
      .o_idle     (sched_idle),
      .o_issue    (sched_issue),
      .o_retry    (sched_retry)
  );

  // the scheduler reads buckets while a pass accumulates, the reducer afterwards
  assign bucket_rd_valid = reduce_phase ? reduce_rd_valid : sched_rd_valid;
  assign bucket_rd_addr  = reduce_phase ? reduce_rd_addr : sched_rd_addr;

  bnt_msm_buckets #(
      .FIELD_W         (FIELD_W),
      .MODULUS         (MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS)
  ) u_buckets (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (bucket_clear),
      .i_rd_valid(bucket_rd_valid),
      .i_rd_addr (bucket_rd_addr),
      .o_rd_valid(bucket_out_valid),
      .o_rd_point(bucket_out_point),
      .i_wr_valid(bucket_wr_valid),
      .i_wr_addr (bucket_wr_addr),
      .i_wr_point(bucket_wr_point)
  );

  bnt_msm_reduce #(
      .FIELD_W         (FIELD_W),
      .MODULUS         (MODULUS),
      .SCALAR_MODULUS  (SCALAR_MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS (REDUCE_SEGMENTS)
  ) u_reduce (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reduce_start (reduce_start),
      .i_pass         (pass),
      .o_reduce_done  (reduce_done),
      .i_combine_start(combine_start),
      .o_combine_done (combine_done),
      .o_result       (combine_result),
      .i_abort        (reduce_abort),
      .o_idle         (reduce_idle),
      .o_rd_valid     (reduce_rd_valid),
      .o_rd_addr      (reduce_rd_addr),
      .i_rd_valid     (bucket_out_valid && reduce_phase),
      .i_rd_point     (bucket_out_point),
      .o_add_valid    (reduce_add_valid),
      .o_add_p1       (reduce_add_p1),
      .o_add_p2       (reduce_add_p2),
      .o_add_tag      (reduce_add_tag),
      .i_sum_valid    (sum_valid),
      .i_sum          (sum),
      .i_sum_tag      (sum_tag)
  );

  // one adder, fed by the unit that owns the phase
  assign add_valid = reduce_phase ? reduce_add_valid : sched_add_valid;
  assign add_p1 = reduce_phase ? reduce_add_p1 : sched_add_p1;
  assign add_p2 = reduce_phase ? reduce_add_p2 : sched_add_p2;
  assign add_tag = reduce_phase ? reduce_add_tag : sched_add_tag;

  bnt_msm_padd #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .CURVE_B(CURVE_B)
  ) u_padd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(add_valid),
      .i_p1   (add_p1),
      .i_p2   (add_p2),
      .i_tag  (add_tag),
      .o_valid(sum_valid),
      .o_sum  (sum),
      .o_tag  (sum_tag)
  );

`ifndef SYNTHESIS
  logic [MSM_INDEX_W-1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || load_start) released_r <= '0;
    else if (item_valid && item_ready) released_r <= released_r + MSM_INDEX_W'(1);
  end

  a_release_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) item_valid |-> item_index == released_r);

  // every accumulation that the scheduler issues reaches the adder, a few cycles later
  logic [7:0] issue_ahead_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) issue_ahead_r <= '0;
    else issue_ahead_r <= issue_ahead_r + 8'(sched_issue) - 8'(sched_add_valid && !reduce_phase);
  end

  a_issue_reaches_adder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_ahead_r <= 8'(BUCKET_RD_LATENCY + 2) && (sched_idle -> issue_ahead_r == '0));

  a_sched_quiet_in_reduce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reduce_phase |-> !sched_add_valid && !sched_rd_valid);

  a_reduce_quiet_in_accumulate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !reduce_phase |-> !reduce_add_valid && !reduce_rd_valid);

  a_sum_kind_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_valid |-> sum_tag.kind inside {PADD_ACCUMULATE, PADD_REDUCE, PADD_COMBINE});

  // no data read is left in the read address register when a job has ended
  a_fetch_taken_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_valid |-> desc_ready);

  a_no_transfer_in_reset :
  assert property (@(posedge i_clk)
      !i_rst_n |-> !o_axi_arvalid && !o_axi_awvalid && !o_axi_wvalid && !o_irq);
`endif

endmodule
