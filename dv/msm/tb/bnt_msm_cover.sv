// Cover points of the MSM engine. Each property's label is POINT__BIN, and the coverage report
// reads its count from the coverage data of the run.

module bnt_msm_sched_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_queue_full,
    input logic i_rotate,
    input logic i_push_stream,
    input logic i_issue_head,
    input logic i_stream_busy
);

  retry_queue__full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_full);

  retry_queue__rotate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rotate);

  retry_queue__push_at_head_issue :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_push_stream && i_issue_head);

  // the stream item's bucket is busy and it cannot be queued, so the stream waits
  retry_queue__hot_bucket_at_bound :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_stream_busy && i_queue_full && !i_issue_head);

endmodule

module bnt_msm_reduce_cover #(
    parameter int unsigned CHAINS  = 2,
    parameter int unsigned CHAIN_W = 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_pick_r,
    input logic               i_pick_t,
    input logic [ CHAINS-1:0] i_request_r,
    input logic [ CHAINS-1:0] i_request_t,
    input logic [CHAIN_W-1:0] i_r_chain,
    input logic [CHAIN_W-1:0] i_t_chain,
    input logic [CHAIN_W-1:0] i_r_first,
    input logic [CHAIN_W-1:0] i_t_first
);

  logic last_t_valid_r;
  logic [CHAIN_W-1:0] last_t_chain_r;
  logic r_turn_waiting;
  logic t_turn_waiting;
  logic r_below_turn;
  logic t_below_turn;

  function automatic logic requested_from(input logic [CHAINS-1:0] request,
                                          input logic [CHAIN_W-1:0] first);
    logic found;
    found = 1'b0;
    for (int i = 0; i < CHAINS; i++) begin
      if (request[i] && i >= int'(first)) found = 1'b1;
    end
    return found;
  endfunction

  function automatic logic [CHAIN_W-1:0] lowest(input logic [CHAINS-1:0] request);
    logic [CHAIN_W-1:0] chain;
    chain = '0;
    for (int i = CHAINS - 1; i >= 0; i--) begin
      if (request[i]) chain = CHAIN_W'(i);
    end
    return chain;
  endfunction

  function automatic logic one_hot(input logic [CHAINS-1:0] request);
    return $onehot(request);
  endfunction

  assign r_turn_waiting = requested_from(i_request_r, i_r_first);
  assign t_turn_waiting = requested_from(i_request_t, i_t_first);
  assign r_below_turn = i_pick_r && i_r_chain < i_r_first;
  assign t_below_turn = i_pick_t && i_t_chain < i_t_first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_t_valid_r <= 1'b0;
      last_t_chain_r <= '0;
    end else begin
      last_t_valid_r <= i_pick_t;
      last_t_chain_r <= i_t_chain;
    end
  end

  // a T step chosen over a waiting R step
  reduce_pick__t_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_t && |i_request_r);

  // an R step chosen over a waiting T step
  reduce_pick__r_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pick_r && |i_request_t);

  // the lowest of several requesting chains chosen
  reduce_pick__lowest_chain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_pick_r && i_r_chain == lowest(i_request_r) && !one_hot(i_request_r)) ||
      (i_pick_t && i_t_chain == lowest(i_request_t) && !one_hot(i_request_t)));

  // a lower chain chosen while the chain whose turn it is also requests, which the fixed order
  // does and the round robin never does
  reduce_pick__lowest_over_turn :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (r_below_turn && r_turn_waiting) || (t_below_turn && t_turn_waiting));

  // the turn wraps to a lower chain because no chain at or above it requests
  reduce_pick__wrap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (r_below_turn && !r_turn_waiting) || (t_below_turn && !t_turn_waiting));

  // the next R step of a chain in the cycle after its T step
  reduce_pick__r_after_t :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pick_r && last_t_valid_r && i_r_chain == last_t_chain_r);

endmodule

module bnt_msm_padd_cover #(
    parameter int unsigned FIELD_W = 64,
    parameter logic [383:0] MODULUS = 384'h3fffffffffffffc7
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_valid,
    input logic [3*FIELD_W-1:0] i_p1,
    input logic [3*FIELD_W-1:0] i_p2
);

  localparam logic [2*FIELD_W-1:0] Q = (2 * FIELD_W)'(MODULUS[FIELD_W-1:0]);

  typedef logic [FIELD_W-1:0] element_t;

  element_t x1;
  element_t y1;
  element_t z1;
  element_t x2;
  element_t y2;
  element_t z2;
  logic same_r;
  logic negated_r;
  logic identity_p1_r;
  logic identity_p2_r;

  function automatic element_t mul_mod(input element_t a, input element_t b);
    logic [2*FIELD_W-1:0] product;
    product = (2 * FIELD_W)'(a) * (2 * FIELD_W)'(b);
    return FIELD_W'(product % Q);
  endfunction

  function automatic element_t add_mod(input element_t a, input element_t b);
    logic [2*FIELD_W-1:0] sum;
    sum = (2 * FIELD_W)'(a) + (2 * FIELD_W)'(b);
    return FIELD_W'(sum % Q);
  endfunction

  assign {z1, y1, x1} = i_p1;
  assign {z2, y2, x2} = i_p2;

  // projective comparison of the operands, X1 Z2 = X2 Z1 and Y1 Z2 = +-Y2 Z1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      same_r <= 1'b0;
      negated_r <= 1'b0;
      identity_p1_r <= 1'b0;
      identity_p2_r <= 1'b0;
    end else if (i_valid) begin
      automatic logic finite = z1 != '0 && z2 != '0;
      automatic logic same_x = mul_mod(x1, z2) == mul_mod(x2, z1);
      automatic element_t y1z2 = mul_mod(y1, z2);
      automatic element_t y2z1 = mul_mod(y2, z1);
      same_r <= finite && same_x && y1z2 == y2z1;
      negated_r <= finite && same_x && y1z2 != '0 && add_mod(y1z2, y2z1) == '0;
      identity_p1_r <= z1 == '0;
      identity_p2_r <= z2 == '0;
    end else begin
      same_r <= 1'b0;
      negated_r <= 1'b0;
      identity_p1_r <= 1'b0;
      identity_p2_r <= 1'b0;
    end
  end

  adder_input__p_plus_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) same_r);

  adder_input__p_plus_minus_p :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) negated_r);

  adder_input__identity_p1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) identity_p1_r);

  adder_input__identity_p2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) identity_p2_r);

