module bnt_msm_reduce_first
  import bnt_msm_pkg::*;
  import bnt_msm_reduce_pkg::*;
#(
    parameter int unsigned WINDOW_BITS = 10,
    parameter int unsigned WINDOWS_PER_PASS = 4,
    parameter int unsigned REDUCE_SEGMENTS = 16,
    parameter int unsigned WINDOWS = 26,
    parameter bit PRIORITY_T_FIRST = 1'b0,
    parameter bit PRIORITY_FIXED = 1'b0,
    localparam int unsigned A_ENTRIES = WINDOWS_PER_PASS * REDUCE_SEGMENTS + WINDOWS_PER_PASS,
    localparam int unsigned CHAINS = WINDOWS_PER_PASS * REDUCE_SEGMENTS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_reduce_start,
    input logic [PASS_W-1:0] i_pass,
    input logic              i_running,

    input  logic                                 i_issue_ready,
    output logic                                 o_issue_valid,
    output reduce_issue_t                        o_issue,
    output logic          [WINDOWS_PER_PASS-1:0] o_window_done,

    input logic [A_ENTRIES-1:0] i_identity_a,
    input logic [   CHAINS-1:0] i_identity_b,

    input logic           i_return_valid,
    input padd_kind_e     i_return_kind,
    input reduce_target_t i_return_target
);

  localparam int unsigned K = WINDOWS_PER_PASS;
  localparam int unsigned S = REDUCE_SEGMENTS;
  localparam int unsigned M = msm_buckets(WINDOW_BITS);
  // kept positive when S > M so that the reducer's own check is the only message
  localparam int unsigned L = S <= M ? M / S : 1;
  localparam int unsigned LOG_S = $clog2(S);
  localparam int unsigned LOG_L = $clog2(L);
  localparam int unsigned CHAIN_W = CHAINS > 1 ? $clog2(CHAINS) : 1;
  localparam int unsigned STEP_W = $clog2(L + 1);
  localparam int unsigned BUCKET_INDEX_W = WINDOW_BITS - 1;
  localparam int unsigned BUCKET_ADDR_W = BUCKET_W + PASS_WINDOW_W;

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

  // chain state
  logic [STEP_W-1:0] steps_r[CHAINS];
  logic [STEP_W-1:0] steps_nxt[CHAINS];
  logic [CHAINS-1:0] r_busy_r;
  logic [CHAINS-1:0] r_busy_nxt;
  logic [CHAINS-1:0] t_owed_r;
  logic [CHAINS-1:0] t_owed_nxt;
  logic [CHAINS-1:0] t_busy_r;
  logic [CHAINS-1:0] t_busy_nxt;
  logic [CHAINS-1:0] chain_done;

  // round-robin choice
  logic [CHAINS-1:0] request_r;
  logic [CHAINS-1:0] request_t;
  logic [CHAIN_W-1:0] r_first_r;
  logic [CHAIN_W-1:0] t_first_r;
  logic [CHAIN_W:0] r_pick;
  logic [CHAIN_W:0] t_pick;
  logic pick_r;
  logic pick_t;
  logic return_reduce;

  logic issue_valid;
  reduce_issue_t issue;

  // An R addition waits until the T addition that reads the current R has issued, because its
  // sum would otherwise overwrite R before T reads it.
  for (genvar i = 0; i < CHAINS; i++) begin : g_chain_request
    assign chain_done[i] = steps_r[i] == '0 && !r_busy_r[i] && !t_owed_r[i] && !t_busy_r[i];
    assign request_r[i]  = i_running && steps_r[i] != '0 && !r_busy_r[i] && !t_owed_r[i];
    assign request_t[i]  = i_running && t_owed_r[i] && !t_busy_r[i];
  end

  for (genvar k = 0; k < K; k++) begin : g_window_done
    assign o_window_done[k] = &chain_done[k*S+:S];
  end

  // R first interleaves the two kinds when the sums of a round come back in a burst, which keeps
  // the adder full. T first leaves it idle for part of every round.
  assign r_pick = pick(request_r, r_first_r);
  assign t_pick = pick(request_t, t_first_r);

  always_comb begin
    pick_r = 1'b0;
    pick_t = 1'b0;
    if (i_issue_ready) begin
      if (PRIORITY_T_FIRST) begin
        pick_t = t_pick[CHAIN_W];
        pick_r = !t_pick[CHAIN_W] && r_pick[CHAIN_W];
      end else begin
        pick_r = r_pick[CHAIN_W];
        pick_t = !r_pick[CHAIN_W] && t_pick[CHAIN_W];
      end
    end
  end

  assign return_reduce = i_return_valid && i_return_kind == PADD_REDUCE;

  // issue and return
  always_comb begin
    int unsigned chain;
    int unsigned window;
    int unsigned segment;

    chain = 0;
    window = 0;
    segment = 0;
    steps_nxt = steps_r;
    r_busy_nxt = r_busy_r;
    t_owed_nxt = t_owed_r;
    t_busy_nxt = t_busy_r;
    issue_valid = 1'b0;
    issue = '0;
    issue.operand.kind = PADD_REDUCE;

    // returns
    if (return_reduce) begin
      chain = 32'(i_return_target.addr);
      case (i_return_target.dest)
        DEST_A: begin
          if (chain < CHAINS) begin
            r_busy_nxt[chain] = 1'b0;
            t_owed_nxt[chain] = 1'b1;
          end
        end
        DEST_B:  t_busy_nxt[chain] = 1'b0;
        default: ;
      endcase
    end

    // one addition a cycle
    if (pick_t) begin
      chain = 32'(t_pick[CHAIN_W-1:0]);
      issue_valid = 1'b1;
      t_owed_nxt[chain] = 1'b0;
      t_busy_nxt[chain] = 1'b1;
      issue.b_read = 1'b1;
      issue.b_addr = DEST_ADDR_W'(chain);
      issue.a_read = 1'b1;
      issue.a_addr = DEST_ADDR_W'(chain);
      issue.operand.p1_source = SOURCE_B;
      issue.operand.p1_identity = i_identity_b[chain];
      issue.operand.p2_source = SOURCE_A;
      issue.operand.p2_identity = i_identity_a[chain];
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
      issue.operand.p1_identity = i_identity_a[chain];
      issue.operand.p2_source = SOURCE_BUCKET;
      issue.operand.target = '{dest: DEST_A, addr: DEST_ADDR_W'(chain)};
    end

    // start
    if (i_reduce_start) begin
      for (int i = 0; i < CHAINS; i++) begin
        steps_nxt[i] = 32'(i_pass) * K + (i >> LOG_S) < WINDOWS ? STEP_W'(L) : '0;
      end
      r_busy_nxt = '0;
      t_owed_nxt = '0;
      t_busy_nxt = '0;
    end
  end

  assign o_issue_valid = issue_valid;
  assign o_issue = issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_busy_r  <= '0;
      t_owed_r  <= '0;
      t_busy_r  <= '0;
      r_first_r <= '0;
      t_first_r <= '0;
      for (int i = 0; i < CHAINS; i++) steps_r[i] <= '0;
    end else begin
      steps_r  <= steps_nxt;
      r_busy_r <= r_busy_nxt;
      t_owed_r <= t_owed_nxt;
      t_busy_r <= t_busy_nxt;
      if (pick_r) r_first_r <= r_pick[CHAIN_W-1:0] + 1'b1;
      if (pick_t) t_first_r <= t_pick[CHAIN_W-1:0] + 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_return_r_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_reduce && i_return_target.dest == DEST_A && 32'(i_return_target.addr) < CHAINS |->
      r_busy_r[CHAIN_W'(i_return_target.addr)])
  else $error("R sum returned to chain %0d with no R step in flight", i_return_target.addr);

  a_return_t_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      return_reduce && i_return_target.dest == DEST_B |->
      t_busy_r[CHAIN_W'(i_return_target.addr)])
  else $error("T sum returned to chain %0d with no T step in flight", i_return_target.addr);
`endif

endmodule
