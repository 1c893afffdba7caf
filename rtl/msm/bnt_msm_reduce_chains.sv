module bnt_msm_reduce_chains
  import bnt_msm_pkg::*;
  import bnt_msm_reduce_pkg::*;
#(
    parameter int unsigned WINDOW_BITS = 10,
    parameter int unsigned WINDOWS_PER_PASS = 4,
    parameter int unsigned REDUCE_SEGMENTS = 16,
    parameter int unsigned WINDOWS = 26,
    parameter bit PRIORITY_T_FIRST = 1'b0,
    parameter bit PRIORITY_FIXED = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_reduce_start,
    input  logic [PASS_W-1:0] i_pass,
    output logic              o_reduce_done,
    input  logic              i_combine_start,
    output logic              o_combine_done,
    input  logic              i_abort,

    output logic          o_issue_valid,
    output reduce_issue_t o_issue,

    input logic           i_return_valid,
    input padd_kind_e     i_return_kind,
    input reduce_target_t i_return_target,

    output logic o_idle
);

  localparam int unsigned K = WINDOWS_PER_PASS;
  localparam int unsigned S = REDUCE_SEGMENTS;
  localparam int unsigned M = msm_buckets(WINDOW_BITS);
  localparam int unsigned CHAINS = K * S;
  localparam int unsigned CHAIN_W = CHAINS > 1 ? $clog2(CHAINS) : 1;
  localparam int unsigned COMBINE_DOUBLE_W = $clog2(WINDOW_BITS + 1);
  localparam int unsigned A_ENTRIES = CHAINS + K;
  localparam int unsigned A_INDEX_W = $clog2(A_ENTRIES);
  localparam int unsigned C_INDEX_W = $clog2(2 * K);
  localparam int unsigned INFLIGHT_W = $clog2(PADD_LATENCY + 8);

  if (S > M) begin : g_segments_check
    $error(
        "REDUCE_SEGMENTS %0d exceeds the %0d buckets of a window (WINDOW_BITS %0d)",
        S,
        M,
        WINDOW_BITS
    );
  end
  if (S < 1 || S > REDUCE_SEGMENTS_MAX || (S & (S - 1)) != 0) begin : g_segments_power
    $error("REDUCE_SEGMENTS %0d is not a power of 2 from 1 to %0d", S, REDUCE_SEGMENTS_MAX);
  end
  if (WINDOW_BITS < 4 || WINDOW_BITS > WINDOW_BITS_MAX) begin : g_window_bits_check
    $error("WINDOW_BITS %0d is outside 4 to %0d", WINDOW_BITS, WINDOW_BITS_MAX);
  end
  if (A_ENTRIES > (1 << DEST_ADDR_W) || WINDOWS > (1 << WINDOW_W)) begin : g_target_check
    $error("chain RAM or window RAM address does not fit the adder tag");
  end

  // run state
  logic running_r;
  logic running_nxt;
  logic combining_r;
  logic combining_nxt;
  logic reduce_done_nxt;
  logic combine_done_nxt;
  logic [INFLIGHT_W-1:0] inflight_r;

  // first and second level
  logic [K-1:0] first_done;
  logic [K-1:0] final_done;
  logic first_ready;
  logic first_valid;
  reduce_issue_t first_issue;
  logic window_found;
  logic window_ready;
  logic window_valid;
  reduce_issue_t window_issue;

  // combination
  logic [WINDOW_W-1:0] combine_window_r;
  logic [WINDOW_W-1:0] combine_window_nxt;
  logic [COMBINE_DOUBLE_W-1:0] combine_doubles_r;
  logic [COMBINE_DOUBLE_W-1:0] combine_doubles_nxt;
  logic combine_busy_r;
  logic combine_busy_nxt;
  logic combine_last_r;
  logic combine_last_nxt;

  // operands that still hold the identity
  logic [A_ENTRIES-1:0] identity_a_r;
  logic [A_ENTRIES-1:0] identity_a_nxt;
  logic [CHAINS-1:0] identity_b_r;
  logic [CHAINS-1:0] identity_b_nxt;
  logic [2*K-1:0] identity_c_r;
  logic [2*K-1:0] identity_c_nxt;

  // decision
  logic issue_valid;
  reduce_issue_t issue;
  logic return_reduce;
  logic return_combine;

  bnt_msm_reduce_first #(
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS (REDUCE_SEGMENTS),
      .WINDOWS         (WINDOWS),
      .PRIORITY_T_FIRST(PRIORITY_T_FIRST),
      .PRIORITY_FIXED  (PRIORITY_FIXED)
  ) u_first (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reduce_start (i_reduce_start),
      .i_pass         (i_pass),
      .i_running      (running_r),
      .i_issue_ready  (first_ready),
      .o_issue_valid  (first_valid),
      .o_issue        (first_issue),
      .o_window_done  (first_done),
      .i_identity_a   (identity_a_r),
      .i_identity_b   (identity_b_r),
      .i_return_valid (i_return_valid),
      .i_return_kind  (i_return_kind),
      .i_return_target(i_return_target)
  );

  bnt_msm_reduce_second #(
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS (REDUCE_SEGMENTS),
      .WINDOWS         (WINDOWS),
      .PRIORITY_T_FIRST(PRIORITY_T_FIRST)
  ) u_second (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reduce_start (i_reduce_start),
      .i_pass         (i_pass),
      .i_running      (running_r),
      .i_first_done   (first_done),
      .o_final_done   (final_done),
      .o_request      (window_found),
      .i_issue_ready  (window_ready),
      .o_issue_valid  (window_valid),
      .o_issue        (window_issue),
      .i_identity_a   (identity_a_r),
      .i_identity_b   (identity_b_r),
      .i_identity_c   (identity_c_r),
      .i_return_valid (i_return_valid),
      .i_return_kind  (i_return_kind),
      .i_return_target(i_return_target)
  );

  // Arbitration takes the combination first, then the window group and then the R additions
  // and the T additions of the chains.
  assign window_ready = !(combining_r && !combine_busy_r);
  assign first_ready = !window_found && !combining_r;

  assign return_reduce = i_return_valid && i_return_kind == PADD_REDUCE;
  assign return_combine = i_return_valid && i_return_kind == PADD_COMBINE;

  // issue and return
  always_comb begin
    running_nxt = running_r;
    combining_nxt = combining_r;
    reduce_done_nxt = 1'b0;
    combine_done_nxt = 1'b0;
    combine_window_nxt = combine_window_r;
    combine_doubles_nxt = combine_doubles_r;
    combine_busy_nxt = combine_busy_r;
    combine_last_nxt = combine_last_r;
    identity_a_nxt = identity_a_r;
    identity_b_nxt = identity_b_r;
    identity_c_nxt = identity_c_r;
    issue_valid = 1'b0;
    issue = '0;
    issue.operand.kind = PADD_REDUCE;

    // returns
    if (return_reduce || return_combine) begin
      case (i_return_target.dest)
        DEST_A:  identity_a_nxt[A_INDEX_W'(i_return_target.addr)] = 1'b0;
        DEST_B:  identity_b_nxt[CHAIN_W'(i_return_target.addr)] = 1'b0;
        DEST_C:  identity_c_nxt[C_INDEX_W'(i_return_target.addr)] = 1'b0;
        default: ;
      endcase
    end

    if (return_combine) begin
      combine_busy_nxt = 1'b0;
      if (combine_last_r && combining_r) begin
        combining_nxt = 1'b0;
        combine_done_nxt = 1'b1;
      end
    end

    // one addition a cycle
    if (combining_r && !combine_busy_r) begin
      issue_valid = 1'b1;
      combine_busy_nxt = 1'b1;
      issue.operand.kind = PADD_COMBINE;
      issue.a_read = 1'b1;
      issue.a_addr = '0;
      issue.operand.p1_source = SOURCE_A;
      issue.operand.p1_identity = identity_a_r[0];
      issue.operand.target = '{dest: DEST_A, addr: '0};
      if (combine_doubles_r != '0) begin
        combine_doubles_nxt = combine_doubles_r - 1'b1;
        issue.operand.p2_source = SOURCE_A;
        issue.operand.p2_identity = identity_a_r[0];
      end else begin
        issue.window_read = 1'b1;
        issue.window_addr = combine_window_r;
        issue.operand.p2_source = SOURCE_WINDOW;
        if (combine_window_r == '0) begin
          combine_last_nxt = 1'b1;
        end else begin
          combine_window_nxt  = combine_window_r - 1'b1;
          combine_doubles_nxt = COMBINE_DOUBLE_W'(WINDOW_BITS);
        end
      end
    end else if (window_valid) begin
      issue_valid = 1'b1;
      issue = window_issue;
    end else if (first_valid) begin
      issue_valid = 1'b1;
      issue = first_issue;
    end

    // the pass ends with its last window result
    if (running_r && &final_done) begin
      running_nxt = 1'b0;
      reduce_done_nxt = 1'b1;
    end

    // start and abort
    if (i_reduce_start) begin
      running_nxt = 1'b1;
      identity_a_nxt = '1;
      identity_b_nxt = '1;
      identity_c_nxt = '1;
    end

    if (i_combine_start) begin
      combining_nxt = 1'b1;
      combine_window_nxt = WINDOW_W'(WINDOWS - 1);
      combine_doubles_nxt = '0;
      combine_busy_nxt = 1'b0;
      combine_last_nxt = 1'b0;
      identity_a_nxt[0] = 1'b1;
    end

    if (i_abort) begin
      running_nxt   = 1'b0;
      combining_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      combining_r <= 1'b0;
      o_reduce_done <= 1'b0;
      o_combine_done <= 1'b0;
      combine_busy_r <= 1'b0;
      combine_last_r <= 1'b0;
      inflight_r <= '0;
      combine_window_r <= '0;
      combine_doubles_r <= '0;
    end else begin
      running_r <= running_nxt;
      combining_r <= combining_nxt;
      o_reduce_done <= reduce_done_nxt;
      o_combine_done <= combine_done_nxt;
      combine_window_r <= combine_window_nxt;
      combine_doubles_r <= combine_doubles_nxt;
      combine_busy_r <= combine_busy_nxt;
      combine_last_r <= combine_last_nxt;
      inflight_r <= inflight_r + INFLIGHT_W'(issue_valid) -
          INFLIGHT_W'(return_reduce || return_combine);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      identity_a_r <= '1;
      identity_b_r <= '1;
      identity_c_r <= '1;
    end else begin
      identity_a_r <= identity_a_nxt;
      identity_b_r <= identity_b_nxt;
      identity_c_r <= identity_c_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_issue_valid <= 1'b0;
    else o_issue_valid <= issue_valid;
  end

  always_ff @(posedge i_clk) begin
    if (issue_valid) o_issue <= issue;
  end

  assign o_idle = !running_r && !combining_r && inflight_r == '0;

`ifndef SYNTHESIS
  // pending additions per chain RAM entry
  logic [A_ENTRIES-1:0] pending_a_r;
  logic [CHAINS-1:0] pending_b_r;
  logic [2*K-1:0] pending_c_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_a_r <= '0;
      pending_b_r <= '0;
      pending_c_r <= '0;
    end else begin
      if (return_reduce || return_combine) begin
        case (i_return_target.dest)
          DEST_A:  pending_a_r[A_INDEX_W'(i_return_target.addr)] <= 1'b0;
          DEST_B:  pending_b_r[CHAIN_W'(i_return_target.addr)] <= 1'b0;
          DEST_C:  pending_c_r[C_INDEX_W'(i_return_target.addr)] <= 1'b0;
          default: ;
        endcase
      end
      if (issue_valid) begin
        case (issue.operand.target.dest)
          DEST_A:  pending_a_r[A_INDEX_W'(issue.operand.target.addr)] <= 1'b1;
          DEST_B:  pending_b_r[CHAIN_W'(issue.operand.target.addr)] <= 1'b1;
          DEST_C:  pending_c_r[C_INDEX_W'(issue.operand.target.addr)] <= 1'b1;
          default: ;
        endcase
      end
    end
  end

  a_read_a_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue.a_read |-> !pending_a_r[A_INDEX_W'(issue.a_addr)])
  else $error("chain state A[%0d] read with an addition pending on it", issue.a_addr);

  a_read_b_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue.b_read |-> !pending_b_r[CHAIN_W'(issue.b_addr)])
  else $error("chain state B[%0d] read with an addition pending on it", issue.b_addr);

  a_read_c_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid && issue.c_read |-> !pending_c_r[C_INDEX_W'(issue.c_addr)])
  else $error("chain state C[%0d] read with an addition pending on it", issue.c_addr);

  a_return_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (return_reduce || return_combine) && i_return_target.dest != DEST_WINDOW |->
      (i_return_target.dest == DEST_A && pending_a_r[A_INDEX_W'(i_return_target.addr)]) ||
      (i_return_target.dest == DEST_B && pending_b_r[CHAIN_W'(i_return_target.addr)]) ||
      (i_return_target.dest == DEST_C && pending_c_r[C_INDEX_W'(i_return_target.addr)]))
  else $error("sum returned to %0h with no addition pending", i_return_target);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reduce_start || i_combine_start |-> o_idle && !(i_reduce_start && i_combine_start))
  else $error("reduction or combination started while the reducer is busy");

  a_pass_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_reduce_start |-> 32'(i_pass) * K < WINDOWS)
  else $error("pass %0d has no windows", i_pass);

  a_inflight_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r) <= PADD_LATENCY + 4)
  else $error("%0d additions in flight", inflight_r);
`endif

endmodule