endmodule

module bnt_msm_ctrl_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,
    input logic i_idle,
    input logic i_pass_start,
    input logic i_accumulate,
    input logic i_acc_drain,
    input logic i_reduce,
    input logic i_combine,
    input logic i_result,
    input logic i_result_wait,
    input logic i_stop,
    input logic i_report
);

  logic abort_r;
  logic abort_rise;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) abort_r <= 1'b0;
    else abort_r <= i_abort;
  end

  // the first cycle of an abort, by the controller's state
  assign abort_rise = i_abort && !abort_r;

  abort__idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_idle);

  abort__pass_start :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_pass_start);

  abort__accumulate :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_accumulate);

  abort__acc_drain :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_acc_drain);

  abort__reduce :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_reduce);

  abort__combine :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_combine);

  abort__result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_result);

  abort__result_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_result_wait);

  abort__stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_stop);

  abort__report :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) abort_rise && i_report);

endmodule

module bnt_msm_queue_cover
  import bnt_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_status_write,
    input status_code_e i_code
);

  status__done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_status_write && i_code == ST_DONE);

  status__non_canonical :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_write && i_code == ST_NON_CANONICAL);

  status__axi_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_status_write && i_code == ST_AXI_ERROR);

  status__aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_status_write && i_code == ST_ABORTED);

  status__bad_desc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_status_write && i_code == ST_BAD_DESC);

endmodule

module bnt_msm_dma_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_desc_error,
    input logic i_scalars_error,
    input logic i_points_error,
    input logic i_result_error,
    input logic i_status_error,
    input logic i_split,
    input logic i_ids_exhausted
);

  axi_error__descriptor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_desc_error);

  axi_error__scalars :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_scalars_error);

  axi_error__points :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_points_error);

  axi_error__result :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_result_error);

  axi_error__status :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_status_error);

  // a chunk request that crosses 4 KiB leaves as two bursts
  read_split__page :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_split);

  // a chunk request waits with every data ID in use
  read_ids__exhausted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ids_exhausted);

endmodule

bind bnt_msm_sched bnt_msm_sched_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_queue_full (queue_full),
    .i_rotate     (rotate),
    .i_push_stream(push_stream),
    .i_issue_head (issue_head),
    .i_stream_busy(stream_busy)
);

bind bnt_msm_reduce_first bnt_msm_reduce_cover #(
    .CHAINS (CHAINS),
    .CHAIN_W(CHAIN_W)
) u_cover (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_pick_r   (pick_r),
    .i_pick_t   (pick_t),
    .i_request_r(request_r),
    .i_request_t(request_t),
    .i_r_chain  (r_pick[CHAIN_W-1:0]),
    .i_t_chain  (t_pick[CHAIN_W-1:0]),
    .i_r_first  (r_first_r),
    .i_t_first  (t_first_r)
);

bind bnt_msm_padd bnt_msm_padd_cover #(
    .FIELD_W(FIELD_W),
    .MODULUS(MODULUS)
) u_cover (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_p1   (i_p1),
    .i_p2   (i_p2)
);

bind bnt_msm_ctrl bnt_msm_ctrl_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_abort      (i_job_abort),
    .i_idle       (state_r == CTRL_IDLE),
    .i_pass_start (state_r == CTRL_PASS_START),
    .i_accumulate (state_r == CTRL_ACCUMULATE),
    .i_acc_drain  (state_r == CTRL_ACC_DRAIN),
    .i_reduce     (state_r == CTRL_REDUCE),
    .i_combine    (state_r == CTRL_COMBINE),
    .i_result     (state_r == CTRL_RESULT),
    .i_result_wait(state_r == CTRL_RESULT_WAIT),
    .i_stop       (state_r == CTRL_STOP),
    .i_report     (state_r == CTRL_REPORT)
);

bind bnt_msm_queue bnt_msm_queue_cover u_cover (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_status_write(o_status_valid && i_status_ready),
    .i_code        (status_r.code)
);

bind bnt_msm_dma bnt_msm_dma_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_desc_error   (r_desc && r_resp_r != AXI_RESP_OKAY),
    .i_scalars_error(r_data && r_resp_r != AXI_RESP_OKAY && r_burst.kind == CHUNK_SCALARS),
    .i_points_error (r_data && r_resp_r != AXI_RESP_OKAY && r_burst.kind == CHUNK_POINTS_KIND),
    .i_result_error (b_hs && wr_busy_r && !wr_status_r && i_axi_bresp != AXI_RESP_OKAY),
    .i_status_error (b_hs && wr_busy_r && wr_status_r && i_axi_bresp != AXI_RESP_OKAY),
    .i_split        (load_data && !burst_last),
    .i_ids_exhausted(creq_valid_r && !free_any)
);
