module bnt_lane_addsub #(
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = bnt_pkg::BLS_P,
    parameter int unsigned STAGES = 6
) (
    input  logic               i_clk,
    input  logic [FIELD_W-1:0] i_x,
    input  logic [FIELD_W-1:0] i_y,
    output logic [FIELD_W-1:0] o_sum,
    output logic [FIELD_W-1:0] o_diff
);

  localparam int unsigned ADDERS = 4;
  localparam int unsigned SUM = 0;
  localparam int unsigned SUM_MINUS_P = 1;
  localparam int unsigned DIFF = 2;
  localparam int unsigned DIFF_PLUS_P = 3;
  localparam logic [ADDERS-1:0] CARRY_IN = 4'b1100;
  localparam logic [FIELD_W-1:0] P = MODULUS[FIELD_W-1:0];
  localparam logic [FIELD_W-1:0] MINUS_P = ~P + FIELD_W'(1'b1);
  localparam logic [FIELD_W:0] P_SHIFTED = {P, 1'b0};
  localparam logic [FIELD_W:0] MINUS_P_SHIFTED = {MINUS_P, 1'b0};

  if (FIELD_W < 2 * STAGES) begin : g_stage_check
    $error("bnt_lane_addsub needs two bits a stage, FIELD_W %0d has %0d stages", FIELD_W, STAGES);
  end

  // one chunk of each add per stage. the operands travel shifted up by one bit to give every
  // chunk the bit below it, which its carry-save row needs.
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned LOW = stage * FIELD_W / STAGES;
    localparam int unsigned HIGH = (stage + 1) * FIELD_W / STAGES;
    localparam int unsigned SPAN = HIGH - LOW;

    logic [FIELD_W:LOW] x_in;
    logic [FIELD_W:LOW] y_in;
    logic [ ADDERS-1:0] carry;

    if (stage == 0) begin : g_first
      assign x_in  = {i_x, 1'b0};
      assign y_in  = {i_y, 1'b0};
      assign carry = CARRY_IN;
    end else begin : g_next
      assign x_in  = g_stage[stage-1].g_upper.x_r;
      assign y_in  = g_stage[stage-1].g_upper.y_r;
      assign carry = g_stage[stage-1].carry_r;
    end

    // x + y - P and x - y + P as carry-save rows. the carry rows drop their top bit, which
    // is zero for operands below 2^(FIELD_W-1).
    logic [SPAN:0] x_part;
    logic [SPAN:0] y_part;
    logic [SPAN:0] y_inv_part;
    logic [ADDERS-1:0][SPAN-1:0] operand_a;
    logic [ADDERS-1:0][SPAN-1:0] operand_b;

    assign x_part = x_in[HIGH:LOW];
    assign y_part = y_in[HIGH:LOW];
    assign y_inv_part = ~y_part;

    assign operand_a[SUM] = x_part[SPAN:1];
    assign operand_b[SUM] = y_part[SPAN:1];
    assign operand_a[SUM_MINUS_P] = x_part[SPAN:1] ^ y_part[SPAN:1] ^ MINUS_P_SHIFTED[HIGH:LOW+1];
    assign operand_b[SUM_MINUS_P] = (x_part[SPAN-1:0] & y_part[SPAN-1:0]) |
        (x_part[SPAN-1:0] & MINUS_P_SHIFTED[HIGH-1:LOW]) |
        (y_part[SPAN-1:0] & MINUS_P_SHIFTED[HIGH-1:LOW]);
    assign operand_a[DIFF] = x_part[SPAN:1];
    assign operand_b[DIFF] = y_inv_part[SPAN:1];
    assign operand_a[DIFF_PLUS_P] = x_part[SPAN:1] ^ y_inv_part[SPAN:1] ^ P_SHIFTED[HIGH:LOW+1];
    assign operand_b[DIFF_PLUS_P] = (x_part[SPAN-1:0] & y_inv_part[SPAN-1:0]) |
        (x_part[SPAN-1:0] & P_SHIFTED[HIGH-1:LOW]) | (y_inv_part[SPAN-1:0] & P_SHIFTED[HIGH-1:LOW]);

    // finished chunks
    logic [ADDERS-1:0][HIGH-1:0] done_nxt;
    logic [ADDERS-1:0][HIGH-1:0] done_r;
    logic [ADDERS-1:0] carry_nxt;
    logic [ADDERS-1:0] carry_r;

    for (genvar adder = 0; adder < ADDERS; adder++) begin : g_adder
      logic [SPAN-1:0] chunk_sum;

      bnt_prefix_adder #(
          .WIDTH(SPAN)
      ) u_adder (
          .i_a    (operand_a[adder]),
          .i_b    (operand_b[adder]),
          .i_carry(carry[adder]),
          .o_sum  (chunk_sum),
          .o_carry(carry_nxt[adder])
      );

      if (stage == 0) begin : g_lowest
        assign done_nxt[adder] = chunk_sum;
      end else begin : g_above
        assign done_nxt[adder] = {chunk_sum, g_stage[stage-1].done_r[adder]};
      end
    end

    always_ff @(posedge i_clk) begin
      done_r  <= done_nxt;
      carry_r <= carry_nxt;
    end

    if (stage < STAGES - 1) begin : g_upper
      logic [FIELD_W:HIGH] x_r;
      logic [FIELD_W:HIGH] y_r;

      always_ff @(posedge i_clk) begin
        x_r <= x_in[FIELD_W:HIGH];
        y_r <= y_in[FIELD_W:HIGH];
      end
    end
  end

  // the correction is registered in a separate stage because the last carries fan out to
  // every bit of both selects.
  logic [ADDERS-1:0][FIELD_W-1:0] result;
  logic [ADDERS-1:0] carry_out;
  logic sum_ge_p;
  logic diff_negative;

  assign result = g_stage[STAGES-1].done_r;
  assign carry_out = g_stage[STAGES-1].carry_r;
  assign sum_ge_p = carry_out[SUM_MINUS_P];
  assign diff_negative = !carry_out[DIFF];

  always_ff @(posedge i_clk) begin
    o_sum  <= sum_ge_p ? result[SUM_MINUS_P] : result[SUM];
    o_diff <= diff_negative ? result[DIFF_PLUS_P] : result[DIFF];
  end

endmodule
