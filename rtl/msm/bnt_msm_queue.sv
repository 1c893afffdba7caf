module bnt_msm_queue
  import bnt_pkg::*;
  import bnt_msm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_enable,
    input  logic                  i_abort,
    input  logic                  i_ring_reset,
    input  logic [AXI_ADDR_W-1:0] i_ring_base,
    input  logic [RING_IDX_W-1:0] i_ring_size,
    input  logic [RING_IDX_W-1:0] i_ring_head,
    output logic [RING_IDX_W-1:0] o_ring_tail,
    output logic                  o_busy,

    output logic                  o_complete_valid,
    output logic [          31:0] o_complete_status,
    output logic [RING_IDX_W-1:0] o_complete_index,
    output logic                  o_complete_irq,
    output logic                  o_complete_axi_error,
    output logic [AXI_ADDR_W-1:0] o_complete_err_addr,

    output logic                  o_qerr_valid,
    output logic                  o_qerr_channel,
    output logic [           1:0] o_qerr_resp,
    output logic [RING_IDX_W-1:0] o_qerr_index,
    output logic [AXI_ADDR_W-1:0] o_qerr_addr,

    output logic                  o_desc_valid,
    input  logic                  i_desc_ready,
    output logic [AXI_ADDR_W-1:0] o_desc_addr,
    input  logic                  i_desc_rvalid,
    input  logic [AXI_DATA_W-1:0] i_desc_data,
    input  logic [           1:0] i_desc_resp,

    output logic     o_job_valid,
    input  logic     i_job_ready,
    output msm_job_t o_job,
    output logic     o_job_abort,

    input logic        i_done_valid,
    input msm_status_t i_done_status,

    output logic                  o_status_valid,
    input  logic                  i_status_ready,
    output logic [AXI_ADDR_W-1:0] o_status_addr,
    output logic [AXI_DATA_W-1:0] o_status_data,
    input  logic                  i_status_done,
    input  logic [           1:0] i_status_resp
);

  localparam int unsigned DESC_SHIFT = $clog2(MSM_DESC_BYTES);
  localparam int unsigned INDEX_TOP = DESC_SHIFT + RING_IDX_W;
  localparam int unsigned BASE_HIGH_W = AXI_ADDR_W - INDEX_TOP;

  typedef enum logic [2:0] {
    QUEUE_IDLE,
    QUEUE_FETCH,
    QUEUE_DESC,
    QUEUE_CHECK,
    QUEUE_START,
    QUEUE_RUN,
    QUEUE_STATUS,
    QUEUE_STATUS_WAIT
  } queue_e;

  queue_e                        state_r;
  queue_e                        state_nxt;
  logic        [ RING_IDX_W-1:0] tail_r;
  logic        [ RING_IDX_W-1:0] tail_nxt;
  logic        [ AXI_ADDR_W-1:0] desc_addr_r;
  logic        [ MSM_DESC_W-1:0] desc_raw_r;
  logic                          desc_bad_r;
  logic                          abort_r;
  logic                          abort_nxt;
  msm_status_t                   status_r;
  msm_status_t                   status_nxt;
  logic                          irq_r;
  logic                          status_kept_r;
  logic                          ring_wrap;
  logic                          fetch_go;
  logic                          desc_error;
  logic                          status_error;
  logic                          job_fire;
  logic                          status_fire;
  logic        [   RING_IDX_W:0] desc_low;
  logic        [BASE_HIGH_W-1:0] base_high_next_r;
  logic        [ AXI_ADDR_W-1:0] desc_addr;

  // fetch at the tail while the ring holds a job and none is in flight
  assign fetch_go = state_r == QUEUE_IDLE && i_enable && tail_r != i_ring_head && !i_ring_reset;
  assign desc_error = i_desc_rvalid && i_desc_resp != AXI_RESP_OKAY;
  assign status_error = i_status_done && i_status_resp != AXI_RESP_OKAY;
  assign job_fire = o_job_valid && i_job_ready;
  assign status_fire = o_status_valid && i_status_ready;
  assign ring_wrap = tail_r + RING_IDX_W'(1) == i_ring_size;

  // The descriptor address adds the tail to the ring base below bit INDEX_TOP and takes the base
  // above it, or that part plus one, which is registered a cycle ahead. The base changes only
  // while the queue is disabled and idle, and enabling it takes a later access, so the
  // registered sum is never stale when a fetch starts.
  always_ff @(posedge i_clk) begin
    base_high_next_r <= i_ring_base[AXI_ADDR_W-1:INDEX_TOP] + 1'b1;
  end

  assign desc_low = {1'b0, i_ring_base[INDEX_TOP-1:DESC_SHIFT]} + {1'b0, tail_r};
  assign desc_addr = {
    desc_low[RING_IDX_W] ? base_high_next_r : i_ring_base[AXI_ADDR_W-1:INDEX_TOP],
    desc_low[RING_IDX_W-1:0],
    i_ring_base[DESC_SHIFT-1:0]
  };

  always_comb begin
    state_nxt  = state_r;
    tail_nxt   = tail_r;
    abort_nxt  = abort_r;
    status_nxt = status_r;

    if (i_abort && state_r inside {QUEUE_FETCH, QUEUE_DESC, QUEUE_CHECK, QUEUE_START, QUEUE_RUN}) begin
      abort_nxt = 1'b1;
    end

    unique case (state_r)
      QUEUE_IDLE: begin
        abort_nxt = 1'b0;
        if (fetch_go) state_nxt = QUEUE_FETCH;
      end
      QUEUE_FETCH: begin
        if (o_desc_valid && i_desc_ready) state_nxt = QUEUE_DESC;
        else if (!i_enable) state_nxt = QUEUE_IDLE;
      end
      QUEUE_DESC: begin
        if (desc_error) state_nxt = QUEUE_IDLE;
        else if (i_desc_rvalid) state_nxt = QUEUE_CHECK;
      end
      QUEUE_CHECK: begin
        status_nxt = '0;
        if (desc_bad_r) begin
          status_nxt.code = ST_BAD_DESC;
          state_nxt = QUEUE_STATUS;
        end else if (abort_r || i_abort) begin
          status_nxt.code = ST_ABORTED;
          state_nxt = QUEUE_STATUS;
        end else begin
          state_nxt = QUEUE_START;
        end
      end
      QUEUE_START: begin
        if (job_fire) state_nxt = QUEUE_RUN;
      end
      QUEUE_RUN: begin
        if (i_done_valid) begin
          status_nxt = i_done_status;
          state_nxt  = QUEUE_STATUS;
        end
      end
      QUEUE_STATUS: begin
        if (status_fire) state_nxt = QUEUE_STATUS_WAIT;
      end
      QUEUE_STATUS_WAIT: begin
        if (i_status_done && status_error) begin
          state_nxt = QUEUE_STATUS;
        end else if (i_status_done) begin
          state_nxt = QUEUE_IDLE;
          tail_nxt  = ring_wrap ? '0 : tail_r + RING_IDX_W'(1);
        end
      end
      default: state_nxt = QUEUE_IDLE;
    endcase

    if (i_ring_reset) tail_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= QUEUE_IDLE;
      tail_r <= '0;
      abort_r <= 1'b0;
      status_r <= '0;
      desc_addr_r <= '0;
      desc_bad_r <= 1'b0;
      irq_r <= 1'b0;
      status_kept_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      tail_r   <= tail_nxt;
      abort_r  <= abort_nxt;
      status_r <= status_nxt;
      if (state_r == QUEUE_IDLE) begin
        desc_addr_r <= desc_addr;
      end
      if (state_r == QUEUE_DESC) desc_bad_r <= msm_desc_bad(i_desc_data);
      if (state_r == QUEUE_DESC) irq_r <= i_desc_data[MSM_DESC_CTRL_LSB+MSM_CTRL_IRQ_BIT];
      if (state_r == QUEUE_STATUS && i_enable) status_kept_r <= 1'b0;
      if (state_r == QUEUE_STATUS_WAIT && i_status_done) status_kept_r <= status_error;
    end
  end

  // descriptor image, data only
  always_ff @(posedge i_clk) begin
    if (state_r == QUEUE_DESC && i_desc_rvalid) desc_raw_r <= i_desc_data;
  end

  // A fetch decided in the cycle of the access that clears the enable is dropped, so that no
  // fetch reaches AR later than the cycle after that access.
  assign o_desc_valid = state_r == QUEUE_FETCH && i_enable;
  assign o_desc_addr = desc_addr_r;

  assign o_job_valid = state_r == QUEUE_START;
  assign o_job.ring_index = tail_r;
  assign o_job.desc = msm_desc_decode(desc_raw_r);
  assign o_job_abort = abort_r;

  // After a failed status write the job keeps its outcome and the same word is written again
  // once the queue is enabled. Fetching from the tail instead would run the job twice.
  assign o_status_valid = state_r == QUEUE_STATUS && (!status_kept_r || i_enable);
  assign o_status_addr = desc_addr_r;
  assign o_status_data = msm_status_beat(status_r);

  assign o_ring_tail = tail_r;
  // a job counts from the first cycle of its fetch on the read address channel
  assign o_busy = !(state_r inside {QUEUE_IDLE, QUEUE_FETCH});

  // completion after an okay status write
  assign o_complete_valid = state_r == QUEUE_STATUS_WAIT && i_status_done && !status_error;
  assign o_complete_status = o_status_data[MSM_DESC_STATUS_LSB+:32];
  assign o_complete_index = tail_r;
  assign o_complete_irq = irq_r;
  assign o_complete_axi_error = status_r.code == ST_AXI_ERROR;
  assign o_complete_err_addr = status_r.err_addr;

  // queue errors
  assign o_qerr_valid = (state_r == QUEUE_DESC && desc_error) ||
      (state_r == QUEUE_STATUS_WAIT && status_error);
  assign o_qerr_channel = state_r == QUEUE_STATUS_WAIT;
  assign o_qerr_resp = state_r == QUEUE_STATUS_WAIT ? i_status_resp : i_desc_resp;
  assign o_qerr_index = tail_r;
  assign o_qerr_addr = desc_addr_r;

`ifndef SYNTHESIS
  a_status_code_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_status_valid |-> status_r.code inside {ST_DONE, ST_NON_CANONICAL, ST_AXI_ERROR, ST_ABORTED,
                                              ST_BAD_DESC});

  a_done_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> state_r == QUEUE_RUN);

  a_desc_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_rvalid |-> state_r == QUEUE_DESC);

  a_status_done_only_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_done |-> state_r == QUEUE_STATUS_WAIT);

  a_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));

  a_desc_addr_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_go |-> desc_addr == addr_add(
      i_ring_base, AXI_ADDR_W'(tail_r) << DESC_SHIFT
  ));

  a_fetch_only_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_desc_valid |-> i_enable);

  // the kept word waits for the enable, which the queue error itself clears
  a_enable_low_after_qerr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_qerr_valid |=> !i_enable);

  a_kept_until_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      status_kept_r |-> state_r inside {QUEUE_STATUS, QUEUE_STATUS_WAIT});

  a_tail_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ring_size != 0 && !i_ring_reset |-> o_ring_tail < i_ring_size);
`endif

endmodule
