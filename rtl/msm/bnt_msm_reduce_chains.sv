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
  // kept positive when S > M so that the check below is the only message
  localparam int unsigned L = S <= M ? M / S : 1;
  localparam int unsigned LOG_S = $clog2(S);
  localparam int unsigned LOG_L = $clog2(L);
  localparam int unsigned CHAINS = K * S;
  localparam int unsigned CHAIN_W = CHAINS > 1 ? $clog2(CHAINS) : 1;
  localparam int unsigned WINDOW_INDEX_W = K > 1 ? $clog2(K) : 1;
  localparam int unsigned STEP_W = $clog2(L + 1);
  localparam int unsigned SEGMENT_W = $clog2(S + 1);
  localparam int unsigned DOUBLE_W = LOG_L > 0 ? $clog2(LOG_L + 1) : 1;
  localparam int unsigned COMBINE_DOUBLE_W = $clog2(WINDOW_BITS + 1);
  localparam int unsigned A_ENTRIES = CHAINS + K;
  localparam int unsigned A_INDEX_W = $clog2(A_ENTRIES);
  localparam int unsigned C_INDEX_W = $clog2(2 * K);
  // with one segment the sum of T is T_0, read directly by the final addition
  localparam int unsigned T_STEPS = S > 1 ? S : 0;
  localparam int unsigned INFLIGHT_W = $clog2(PADD_LATENCY + 8);
  localparam int unsigned BUCKET_INDEX_W = WINDOW_BITS - 1;
  localparam int unsigned BUCKET_ADDR_W = BUCKET_W + PASS_WINDOW_W;

  // second-level operations of a window, in the order of the window group
  localparam int unsigned OP_U = PRIORITY_T_FIRST ? 1 : 0;
  localparam int unsigned OP_V = PRIORITY_T_FIRST ? 0 : 1;
  localparam int unsigned OP_T_SUM = 2;
  localparam int unsigned OP_DOUBLE = 3;
  localparam int unsigned OP_FINAL = 4;
  localparam int unsigned WINDOW_OPS = 5;
  localparam int unsigned OP_W = $clog2(WINDOW_OPS);

  // chain RAM layout: A holds R_s and then V of each window, B holds T_s, C holds U and the
  // sum of T of each window, and the combination keeps its sum in A[0]
  function automatic logic [DEST_ADDR_W-1:0] v_addr(input int unsigned window);
    return DEST_ADDR_W'(CHAINS + window);
  endfunction

  function automatic logic [DEST_ADDR_W-1:0] u_addr(input int unsigned window);
    return DEST_ADDR_W'(2 * window);
  endfunction

  function automatic logic [DEST_ADDR_W-1:0] t_sum_addr(input int unsigned window);
    return DEST_ADDR_W'(2 * window + 1);
  endfunction

  // lowest request at or above first, else the lowest overall, or always the lowest with FIXED
  function automatic logic [CHAIN_W:0] pick(input logic [CHAINS-1:0] request,
                                            input logic [CHAIN_W-1:0] first);
    logic found;
    logic upper;
    logic [CHAIN_W-1:0] lowest;
    logic [CHAIN_W-1:0] lowest_upper;
    found = 1'b0;
    upper = 1'b0;
    lowest = '0;
    lowest_upper = '0;
    for (int i = CHAINS - 1; i >= 0; i--) begin
      if (request[i]) begin
        found  = 1'b1;
        lowest = CHAIN_W'(i);
        if (!PRIORITY_FIXED && CHAIN_W'(i) >= first) begin
          upper = 1'b1;
          lowest_upper = CHAIN_W'(i);
        end
      end
    end
    return {found, upper ? lowest_upper : lowest};
  endfunction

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
  logic [WINDOW_W-1:0] base_r;
  logic [K-1:0] active_r;
  logic reduce_done_nxt;
  logic combine_done_nxt;
  logic [INFLIGHT_W-1:0] inflight_r;

  // first-level chains
  logic [STEP_W-1:0] steps_r[CHAINS];
  logic [STEP_W-1:0] steps_nxt[CHAINS];
  logic [CHAINS-1:0] r_busy_r;
  logic [CHAINS-1:0] r_busy_nxt;
  logic [CHAINS-1:0] t_owed_r;
  logic [CHAINS-1:0] t_owed_nxt;
  logic [CHAINS-1:0] t_busy_r;
  logic [CHAINS-1:0] t_busy_nxt;
  logic [CHAINS-1:0] chain_done;
  logic [CHAINS-1:0] request_r;
  logic [CHAINS-1:0] request_t;
  logic [CHAIN_W-1:0] r_first_r;
  logic [CHAIN_W-1:0] t_first_r;
  logic [CHAIN_W:0] r_pick;
  logic [CHAIN_W:0] t_pick;

  // second level of each window
  logic [K-1:0] second_r;
  logic [K-1:0] second_nxt;
  logic [SEGMENT_W-1:0] u_steps_r[K];
  logic [SEGMENT_W-1:0] u_steps_nxt[K];
  logic [SEGMENT_W-1:0] t_sum_steps_r[K];
  logic [SEGMENT_W-1:0] t_sum_steps_nxt[K];
  logic [DOUBLE_W-1:0] doubles_r[K];
  logic [DOUBLE_W-1:0] doubles_nxt[K];
  logic [K-1:0] u_busy_r;
  logic [K-1:0] u_busy_nxt;
  logic [K-1:0] v_owed_r;
  logic [K-1:0] v_owed_nxt;
  logic [K-1:0] v_busy_r;
  logic [K-1:0] v_busy_nxt;
  logic [K-1:0] t_sum_busy_r;
  logic [K-1:0] t_sum_busy_nxt;
  logic [K-1:0] double_busy_r;
  logic [K-1:0] double_busy_nxt;
  logic [K-1:0] final_issued_r;
  logic [K-1:0] final_issued_nxt;
  logic [K-1:0] final_done_r;
  logic [K-1:0] final_done_nxt;
  logic [K-1:0] first_done;
  logic [K-1:0] uv_done;
  logic [K-1:0] doubles_left;
  logic [K-1:0][WINDOW_OPS-1:0] request_window;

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
  logic window_found;
  logic [WINDOW_INDEX_W-1:0] window_pick;
  logic [OP_W-1:0] op_pick;
  logic pick_r;
  logic pick_t;
  logic return_reduce;
  logic return_combine;

  // An R addition waits until the T addition that reads the current R has issued, because its
  // sum would otherwise overwrite R before T reads it. U and V follow the same rule.
  for (genvar i = 0; i < CHAINS; i++) begin : g_chain_request
    assign chain_done[i] = steps_r[i] == '0 && !r_busy_r[i] && !t_owed_r[i] && !t_busy_r[i];
    assign request_r[i]  = running_r && steps_r[i] != '0 && !r_busy_r[i] && !t_owed_r[i];
    assign request_t[i]  = running_r && t_owed_r[i] && !t_busy_r[i];
  end

  for (genvar k = 0; k < K; k++) begin : g_window_request
    assign first_done[k] = &chain_done[k*S+:S];
    assign uv_done[k] = u_steps_r[k] == '0 && !u_busy_r[k] && !v_owed_r[k] && !v_busy_r[k];
    // V doubled while it is the identity stays the identity, so those doublings are skipped
    assign doubles_left[k] = doubles_r[k] != '0 && !identity_a_r[CHAINS+k];

    assign request_window[k][OP_V] = running_r && v_owed_r[k] && !v_busy_r[k];
    assign request_window[k][OP_U] = running_r && second_r[k] && u_steps_r[k] != '0 &&
        !u_busy_r[k] && !v_owed_r[k];
    assign request_window[k][OP_T_SUM] = running_r && second_r[k] && t_sum_steps_r[k] != '0 &&
        !t_sum_busy_r[k];
    assign request_window[k][OP_DOUBLE] = running_r && second_r[k] && uv_done[k] &&
        doubles_left[k] && !double_busy_r[k];
    assign request_window[k][OP_FINAL] = running_r && second_r[k] && uv_done[k] &&
        !doubles_left[k] && !double_busy_r[k] && t_sum_steps_r[k] == '0 && !t_sum_busy_r[k] &&
        !final_issued_r[k];
  end

  // Arbitration takes the window group first, then the R additions and then the T additions of
  // the chains. R first interleaves the two kinds when the sums of a round come back in a burst,
  // which keeps the adder full. T first leaves it idle for part of every round.
  assign r_pick = pick(request_r, r_first_r);
  assign t_pick = pick(request_t, t_first_r);

  always_comb begin
    window_found = 1'b0;
    window_pick = '0;
    op_pick = '0;
    for (int k = K - 1; k >= 0; k--) begin
      for (int op = WINDOW_OPS - 1; op >= 0; op--) begin
        if (request_window[k][op]) begin
          window_found = 1'b1;
          window_pick = WINDOW_INDEX_W'(k);
          op_pick = OP_W'(op);
        end
      end
    end
  end

  always_comb begin
    pick_r = 1'b0;
    pick_t = 1'b0;
    if (!window_found && !combining_r) begin
      if (PRIORITY_T_FIRST) begin
        pick_t = t_pick[CHAIN_W];
        pick_r = !t_pick[CHAIN_W] && r_pick[CHAIN_W];
      end else begin
        pick_r = r_pick[CHAIN_W];
        pick_t = !r_pick[CHAIN_W] && t_pick[CHAIN_W];
      end
    end
  end

  assign return_reduce  = i_return_valid && i_return_kind == PADD_REDUCE;
  assign return_combine = i_return_valid && i_return_kind == PADD_COMBINE;

  // issue and return
  always_comb begin
    int unsigned chain;
    int unsigned window;
    int unsigned segment;

    chain = 0;
    window = 0;
    segment = 0;
    running_nxt = running_r;
    combining_nxt = combining_r;
    reduce_done_nxt = 1'b0;
    combine_done_nxt = 1'b0;
    steps_nxt = steps_r;
    r_busy_nxt = r_busy_r;
    t_owed_nxt = t_owed_r;
    t_busy_nxt = t_busy_r;
    second_nxt = second_r;
    u_steps_nxt = u_steps_r;
    t_sum_steps_nxt = t_sum_steps_r;
    doubles_nxt = doubles_r;
    u_busy_nxt = u_busy_r;
    v_owed_nxt = v_owed_r;
    v_busy_nxt = v_busy_r;
    t_sum_busy_nxt = t_sum_busy_r;
    double_busy_nxt = double_busy_r;
    final_issued_nxt = final_issued_r;
    final_done_nxt = final_done_r;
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

    if (return_reduce) begin
      chain  = 32'(i_return_target.addr);
      window = 32'(i_return_target.addr) >> 1;
      case (i_return_target.dest)
        DEST_A: begin
          if (chain < CHAINS) begin
            r_busy_nxt[chain] = 1'b0;
            t_owed_nxt[chain] = 1'b1;
          end else begin
            v_busy_nxt[chain-CHAINS] = 1'b0;
            double_busy_nxt[chain-CHAINS] = 1'b0;
          end
        end
        DEST_B:  t_busy_nxt[chain] = 1'b0;
        DEST_C: begin
          if (i_return_target.addr[0]) begin
            t_sum_busy_nxt[window] = 1'b0;
          end else begin
            u_busy_nxt[window] = 1'b0;
            v_owed_nxt[window] = 1'b1;
          end
        end
        default: final_done_nxt[32'(i_return_target.addr)-32'(base_r)] = 1'b1;
      endcase
    end

    if (return_combine) begin
      combine_busy_nxt = 1'b0;
      if (combine_last_r && combining_r) begin
        combining_nxt = 1'b0;
        combine_done_nxt = 1'b1;
      end
    end

    // second level opens when every chain of the window has finished
    for (int k = 0; k < K; k++) begin
      if (running_r && active_r[k] && first_done[k]) second_nxt[k] = 1'b1;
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
    end else if (window_found) begin
      window = 32'(window_pick);
      issue_valid = 1'b1;
      case (32'(op_pick))
        OP_V: begin
          v_owed_nxt[window] = 1'b0;
          v_busy_nxt[window] = 1'b1;
          issue.a_read = 1'b1;
          issue.a_addr = v_addr(window);
          issue.c_read = 1'b1;
          issue.c_addr = u_addr(window);
          issue.operand.p1_source = SOURCE_A;
          issue.operand.p1_identity = identity_a_r[CHAINS+window];
          issue.operand.p2_source = SOURCE_C;
          issue.operand.p2_identity = identity_c_r[2*window];
          issue.operand.target = '{dest: DEST_A, addr: v_addr(window)};
        end
        OP_U: begin
          segment = 32'(u_steps_r[window]);
          u_steps_nxt[window] = u_steps_r[window] - 1'b1;
          u_busy_nxt[window] = 1'b1;
          issue.c_read = 1'b1;
          issue.c_addr = u_addr(window);
          issue.a_read = 1'b1;
          issue.a_addr = DEST_ADDR_W'(window * S + segment);
          issue.operand.p1_source = SOURCE_C;
          issue.operand.p1_identity = identity_c_r[2*window];
          issue.operand.p2_source = SOURCE_A;
          issue.operand.p2_identity = identity_a_r[A_INDEX_W'(CHAIN_W'(window*S+segment))];
          issue.operand.target = '{dest: DEST_C, addr: u_addr(window)};
        end
        OP_T_SUM: begin
          segment = 32'(t_sum_steps_r[window]) - 1;
          t_sum_steps_nxt[window] = t_sum_steps_r[window] - 1'b1;
          t_sum_busy_nxt[window] = 1'b1;
          issue.c_read = 1'b1;
          issue.c_addr = t_sum_addr(window);
          issue.b_read = 1'b1;
          issue.b_addr = DEST_ADDR_W'(window * S + segment);
          issue.operand.p1_source = SOURCE_C;
          issue.operand.p1_identity = identity_c_r[2*window+1];
          issue.operand.p2_source = SOURCE_B;
          issue.operand.p2_identity = identity_b_r[CHAIN_W'(window*S+segment)];
          issue.operand.target = '{dest: DEST_C, addr: t_sum_addr(window)};
        end
        OP_DOUBLE: begin
          doubles_nxt[window] = doubles_r[window] - 1'b1;
          double_busy_nxt[window] = 1'b1;
          issue.a_read = 1'b1;
          issue.a_addr = v_addr(window);
          issue.operand.p1_source = SOURCE_A;
          issue.operand.p2_source = SOURCE_A;
          issue.operand.target = '{dest: DEST_A, addr: v_addr(window)};
        end
        default: begin
          final_issued_nxt[window] = 1'b1;
          issue.a_read = 1'b1;
          issue.a_addr = v_addr(window);
          issue.operand.p1_source = SOURCE_A;
          issue.operand.p1_identity = identity_a_r[CHAINS+window];
          if (S > 1) begin
            issue.c_read = 1'b1;
            issue.c_addr = t_sum_addr(window);
            issue.operand.p2_source = SOURCE_C;
            issue.operand.p2_identity = identity_c_r[2*window+1];
          end else begin
            issue.b_read = 1'b1;
            issue.b_addr = DEST_ADDR_W'(window);
            issue.operand.p2_source = SOURCE_B;
            issue.operand.p2_identity = identity_b_r[window];
          end
          issue.operand.target = '{dest: DEST_WINDOW, addr: DEST_ADDR_W'(window)};
        end
      endcase
    end else if (pick_t) begin
      chain = 32'(t_pick[CHAIN_W-1:0]);
      issue_valid = 1'b1;
      t_owed_nxt[chain] = 1'b0;
      t_busy_nxt[chain] = 1'b1;
      issue.b_read = 1'b1;
      issue.b_addr = DEST_ADDR_W'(chain);
      issue.a_read = 1'b1;
      issue.a_addr = DEST_ADDR_W'(chain);
      issue.operand.p1_source = SOURCE_B;
      issue.operand.p1_identity = identity_b_r[chain];
      issue.operand.p2_source = SOURCE_A;
      issue.operand.p2_identity = identity_a_r[chain];
      issue.operand.target = '{dest: DEST_B, addr: DEST_ADDR_W'(chain)};
    end else if (pick_r) begin
      chain = 32'(r_pick[CHAIN_W-1:0]);
      window = chain >> LOG_S;
      segment = chain & (S - 1);
      issue_valid = 1'b1;
      steps_nxt[chain] = steps_r[chain] - 1'b1;
      r_busy_nxt[chain] = 1'b1;
      issue.a_read = 1'b1;
      issue.a_addr = DEST_ADDR_W'(chain);
      issue.bucket_read = 1'b1;
      issue.bucket_addr = BUCKET_ADDR_W'((window << BUCKET_INDEX_W) | (segment << LOG_L) |
                                         (32'(steps_r[chain]) - 1));
      issue.operand.p1_source = SOURCE_A;
      issue.operand.p1_identity = identity_a_r[chain];
      issue.operand.p2_source = SOURCE_BUCKET;
      issue.operand.target = '{dest: DEST_A, addr: DEST_ADDR_W'(chain)};
    end

    // the pass ends with its last window result
    if (running_r && &final_done_r) begin
      running_nxt = 1'b0;
      reduce_done_nxt = 1'b1;
    end

    // start and abort
    if (i_reduce_start) begin
      running_nxt = 1'b1;
      for (int i = 0; i < CHAINS; i++) begin
        steps_nxt[i] = 32'(i_pass) * K + (i >> LOG_S) < WINDOWS ? STEP_W'(L) : '0;
      end
      r_busy_nxt = '0;
      t_owed_nxt = '0;
      t_busy_nxt = '0;
      second_nxt = '0;
      for (int k = 0; k < K; k++) begin
        u_steps_nxt[k] = SEGMENT_W'(S - 1);
        t_sum_steps_nxt[k] = SEGMENT_W'(T_STEPS);
        doubles_nxt[k] = DOUBLE_W'(LOG_L);
        final_done_nxt[k] = 32'(i_pass) * K + k >= WINDOWS;
      end
      u_busy_nxt = '0;
      v_owed_nxt = '0;
      v_busy_nxt = '0;
      t_sum_busy_nxt = '0;
      double_busy_nxt = '0;
      final_issued_nxt = '0;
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
      r_busy_r <= '0;
      t_owed_r <= '0;
      t_busy_r <= '0;
      second_r <= '0;
      u_busy_r <= '0;
      v_owed_r <= '0;
      v_busy_r <= '0;
      t_sum_busy_r <= '0;
      double_busy_r <= '0;
      final_issued_r <= '0;
      final_done_r <= '1;
      combine_busy_r <= 1'b0;
      combine_last_r <= 1'b0;
      r_first_r <= '0;
      t_first_r <= '0;
      inflight_r <= '0;
      for (int i = 0; i < CHAINS; i++) steps_r[i] <= '0;
      for (int k = 0; k < K; k++) begin
        u_steps_r[k] <= '0;
        t_sum_steps_r[k] <= '0;
        doubles_r[k] <= '0;
      end
      combine_window_r  <= '0;
      combine_doubles_r <= '0;
    end else begin
      running_r <= running_nxt;
      combining_r <= combining_nxt;
      o_reduce_done <= reduce_done_nxt;
      o_combine_done <= combine_done_nxt;
      steps_r <= steps_nxt;
      r_busy_r <= r_busy_nxt;
      t_owed_r <= t_owed_nxt;
      t_busy_r <= t_busy_nxt;
      second_r <= second_nxt;
      u_steps_r <= u_steps_nxt;
      t_sum_steps_r <= t_sum_steps_nxt;
      doubles_r <= doubles_nxt;
      u_busy_r <= u_busy_nxt;
      v_owed_r <= v_owed_nxt;
      v_busy_r <= v_busy_nxt;
      t_sum_busy_r <= t_sum_busy_nxt;
      double_busy_r <= double_busy_nxt;
      final_issued_r <= final_issued_nxt;
      final_done_r <= final_done_nxt;
      combine_window_r <= combine_window_nxt;
      combine_doubles_r <= combine_doubles_nxt;
      combine_busy_r <= combine_busy_nxt;
      combine_last_r <= combine_last_nxt;
      if (pick_r) r_first_r <= r_pick[CHAIN_W-1:0] + 1'b1;
      if (pick_t) t_first_r <= t_pick[CHAIN_W-1:0] + 1'b1;
      inflight_r <= inflight_r + INFLIGHT_W'(issue_valid) -
          INFLIGHT_W'(return_reduce || return_combine);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      identity_a_r <= '1;
      identity_b_r <= '1;
      identity_c_r <= '1;
      base_r <= '0;
      active_r <= '0;
    end else begin
      identity_a_r <= identity_a_nxt;
      identity_b_r <= identity_b_nxt;
      identity_c_r <= identity_c_nxt;
      if (i_reduce_start) begin
        base_r <= WINDOW_W'(32'(i_pass) * K);
        for (int k = 0; k < K; k++) active_r[k] <= 32'(i_pass) * K + k < WINDOWS;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) o_issue_valid <= 1'b0;
    else o_issue_valid <= issue_valid;
  end

  // final additions name the window in the pass, and the window RAM takes base + window
  always_ff @(posedge i_clk) begin
    if (issue_valid) begin
      o_issue <= issue;
      if (issue.operand.target.dest == DEST_WINDOW) begin
        o_issue.operand.target.addr <= DEST_ADDR_W'(base_r) + issue.operand.target.addr;
      end
    end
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
