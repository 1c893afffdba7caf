module bnt_msm_padd_steps
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = MSM_MAX_W,
    parameter logic [MSM_MAX_W-1:0] MODULUS = BLS_BASE_Q,
    parameter int unsigned CURVE_B = BLS_CURVE_B,
    parameter int unsigned MUL_LATENCY = MSM_MUL_LATENCY,
    localparam int unsigned PRODUCTS = 6
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_valid,
    input  logic      [3*FIELD_W-1:0]              i_p1,
    input  logic      [3*FIELD_W-1:0]              i_p2,
    input  padd_tag_t                              i_tag,
    output logic                                   o_level1_valid,
    output logic      [ PRODUCTS-1:0][FIELD_W-1:0] o_level1_a,
    output logic      [ PRODUCTS-1:0][FIELD_W-1:0] o_level1_b,
    input  logic      [ PRODUCTS-1:0][FIELD_W-1:0] i_level1_c,
    output logic                                   o_level2_valid,
    output logic      [ PRODUCTS-1:0][FIELD_W-1:0] o_level2_a,
    output logic      [ PRODUCTS-1:0][FIELD_W-1:0] o_level2_b,
    input  logic      [ PRODUCTS-1:0][FIELD_W-1:0] i_level2_c,
    output logic                                   o_valid,
    output logic      [3*FIELD_W-1:0]              o_sum,
    output padd_tag_t                              o_tag
);

  localparam int unsigned COORDS = 3;
  localparam int unsigned X = 0;
  localparam int unsigned Y = 1;
  localparam int unsigned Z = 2;

  localparam int unsigned B3 = 3 * CURVE_B;

  // stage latencies, the sum leaves after PADD_LATENCY in every build
  localparam int unsigned INPUT_LATENCY = 1;
  localparam int unsigned PRE_LATENCY = 2;
  localparam int unsigned MIDDLE_LATENCY = 4;
  localparam int unsigned POST_LATENCY = 2;
  localparam int unsigned LEVEL1_START = INPUT_LATENCY + PRE_LATENCY;
  localparam int unsigned LEVEL2_START = LEVEL1_START + MUL_LATENCY + MIDDLE_LATENCY;
  localparam int unsigned CORE_LATENCY = LEVEL2_START + MUL_LATENCY + POST_LATENCY;
  localparam int unsigned PAD_LATENCY = PADD_LATENCY - CORE_LATENCY;

  // first level products t0 to t5
  localparam int unsigned T0 = 0;
  localparam int unsigned T1 = 1;
  localparam int unsigned T2 = 2;
  localparam int unsigned T3 = 3;
  localparam int unsigned T4 = 4;
  localparam int unsigned T5 = 5;

  // second level products
  localparam int unsigned T4_Y = 0;
  localparam int unsigned T3_T1 = 1;
  localparam int unsigned Y_X = 2;
  localparam int unsigned T1_Z = 3;
  localparam int unsigned X_T3 = 4;
  localparam int unsigned Z_T4 = 5;

  if (CORE_LATENCY > PADD_LATENCY) begin : g_latency_check
    $error("bnt_msm_padd needs %0d cycles, PADD_LATENCY is %0d", CORE_LATENCY, PADD_LATENCY);
  end
  if (FIELD_W > MSM_MAX_W || MODULUS >= (MSM_MAX_W'(1) << (FIELD_W - 2))) begin : g_modulus_check
    $error("MODULUS must be below 2^(FIELD_W-2)");
  end

  // valid and tag
  logic [PADD_LATENCY-1:0] valid_nxt;
  logic [PADD_LATENCY-1:0] valid_r;

  if (PADD_LATENCY > 1) begin : g_valid_shift
    assign valid_nxt = {valid_r[PADD_LATENCY-2:0], i_valid};
  end else begin : g_valid_single
    assign valid_nxt = i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  assign o_level1_valid = valid_r[LEVEL1_START-1];
  assign o_level2_valid = valid_r[LEVEL2_START-1];
  assign o_valid = valid_r[PADD_LATENCY-1];

  bnt_mul_delay #(
      .WIDTH(PADD_TAG_W),
      .DEPTH(PADD_LATENCY)
  ) u_tag_delay (
      .i_clk (i_clk),
      .i_data(i_tag),
      .o_data(o_tag)
  );

  // operands
  logic [COORDS-1:0][FIELD_W-1:0] p1_r;
  logic [COORDS-1:0][FIELD_W-1:0] p2_r;

  always_ff @(posedge i_clk) begin
    p1_r <= i_p1;
    p2_r <= i_p2;
  end

  // pre-adds
  logic [COORDS-1:0][FIELD_W-1:0] p1_delayed;
  logic [COORDS-1:0][FIELD_W-1:0] p2_delayed;

  bnt_mul_delay #(
      .WIDTH(2 * COORDS * FIELD_W),
      .DEPTH(PRE_LATENCY)
  ) u_operand_delay (
      .i_clk (i_clk),
      .i_data({p2_r, p1_r}),
      .o_data({p2_delayed, p1_delayed})
  );

  assign o_level1_a[T0] = p1_delayed[X];
  assign o_level1_b[T0] = p2_delayed[X];
  assign o_level1_a[T1] = p1_delayed[Y];
  assign o_level1_b[T1] = p2_delayed[Y];
  assign o_level1_a[T2] = p1_delayed[Z];
  assign o_level1_b[T2] = p2_delayed[Z];

  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .LATENCY(PRE_LATENCY)
  ) u_x1_y1 (
      .i_clk   (i_clk),
      .i_a     (p1_r[X]),
      .i_b     (p1_r[Y]),
      .i_c     ('0),
      .o_result(o_level1_a[T3])
  );

  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .LATENCY(PRE_LATENCY)
  ) u_x2_y2 (
      .i_clk   (i_clk),
      .i_a     (p2_r[X]),
      .i_b     (p2_r[Y]),
      .i_c     ('0),
      .o_result(o_level1_b[T3])
  );

  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .LATENCY(PRE_LATENCY)
  ) u_y1_z1 (
      .i_clk   (i_clk),
      .i_a     (p1_r[Y]),
      .i_b     (p1_r[Z]),
      .i_c     ('0),
      .o_result(o_level1_a[T4])
  );

  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .LATENCY(PRE_LATENCY)
  ) u_y2_z2 (
      .i_clk   (i_clk),
      .i_a     (p2_r[Y]),
      .i_b     (p2_r[Z]),
      .i_c     ('0),
      .o_result(o_level1_b[T4])
  );

  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .LATENCY(PRE_LATENCY)
  ) u_x1_z1 (
      .i_clk   (i_clk),
      .i_a     (p1_r[X]),
      .i_b     (p1_r[Z]),
      .i_c     ('0),
      .o_result(o_level1_a[T5])
  );

  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .LATENCY(PRE_LATENCY)
  ) u_x2_z2 (
      .i_clk   (i_clk),
      .i_a     (p2_r[X]),
      .i_b     (p2_r[Z]),
      .i_c     ('0),
      .o_result(o_level1_b[T5])
  );

  // middle step, each value reduced from its small multiple of q
  logic [FIELD_W-1:0] t3_sum;
  logic [FIELD_W-1:0] t4_sum;
  logic [FIELD_W-1:0] y_sum;
  logic [FIELD_W-1:0] x_sum;
  logic [FIELD_W-1:0] z_sum;
  logic [FIELD_W-1:0] t1_sum;

  // t3 - t0 - t1
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .COEFF_A(1),
      .COEFF_B(-1),
      .COEFF_C(-1),
      .OFFSET (2),
      .LATENCY(MIDDLE_LATENCY)
  ) u_t3 (
      .i_clk   (i_clk),
      .i_a     (i_level1_c[T3]),
      .i_b     (i_level1_c[T0]),
      .i_c     (i_level1_c[T1]),
      .o_result(t3_sum)
  );

  // t4 - t1 - t2
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .COEFF_A(1),
      .COEFF_B(-1),
      .COEFF_C(-1),
      .OFFSET (2),
      .LATENCY(MIDDLE_LATENCY)
  ) u_t4 (
      .i_clk   (i_clk),
      .i_a     (i_level1_c[T4]),
      .i_b     (i_level1_c[T1]),
      .i_c     (i_level1_c[T2]),
      .o_result(t4_sum)
  );

  // b3 * (t5 - t0 - t2)
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .COEFF_A(B3),
      .COEFF_B(-B3),
      .COEFF_C(-B3),
      .OFFSET (2 * B3),
      .LATENCY(MIDDLE_LATENCY)
  ) u_y (
      .i_clk   (i_clk),
      .i_a     (i_level1_c[T5]),
      .i_b     (i_level1_c[T0]),
      .i_c     (i_level1_c[T2]),
      .o_result(y_sum)
  );

  // 3 * t0
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .COEFF_A(3),
      .COEFF_B(0),
      .COEFF_C(0),
      .OFFSET (0),
      .LATENCY(MIDDLE_LATENCY)
  ) u_x (
      .i_clk   (i_clk),
      .i_a     (i_level1_c[T0]),
      .i_b     ('0),
      .i_c     ('0),
      .o_result(x_sum)
  );

  // t1 + b3 * t2
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .COEFF_A(1),
      .COEFF_B(B3),
      .COEFF_C(0),
      .OFFSET (0),
      .LATENCY(MIDDLE_LATENCY)
  ) u_z (
      .i_clk   (i_clk),
      .i_a     (i_level1_c[T1]),
      .i_b     (i_level1_c[T2]),
      .i_c     ('0),
      .o_result(z_sum)
  );

  // t1 - b3 * t2
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .COEFF_A(1),
      .COEFF_B(-B3),
      .COEFF_C(0),
      .OFFSET (B3),
      .LATENCY(MIDDLE_LATENCY)
  ) u_t1 (
      .i_clk   (i_clk),
      .i_a     (i_level1_c[T1]),
      .i_b     (i_level1_c[T2]),
      .i_c     ('0),
      .o_result(t1_sum)
  );

  assign o_level2_a[T4_Y]  = t4_sum;
  assign o_level2_b[T4_Y]  = y_sum;
  assign o_level2_a[T3_T1] = t3_sum;
  assign o_level2_b[T3_T1] = t1_sum;
  assign o_level2_a[Y_X]   = y_sum;
  assign o_level2_b[Y_X]   = x_sum;
  assign o_level2_a[T1_Z]  = t1_sum;
  assign o_level2_b[T1_Z]  = z_sum;
  assign o_level2_a[X_T3]  = x_sum;
  assign o_level2_b[X_T3]  = t3_sum;
  assign o_level2_a[Z_T4]  = z_sum;
  assign o_level2_b[Z_T4]  = t4_sum;

  // post step
  logic [COORDS-1:0][FIELD_W-1:0] sum;

  // t3*t1 - t4*y
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .COEFF_A(1),
      .COEFF_B(-1),
      .COEFF_C(0),
      .OFFSET (1),
      .LATENCY(POST_LATENCY)
  ) u_x3 (
      .i_clk   (i_clk),
      .i_a     (i_level2_c[T3_T1]),
      .i_b     (i_level2_c[T4_Y]),
      .i_c     ('0),
      .o_result(sum[X])
  );

  // t1*z + y*x
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .LATENCY(POST_LATENCY)
  ) u_y3 (
      .i_clk   (i_clk),
      .i_a     (i_level2_c[T1_Z]),
      .i_b     (i_level2_c[Y_X]),
      .i_c     ('0),
      .o_result(sum[Y])
  );

  // z*t4 + x*t3
  bnt_msm_padd_linear #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .LATENCY(POST_LATENCY)
  ) u_z3 (
      .i_clk   (i_clk),
      .i_a     (i_level2_c[Z_T4]),
      .i_b     (i_level2_c[X_T3]),
      .i_c     ('0),
      .o_result(sum[Z])
  );

  bnt_mul_delay #(
      .WIDTH(COORDS * FIELD_W),
      .DEPTH(PAD_LATENCY)
  ) u_pad_delay (
      .i_clk (i_clk),
      .i_data(sum),
      .o_data(o_sum)
  );

`ifndef SYNTHESIS
  function automatic logic canonical(input logic [FIELD_W-1:0] value);
    return value < MODULUS[FIELD_W-1:0];
  endfunction

  function automatic logic point_canonical(input logic [3*FIELD_W-1:0] point);
    return canonical(point[X*FIELD_W+:FIELD_W]) && canonical(point[Y*FIELD_W+:FIELD_W]) &&
        canonical(point[Z*FIELD_W+:FIELD_W]);
  endfunction

  function automatic logic operands_canonical(input logic [PRODUCTS-1:0][FIELD_W-1:0] a,
                                              input logic [PRODUCTS-1:0][FIELD_W-1:0] b);
    logic result;
    result = 1'b1;
    for (int i = 0; i < PRODUCTS; i++) begin
      if (!canonical(a[i]) || !canonical(b[i])) result = 1'b0;
    end
    return result;
  endfunction

  a_input_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> point_canonical(
      i_p1
  ) && point_canonical(
      i_p2
  ))
  else $error("an operand has a coordinate not below the modulus");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##PADD_LATENCY o_valid)
  else $error("no o_valid %0d cycles after i_valid", PADD_LATENCY);

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##PADD_LATENCY !o_valid)
  else $error("o_valid without i_valid %0d cycles before", PADD_LATENCY);

  a_sum_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> point_canonical(o_sum))
  else $error("o_sum %0h has a coordinate not below the modulus", o_sum);

  a_level1_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_level1_valid |-> operands_canonical(
      o_level1_a, o_level1_b
  ))
  else $error("a first level operand is not below the modulus");

  a_level2_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_level2_valid |-> operands_canonical(
      o_level2_a, o_level2_b
  ))
  else $error("a second level operand is not below the modulus");
`endif

endmodule
