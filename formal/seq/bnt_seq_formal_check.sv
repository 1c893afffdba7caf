module bnt_seq_formal_check (
    input       i_clk,
    input       i_job_req,
    input [1:0] i_job_slot,
    input [1:0] i_job_op,
    input       i_job_coset,
    input [4:0] i_job_log_n,
    input [3:0] i_job_wait_load,
    input [3:0] i_job_wait_store,
    input       i_abort,
    input       i_tw_ready,
    input       i_tw_go,
    input [1:0] i_tw_slot,
    input       i_tw_bad_root,
    input       i_ld_ready,
    input       i_ld_go,
    input [1:0] i_ld_slot,
    input       i_ld_err,
    input       i_cmp_ready,
    input       i_cmp_go,
    input       i_st_ready,
    input       i_read_go,
    input       i_st_go,
    input [1:0] i_st_slot
);

  wire rst_n;
  wire ok_sp;
  wire ok_tw;

  bnt_seq_formal u_harness (
      .i_clk           (i_clk),
      .i_job_req       (i_job_req),
      .i_job_slot      (i_job_slot),
      .i_job_op        (i_job_op),
      .i_job_coset     (i_job_coset),
      .i_job_log_n     (i_job_log_n),
      .i_job_wait_load (i_job_wait_load),
      .i_job_wait_store(i_job_wait_store),
      .i_abort         (i_abort),
      .i_tw_ready      (i_tw_ready),
      .i_tw_go         (i_tw_go),
      .i_tw_slot       (i_tw_slot),
      .i_tw_bad_root   (i_tw_bad_root),
      .i_ld_ready      (i_ld_ready),
      .i_ld_go         (i_ld_go),
      .i_ld_slot       (i_ld_slot),
      .i_ld_err        (i_ld_err),
      .i_cmp_ready     (i_cmp_ready),
      .i_cmp_go        (i_cmp_go),
      .i_st_ready      (i_st_ready),
      .i_read_go       (i_read_go),
      .i_st_go         (i_st_go),
      .i_st_slot       (i_st_slot),
      .o_rst_n         (rst_n),
      .o_ok_sp         (ok_sp),
      .o_ok_tw         (ok_tw)
  );

  always @(posedge i_clk) begin
    seq_scratchpad : assert (ok_sp);
    seq_twiddle : assert (ok_tw);
  end

endmodule
