module bnt_msm_reduce_second
  import bnt_msm_pkg::*;
  import bnt_msm_reduce_pkg::*;
#(
    parameter int unsigned WINDOW_BITS = 10,
    parameter int unsigned WINDOWS_PER_PASS = 4,
    parameter int unsigned REDUCE_SEGMENTS = 16,
    parameter int unsigned WINDOWS = 26,
    parameter bit PRIORITY_T_FIRST = 1'b0,
    localparam int unsigned A_ENTRIES = WINDOWS_PER_PASS * REDUCE_SEGMENTS + WINDOWS_PER_PASS,
    localparam int unsigned CHAINS = WINDOWS_PER_PASS * REDUCE_SEGMENTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_reduce_start,
    input  logic [          PASS_W-1:0] i_pass,
    input  logic                        i_running,
    input  logic [WINDOWS_PER_PASS-1:0] i_first_done,
    output logic [WINDOWS_PER_PASS-1:0] o_final_done,

    output logic          o_request,
    input  logic          i_issue_ready,
    output logic          o_issue_valid,
    output reduce_issue_t o_issue,

    input logic [         A_ENTRIES-1:0] i_identity_a,
    input logic [            CHAINS-1:0] i_identity_b,
    input logic [2*WINDOWS_PER_PASS-1:0] i_identity_c,

    input logic           i_return_valid,
    input padd_kind_e     i_return_kind,
    input reduce_target_t i_return_target
);

  localparam int unsigned K = WINDOWS_PER_PASS;
  localparam int unsigned S = REDUCE_SEGMENTS;
  localparam int unsigned M = msm_buckets(WINDOW_BITS);
  // kept positive when S > M so that the reducer's own check is the only message
  localparam int unsigned L = S <= M ? M / S : 1;
  localparam int unsigned LOG_L = $clog2(L);
  localparam int unsigned CHAIN_W = CHAINS > 1 ? $clog2(CHAINS) : 1;
  localparam int unsigned WINDOW_INDEX_W = K > 1 ? $clog2(K) : 1;
  localparam int unsigned SEGMENT_W = $clog2(S + 1);
  localparam int unsigned DOUBLE_W = LOG_L > 0 ? $clog2(LOG_L + 1) : 1;
  localparam int unsigned A_INDEX_W = $clog2(A_ENTRIES);
  // with one segment the sum of T is T_0, read directly by the final addition
  localparam int unsigned T_STEPS = S > 1 ? S : 0;

  // operations of a window, in the order of the window group
  localparam int unsigned OP_U = PRIORITY_T_FIRST ? 1 : 0;
  localparam int unsigned OP_V = PRIORITY_T_FIRST ? 0 : 1;
  localparam int unsigned OP_T_SUM = 2;
  localparam int unsigned OP_DOUBLE = 3;
  localparam int unsigned OP_FINAL = 4;
  localparam int unsigned WINDOW_OPS = 5;
  localparam int unsigned OP_W = $clog2(WINDOW_OPS);

  // V of each window follows the R_s in A, and C holds U and the sum of T of each window
  function automatic logic [DEST_ADDR_W-1:0] v_addr(input int unsigned window);
    return DEST_ADDR_W'(CHAINS + window);
  endfunction

  function automatic logic [DEST_ADDR_W-1:0] u_addr(input int unsigned window);
    return DEST_ADDR_W'(2 * window);
  endfunction

  function automatic logic [DEST_ADDR_W-1:0] t_sum_addr(input int unsigned window);
    return DEST_ADDR_W'(2 * window + 1);
  endfunction

  // pass windows
  logic [WINDOW_W-1:0] base_r;
  logic [K-1:0] active_r;

  // window state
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
  logic [K-1:0] uv_done;
  logic [K-1:0] doubles_left;
  logic [K-1:0][WINDOW_OPS-1:0] request_window;

  // decision
  logic window_found;
  logic [WINDOW_INDEX_W-1:0] window_pick;
  logic [OP_W-1:0] op_pick;
  logic return_reduce;

  logic issue_valid;
  reduce_issue_t issue;

  // U and V follow the rule of R and T in the first level.
  for (genvar k = 0; k < K; k++) begin : g_window_request
    assign uv_done[k] = u_steps_r[k] == '0 && !u_busy_r[k] && !v_owed_r[k] && !v_busy_r[k];
    // V doubled while it is the identity stays the identity, so those doublings are skipped
    assign doubles_left[k] = doubles_r[k] != '0 && !i_identity_a[CHAINS+k];

    assign request_window[k][OP_V] = i_running && v_owed_r[k] && !v_busy_r[k];
    assign request_window[k][OP_U] = i_running && second_r[k] && u_steps_r[k] != '0 &&
        !u_busy_r[k] && !v_owed_r[k];
    assign request_window[k][OP_T_SUM] = i_running && second_r[k] && t_sum_steps_r[k] != '0 &&
        !t_sum_busy_r[k];
    assign request_window[k][OP_DOUBLE] = i_running && second_r[k] && uv_done[k] &&
        doubles_left[k] && !double_busy_r[k];
    assign request_window[k][OP_FINAL] = i_running && second_r[k] && uv_done[k] &&
        !doubles_left[k] && !double_busy_r[k] && t_sum_steps_r[k] == '0 && !t_sum_busy_r[k] &&
        !final_issued_r[k];
  end

  // lowest window first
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

  assign o_request = window_found;
  assign return_reduce = i_return_valid && i_return_kind == PADD_REDUCE;

  // issue and return
  always_comb begin
    int unsigned chain;
    int unsigned window;
    int unsigned segment;

    chain = 0;
    window = 0;
    segment = 0;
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
    issue_valid = 1'b0;
    issue = '0;
    issue.operand.kind = PADD_REDUCE;

    // returns
    if (return_reduce) begin
      chain  = 32'(i_return_target.addr);
      window = 32'(i_return_target.addr) >> 1;
      case (i_return_target.dest)
        DEST_A: begin
          if (chain >= CHAINS) begin
            v_busy_nxt[chain-CHAINS] = 1'b0;
            double_busy_nxt[chain-CHAINS] = 1'b0;
          end
        end
        DEST_B:  ;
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

    // second level opens when every chain of the window has finished
    for (int k = 0; k < K; k++) begin
      if (i_running && active_r[k] && i_first_done[k]) second_nxt[k] = 1'b1;
    end

    // one addition a cycle
    if (window_found && i_issue_ready) begin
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
          issue.operand.p1_identity = i_identity_a[CHAINS+window];
          issue.operand.p2_source = SOURCE_C;
          issue.operand.p2_identity = i_identity_c[2*window];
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
          issue.operand.p1_identity = i_identity_c[2*window];
          issue.operand.p2_source = SOURCE_A;
          issue.operand.p2_identity = i_identity_a[A_INDEX_W'(CHAIN_W'(window*S+segment))];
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
          issue.operand.p1_identity = i_identity_c[2*window+1];
          issue.operand.p2_source = SOURCE_B;
          issue.operand.p2_identity = i_identity_b[CHAIN_W'(window*S+segment)];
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
          issue.operand.p1_identity = i_identity_a[CHAINS+window];
          if (S > 1) begin
            issue.c_read = 1'b1;
            issue.c_addr = t_sum_addr(window);
            issue.operand.p2_source = SOURCE_C;
            issue.operand.p2_identity = i_identity_c[2*window+1];
          end else begin
            issue.b_read = 1'b1;
            issue.b_addr = DEST_ADDR_W'(window);
            issue.operand.p2_source = SOURCE_B;
            issue.operand.p2_identity = i_identity_b[window];
          end
          issue.operand.target = '{dest: DEST_WINDOW, addr: DEST_ADDR_W'(window)};
        end
      endcase
    end

    // start
    if (i_reduce_start) begin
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
    end
  end

  assign o_issue_valid = issue_valid;
  assign o_final_done  = final_done_r;

  // final additions name the window in the pass, and the window RAM takes base + window
  always_comb begin
    o_issue = issue;
    if (issue.operand.target.dest == DEST_WINDOW) begin
      o_issue.operand.target.addr = DEST_ADDR_W'(base_r) + issue.operand.target.addr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      second_r <= '0;
      u_busy_r <= '0;
      v_owed_r <= '0;
      v_busy_r <= '0;
      t_sum_busy_r <= '0;
      double_busy_r <= '0;
      final_issued_r <= '0;
      final_done_r <= '1;
      for (int k = 0; k < K; k++) begin
        u_steps_r[k] <= '0;
        t_sum_steps_r[k] <= '0;
        doubles_r[k] <= '0;
      end
    end else begin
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
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_r   <= '0;
      active_r <= '0;
    end else if (i_reduce_start) begin
      base_r <= WINDOW_W'(32'(i_pass) * K);
      for (int k = 0; k < K; k++) active_r[k] <= 32'(i_pass) * K + k < WINDOWS;
    end
  end

`ifndef SYNTHESIS
  a_window_result_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_reduce && i_return_target.dest == DEST_WINDOW |->
      !final_done_r[32'(i_return_target.addr)-32'(base_r)])
  else $error("second window result for window %0d", i_return_target.addr);
`endif

endmodule
