module bnt_dma_rd_formal_check (
    input        i_clk,
    input        i_ld_req,
    input [ 1:0] i_ld_slot,
    input [ 6:0] i_ld_beat,
    input [ 4:0] i_ld_log_n,
    input [ 2:0] i_ld_mode,
    input        i_ld_tile,
    input [ 2:0] i_ld_pitch,
    input        i_dfetch_req,
    input        i_arready,
    input        i_r_go,
    input [ 4:0] i_r_id,
    input        i_r_err,
    input [31:0] i_r_data
);

  wire rst_n;
  wire ok_unique;
  wire ok_free;
  wire ok_progress;

  bnt_dma_rd_formal u_harness (
      .i_clk        (i_clk),
      .i_ld_req     (i_ld_req),
      .i_ld_slot    (i_ld_slot),
      .i_ld_beat    (i_ld_beat),
      .i_ld_log_n   (i_ld_log_n),
      .i_ld_mode    (i_ld_mode),
      .i_ld_tile    (i_ld_tile),
      .i_ld_pitch   (i_ld_pitch),
      .i_dfetch_req (i_dfetch_req),
      .i_arready    (i_arready),
      .i_r_go       (i_r_go),
      .i_r_id       (i_r_id),
      .i_r_err      (i_r_err),
      .i_r_data     (i_r_data),
      .o_rst_n      (rst_n),
      .o_ok_unique  (ok_unique),
      .o_ok_free    (ok_free),
      .o_ok_progress(ok_progress)
  );

  always @(posedge i_clk) begin
    dma_unique : assert (ok_unique);
    dma_free : assert (ok_free);
    dma_progress : assert (ok_progress);
  end

endmodule
