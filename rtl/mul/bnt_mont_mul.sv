module bnt_mont_mul
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 256,
    parameter logic [MUL_MAX_W-1:0] MODULUS = MUL_MAX_W'(BLS_P),
    parameter int unsigned TAG_W = 1,
    parameter int unsigned LATENCY = MUL_LATENCY
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    input  logic [FIELD_W-1:0] i_a,
    input  logic [FIELD_W-1:0] i_b,
    input  logic [  TAG_W-1:0] i_tag,
    output logic               o_valid,
    output logic [FIELD_W-1:0] o_c,
    output logic [  TAG_W-1:0] o_tag
);

  localparam int unsigned PRODUCT_LATENCY = mul_product_latency(FIELD_W);
  localparam int unsigned PRODUCT_HI_LATENCY = PRODUCT_LATENCY + mul_add_stages(FIELD_W);
  localparam int unsigned LOW_LATENCY = mul_low_latency(FIELD_W, MODULUS);
  localparam int unsigned REDUCE_LATENCY = mul_reduce_latency(FIELD_W, MODULUS);
  localparam int unsigned INPUT_LATENCY = 1;
  localparam int unsigned CORE_LATENCY = INPUT_LATENCY + PRODUCT_LATENCY + LOW_LATENCY +
      REDUCE_LATENCY;
  localparam int unsigned PAD_LATENCY = LATENCY - CORE_LATENCY;
  localparam int unsigned ROUND = mul_round_k(MODULUS);

  if (CORE_LATENCY > LATENCY) begin : g_latency_check
    $error("bnt_mont_mul needs %0d cycles, LATENCY is %0d", CORE_LATENCY, LATENCY);
  end
  if (FIELD_W % 8 != 0 || FIELD_W < 16 || FIELD_W > MUL_MAX_W) begin : g_width_check
    $error("FIELD_W %0d is not a multiple of 8 from 16 to %0d", FIELD_W, MUL_MAX_W);
  end
  if (!MODULUS[0] || (MODULUS >> (FIELD_W - 1)) != '0) begin : g_modulus_check
    $error("MODULUS %0h is not odd and below 2^%0d", MODULUS, FIELD_W - 1);
  end

  logic [LATENCY-1:0] valid_nxt;
  logic [LATENCY-1:0] valid_r;
  logic [FIELD_W-1:0] a_r;
  logic [FIELD_W-1:0] b_r;
  logic [FIELD_W-1:0] product_lo;
  logic [FIELD_W-1:0] product_hi;
  logic [FIELD_W-1:0] m;
  logic [FIELD_W+ROUND-1:0] product_aligned;
  logic [FIELD_W-1:0] c;

  // valid pipe
  if (LATENCY > 1) begin : g_valid_shift
    assign valid_nxt = {valid_r[LATENCY-2:0], i_valid};
  end else begin : g_valid_single
    assign valid_nxt = i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= valid_nxt;
  end

  assign o_valid = valid_r[LATENCY-1];

  bnt_mul_delay #(
      .WIDTH(TAG_W),
      .DEPTH(LATENCY)
  ) u_tag_delay (
      .i_clk (i_clk),
      .i_data(i_tag),
      .o_data(o_tag)
  );

  // register the operands first to give the half sums of the first split a whole stage.
  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
  end

  // ma = a * b
  bnt_mul_product #(
      .FIELD_W(FIELD_W)
  ) u_product (
      .i_clk       (i_clk),
      .i_a         (a_r),
      .i_b         (b_r),
      .o_product_lo(product_lo),
      .o_product_hi(product_hi)
  );

  // mb = ma * q mod r
  bnt_mul_low #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS)
  ) u_low (
      .i_clk       (i_clk),
      .i_product_lo(product_lo),
      .o_m         (m)
  );

  // align ma with mb, rounding columns of ma_lo only
  bnt_mul_delay #(
      .WIDTH(ROUND),
      .DEPTH(LOW_LATENCY)
  ) u_lo_delay (
      .i_clk (i_clk),
      .i_data(product_lo[FIELD_W-1:FIELD_W-ROUND]),
      .o_data(product_aligned[ROUND-1:0])
  );

  bnt_mul_delay #(
      .WIDTH(FIELD_W),
      .DEPTH(PRODUCT_LATENCY + LOW_LATENCY - PRODUCT_HI_LATENCY)
  ) u_hi_delay (
      .i_clk (i_clk),
      .i_data(product_hi),
      .o_data(product_aligned[FIELD_W+ROUND-1:ROUND])
  );

  // c = (ma + mb * p) / r, canonical
  bnt_mul_reduce #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS)
  ) u_reduce (
      .i_clk        (i_clk),
      .i_product_top(product_aligned),
      .i_m          (m),
      .o_c          (c)
  );

  // narrow builds keep the full-width latency
  bnt_mul_delay #(
      .WIDTH(FIELD_W),
      .DEPTH(PAD_LATENCY)
  ) u_pad_delay (
      .i_clk (i_clk),
      .i_data(c),
      .o_data(o_c)
  );

`ifndef SYNTHESIS
  a_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_c < MODULUS[FIELD_W-1:0])
  else $error("o_c %0h is not below the modulus", o_c);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid)
  else $error("no o_valid %0d cycles after i_valid", LATENCY);

  a_no_extra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |-> ##LATENCY !o_valid)
  else $error("o_valid without i_valid %0d cycles before", LATENCY);
`endif

endmodule
