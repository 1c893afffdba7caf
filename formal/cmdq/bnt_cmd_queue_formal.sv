module bnt_cmd_queue_formal
  import bnt_pkg::*;
#(
    parameter int unsigned         LOG_ONCHIP   = 4,
    parameter int unsigned         FIELD_W      = 16,
    parameter logic        [255:0] MODULUS      = 256'h3001,
    parameter int unsigned         RING_SIZE    = 5,
    parameter int unsigned         RESET_CYCLES = 1
) (
    input  logic                i_clk,
    input  logic                i_enable,
    input  logic                i_abort,
    input  logic                i_head_step,
    input  logic                i_dfetch_ready,
    input  logic                i_desc_go,
    input  logic                i_desc_err,
    input  logic [         9:0] i_desc_ctrl,
    input  logic                i_job_ready,
    input  logic                i_result_go,
    input  logic [JOB_ID_W-1:0] i_result_slot,
    input  logic [         1:0] i_result_code,
    input  logic                i_swr_ready,
    input  logic                i_swr_done_go,
    input  logic                i_swr_err,
    input  logic                i_swr_decerr,
    output logic                o_rst_n,
    output logic                o_ok_order,
    output logic                o_ok_status,
    output logic                o_ok_in_flight,
    output logic                o_ok_jobs,
    output logic                o_ok_dispatch,
    output logic                o_ok_rewrite,
    output logic                o_ok_held,
    output logic                o_ok_fetch_order,
    output logic                o_ok_fetch_enable,
    output logic                o_ok_fetch_held,
    output logic                o_ok_fetch_quiet,
    output logic                o_rewritten,
    output logic                o_fetch_resumed
);

  localparam logic [AXI_ADDR_W-1:0] RING_BASE = 64'h1000;
  localparam int unsigned DESC_SHIFT = $clog2(DESC_BYTES);
  localparam int unsigned INDEX_SHIFT = 8;
  localparam int unsigned FLIGHT_W = 3;

  logic [1:0] reset_count_r = '0;
  logic rst_n;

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
  logic dfetch_valid;
  logic [AXI_ADDR_W-1:0] dfetch_addr;
  logic desc_valid;
  logic [AXI_DATA_W-1:0] desc_data;
  logic desc_last;
  logic [1:0] desc_resp;
  logic job_valid;
  job_t job;
  logic abort_out;
  logic result_valid;
  job_status_t result;
  logic swr_valid;
  logic [AXI_ADDR_W-1:0] swr_addr;
  logic [95:0] swr_data;
  logic swr_done_valid;
  logic [1:0] swr_done_resp;

  // software ring, descriptor memory, sequencer and status write port
  logic [RING_IDX_W-1:0] head_r;
  logic [RING_IDX_W-1:0] head_next;
  logic dfetch_fire;
  logic [1:0] desc_owed_r;
  logic [RING_IDX_W-1:0] desc_index_r;
  logic job_fire;
  logic [JOB_SLOTS-1:0] running_r;
  logic [JOB_SLOTS-1:0][RING_IDX_W-1:0] running_index_r;
  logic swr_fire;
  logic swr_owed_r;
  logic swr_ok;
  logic swr_fail;
  logic desc_fail;
  logic queue_enable;
  logic qerr_seen_r;

  // reference ring order
  logic [RING_IDX_W-1:0] expect_r;
  logic [FLIGHT_W-1:0] in_flight_r;
  status_code_e written_code;
  logic own_code;
  int unsigned running_count;
  logic [RING_IDX_W-1:0] fetch_expect_r;
  logic [RING_IDX_W-1:0] fetch_index;
  logic [RING_IDX_W-1:0] dispatch_index;
  logic [RING_IDX_W-1:0] last_dispatch_r;
  logic [RING_SIZE-1:0] unreported_r;
  logic [95:0] swr_word_r;
  logic [95:0] failed_word_r;
  logic retry_r;
  logic held_r;
  logic armed_r;
  logic kept_r;
  logic kept_low_r;
  logic kept_prev_r;
  logic kept;
  logic enable_prev_r;
  logic rewrite_r;
  logic resumed_r;

  // a reset of RESET_CYCLES at the start
  // simulation needs more than one cycle because the unit's own assertions take a reset that
  // ends on the first edge as already over
  always_ff @(posedge i_clk) begin
    if (!rst_n) reset_count_r <= reset_count_r + 1'b1;
  end
  assign rst_n = (reset_count_r == 2'(RESET_CYCLES));

  function automatic logic [RING_IDX_W-1:0] ring_next(input logic [RING_IDX_W-1:0] index);
    return (index == RING_IDX_W'(RING_SIZE - 1)) ? '0 : index + 1'b1;
  endfunction

  // distance from the oldest entry without an OKAY status
  function automatic logic [RING_IDX_W-1:0] ring_distance(input logic [RING_IDX_W-1:0] index,
                                                          input logic [RING_IDX_W-1:0] oldest);
    return (index >= oldest) ? index - oldest : index + RING_IDX_W'(RING_SIZE) - oldest;
  endfunction

  // software appends while the ring has room, one slot is kept empty
  assign head_next = ring_next(head_r);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      head_r <= '0;
    end else if (i_head_step && head_next != ring_tail) begin
      head_r <= head_next;
    end
  end

  // descriptor fetch answered with two beats
  // the ring index is placed in the source and destination addresses, so that a job can be
  // traced to its ring entry
  assign dfetch_fire = dfetch_valid && i_dfetch_ready;
  assign desc_valid = (desc_owed_r != '0) && i_desc_go;
  assign desc_last = (desc_owed_r == 2'd1);
  assign desc_resp = i_desc_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign desc_fail = desc_valid && desc_last && (desc_resp != AXI_RESP_OKAY || u_dut.hold_resp_r != AXI_RESP_OKAY);

  always_comb begin
    desc_data = '0;
    if (!desc_last) begin
      desc_data[DESC_CTRL_LSB+:10] = i_desc_ctrl;
      desc_data[DESC_SRC_LSB+:AXI_ADDR_W] = AXI_ADDR_W'(desc_index_r) << INDEX_SHIFT;
      desc_data[DESC_DST_LSB+:AXI_ADDR_W] = AXI_ADDR_W'(desc_index_r) << INDEX_SHIFT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      desc_owed_r  <= '0;
      desc_index_r <= '0;
    end else if (dfetch_fire) begin
      desc_owed_r  <= 2'd2;
      desc_index_r <= RING_IDX_W'((dfetch_addr - RING_BASE) >> DESC_SHIFT);
    end else if (desc_valid) begin
      desc_owed_r <= desc_owed_r - 1'b1;
    end
  end

  // the sequencer returns results of running jobs in any order
  assign job_fire = job_valid && i_job_ready;
  assign result_valid = i_result_go && running_r[i_result_slot];

  always_comb begin
    result = '0;
    result.index = INDEX_W'(running_index_r[i_result_slot]);
    case (i_result_code)
      2'd0: result.code = ST_DONE;
      2'd1: result.code = ST_BAD_ROOT;
      2'd2: result.code = ST_NON_CANONICAL;
      default: begin
        result.code = ST_AXI_ERROR;
        result.axi_resp = AXI_RESP_SLVERR;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      running_r <= '0;
    end else begin
      if (result_valid) running_r[i_result_slot] <= 1'b0;
      if (job_fire) begin
        running_r[job.slot] <= 1'b1;
        running_index_r[job.slot] <= RING_IDX_W'(job.desc.src >> INDEX_SHIFT);
      end
    end
  end

  // status writes answered once each, with OKAY, SLVERR or DECERR
  assign swr_fire = swr_valid && i_swr_ready;
  assign swr_done_valid = swr_owed_r && i_swr_done_go;
  assign swr_done_resp = !i_swr_err ? AXI_RESP_OKAY :
      i_swr_decerr ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
  assign swr_ok = swr_done_valid && !i_swr_err;
  assign swr_fail = swr_done_valid && i_swr_err;

  // the register block clears CTRL.ENABLE in the cycle after o_qerr_valid, so the enable is
  // held low there and is free in every other cycle
  always_ff @(posedge i_clk) begin
    if (!rst_n) qerr_seen_r <= 1'b0;
    else qerr_seen_r <= qerr_valid;
  end
  assign queue_enable = i_enable && !qerr_seen_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) swr_owed_r <= 1'b0;
    else if (swr_fire) swr_owed_r <= 1'b1;
    else if (swr_done_valid) swr_owed_r <= 1'b0;
  end

  bnt_cmd_queue #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS),
      .MAX_LOG_N (LOG_ONCHIP)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_enable         (queue_enable),
      .i_abort          (i_abort),
      .i_ring_reset     (1'b0),
      .i_ring_base      (RING_BASE),
      .i_ring_size      (RING_IDX_W'(RING_SIZE)),
      .i_ring_head      (head_r),
      .o_ring_tail      (ring_tail),
      .o_busy           (busy),
      .o_jobs           (jobs),
      .o_complete_valid (complete_valid),
      .o_complete_status(complete_status),
      .o_complete_index (complete_index),
      .o_complete_irq   (complete_irq),
      .o_qerr_valid     (qerr_valid),
      .o_qerr_channel   (qerr_channel),
      .o_qerr_resp      (qerr_resp),
      .o_qerr_index     (qerr_index),
      .o_qerr_addr      (qerr_addr),
      .o_dfetch_valid   (dfetch_valid),
      .o_dfetch_addr    (dfetch_addr),
      .i_dfetch_ready   (i_dfetch_ready),
      .i_desc_valid     (desc_valid),
      .i_desc_data      (desc_data),
      .i_desc_last      (desc_last),
      .i_desc_resp      (desc_resp),
      .o_job_valid      (job_valid),
      .o_job            (job),
      .i_job_ready      (i_job_ready),
      .o_abort          (abort_out),
      .i_result_valid   (result_valid),
      .i_result_slot    (i_result_slot),
      .i_result         (result),
      .o_swr_valid      (swr_valid),
      .o_swr_addr       (swr_addr),
      .o_swr_data       (swr_data),
      .i_swr_ready      (i_swr_ready),
      .i_swr_done_valid (swr_done_valid),
      .i_swr_done_resp  (swr_done_resp)
  );

  // ring order of status writes, jobs in flight
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      expect_r    <= '0;
      in_flight_r <= '0;
    end else begin
      if (swr_ok) expect_r <= ring_next(expect_r);
      in_flight_r <= in_flight_r + FLIGHT_W'(dfetch_fire) - FLIGHT_W'(desc_fail) -
          FLIGHT_W'(swr_ok);
    end
  end

  // ring order of descriptor fetches, a failed descriptor is fetched again
  assign fetch_index = RING_IDX_W'((dfetch_addr - RING_BASE) >> DESC_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!rst_n) fetch_expect_r <= '0;
    else if (desc_fail) fetch_expect_r <= desc_index_r;
    else if (dfetch_fire) fetch_expect_r <= ring_next(fetch_expect_r);
  end

  // jobs handed to the sequencer without an OKAY status yet
  assign dispatch_index = RING_IDX_W'(job.desc.src >> INDEX_SHIFT);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      unreported_r <= '0;
      last_dispatch_r <= '0;
    end else begin
      if (swr_ok) unreported_r[expect_r] <= 1'b0;
      if (job_fire) begin
        unreported_r[dispatch_index] <= 1'b1;
        last_dispatch_r <= dispatch_index;
      end
    end
  end

  // after a failed status write the word is written again unchanged, no status write starts
  // before the enable has been low and high again, and no fetch is offered from the first
  // cycle with the enable low until every kept word is written
  always_ff @(posedge i_clk) begin
    if (swr_fire) swr_word_r <= swr_data;
    if (swr_fail) failed_word_r <= swr_word_r;
  end

  assign kept = kept_r && in_flight_r != 0;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      retry_r <= 1'b0;
      held_r <= 1'b0;
      armed_r <= 1'b0;
      kept_r <= 1'b0;
      kept_low_r <= 1'b0;
      kept_prev_r <= 1'b0;
      enable_prev_r <= 1'b0;
      rewrite_r <= 1'b0;
      resumed_r <= 1'b0;
    end else begin
      if (swr_fire) retry_r <= 1'b0;
      if (swr_fail) retry_r <= 1'b1;

      if (held_r && !queue_enable) armed_r <= 1'b1;
      if (armed_r && queue_enable) begin
        held_r  <= 1'b0;
        armed_r <= 1'b0;
      end
      if (swr_fail) held_r <= 1'b1;

      kept_r <= swr_fail || kept;
      kept_low_r <= kept && (kept_low_r || !queue_enable);
      kept_prev_r <= kept;
      enable_prev_r <= queue_enable;

      // reach of a second write and of the first fetch after it
      if (swr_fire) rewrite_r <= retry_r;
      if (kept_r && !kept) resumed_r <= 1'b1;
    end
  end

  // bad and aborted descriptors are completed by the queue without a sequencer result
  assign written_code = status_code_e'(swr_data[3:0]);
  assign own_code = (written_code == ST_BAD_DESC) || (written_code == ST_ABORTED);

  assign o_rst_n = rst_n;
  assign o_ok_order = !rst_n || !swr_fire ||
      ((swr_addr == RING_BASE + (AXI_ADDR_W'(expect_r) << DESC_SHIFT)) && (expect_r != head_r));
  assign o_ok_status = !rst_n || !swr_fire || own_code || (swr_data[31:8] == INDEX_W'(expect_r));
  assign running_count = $countones(running_r);
  assign o_ok_in_flight = !rst_n || ((in_flight_r <= FLIGHT_W'(JOBS_IN_FLIGHT)) &&
      (jobs <= 3'(JOBS_IN_FLIGHT)) && (running_count <= JOBS_IN_FLIGHT));
  assign o_ok_jobs = !rst_n || ((jobs == in_flight_r) &&
      (busy == (in_flight_r != 0 || swr_valid || swr_owed_r)));
  assign o_ok_dispatch = !rst_n || !job_fire ||
      ((ring_distance(dispatch_index, expect_r) < ring_distance(head_r, expect_r)) &&
       !unreported_r[dispatch_index] && (!unreported_r[last_dispatch_r] ||
       ring_distance(dispatch_index, expect_r) > ring_distance(last_dispatch_r, expect_r)));
  assign o_ok_rewrite = !rst_n || !swr_fire || !retry_r || (swr_data == failed_word_r);
  assign o_ok_held = !rst_n || !(swr_valid && held_r);
  assign o_ok_fetch_order = !rst_n || !dfetch_fire ||
      ((fetch_index == fetch_expect_r) && (fetch_expect_r != head_r));
  assign o_ok_fetch_enable = !rst_n || !dfetch_valid || (queue_enable && enable_prev_r);
  assign o_ok_fetch_held = !rst_n || !(dfetch_valid && kept && kept_low_r);
  assign o_ok_fetch_quiet = !rst_n || !(dfetch_fire && kept && kept_prev_r);
  assign o_rewritten = rst_n && swr_ok && rewrite_r;
  assign o_fetch_resumed = rst_n && dfetch_fire && resumed_r;

endmodule
