module bnt_msm_reduce_formal
  import bnt_msm_pkg::*;
  import bnt_msm_reduce_pkg::*;
#(
    parameter int unsigned FIELD_W = 4,
    parameter logic [MSM_MAX_W-1:0] MODULUS = 13,
    parameter logic [SCALAR_W-1:0] SCALAR_MODULUS = 251,
    parameter int unsigned WINDOW_BITS = 4,
    parameter int unsigned WINDOWS_PER_PASS = 2,
    parameter int unsigned REDUCE_SEGMENTS = 4,
    parameter bit PRIORITY_T_FIRST = 1'b0,
    parameter int unsigned RESET_CYCLES = 1,
    localparam int unsigned POINT_W = 3 * FIELD_W,
    localparam int unsigned ADDR_W = PASS_WINDOW_W + WINDOW_BITS - 1
) (
    input logic i_clk,

    // controller
    input logic              i_reduce_start,
    input logic [PASS_W-1:0] i_pass,
    input logic              i_combine_start,
    input logic              i_abort,

    // bucket RAM data and adder sums
    input logic [    POINT_W-1:0] i_rd_point,
    input logic                   i_return,
    input logic [            1:0] i_return_dest,
    input logic [DEST_ADDR_W-1:0] i_return_addr,
    input logic [    POINT_W-1:0] i_sum,

    output logic o_rst_n,
    output logic o_env_start,
    output logic o_env_return,
    output logic o_ok_settled,
    output logic o_ok_order,
    output logic o_ok_state
);

  localparam int unsigned K = WINDOWS_PER_PASS;
  localparam int unsigned CHAINS = K * REDUCE_SEGMENTS;
  localparam int unsigned WINDOWS = msm_windows(SCALAR_MODULUS, WINDOW_BITS);
  localparam int unsigned A_DEPTH = CHAINS + K;
  localparam int unsigned B_DEPTH = CHAINS > 1 ? CHAINS : 2;
  localparam int unsigned C_DEPTH = 2 * K;
  localparam int unsigned WINDOW_DEPTH = WINDOWS > 1 ? WINDOWS : 2;
  localparam int unsigned BUCKETS = msm_buckets(WINDOW_BITS);

  logic [1:0] reset_count_r = '0;
  logic rst_n;

  // reducer ports
  logic reduce_done;
  logic combine_done;
  logic [POINT_W-1:0] result;
  logic idle;
  logic rd_valid;
  logic [ADDR_W-1:0] rd_addr;
  logic [1:0] rd_valid_r;
  logic add_valid;
  logic [POINT_W-1:0] add_p1;
  logic [POINT_W-1:0] add_p2;
  padd_tag_t add_tag;
  padd_tag_t sum_tag;
  reduce_target_t add_target;

  // additions per chain RAM entry, from the choice on (decided) and inside the adder
  logic [A_DEPTH-1:0] decided_a_r;
  logic [B_DEPTH-1:0] decided_b_r;
  logic [C_DEPTH-1:0] decided_c_r;
  logic [WINDOW_DEPTH-1:0] decided_window_r;
  logic [A_DEPTH-1:0] adder_a_r;
  logic [B_DEPTH-1:0] adder_b_r;
  logic [C_DEPTH-1:0] adder_c_r;
  logic [WINDOW_DEPTH-1:0] adder_window_r;
  logic combine_in_adder_r;
  logic combine_decided_r;
  logic combine_in_flight;

  // steps owed by each chain: the T after an R, and the V after a U
  logic [CHAINS-1:0] t_due_r;
  logic [K-1:0] v_due_r;

  // a reset of RESET_CYCLES at the start, more than one in simulation, where the unit's own
  // assertions take a reset that ends on the first edge as already over
  always_ff @(posedge i_clk) begin
    if (!rst_n) reset_count_r <= reset_count_r + 1'b1;
  end
  assign rst_n   = reset_count_r == 2'(RESET_CYCLES);
  assign o_rst_n = rst_n;

  // sums return in any order and after any delay, each exactly once
  always_comb begin
    sum_tag.kind = PADD_REDUCE;
    if (i_return_dest == DEST_A && i_return_addr == '0 && combine_in_adder_r) begin
      sum_tag.kind = PADD_COMBINE;
    end
    sum_tag.target = PADD_TARGET_W'({i_return_dest, i_return_addr});
  end

  bnt_msm_reduce #(
      .FIELD_W         (FIELD_W),
      .MODULUS         (MODULUS),
      .SCALAR_MODULUS  (SCALAR_MODULUS),
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS (REDUCE_SEGMENTS),
      .PRIORITY_T_FIRST(PRIORITY_T_FIRST)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (rst_n),
      .i_reduce_start (i_reduce_start),
      .i_pass         (i_pass),
      .o_reduce_done  (reduce_done),
      .i_combine_start(i_combine_start),
      .o_combine_done (combine_done),
      .o_result       (result),
      .i_abort        (i_abort),
      .o_idle         (idle),
      .o_rd_valid     (rd_valid),
      .o_rd_addr      (rd_addr),
      .i_rd_valid     (rd_valid_r[1]),
      .i_rd_point     (i_rd_point),
      .o_add_valid    (add_valid),
      .o_add_p1       (add_p1),
      .o_add_p2       (add_p2),
      .o_add_tag      (add_tag),
      .i_sum_valid    (i_return),
      .i_sum          (i_sum),
      .i_sum_tag      (sum_tag)
  );

  assign add_target = reduce_target_t'(add_tag.target);

  // rules of the neighbours: the controller starts one run at a time while idle, on a pass with
  // windows, and the adder returns only additions it holds
  assign o_env_start = (!(i_reduce_start || i_combine_start) ||
      (idle && !(i_reduce_start && i_combine_start))) &&
      (!i_reduce_start || 32'(i_pass) * K < WINDOWS);

  function automatic logic in_adder(input logic [1:0] dest, input logic [DEST_ADDR_W-1:0] addr);
    case (dest)
      DEST_A:  return 32'(addr) < A_DEPTH && adder_a_r[addr];
      DEST_B:  return 32'(addr) < B_DEPTH && adder_b_r[addr];
      DEST_C:  return 32'(addr) < C_DEPTH && adder_c_r[addr];
      default: return 32'(addr) < WINDOW_DEPTH && adder_window_r[addr];
    endcase
  endfunction

  assign o_env_return = !i_return || in_adder(i_return_dest, i_return_addr);

  always_ff @(posedge i_clk) begin
    if (!rst_n) rd_valid_r <= '0;
    else rd_valid_r <= {rd_valid_r[0], rd_valid};
  end

  // the addition in the operand stage has made its reads, and its target is then decided
  logic operand_valid;
  reduce_operand_t operand;
  reduce_target_t target;
  logic return_a;
  logic return_b;
  logic return_c;
  logic return_window;
  logic add_a;
  logic add_b;
  logic add_c;
  logic add_window;
  logic decide_a;
  logic decide_b;
  logic decide_c;
  logic decide_window;

  assign operand_valid = u_dut.operand_valid_r;
  assign operand = u_dut.operand_r;
  assign target = operand.target;
  assign decide_a = operand_valid && target.dest == DEST_A;
  assign decide_b = operand_valid && target.dest == DEST_B;
  assign decide_c = operand_valid && target.dest == DEST_C;
  assign decide_window = operand_valid && target.dest == DEST_WINDOW;
  assign add_a = add_valid && add_target.dest == DEST_A;
  assign add_b = add_valid && add_target.dest == DEST_B;
  assign add_c = add_valid && add_target.dest == DEST_C;
  assign add_window = add_valid && add_target.dest == DEST_WINDOW;
  assign return_a = i_return && i_return_dest == DEST_A;
  assign return_b = i_return && i_return_dest == DEST_B;
  assign return_c = i_return && i_return_dest == DEST_C;
  assign return_window = i_return && i_return_dest == DEST_WINDOW;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      decided_a_r <= '0;
      decided_b_r <= '0;
      decided_c_r <= '0;
      decided_window_r <= '0;
      adder_a_r <= '0;
      adder_b_r <= '0;
      adder_c_r <= '0;
      adder_window_r <= '0;
      combine_in_adder_r <= 1'b0;
      combine_decided_r <= 1'b0;
    end else begin
      for (int entry = 0; entry < A_DEPTH; entry++) begin
        if (return_a && 32'(i_return_addr) == entry) begin
          decided_a_r[entry] <= 1'b0;
          adder_a_r[entry]   <= 1'b0;
        end
        if (decide_a && 32'(target.addr) == entry) decided_a_r[entry] <= 1'b1;
        if (add_a && 32'(add_target.addr) == entry) adder_a_r[entry] <= 1'b1;
      end
      for (int entry = 0; entry < B_DEPTH; entry++) begin
        if (return_b && 32'(i_return_addr) == entry) begin
          decided_b_r[entry] <= 1'b0;
          adder_b_r[entry]   <= 1'b0;
        end
        if (decide_b && 32'(target.addr) == entry) decided_b_r[entry] <= 1'b1;
        if (add_b && 32'(add_target.addr) == entry) adder_b_r[entry] <= 1'b1;
      end
      for (int entry = 0; entry < C_DEPTH; entry++) begin
        if (return_c && 32'(i_return_addr) == entry) begin
          decided_c_r[entry] <= 1'b0;
          adder_c_r[entry]   <= 1'b0;
        end
        if (decide_c && 32'(target.addr) == entry) decided_c_r[entry] <= 1'b1;
        if (add_c && 32'(add_target.addr) == entry) adder_c_r[entry] <= 1'b1;
      end
      for (int entry = 0; entry < WINDOW_DEPTH; entry++) begin
        if (return_window && 32'(i_return_addr) == entry) begin
          decided_window_r[entry] <= 1'b0;
          adder_window_r[entry]   <= 1'b0;
        end
        if (decide_window && 32'(target.addr) == entry) decided_window_r[entry] <= 1'b1;
        if (add_window && 32'(add_target.addr) == entry) adder_window_r[entry] <= 1'b1;
      end
      if (return_a && i_return_addr == '0) begin
        combine_in_adder_r <= 1'b0;
        combine_decided_r  <= 1'b0;
      end
      if (decide_a && target.addr == '0) combine_decided_r <= operand.kind == PADD_COMBINE;
      if (add_a && add_target.addr == '0) combine_in_adder_r <= add_tag.kind == PADD_COMBINE;
    end
  end

  function automatic logic pending_entry(input logic [1:0] dest,
                                         input logic [DEST_ADDR_W-1:0] addr);
    case (dest)
      DEST_A:  return 32'(addr) < A_DEPTH && decided_a_r[addr];
      DEST_B:  return 32'(addr) < B_DEPTH && decided_b_r[addr];
      DEST_C:  return 32'(addr) < C_DEPTH && decided_c_r[addr];
      default: return 32'(addr) < WINDOW_DEPTH && decided_window_r[addr];
    endcase
  endfunction

  // a chain RAM entry is pending from the operand stage of the addition that writes it until its
  // sum returns
  function automatic logic pending(input logic [1:0] dest, input logic [DEST_ADDR_W-1:0] addr);
    logic held;
    case (dest)
      DEST_A:  held = 32'(addr) < A_DEPTH && decided_a_r[addr];
      DEST_B:  held = 32'(addr) < B_DEPTH && decided_b_r[addr];
      DEST_C:  held = 32'(addr) < C_DEPTH && decided_c_r[addr];
      default: held = 32'(addr) < WINDOW_DEPTH && decided_window_r[addr];
    endcase
    return held || (operand_valid && target.dest == dest_e'(dest) && target.addr == addr);
  endfunction

  logic read_a_ok;
  logic read_b_ok;
  logic read_c_ok;
  logic read_window_ok;
  logic target_free;

  assign read_a_ok = !u_dut.u_chain_a.i_re || !pending(
      DEST_A, DEST_ADDR_W'(u_dut.u_chain_a.i_raddr)
  );
  assign read_b_ok = !u_dut.u_chain_b.i_re || !pending(
      DEST_B, DEST_ADDR_W'(u_dut.u_chain_b.i_raddr)
  );
  assign read_c_ok = !u_dut.u_chain_c.i_re || !pending(
      DEST_C, DEST_ADDR_W'(u_dut.u_chain_c.i_raddr)
  );
  assign read_window_ok = !u_dut.u_windows.i_re || !pending(
      DEST_WINDOW, DEST_ADDR_W'(u_dut.u_windows.i_raddr)
  );

  // no two additions on one entry, counted from the operand stage
  always_comb begin
    target_free = 1'b1;
    case (target.dest)
      DEST_A:  target_free = 32'(target.addr) < A_DEPTH && !decided_a_r[target.addr];
      DEST_B:  target_free = 32'(target.addr) < B_DEPTH && !decided_b_r[target.addr];
      DEST_C:  target_free = 32'(target.addr) < C_DEPTH && !decided_c_r[target.addr];
      default: target_free = 32'(target.addr) < WINDOW_DEPTH && !decided_window_r[target.addr];
    endcase
  end

  assign o_ok_settled = !rst_n || (read_a_ok && read_b_ok && read_c_ok && read_window_ok &&
      (!operand_valid || target_free));

  // Chain flags against the additions in the pipeline and the reference, which makes the
  // properties inductive. These read the flags of the first-level chains and the second level
  // by name.
  logic issue_valid;
  reduce_operand_t issue_operand;
  logic [K-1:0] double_stage;
  logic [CHAINS-1:0] r_stage;
  logic [CHAINS-1:0] t_stage;
  logic [K-1:0] u_stage;
  logic [K-1:0] v_stage;
  logic [K-1:0] t_sum_stage;
  logic [CHAINS-1:0] r_operand;
  logic [CHAINS-1:0] t_operand;
  logic [K-1:0] u_operand;
  logic [K-1:0] v_operand;
  logic flags_ok;
  logic [K-1:0] final_stage;
  logic [31:0] in_pipe;
  logic [31:0] pending_count;

  logic combine_stage;

  assign combine_in_flight = combine_decided_r;
  assign combine_stage = (issue_valid && issue_operand.kind == PADD_COMBINE) ||
      (operand_valid && operand.kind == PADD_COMBINE);
  assign issue_valid = u_dut.issue_valid;
  assign issue_operand = u_dut.issue.operand;

  // additions in the read and operand stages, by kind and chain or window
  always_comb begin
    r_stage = '0;
    t_stage = '0;
    u_stage = '0;
    v_stage = '0;
    t_sum_stage = '0;
    double_stage = '0;
    r_operand = '0;
    t_operand = '0;
    u_operand = '0;
    v_operand = '0;
    for (int c = 0; c < CHAINS; c++) begin
      for (int stage = 0; stage < 2; stage++) begin
        logic valid;
        reduce_operand_t op;
        valid = stage == 0 ? issue_valid : operand_valid;
        op = stage == 0 ? issue_operand : operand;
        if (valid && op.kind == PADD_REDUCE && op.target.dest == DEST_A &&
            32'(op.target.addr) == c) begin
          r_stage[c] = 1'b1;
          if (stage == 1) r_operand[c] = 1'b1;
        end
        if (valid && op.target.dest == DEST_B && 32'(op.target.addr) == c) begin
          t_stage[c] = 1'b1;
          if (stage == 1) t_operand[c] = 1'b1;
        end
      end
    end
    for (int k = 0; k < K; k++) begin
      for (int stage = 0; stage < 2; stage++) begin
        logic valid;
        reduce_operand_t op;
        valid = stage == 0 ? issue_valid : operand_valid;
        op = stage == 0 ? issue_operand : operand;
        if (valid && op.target.dest == DEST_C && 32'(op.target.addr) == 2 * k) begin
          u_stage[k] = 1'b1;
          if (stage == 1) u_operand[k] = 1'b1;
        end
        if (valid && op.target.dest == DEST_C && 32'(op.target.addr) == 2 * k + 1) begin
          t_sum_stage[k] = 1'b1;
        end
        if (valid && op.target.dest == DEST_A && 32'(op.target.addr) == CHAINS + k) begin
          if (op.p2_source == SOURCE_C) begin
            v_stage[k] = 1'b1;
            if (stage == 1) v_operand[k] = 1'b1;
          end else begin
            double_stage[k] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    final_stage = '0;
    for (int k = 0; k < K; k++) begin
      if ((issue_valid && issue_operand.target.dest == DEST_WINDOW &&
           32'(issue_operand.target.addr) == 32'(u_dut.u_chains.u_second.base_r) + k) ||
          (operand_valid && target.dest == DEST_WINDOW &&
           32'(target.addr) == 32'(u_dut.u_chains.u_second.base_r) + k))
        final_stage[k] = 1'b1;
    end
  end

  always_comb begin
    flags_ok = 1'b1;
    pending_count = '0;
    for (int entry = 0; entry < A_DEPTH; entry++) pending_count += 32'(decided_a_r[entry]);
    for (int entry = 0; entry < B_DEPTH; entry++) pending_count += 32'(decided_b_r[entry]);
    for (int entry = 0; entry < C_DEPTH; entry++) pending_count += 32'(decided_c_r[entry]);
    for (int entry = 0; entry < WINDOW_DEPTH; entry++) begin
      pending_count += 32'(decided_window_r[entry]);
    end
    in_pipe = 32'(issue_valid) + 32'(operand_valid) + pending_count;
    if (32'(u_dut.u_chains.inflight_r) != in_pipe) flags_ok = 1'b0;
    for (int c = 0; c < CHAINS; c++) begin
      if (u_dut.u_chains.u_first.r_busy_r[c] != (r_stage[c] || (decided_a_r[c] &&
          !(c == 0 && combine_in_flight))))
        flags_ok = 1'b0;
      if (u_dut.u_chains.u_first.t_busy_r[c] != (t_stage[c] || decided_b_r[c])) flags_ok = 1'b0;
      if (32'(u_dut.u_chains.u_first.steps_r[c]) > BUCKETS / REDUCE_SEGMENTS) flags_ok = 1'b0;
      if (u_dut.u_chains.u_first.t_owed_r[c] && (u_dut.u_chains.u_first.r_busy_r[c] || t_stage[c]))
        flags_ok = 1'b0;
      if (t_due_r[c] != (u_dut.u_chains.u_first.t_owed_r[c] || t_stage[c] ||
          (decided_a_r[c] && !(c == 0 && combine_in_flight))))
        flags_ok = 1'b0;
      if (r_stage[c] && t_stage[c] && !t_operand[c]) flags_ok = 1'b0;
      if (r_operand[c] && t_stage[c]) flags_ok = 1'b0;
      if (decided_a_r[c] && r_stage[c]) flags_ok = 1'b0;
      if (decided_b_r[c] && t_stage[c]) flags_ok = 1'b0;
    end
    if ((adder_a_r & ~decided_a_r) != '0 || (adder_b_r & ~decided_b_r) != '0 ||
        (adder_c_r & ~decided_c_r) != '0 || (adder_window_r & ~decided_window_r) != '0) begin
      flags_ok = 1'b0;
    end
    if (combine_in_adder_r && !combine_decided_r) flags_ok = 1'b0;
    if (32'(u_dut.u_chains.u_second.base_r) >= WINDOWS || 32'(u_dut.u_chains.u_second.base_r) % K != 0) begin
      flags_ok = 1'b0;
    end
    for (int k = 0; k < K; k++) begin
      if (u_dut.u_chains.u_second.active_r[k] && 32'(u_dut.u_chains.u_second.base_r) + k >= WINDOWS)
        flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.second_r[k] && !u_dut.u_chains.u_second.active_r[k])
        flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.active_r[k] && u_dut.u_chains.u_second.final_done_r[k] &&
          !u_dut.u_chains.u_second.final_issued_r[k])
        flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.final_issued_r[k] && !u_dut.u_chains.u_second.final_done_r[k] &&
          !final_stage[k] && !(32'(u_dut.u_chains.u_second.base_r) + k < WINDOW_DEPTH &&
          decided_window_r[32'(u_dut.u_chains.u_second.base_r) + k]))
        flags_ok = 1'b0;
      if (!u_dut.u_chains.u_second.active_r[k] && (!u_dut.u_chains.u_second.final_done_r[k] ||
          u_dut.u_chains.u_second.final_issued_r[k]))
        flags_ok = 1'b0;
    end
    if (adder_a_r[0] && combine_in_adder_r != combine_decided_r) flags_ok = 1'b0;
    if (u_dut.u_chains.running_r && (u_dut.u_chains.combine_busy_r || combine_decided_r)) begin
      flags_ok = 1'b0;
    end
    if (add_valid && (!pending_entry(
            add_target.dest, add_target.addr
        ) || in_adder(
            add_target.dest, add_target.addr
        )))
      flags_ok = 1'b0;
    if (u_dut.u_chains.combine_busy_r != (combine_stage || combine_decided_r)) flags_ok = 1'b0;
    if (combine_decided_r && !decided_a_r[0]) flags_ok = 1'b0;
    if (u_dut.u_chains.running_r && u_dut.u_chains.combining_r) flags_ok = 1'b0;
    if ((u_dut.u_chains.combine_busy_r || u_dut.u_chains.combining_r) &&
        in_pipe != 32'(u_dut.u_chains.combine_busy_r))
      flags_ok = 1'b0;
    for (int e = 0; e < WINDOW_DEPTH; e++) begin
      logic owner;
      owner = 1'b0;
      for (int k = 0; k < K; k++) begin
        if (32'(u_dut.u_chains.u_second.base_r) + k == e && u_dut.u_chains.u_second.final_issued_r[k] &&
            !u_dut.u_chains.u_second.final_done_r[k])
          owner = 1'b1;
      end
      if (decided_window_r[e] && !owner) flags_ok = 1'b0;
    end
    for (int stage = 0; stage < 2; stage++) begin
      logic valid;
      reduce_operand_t op;
      logic owner;
      valid = stage == 0 ? issue_valid : operand_valid;
      op = stage == 0 ? issue_operand : operand;
      owner = 1'b0;
      for (int k = 0; k < K; k++) begin
        if (32'(u_dut.u_chains.u_second.base_r) + k == 32'(op.target.addr) &&
            u_dut.u_chains.u_second.final_issued_r[k] && !u_dut.u_chains.u_second.final_done_r[k])
          owner = 1'b1;
      end
      if (valid && op.target.dest == DEST_WINDOW && (!owner ||
          32'(op.target.addr) < WINDOW_DEPTH && decided_window_r[op.target.addr]))
        flags_ok = 1'b0;
    end
    if (issue_valid && operand_valid && issue_operand.target == operand.target) flags_ok = 1'b0;
    for (int k = 0; k < K; k++) begin
      if (u_dut.u_chains.u_second.u_busy_r[k] != (u_stage[k] || decided_c_r[2*k])) flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.final_issued_r[k] && !u_dut.u_chains.u_second.second_r[k])
        flags_ok = 1'b0;
      if (32'(u_dut.u_chains.u_second.u_steps_r[k]) >= REDUCE_SEGMENTS ||
          32'(u_dut.u_chains.u_second.t_sum_steps_r[k]) > REDUCE_SEGMENTS ||
          32'(u_dut.u_chains.u_second.doubles_r[k]) > $clog2(
              BUCKETS / REDUCE_SEGMENTS
          ))
        flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.t_sum_busy_r[k] != (t_sum_stage[k] || decided_c_r[2*k+1])) begin
        flags_ok = 1'b0;
      end
      if ((u_dut.u_chains.u_second.v_busy_r[k] || u_dut.u_chains.u_second.double_busy_r[k]) !=
          (v_stage[k] || double_stage[k] || decided_a_r[CHAINS+k]))
        flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.v_busy_r[k] && u_dut.u_chains.u_second.double_busy_r[k])
        flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.v_owed_r[k] && (u_dut.u_chains.u_second.u_busy_r[k] || v_stage[k]))
        flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.double_busy_r[k] && (u_dut.u_chains.u_second.v_owed_r[k] ||
          u_dut.u_chains.u_second.u_busy_r[k] || u_dut.u_chains.u_second.u_steps_r[k] != '0))
        flags_ok = 1'b0;
      if (v_due_r[k] != (u_dut.u_chains.u_second.v_owed_r[k] || v_stage[k] || decided_c_r[2*k])) begin
        flags_ok = 1'b0;
      end
      if (decided_c_r[2*k] && u_stage[k]) flags_ok = 1'b0;
      if (decided_c_r[2*k+1] && t_sum_stage[k]) flags_ok = 1'b0;
      if (decided_a_r[CHAINS+k] && (v_stage[k] || double_stage[k])) flags_ok = 1'b0;
      if (u_stage[k] && v_stage[k] && !v_operand[k]) flags_ok = 1'b0;
      if (u_operand[k] && v_stage[k]) flags_ok = 1'b0;
      if (u_dut.u_chains.u_second.second_r[k]) begin
        for (int s = 0; s < REDUCE_SEGMENTS; s++) begin
          if (!u_dut.u_chains.u_first.chain_done[k*REDUCE_SEGMENTS+s]) flags_ok = 1'b0;
        end
      end
      if (!u_dut.u_chains.u_second.second_r[k] && (u_dut.u_chains.u_second.u_busy_r[k] ||
          u_dut.u_chains.u_second.v_owed_r[k] || u_dut.u_chains.u_second.v_busy_r[k] ||
          u_dut.u_chains.u_second.t_sum_busy_r[k] || u_dut.u_chains.u_second.double_busy_r[k]))
        flags_ok = 1'b0;
    end
  end

  // steps of the chains, told apart in the operand stage by target and source
  logic r_step;
  logic t_step;
  logic u_step;
  logic v_step;
  logic [DEST_ADDR_W-1:0] step_chain;
  logic [DEST_ADDR_W-1:0] step_window;

  assign r_step = operand_valid && operand.kind == PADD_REDUCE && target.dest == DEST_A &&
      32'(target.addr) < CHAINS && operand.p2_source == SOURCE_BUCKET;
  assign t_step = operand_valid && target.dest == DEST_B;
  assign u_step = operand_valid && target.dest == DEST_C && !target.addr[0];
  assign v_step = operand_valid && target.dest == DEST_A && 32'(target.addr) >= CHAINS &&
      operand.p2_source == SOURCE_C;
  assign step_chain = target.addr;
  assign step_window = v_step ? target.addr - DEST_ADDR_W'(CHAINS) : target.addr >> 1;

  always_ff @(posedge i_clk) begin
    if (!rst_n || i_reduce_start) begin
      t_due_r <= '0;
      v_due_r <= '0;
    end else begin
      if (r_step) t_due_r[step_chain] <= 1'b1;
      if (t_step) t_due_r[step_chain] <= 1'b0;
      if (u_step) v_due_r[step_window] <= 1'b1;
      if (v_step) v_due_r[step_window] <= 1'b0;
    end
  end

  // An R step waits for the T step that reads the R before it, and a T step has an R to read.
  // U and V likewise.
  assign o_ok_order = !rst_n || ((!r_step || !t_due_r[step_chain]) &&
      (!t_step || (32'(step_chain) < CHAINS && t_due_r[step_chain])) &&
      (!u_step || (32'(step_window) < K && !v_due_r[step_window])) &&
      (!v_step || (32'(step_window) < K && v_due_r[step_window])));

  assign o_ok_state = !rst_n || flags_ok;

endmodule
