module bnt_msm_reduce
  import bnt_msm_pkg::*;
  import bnt_msm_reduce_pkg::*;
#(
    parameter int unsigned FIELD_W = 384,
    parameter logic [MSM_MAX_W-1:0] MODULUS = BLS_BASE_Q,
    parameter logic [SCALAR_W-1:0] SCALAR_MODULUS = BLS_SCALAR_R,
    parameter int unsigned WINDOW_BITS = 10,
    parameter int unsigned WINDOWS_PER_PASS = 4,
    parameter int unsigned REDUCE_SEGMENTS = 16,
    parameter bit PRIORITY_T_FIRST = 1'b0,
    parameter bit PRIORITY_FIXED = 1'b0,
    localparam int unsigned POINT_W = 3 * FIELD_W,
    localparam int unsigned ADDR_W = PASS_WINDOW_W + WINDOW_BITS - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_reduce_start,
    input  logic [PASS_W-1:0] i_pass,
    output logic              o_reduce_done,

    input  logic               i_combine_start,
    output logic               o_combine_done,
    output logic [POINT_W-1:0] o_result,

    input  logic i_abort,
    output logic o_idle,

    output logic               o_rd_valid,
    output logic [ ADDR_W-1:0] o_rd_addr,
    input  logic               i_rd_valid,
    input  logic [POINT_W-1:0] i_rd_point,

    output logic                    o_add_valid,
    output logic      [POINT_W-1:0] o_add_p1,
    output logic      [POINT_W-1:0] o_add_p2,
    output padd_tag_t               o_add_tag,
    input  logic                    i_sum_valid,
    input  logic      [POINT_W-1:0] i_sum,
    input  padd_tag_t               i_sum_tag
);

  localparam int unsigned K = WINDOWS_PER_PASS;
  localparam int unsigned CHAINS = K * REDUCE_SEGMENTS;
  localparam int unsigned WINDOWS = msm_windows(SCALAR_MODULUS, WINDOW_BITS);
  localparam int unsigned A_DEPTH = CHAINS + K;
  localparam int unsigned B_DEPTH = CHAINS > 1 ? CHAINS : 2;
  localparam int unsigned C_DEPTH = 2 * K;
  localparam int unsigned WINDOW_DEPTH = WINDOWS > 1 ? WINDOWS : 2;
  localparam int unsigned A_ADDR_W = $clog2(A_DEPTH);
  localparam int unsigned B_ADDR_W = $clog2(B_DEPTH);
  localparam int unsigned C_ADDR_W = $clog2(C_DEPTH);
  localparam int unsigned WINDOW_ADDR_W = $clog2(WINDOW_DEPTH);
  localparam logic [FIELD_W-1:0] R_MOD = FIELD_W'(msm_r_mod(MODULUS, FIELD_W));
  localparam logic [POINT_W-1:0] IDENTITY = {{FIELD_W{1'b0}}, R_MOD, {FIELD_W{1'b0}}};

  if (WINDOWS_PER_PASS < 1 || WINDOWS_PER_PASS > WINDOWS_PER_PASS_MAX) begin : g_windows_check
    $error("WINDOWS_PER_PASS %0d is outside 1 to %0d", WINDOWS_PER_PASS, WINDOWS_PER_PASS_MAX);
  end

  logic issue_valid;
  reduce_issue_t issue;
  reduce_target_t sum_target;
  logic sum_reduce;
  logic sum_combine;

  // RAM ports
  logic a_we;
  logic b_we;
  logic c_we;
  logic window_we;
  logic [POINT_W-1:0] a_rdata;
  logic [POINT_W-1:0] b_rdata;
  logic [POINT_W-1:0] c_rdata;
  logic [POINT_W-1:0] window_rdata;

  // operand pipeline
  logic operand_valid_r;
  reduce_operand_t operand_r;
  logic [POINT_W-1:0] p1;
  logic [POINT_W-1:0] p2;
  logic send_valid_r;
  padd_kind_e send_kind_r;
  reduce_target_t send_target_r;
  logic send_bucket_r;
  logic [POINT_W-1:0] send_p1_r;
  logic [POINT_W-1:0] send_p2_r;
  logic [POINT_W-1:0] result_r;

  assign sum_target  = reduce_target_t'(i_sum_tag.target);
  assign sum_reduce  = i_sum_valid && i_sum_tag.kind == PADD_REDUCE;
  assign sum_combine = i_sum_valid && i_sum_tag.kind == PADD_COMBINE;

  bnt_msm_reduce_chains #(
      .WINDOW_BITS     (WINDOW_BITS),
      .WINDOWS_PER_PASS(WINDOWS_PER_PASS),
      .REDUCE_SEGMENTS (REDUCE_SEGMENTS),
      .WINDOWS         (WINDOWS),
      .PRIORITY_T_FIRST(PRIORITY_T_FIRST),
      .PRIORITY_FIXED  (PRIORITY_FIXED)
  ) u_chains (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reduce_start (i_reduce_start),
      .i_pass         (i_pass),
      .o_reduce_done  (o_reduce_done),
      .i_combine_start(i_combine_start),
      .o_combine_done (o_combine_done),
      .i_abort        (i_abort),
      .o_issue_valid  (issue_valid),
      .o_issue        (issue),
      .i_return_valid (sum_reduce || sum_combine),
      .i_return_kind  (i_sum_tag.kind),
      .i_return_target(sum_target),
      .o_idle         (o_idle)
  );

  // chain and window RAMs, written by the returning sums
  assign a_we = (sum_reduce || sum_combine) && sum_target.dest == DEST_A;
  assign b_we = sum_reduce && sum_target.dest == DEST_B;
  assign c_we = sum_reduce && sum_target.dest == DEST_C;
  assign window_we = sum_reduce && sum_target.dest == DEST_WINDOW;

  bnt_ram_1r1w #(
      .WIDTH(POINT_W),
      .DEPTH(A_DEPTH)
  ) u_chain_a (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (a_we),
      .i_waddr(A_ADDR_W'(sum_target.addr)),
      .i_wdata(i_sum),
      .i_re   (issue_valid && issue.a_read),
      .i_raddr(A_ADDR_W'(issue.a_addr)),
      .o_rdata(a_rdata)
  );

  bnt_ram_1r1w #(
      .WIDTH(POINT_W),
      .DEPTH(B_DEPTH)
  ) u_chain_b (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (b_we),
      .i_waddr(B_ADDR_W'(sum_target.addr)),
      .i_wdata(i_sum),
      .i_re   (issue_valid && issue.b_read),
      .i_raddr(B_ADDR_W'(issue.b_addr)),
      .o_rdata(b_rdata)
  );

  bnt_ram_1r1w #(
      .WIDTH(POINT_W),
      .DEPTH(C_DEPTH)
  ) u_chain_c (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (c_we),
      .i_waddr(C_ADDR_W'(sum_target.addr)),
      .i_wdata(i_sum),
      .i_re   (issue_valid && issue.c_read),
      .i_raddr(C_ADDR_W'(issue.c_addr)),
      .o_rdata(c_rdata)
  );

  bnt_ram_1r1w #(
      .WIDTH(POINT_W),
      .DEPTH(WINDOW_DEPTH)
  ) u_windows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (window_we),
      .i_waddr(WINDOW_ADDR_W'(sum_target.addr)),
      .i_wdata(i_sum),
      .i_re   (issue_valid && issue.window_read),
      .i_raddr(WINDOW_ADDR_W'(issue.window_addr)),
      .o_rdata(window_rdata)
  );

  // the bucket read goes out with the chain RAM reads and returns a cycle after their data
  assign o_rd_valid = issue_valid && issue.bucket_read;
  assign o_rd_addr  = ADDR_W'(issue.bucket_addr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_valid_r <= 1'b0;
      send_valid_r <= 1'b0;
    end else begin
      operand_valid_r <= issue_valid;
      send_valid_r <= operand_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_valid) operand_r <= issue.operand;
  end

  // operand select
  always_comb begin
    case (operand_r.p1_source)
      SOURCE_B: p1 = b_rdata;
      SOURCE_C: p1 = c_rdata;
      default:  p1 = a_rdata;
    endcase
    if (operand_r.p1_identity) p1 = IDENTITY;

    case (operand_r.p2_source)
      SOURCE_B: p2 = b_rdata;
      SOURCE_C: p2 = c_rdata;
      SOURCE_WINDOW: p2 = window_rdata;
      default: p2 = a_rdata;
    endcase
    if (operand_r.p2_identity) p2 = IDENTITY;
  end

  always_ff @(posedge i_clk) begin
    if (operand_valid_r) begin
      send_kind_r <= operand_r.kind;
      send_target_r <= operand_r.target;
      send_bucket_r <= operand_r.p2_source == SOURCE_BUCKET;
      send_p1_r <= p1;
      send_p2_r <= p2;
    end
  end

  assign o_add_valid = send_valid_r;
  assign o_add_p1 = send_p1_r;
  assign o_add_p2 = send_bucket_r ? i_rd_point : send_p2_r;
  assign o_add_tag = '{kind: send_kind_r, target: send_target_r};

  // every combination sum passes here, and the last one stays
  always_ff @(posedge i_clk) begin
    if (sum_combine) result_r <= i_sum;
  end

  assign o_result = result_r;

`ifndef SYNTHESIS
  a_bucket_data_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_valid_r && send_bucket_r |-> i_rd_valid)
  else $error("bucket read data out of step with the chain operands");

  a_window_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_we |-> 32'(sum_target.addr) < WINDOWS)
  else $error("window result for window %0d of %0d", sum_target.addr, WINDOWS);

  a_sum_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sum_combine |-> sum_target.dest == DEST_A)
  else $error("combination sum to %0h", sum_target);
`endif

endmodule
