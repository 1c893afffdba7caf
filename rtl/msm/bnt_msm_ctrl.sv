module bnt_msm_ctrl
  import bnt_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 384,
    parameter int unsigned PASSES  = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     i_job_valid,
    output logic     o_job_ready,
    input  msm_job_t i_job,
    input  logic     i_job_abort,

    output logic        o_done_valid,
    output msm_status_t o_done_status,

    output logic                   o_bucket_clear,
    output logic                   o_load_start,
    output logic [    MSM_N_W-1:0] o_load_n,
    output logic [ AXI_ADDR_W-1:0] o_load_points,
    output logic [ AXI_ADDR_W-1:0] o_load_scalars,
    output logic                   o_load_abort,
    input  logic                   i_load_done,
    input  logic                   i_load_idle,
    input  logic                   i_bad_valid,
    input  logic [MSM_INDEX_W-1:0] i_bad_index,
    input  logic                   i_bad_point,
    input  logic                   i_bad_scalar,
    output logic [     PASS_W-1:0] o_pass,
    input  logic                   i_recoder_idle,
    input  logic                   i_sched_idle,

    output logic o_reduce_phase,
    output logic o_reduce_start,
    input logic i_reduce_done,
    output logic o_combine_start,
    input logic i_combine_done,
    input logic [3*FIELD_W-1:0] i_combine_result,
    output logic o_reduce_abort,
    input logic i_reduce_idle,

    output logic                  o_result_valid,
    input  logic                  i_result_ready,
    output logic [AXI_ADDR_W-1:0] o_result_addr,
    output logic [ 3*FIELD_W-1:0] o_result,
    input  logic                  i_result_done,
    input  logic [           1:0] i_result_resp,

    input logic       i_read_error_valid,
    input axi_error_t i_read_error,
    input logic       i_reads_idle,
    input logic       i_writes_idle,

    output logic o_acc_cycle
);

  // idle must hold this long before a drain ends, to cover items moving between units
  localparam int unsigned DRAIN_HOLD = 4;
  localparam int unsigned DRAIN_HOLD_W = $clog2(DRAIN_HOLD + 1);

  typedef enum logic [3:0] {
    CTRL_IDLE,
    CTRL_PASS_START,
    CTRL_ACCUMULATE,
    CTRL_ACC_DRAIN,
    CTRL_REDUCE,
    CTRL_COMBINE,
    CTRL_RESULT,
    CTRL_RESULT_WAIT,
    CTRL_STOP,
    CTRL_REPORT
  } ctrl_e;

  ctrl_e                          state_r;
  ctrl_e                          state_nxt;
  msm_desc_t                      desc_r;
  logic        [      PASS_W-1:0] pass_r;
  logic        [      PASS_W-1:0] pass_nxt;
  msm_status_t                    status_r;
  msm_status_t                    status_nxt;
  logic                           failed_r;
  logic                           failed_nxt;
  logic        [   3*FIELD_W-1:0] result_r;
  logic        [DRAIN_HOLD_W-1:0] quiet_r;
  logic                           reduce_phase_r;
  logic                           all_idle;
  logic                           quiet;
  logic                           last_pass;
  logic                           running;
  logic                           stop_reads;
  logic                           accumulating;

  assign all_idle = i_load_idle && i_recoder_idle && i_sched_idle && i_reduce_idle &&
      i_reads_idle && i_writes_idle;
  assign quiet = quiet_r == DRAIN_HOLD_W'(DRAIN_HOLD);
  assign last_pass = pass_r == PASS_W'(PASSES - 1);
  assign running = state_r inside {CTRL_PASS_START, CTRL_ACCUMULATE, CTRL_ACC_DRAIN, CTRL_REDUCE,
                                   CTRL_COMBINE};
  assign stop_reads = failed_r || state_r == CTRL_STOP;

  // the loader clears its offender flag only when a pass starts, so the flag of an earlier job
  // still shows in the start cycle
  assign accumulating = state_r inside {CTRL_ACCUMULATE, CTRL_ACC_DRAIN};

  // the first failure of a job decides its status
  always_comb begin
    failed_nxt = failed_r;
    status_nxt = status_r;
    if (running && !failed_r) begin
      if (i_read_error_valid) begin
        failed_nxt = 1'b1;
        status_nxt.code = ST_AXI_ERROR;
        status_nxt.axi_write = 1'b0;
        status_nxt.axi_resp = i_read_error.resp;
        status_nxt.err_addr = i_read_error.addr;
      end else if (i_bad_valid && accumulating) begin
        failed_nxt = 1'b1;
        status_nxt.code = ST_NON_CANONICAL;
        status_nxt.index = i_bad_index;
        status_nxt.bad_point = i_bad_point;
        status_nxt.bad_scalar = i_bad_scalar;
      end else if (i_job_abort) begin
        failed_nxt = 1'b1;
        status_nxt.code = ST_ABORTED;
      end
    end
    if (state_r == CTRL_RESULT_WAIT && i_result_done) begin
      if (i_result_resp != AXI_RESP_OKAY) begin
        status_nxt.code = ST_AXI_ERROR;
        status_nxt.axi_write = 1'b1;
        status_nxt.axi_resp = i_result_resp;
        status_nxt.err_addr = desc_r.result;
      end else if (i_job_abort) begin
        status_nxt.code = ST_ABORTED;
      end
    end
    if (state_r == CTRL_IDLE) begin
      failed_nxt = 1'b0;
      status_nxt = '0;
      status_nxt.code = ST_DONE;
    end
  end

  always_comb begin
    state_nxt = state_r;
    pass_nxt  = pass_r;
    unique case (state_r)
      CTRL_IDLE: begin
        pass_nxt = '0;
        if (i_job_valid) state_nxt = CTRL_PASS_START;
      end
      CTRL_PASS_START: state_nxt = CTRL_ACCUMULATE;
      CTRL_ACCUMULATE: begin
        if (failed_nxt) state_nxt = CTRL_STOP;
        else if (i_load_done) state_nxt = CTRL_ACC_DRAIN;
      end
      CTRL_ACC_DRAIN: begin
        if (failed_nxt) state_nxt = CTRL_STOP;
        else if (quiet) state_nxt = CTRL_REDUCE;
      end
      CTRL_REDUCE: begin
        if (failed_nxt) state_nxt = CTRL_STOP;
        else if (i_reduce_done) begin
          if (last_pass) state_nxt = CTRL_COMBINE;
          else begin
            pass_nxt  = pass_r + PASS_W'(1);
            state_nxt = CTRL_PASS_START;
          end
        end
      end
      CTRL_COMBINE: begin
        if (failed_nxt) state_nxt = CTRL_STOP;
        else if (i_combine_done) state_nxt = CTRL_RESULT;
      end
      CTRL_RESULT: begin
        if (i_result_ready) state_nxt = CTRL_RESULT_WAIT;
      end
      CTRL_RESULT_WAIT: begin
        if (i_result_done) state_nxt = CTRL_REPORT;
      end
      CTRL_STOP: begin
        if (quiet) state_nxt = CTRL_REPORT;
      end
      CTRL_REPORT: state_nxt = CTRL_IDLE;
      default: state_nxt = CTRL_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CTRL_IDLE;
      pass_r <= '0;
      status_r <= '0;
      failed_r <= 1'b0;
      quiet_r <= '0;
      reduce_phase_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      pass_r   <= pass_nxt;
      status_r <= status_nxt;
      failed_r <= failed_nxt;
      if (!all_idle || state_r != state_nxt) quiet_r <= '0;
      else if (!quiet) quiet_r <= quiet_r + DRAIN_HOLD_W'(1);
      if (state_nxt == CTRL_REDUCE) reduce_phase_r <= 1'b1;
      else if (state_nxt inside {CTRL_PASS_START, CTRL_IDLE}) reduce_phase_r <= 1'b0;
    end
  end

  // job and result, data only
  always_ff @(posedge i_clk) begin
    if (state_r == CTRL_IDLE && i_job_valid) desc_r <= i_job.desc;
    if (state_r == CTRL_COMBINE && i_combine_done) result_r <= i_combine_result;
  end

  assign o_job_ready = state_r == CTRL_IDLE;
  assign o_done_valid = state_r == CTRL_REPORT;
  assign o_done_status = status_r;

  // pass control
  assign o_bucket_clear = state_r == CTRL_PASS_START;
  assign o_load_start = state_r == CTRL_PASS_START;
  assign o_load_n = desc_r.n;
  assign o_load_points = desc_r.points;
  assign o_load_scalars = desc_r.scalars;
  assign o_load_abort = stop_reads;
  assign o_pass = pass_r;

  // the reducer owns the adder and the bucket read port from the first reduction of a pass
  // to the start of the next pass, a stop included
  assign o_reduce_phase = reduce_phase_r;
  assign o_reduce_start = state_r == CTRL_ACC_DRAIN && state_nxt == CTRL_REDUCE;
  assign o_combine_start = state_r == CTRL_REDUCE && state_nxt == CTRL_COMBINE;
  assign o_reduce_abort = stop_reads;

  assign o_result_valid = state_r == CTRL_RESULT;
  assign o_result_addr = desc_r.result;
  assign o_result = result_r;

  assign o_acc_cycle = accumulating;

`ifndef SYNTHESIS
  a_job_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_job_valid && o_job_ready |=> state_r == CTRL_PASS_START);

  a_reduce_done_in_reduce :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reduce_done |-> state_r inside {CTRL_REDUCE, CTRL_STOP});

  a_combine_done_in_combine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_combine_done |-> state_r inside {CTRL_COMBINE, CTRL_STOP});

  a_pass_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pass_r < PASS_W'(PASSES));

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

  a_drained_before_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done_valid |-> all_idle);
`endif

endmodule
