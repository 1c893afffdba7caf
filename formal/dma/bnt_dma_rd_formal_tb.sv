module bnt_dma_rd_formal_tb
  import bnt_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 4,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned FIELD_W = 16;
  localparam int unsigned TAGS = 1 << AXI_ID_W;
  localparam int unsigned PHASE_CYCLES = 500;

  logic clk = 1'b0;
  logic ld_req;
  logic [JOB_ID_W-1:0] ld_slot;
  logic [6:0] ld_beat;
  logic [LOG_N_W-1:0] ld_log_n;
  logic [2:0] ld_mode;
  logic ld_tile;
  logic [2:0] ld_pitch;
  logic dfetch_req;
  logic arready;
  logic r_go;
  logic [AXI_ID_W-1:0] r_id;
  logic r_err;
  logic [1:0][FIELD_W-1:0] r_data;
  logic rst_n;
  logic ok_unique;
  logic ok_free;
  logic ok_progress;
  int unsigned ready_percent;
  int unsigned beat_percent;
  int unsigned error_percent;
  int unsigned loads_done;
  int unsigned most_owed;

  always #5 clk = !clk;

  bnt_dma_rd_formal #(
      .LOG_ONCHIP  (LOG_ONCHIP),
      .FIELD_W     (FIELD_W),
      .RESET_CYCLES(3)
  ) u_harness (
      .i_clk        (clk),
      .i_ld_req     (ld_req),
      .i_ld_slot    (ld_slot),
      .i_ld_beat    (ld_beat),
      .i_ld_log_n   (ld_log_n),
      .i_ld_mode    (ld_mode),
      .i_ld_tile    (ld_tile),
      .i_ld_pitch   (ld_pitch),
      .i_dfetch_req (dfetch_req),
      .i_arready    (arready),
      .i_r_go       (r_go),
      .i_r_id       (r_id),
      .i_r_err      (r_err),
      .i_r_data     (r_data),
      .o_rst_n      (rst_n),
      .o_ok_unique  (ok_unique),
      .o_ok_free    (ok_free),
      .o_ok_progress(ok_progress)
  );

  // a beat goes to a random owed burst, so bursts interleave and finish out of order
  function automatic logic [AXI_ID_W-1:0] pick_owed();
    int unsigned start;
    start = $urandom_range(TAGS - 1, 0);
    for (int unsigned step = 0; step < TAGS; step++) begin
      if (u_harness.owed_r[(start+step)%TAGS]) return AXI_ID_W'((start + step) % TAGS);
    end
    return AXI_ID_W'(start);
  endfunction

  initial begin
    ld_req = 1'b0;
    dfetch_req = 1'b0;
    arready = 1'b0;
    r_go = 1'b0;
    r_id = '0;
    r_err = 1'b0;
    r_data = '0;
    ld_slot = '0;
    ld_beat = '0;
    ld_log_n = '0;
    ld_mode = '0;
    ld_tile = 1'b0;
    ld_pitch = '0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        ready_percent = $urandom_range(20, 100);
        beat_percent  = $urandom_range(5, 100);
        error_percent = $urandom_range(0, 3);
      end
      @(negedge clk);
      ld_req = ($urandom_range(3, 0) == 0);
      ld_slot = JOB_ID_W'($urandom);
      ld_beat = 7'($urandom);
      ld_log_n = LOG_N_W'($urandom_range(LOG_ONCHIP, 1));
      ld_mode = 3'($urandom);
      ld_tile = ($urandom_range(2, 0) == 0);
      ld_pitch = 3'($urandom);
      dfetch_req = ($urandom_range(15, 0) == 0);
      arready = ($urandom_range(99, 0) < ready_percent);
      r_go = ($urandom_range(99, 0) < beat_percent);
      r_id = pick_owed();
      r_err = ($urandom_range(99, 0) < error_percent);
      r_data = {FIELD_W'($urandom), FIELD_W'($urandom)};
    end
    @(negedge clk);
    if (loads_done == 0 || most_owed < 4) $error("dma: too few loads or bursts in flight");
    $display("dma: %0d loads done, at most %0d bursts owed", loads_done, most_owed);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.done_valid) loads_done <= loads_done + 1;
      if ($countones(u_harness.owed_r) > most_owed) most_owed <= $countones(u_harness.owed_r);
      if (!(ok_unique && ok_free && ok_progress)) $error("dma: harness flag low");
    end
  end

  initial begin
    loads_done = 0;
    most_owed  = 0;
  end

endmodule
