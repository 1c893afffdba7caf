module bnt_dma_rd_formal
  import bnt_pkg::*;
#(
    parameter int unsigned         LOG_ONCHIP     = 4,
    parameter int unsigned         FIELD_W        = 16,
    parameter logic        [255:0] MODULUS        = 256'h3001,
    parameter int unsigned         PROGRESS_BOUND = 6,
    parameter int unsigned         RESET_CYCLES   = 1
) (
    input  logic                             i_clk,
    input  logic                             i_ld_req,
    input  logic [JOB_ID_W-1:0]              i_ld_slot,
    input  logic [         6:0]              i_ld_beat,
    input  logic [ LOG_N_W-1:0]              i_ld_log_n,
    input  logic [         2:0]              i_ld_mode,
    input  logic                             i_ld_tile,
    input  logic [         2:0]              i_ld_pitch,
    input  logic                             i_dfetch_req,
    input  logic                             i_arready,
    input  logic                             i_r_go,
    input  logic [AXI_ID_W-1:0]              i_r_id,
    input  logic                             i_r_err,
    input  logic [         1:0][FIELD_W-1:0] i_r_data,
    output logic                             o_rst_n,
    output logic                             o_ok_unique,
    output logic                             o_ok_free,
    output logic                             o_ok_progress
);

  localparam int unsigned TAGS = 1 << AXI_ID_W;
  localparam int unsigned LEFT_W = 5;
  localparam int unsigned PENDING_W = 3;
  localparam int unsigned TIMER_W = $clog2(PROGRESS_BOUND + 1);
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);

  logic [1:0] reset_count_r = '0;
  logic rst_n;

  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic dfetch_ready;
  logic desc_valid;
  logic [AXI_DATA_W-1:0] desc_data;
  logic desc_last;
  logic [1:0] desc_resp;
  logic ld_valid;
  dma_req_t ld;
  logic ld_ready;
  logic done_valid;
  dma_done_t done;
  logic err_valid;
  logic sp_wr_valid;
  logic sp_wr_buf;
  logic [1:0][LOG_ONCHIP-1:0] sp_wr_addr;
  logic [1:0][FIELD_W-1:0] sp_wr_data;
  logic tw_wr_valid;
  logic tw_wr_buf;
  logic [1:0][LOG_ONCHIP-1:0] tw_wr_addr;
  logic [1:0][FIELD_W-1:0] tw_wr_data;

  // bursts the memory owes, by id
  logic [TAGS-1:0] owed_r;
  logic [TAGS-1:0][LEFT_W-1:0] left_r;
  logic [TAGS-1:0] last_seen_r;
  logic [TAGS-1:0] held;
  logic [TAGS-1:0] tag_busy;
  logic ar_fire;
  logic r_fire;
  logic [PENDING_W-1:0] pending_r;
  logic quiet;
  logic [TIMER_W-1:0] timer_r;

  // a reset of RESET_CYCLES at the start
  // simulation needs more than one cycle because the unit's own assertions take a reset that
  // ends on the first edge as already over
  always_ff @(posedge i_clk) begin
    if (!rst_n) reset_count_r <= reset_count_r + 1'b1;
  end
  assign rst_n = (reset_count_r == 2'(RESET_CYCLES));

  // load requests inside the interface rules: beat-aligned, 2 to 2^LOG_ONCHIP elements, or
  // 256-byte aligned tiles at a pitch of 8 to 1024 elements
  always_comb begin
    ld = '0;
    ld.slot = i_ld_slot;
    ld.addr = AXI_ADDR_W'(i_ld_beat) << BEAT_SHIFT;
    ld.log_n = (i_ld_log_n == '0 || i_ld_log_n > LOG_N_W'(LOG_ONCHIP)) ? LOG_N_W'(1) : i_ld_log_n;
    ld.buf_sel = i_ld_mode[0];
    ld.to_twiddle = i_ld_mode[1];
    ld.bitrev = i_ld_mode[2];
    if (i_ld_tile) begin
      ld.addr = AXI_ADDR_W'(i_ld_beat[6:2]) << (BEAT_SHIFT + 2);
      ld.log_n = LOG_N_W'(LOG_ONCHIP);
      ld.bitrev = 1'b0;
      ld.tile = 1'b1;
      ld.log_rows = LOG_N_W'(LOG_ONCHIP - TILE_LOG_W);
      ld.log_pitch = LOG_N_W'(TILE_LOG_W) + LOG_N_W'(i_ld_pitch);
    end
  end
  assign ld_valid = i_ld_req;

  // read data only for bursts owed, with the right beat count
  assign ar_fire = arvalid && i_arready;
  assign rvalid = i_r_go && rready && owed_r[i_r_id];
  assign rid = i_r_id;
  assign rlast = (left_r[i_r_id] == LEFT_W'(1));
  assign rresp = (i_r_err && i_r_id != DESC_TAG) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign r_fire = rvalid && rready;

  always_comb begin
    rdata = '0;
    rdata[0+:FIELD_W] = i_r_data[0];
    rdata[SLOT_W+:FIELD_W] = i_r_data[1];
  end

  bnt_dma_rd #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (i_arready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .i_dfetch_valid (i_dfetch_req),
      .i_dfetch_addr  ('0),
      .o_dfetch_ready (dfetch_ready),
      .o_desc_valid   (desc_valid),
      .o_desc_data    (desc_data),
      .o_desc_last    (desc_last),
      .o_desc_resp    (desc_resp),
      .i_ld_valid     (ld_valid),
      .i_ld           (ld),
      .o_ld_ready     (ld_ready),
      .o_ld_done_valid(done_valid),
      .o_ld_done      (done),
      .o_err_valid    (err_valid),
      .o_err_slot     (),
      .i_err_first    (err_valid),
      .o_sp_wr_valid  (sp_wr_valid),
      .o_sp_wr_buf    (sp_wr_buf),
      .o_sp_wr_addr   (sp_wr_addr),
      .o_sp_wr_data   (sp_wr_data),
      .o_tw_wr_valid  (tw_wr_valid),
      .o_tw_wr_buf    (tw_wr_buf),
      .o_tw_wr_addr   (tw_wr_addr),
      .o_tw_wr_data   (tw_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      owed_r      <= '0;
      left_r      <= '0;
      last_seen_r <= '0;
    end else begin
      last_seen_r <= '0;
      if (r_fire) begin
        left_r[rid] <= left_r[rid] - 1'b1;
        if (rlast) begin
          owed_r[rid]      <= 1'b0;
          last_seen_r[rid] <= 1'b1;
        end
      end
      if (ar_fire) begin
        owed_r[arid] <= 1'b1;
        left_r[arid] <= LEFT_W'(arlen) + 1'b1;
      end
    end
  end

  // a tag is busy from the read address until the cycle after its last beat
  always_comb begin
    for (int unsigned t = 0; t < TAGS; t++) begin
      held[t] = arvalid && (arid == AXI_ID_W'(t));
      tag_busy[t] = owed_r[t] || held[t] || last_seen_r[t];
    end
  end

  // progress: with loads pending, no burst owed and no read address waiting, a load
  // completes or a burst is issued within PROGRESS_BOUND cycles
  assign quiet = (pending_r != '0) && (owed_r == '0) && !arvalid && (last_seen_r == '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      pending_r <= '0;
      timer_r   <= '0;
    end else begin
      pending_r <= pending_r + PENDING_W'(ld_valid && ld_ready) - PENDING_W'(done_valid);
      if (quiet && !done_valid) timer_r <= timer_r + 1'b1;
      else timer_r <= '0;
    end
  end

  assign o_rst_n = rst_n;
  assign o_ok_unique = !rst_n || !ar_fire || !owed_r[arid];
  // the descriptor tag never enters the pool and is tracked by its own busy flag
  assign o_ok_free = !rst_n || ((u_dut.tag_free_r == {1'b0, ~tag_busy[DESC_TAG-1:0]}) &&
      (u_dut.desc_busy_r == tag_busy[DESC_TAG]));
  assign o_ok_progress = !rst_n || (timer_r < TIMER_W'(PROGRESS_BOUND));

endmodule
