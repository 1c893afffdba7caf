module bnt_lane_addsub #(
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = bnt_pkg::BLS_P
) (
    input  logic               i_clk,
    input  logic [FIELD_W-1:0] i_x,
    input  logic [FIELD_W-1:0] i_y,
    output logic [FIELD_W-1:0] o_sum,
    output logic [FIELD_W-1:0] o_diff
);

  localparam int unsigned STAGES = 3;
  localparam int unsigned CHUNK = (FIELD_W + STAGES - 1) / STAGES;
  localparam int unsigned ADDERS = 4;
  localparam int unsigned SUM = 0;
  localparam int unsigned SUM_MINUS_P = 1;
  localparam int unsigned DIFF = 2;
  localparam int unsigned DIFF_PLUS_P = 3;
  localparam logic [FIELD_W-1:0] P = MODULUS[FIELD_W-1:0];
  localparam logic [FIELD_W-1:0] MINUS_P = ~P + FIELD_W'(1'b1);

  // x + y - P and x - y + P as carry-save pairs. The carry row drops its top bit, which is
  // zero for operands below 2^(FIELD_W-1).
  logic [FIELD_W-1:0] y_inv;
  logic [FIELD_W-1:0] sum_save;
  logic [FIELD_W-2:0] sum_majority;
  logic [FIELD_W-1:0] diff_save;
  logic [FIELD_W-2:0] diff_majority;
  logic [ADDERS-1:0][FIELD_W-1:0] operand_a;
  logic [ADDERS-1:0][FIELD_W-1:0] operand_b;
  logic [ADDERS-1:0] carry_in;

  assign y_inv = ~i_y;
  assign sum_save = i_x ^ i_y ^ MINUS_P;
  assign sum_majority = (i_x[FIELD_W-2:0] & i_y[FIELD_W-2:0]) |
      (i_x[FIELD_W-2:0] & MINUS_P[FIELD_W-2:0]) | (i_y[FIELD_W-2:0] & MINUS_P[FIELD_W-2:0]);
  assign diff_save = i_x ^ y_inv ^ P;
  assign diff_majority = (i_x[FIELD_W-2:0] & y_inv[FIELD_W-2:0]) |
      (i_x[FIELD_W-2:0] & P[FIELD_W-2:0]) | (y_inv[FIELD_W-2:0] & P[FIELD_W-2:0]);

  assign operand_a[SUM] = i_x;
  assign operand_b[SUM] = i_y;
  assign carry_in[SUM] = 1'b0;
  assign operand_a[SUM_MINUS_P] = sum_save;
  assign operand_b[SUM_MINUS_P] = {sum_majority, 1'b0};
  assign carry_in[SUM_MINUS_P] = 1'b0;
  assign operand_a[DIFF] = i_x;
  assign operand_b[DIFF] = y_inv;
  assign carry_in[DIFF] = 1'b1;
  assign operand_a[DIFF_PLUS_P] = diff_save;
  assign operand_b[DIFF_PLUS_P] = {diff_majority, 1'b0};
  assign carry_in[DIFF_PLUS_P] = 1'b1;

  // one chunk of carry-propagate add per stage, finished chunks replace operand a
  logic [ADDERS-1:0][FIELD_W-1:0] result;
  logic [ADDERS-1:0] carry_out;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned LOW = stage * CHUNK;
    localparam int unsigned HIGH = LOW + CHUNK < FIELD_W ? LOW + CHUNK : FIELD_W;
    localparam int unsigned SPAN = HIGH - LOW;

    logic [ADDERS-1:0][FIELD_W-1:0] a_in;
    logic [ADDERS-1:0][FIELD_W-1:0] b_in;
    logic [ADDERS-1:0] carry;
    logic [ADDERS-1:0][FIELD_W-1:0] a_nxt;
    logic [ADDERS-1:0] carry_nxt;

    if (stage == 0) begin : g_first
      assign a_in  = operand_a;
      assign b_in  = operand_b;
      assign carry = carry_in;
    end else begin : g_next
      assign a_in  = g_stage[stage-1].g_register.a_r;
      assign b_in  = g_stage[stage-1].g_register.b_r;
      assign carry = g_stage[stage-1].g_register.carry_r;
    end

    for (genvar adder = 0; adder < ADDERS; adder++) begin : g_adder
      logic [SPAN-1:0] chunk_sum;

      bnt_prefix_adder #(
          .WIDTH(SPAN)
      ) u_adder (
          .i_a    (a_in[adder][HIGH-1:LOW]),
          .i_b    (b_in[adder][HIGH-1:LOW]),
          .i_carry(carry[adder]),
          .o_sum  (chunk_sum),
          .o_carry(carry_nxt[adder])
      );

      always_comb begin
        a_nxt[adder] = a_in[adder];
        a_nxt[adder][HIGH-1:LOW] = chunk_sum;
      end
    end

    if (stage < STAGES - 1) begin : g_register
      logic [ADDERS-1:0][FIELD_W-1:0] a_r;
      logic [ADDERS-1:0][FIELD_W-1:0] b_r;
      logic [ADDERS-1:0] carry_r;

      always_ff @(posedge i_clk) begin
        a_r <= a_nxt;
        b_r <= b_in;
        carry_r <= carry_nxt;
      end
    end else begin : g_last
      assign result = a_nxt;
      assign carry_out = carry_nxt;
    end
  end

  // correction in the last stage
  logic sum_ge_p;
  logic diff_negative;

  assign sum_ge_p = carry_out[SUM_MINUS_P];
  assign diff_negative = !carry_out[DIFF];

  always_ff @(posedge i_clk) begin
    o_sum  <= sum_ge_p ? result[SUM_MINUS_P] : result[SUM];
    o_diff <= diff_negative ? result[DIFF_PLUS_P] : result[DIFF];
  end

endmodule
