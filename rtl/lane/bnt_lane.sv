module bnt_lane
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P,
    parameter int unsigned TAG_W = 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  lane_mode_e               i_mode,
    input  logic       [FIELD_W-1:0] i_a,
    input  logic       [FIELD_W-1:0] i_b,
    input  logic       [FIELD_W-1:0] i_w,
    input  logic       [  TAG_W-1:0] i_tag,
    output logic                     o_valid,
    output logic       [FIELD_W-1:0] o_a,
    output logic       [FIELD_W-1:0] o_b,
    output logic       [  TAG_W-1:0] o_tag
);

  localparam int unsigned INPUT_LATENCY = 1;
  localparam int unsigned ADD_STAGES = 6;
  localparam int unsigned ADD_LATENCY = ADD_STAGES + 1;
  localparam int unsigned MODE_W = $bits(lane_mode_e);
  localparam int unsigned PRE_W = MODE_W + 3 * FIELD_W + TAG_W;
  localparam int unsigned MUL_TAG_W = MODE_W + FIELD_W + TAG_W;
  localparam int unsigned POST_W = MODE_W + 2 * FIELD_W + TAG_W;
  localparam logic [FIELD_W-1:0] P = MODULUS[FIELD_W-1:0];

  if (INPUT_LATENCY + ADD_LATENCY * 2 + MUL_LATENCY != LANE_LATENCY) begin : g_latency_check
    $error(
        "bnt_lane needs %0d cycles, LANE_LATENCY is %0d",
        INPUT_LATENCY + ADD_LATENCY * 2 + MUL_LATENCY,
        LANE_LATENCY
    );
  end

  // register the inputs first because the operands arrive late from the scratchpad reads.
  logic valid_r;
  lane_mode_e mode_r;
  logic [FIELD_W-1:0] a_r;
  logic [FIELD_W-1:0] b_r;
  logic [FIELD_W-1:0] w_r;
  logic [TAG_W-1:0] tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= 1'b0;
    else valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    mode_r <= i_mode;
    a_r <= i_a;
    b_r <= i_b;
    w_r <= i_w;
    tag_r <= i_tag;
  end

  // valid pipe
  logic [ADD_LATENCY-1:0] pre_valid_r;
  logic [ADD_LATENCY-1:0] post_valid_r;
  logic mul_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pre_valid_r  <= '0;
      post_valid_r <= '0;
    end else begin
      pre_valid_r  <= {pre_valid_r[ADD_LATENCY-2:0], valid_r};
      post_valid_r <= {post_valid_r[ADD_LATENCY-2:0], mul_valid};
    end
  end

  // pre-multiply add and subtract, used by DIF
  logic [FIELD_W-1:0] pre_sum;
  logic [FIELD_W-1:0] pre_diff;

  bnt_lane_addsub #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .STAGES (ADD_STAGES)
  ) u_pre_addsub (
      .i_clk (i_clk),
      .i_x   (a_r),
      .i_y   (b_r),
      .o_sum (pre_sum),
      .o_diff(pre_diff)
  );

  logic [PRE_W-1:0] pre_delay_in;
  logic [PRE_W-1:0] pre_delay_out;
  lane_mode_e pre_mode;
  logic [FIELD_W-1:0] pre_a;
  logic [FIELD_W-1:0] pre_b;
  logic [FIELD_W-1:0] pre_w;
  logic [TAG_W-1:0] pre_tag;

  assign pre_delay_in = {mode_r, a_r, b_r, w_r, tag_r};
  assign {pre_mode, pre_a, pre_b, pre_w, pre_tag} = pre_delay_out;

  bnt_lane_delay #(
      .WIDTH(PRE_W),
      .DEPTH(ADD_LATENCY)
  ) u_pre_delay (
      .i_clk (i_clk),
      .i_data(pre_delay_in),
      .o_data(pre_delay_out)
  );

  // multiplier operands by mode
  logic [  FIELD_W-1:0] mul_x;
  logic [  FIELD_W-1:0] mul_carry;
  logic [MUL_TAG_W-1:0] mul_tag_in;
  logic [MUL_TAG_W-1:0] mul_tag_out;
  logic [  FIELD_W-1:0] mul_c;

  always_comb begin
    case (pre_mode)
      LANE_DIT: begin
        mul_x = pre_b;
        mul_carry = pre_a;
      end
      LANE_DIF: begin
        mul_x = pre_diff;
        mul_carry = pre_sum;
      end
      LANE_SCALE: begin
        mul_x = pre_a;
        mul_carry = '0;
      end
      default: begin
        mul_x = pre_a;
        mul_carry = '0;
      end
    endcase
  end

  // the operand that skips the multiplier rides in its tag
  assign mul_tag_in = {pre_mode, mul_carry, pre_tag};

  bnt_mont_mul #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .TAG_W  (MUL_TAG_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pre_valid_r[ADD_LATENCY-1]),
      .i_a    (mul_x),
      .i_b    (pre_w),
      .i_tag  (mul_tag_in),
      .o_valid(mul_valid),
      .o_c    (mul_c),
      .o_tag  (mul_tag_out)
  );

  lane_mode_e mul_mode;
  logic [FIELD_W-1:0] mul_carry_out;
  logic [TAG_W-1:0] mul_tag;

  assign {mul_mode, mul_carry_out, mul_tag} = mul_tag_out;

  // post-multiply add and subtract, used by DIT
  logic [FIELD_W-1:0] post_sum;
  logic [FIELD_W-1:0] post_diff;

  bnt_lane_addsub #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .STAGES (ADD_STAGES)
  ) u_post_addsub (
      .i_clk (i_clk),
      .i_x   (mul_carry_out),
      .i_y   (mul_c),
      .o_sum (post_sum),
      .o_diff(post_diff)
  );

  logic [POST_W-1:0] post_delay_out;
  lane_mode_e post_mode;
  logic [FIELD_W-1:0] post_carry;
  logic [FIELD_W-1:0] post_product;
  logic [TAG_W-1:0] post_tag;

  bnt_lane_delay #(
      .WIDTH(POST_W),
      .DEPTH(ADD_LATENCY)
  ) u_post_delay (
      .i_clk (i_clk),
      .i_data({mul_mode, mul_carry_out, mul_c, mul_tag}),
      .o_data(post_delay_out)
  );

  assign {post_mode, post_carry, post_product, post_tag} = post_delay_out;

  // results
  always_comb begin
    case (post_mode)
      LANE_DIT: begin
        o_a = post_sum;
        o_b = post_diff;
      end
      LANE_DIF: begin
        o_a = post_carry;
        o_b = post_product;
      end
      LANE_SCALE: begin
        o_a = post_product;
        o_b = '0;
      end
      default: begin
        o_a = post_product;
        o_b = '0;
      end
    endcase
  end

  assign o_valid = post_valid_r[ADD_LATENCY-1];
  assign o_tag   = post_tag;

  a_a_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_a < P);
  a_b_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_b < P);
  a_mode_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_mode inside {LANE_DIT, LANE_DIF, LANE_SCALE});

endmodule
