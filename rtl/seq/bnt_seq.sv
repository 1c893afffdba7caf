module bnt_seq
  import bnt_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_job_valid,
    input  job_t i_job,
    output logic o_job_ready,
    input  logic i_abort,

    output logic                       o_result_valid,
    output logic        [JOB_ID_W-1:0] o_result_slot,
    output job_status_t                o_result,

    output logic    o_tw_req_valid,
    output tw_req_t o_tw_req,
    input  logic    i_tw_req_ready,

    input  logic                i_tw_done_valid,
    input  logic [JOB_ID_W-1:0] i_tw_done_slot,
    input  logic                i_tw_done_bad_root,
    output logic                o_tw_cancel,

    output logic      o_ld_valid,
    output dma_req_t  o_ld,
    input  logic      i_ld_ready,
    input  logic      i_ld_done_valid,
    input  dma_done_t i_ld_done,

    output logic     o_cmp_valid,
    output cmp_req_t o_cmp,
    input  logic     i_cmp_ready,
    input  logic     i_cmp_done,

    output logic      o_st_valid,
    output dma_req_t  o_st,
    input  logic      i_st_ready,
    input  logic      i_st_read_done,
    input  logic      i_st_done_valid,
    input  dma_done_t i_st_done,

    input  logic                i_rd_err_valid,
    input  logic [JOB_ID_W-1:0] i_rd_err_slot,
    output logic                o_rd_err_first,
    input  logic                i_wr_err_valid,
    input  logic [JOB_ID_W-1:0] i_wr_err_slot,
    output logic                o_wr_err_first
);

  logic                       accept;
  logic                       fs_job;
  logic                       fs_start;
  logic                       res_free;
  logic                       res_idle;
  logic                       report;
  logic        [JOB_ID_W-1:0] report_slot;
  job_status_t                report_status;
  logic                       res_tw_req_valid;
  tw_req_t                    res_tw_req;
  logic                       res_ld_valid;
  dma_req_t                   res_ld;
  logic                       res_cmp_valid;
  cmp_req_t                   res_cmp;
  logic                       res_st_valid;
  dma_req_t                   res_st;

  logic                       result_valid_r;
  logic        [JOB_ID_W-1:0] result_slot_r;
  job_status_t                result_out_r;

  logic                       fs_active_r;
  logic        [JOB_ID_W-1:0] fs_slot_r;
  logic                       fs_result_valid;
  job_status_t                fs_result;
  logic                       fs_tw_req_valid;
  tw_req_t                    fs_tw_req;
  logic                       fs_ld_valid;
  dma_req_t                   fs_ld;
  logic                       fs_cmp_valid;
  cmp_req_t                   fs_cmp;
  logic                       fs_st_valid;
  dma_req_t                   fs_st;

  // job acceptance, a four-step job only into an empty sequencer
  assign fs_job = i_job.desc.log_n > LOG_N_W'(LOG_ONCHIP);
  assign o_job_ready = res_free && !fs_active_r && (!fs_job || res_idle);
  assign accept = i_job_valid && o_job_ready && !fs_job;
  assign fs_start = i_job_valid && o_job_ready && fs_job;

  bnt_seq_first_error u_first_error (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (accept || fs_start),
      .i_start_slot  (i_job.slot),
      .i_rd_err_valid(i_rd_err_valid),
      .i_rd_err_slot (i_rd_err_slot),
      .o_rd_err_first(o_rd_err_first),
      .i_wr_err_valid(i_wr_err_valid),
      .i_wr_err_slot (i_wr_err_slot),
      .o_wr_err_first(o_wr_err_first)
  );

  bnt_seq_resident #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_resident (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_accept          (accept),
      .i_job             (i_job),
      .o_free            (res_free),
      .o_idle            (res_idle),
      .i_abort           (i_abort),
      .i_fs_active       (fs_active_r),
      .o_report_valid    (report),
      .o_report_slot     (report_slot),
      .o_report          (report_status),
      .o_tw_req_valid    (res_tw_req_valid),
      .o_tw_req          (res_tw_req),
      .i_tw_req_ready    (i_tw_req_ready),
      .i_tw_done_valid   (i_tw_done_valid),
      .i_tw_done_slot    (i_tw_done_slot),
      .i_tw_done_bad_root(i_tw_done_bad_root),
      .o_ld_valid        (res_ld_valid),
      .o_ld              (res_ld),
      .i_ld_ready        (i_ld_ready),
      .i_ld_done_valid   (i_ld_done_valid),
      .i_ld_done         (i_ld_done),
      .o_cmp_valid       (res_cmp_valid),
      .o_cmp             (res_cmp),
      .i_cmp_ready       (i_cmp_ready),
      .i_cmp_done        (i_cmp_done),
      .o_st_valid        (res_st_valid),
      .o_st              (res_st),
      .i_st_ready        (i_st_ready),
      .i_st_read_done    (i_st_read_done),
      .i_st_done_valid   (i_st_done_valid),
      .i_st_done         (i_st_done)
  );

  // result output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= report || fs_result_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report) begin
      result_slot_r <= report_slot;
      result_out_r  <= report_status;
    end else if (fs_result_valid) begin
      result_slot_r <= fs_slot_r;
      result_out_r  <= fs_result;
    end
  end

  // four-step jobs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) fs_active_r <= 1'b0;
    else if (fs_start) fs_active_r <= 1'b1;
    else if (fs_result_valid) fs_active_r <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (fs_start) fs_slot_r <= i_job.slot;
  end

  bnt_seq_fourstep #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_fourstep (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (fs_start),
      .i_slot            (i_job.slot),
      .i_opcode          (i_job.desc.opcode),
      .i_coset           (i_job.desc.coset),
      .i_layout          (i_job.desc.layout),
      .i_log_n           (i_job.desc.log_n),
      .i_src             (i_job.desc.src),
      .i_dst             (i_job.desc.dst),
      .i_src2            (i_job.desc.src2),
      .i_root            (i_job.desc.root),
      .i_coset_gen       (i_job.desc.coset_gen),
      .i_abort           (i_abort),
      .o_result_valid    (fs_result_valid),
      .o_result          (fs_result),
      .o_tw_req_valid    (fs_tw_req_valid),
      .o_tw_req          (fs_tw_req),
      .i_tw_req_ready    (i_tw_req_ready),
      .i_tw_done_valid   (i_tw_done_valid && fs_active_r),
      .i_tw_done_bad_root(i_tw_done_bad_root),
      .o_tw_cancel       (o_tw_cancel),
      .o_ld_valid        (fs_ld_valid),
      .o_ld              (fs_ld),
      .i_ld_ready        (i_ld_ready),
      .i_ld_done_valid   (i_ld_done_valid && fs_active_r),
      .i_ld_done         (i_ld_done),
      .o_cmp_valid       (fs_cmp_valid),
      .o_cmp             (fs_cmp),
      .i_cmp_ready       (i_cmp_ready),
      .i_cmp_done        (i_cmp_done && fs_active_r),
      .o_st_valid        (fs_st_valid),
      .o_st              (fs_st),
      .i_st_ready        (i_st_ready),
      .i_st_read_done    (i_st_read_done && fs_active_r),
      .i_st_done_valid   (i_st_done_valid && fs_active_r),
      .i_st_done         (i_st_done)
  );

  assign o_result_valid = result_valid_r;
  assign o_result_slot = result_slot_r;
  assign o_result = result_out_r;
  assign o_tw_req_valid = res_tw_req_valid || fs_tw_req_valid;
  assign o_tw_req = fs_active_r ? fs_tw_req : res_tw_req;
  assign o_ld_valid = res_ld_valid || fs_ld_valid;
  assign o_ld = fs_active_r ? fs_ld : res_ld;
  assign o_cmp_valid = res_cmp_valid || fs_cmp_valid;
  assign o_cmp = fs_active_r ? fs_cmp : res_cmp;
  assign o_st_valid = res_st_valid || fs_st_valid;
  assign o_st = fs_active_r ? fs_st : res_st;

  // assertions
  if (!(LANES inside {1, 2, 4}) || LOG_ONCHIP < 4 || LOG_ONCHIP > 12) begin : g_bad_params
    $error("bnt_seq: LANES must be 1, 2 or 4 and LOG_ONCHIP 4 to 12");
  end

  a_resident_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> i_job.desc.log_n <= LOG_N_W'(LOG_ONCHIP));

  a_fourstep_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !fs_active_r |-> !fs_tw_req_valid && !fs_ld_valid && !fs_cmp_valid && !fs_st_valid &&
      !o_tw_cancel && !fs_result_valid);

  a_one_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(report && fs_result_valid));

  a_tw_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tw_req_valid && !i_tw_req_ready |=> o_tw_req_valid && $stable(
      o_tw_req
  ));

  a_ld_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ld_valid && !i_ld_ready |=> o_ld_valid && $stable(
      o_ld
  ));

  a_cmp_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cmp_valid && !i_cmp_ready |=> o_cmp_valid && $stable(
      o_cmp
  ));

  a_st_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_st_valid && !i_st_ready |=> o_st_valid && $stable(
      o_st
  ));

  // resident jobs move whole vectors and build their tables in their own buffers
  a_resident_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !fs_active_r |-> (!o_ld_valid || (o_ld.tile_shrink == '0 && o_ld.spad_base == '0)) &&
      (!o_st_valid || (o_st.tile_shrink == '0 && o_st.spad_base == '0)) &&
      (!o_cmp_valid || (!o_cmp.coset_pre && !o_cmp.coset_post)) &&
      (!o_tw_req_valid || (!o_tw_req.factor_in_stage && !o_tw_req.stream_coset)));

endmodule
