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

  localparam int unsigned LOW_W = FIELD_W / 2;
  localparam int unsigned HIGH_W = FIELD_W - LOW_W;
  localparam logic [FIELD_W-1:0] P = MODULUS[FIELD_W-1:0];
  localparam logic [FIELD_W-1:0] MINUS_P = ~P + FIELD_W'(1);

  // three-operand rows as carry-save pairs
  logic [FIELD_W-1:0] y_inv;
  logic [FIELD_W-1:0] sum_p_save;
  logic [  FIELD_W:0] sum_p_carry;
  logic [FIELD_W-1:0] diff_p_save;
  logic [FIELD_W-2:0] diff_p_majority;
  logic [FIELD_W-1:0] diff_p_carry;

  assign y_inv = ~i_y;
  assign sum_p_save = i_x ^ i_y ^ MINUS_P;
  assign sum_p_carry = {(i_x & i_y) | (i_x & MINUS_P) | (i_y & MINUS_P), 1'b0};
  assign diff_p_save = i_x ^ y_inv ^ P;
  assign diff_p_majority = (i_x[FIELD_W-2:0] & y_inv[FIELD_W-2:0]) |
      (i_x[FIELD_W-2:0] & P[FIELD_W-2:0]) | (y_inv[FIELD_W-2:0] & P[FIELD_W-2:0]);
  assign diff_p_carry = {diff_p_majority, 1'b1};

  // low halves
  logic [LOW_W:0] sum_low_nxt;
  logic [LOW_W:0] sum_p_low_nxt;
  logic [LOW_W:0] diff_low_nxt;
  logic [LOW_W:0] diff_p_low_nxt;

  assign sum_low_nxt = {1'b0, i_x[LOW_W-1:0]} + {1'b0, i_y[LOW_W-1:0]};
  assign sum_p_low_nxt = {1'b0, sum_p_save[LOW_W-1:0]} + {1'b0, sum_p_carry[LOW_W-1:0]};
  assign diff_low_nxt = {1'b0, i_x[LOW_W-1:0]} + {1'b0, y_inv[LOW_W-1:0]} + (LOW_W + 1)'(1);
  assign diff_p_low_nxt = {1'b0, diff_p_save[LOW_W-1:0]} + {1'b0, diff_p_carry[LOW_W-1:0]};

  logic [LOW_W:0] sum_low_r;
  logic [LOW_W:0] sum_p_low_r;
  logic [LOW_W:0] diff_low_r;
  logic [LOW_W:0] diff_p_low_r;
  logic [HIGH_W-1:0] x_high_r;
  logic [HIGH_W-1:0] y_high_r;
  logic [HIGH_W-1:0] y_inv_high_r;
  logic [HIGH_W-1:0] sum_p_save_high_r;
  logic [HIGH_W:0] sum_p_carry_high_r;
  logic [HIGH_W-1:0] diff_p_save_high_r;
  logic [HIGH_W-1:0] diff_p_carry_high_r;

  always_ff @(posedge i_clk) begin
    sum_low_r <= sum_low_nxt;
    sum_p_low_r <= sum_p_low_nxt;
    diff_low_r <= diff_low_nxt;
    diff_p_low_r <= diff_p_low_nxt;
    x_high_r <= i_x[FIELD_W-1:LOW_W];
    y_high_r <= i_y[FIELD_W-1:LOW_W];
    y_inv_high_r <= y_inv[FIELD_W-1:LOW_W];
    sum_p_save_high_r <= sum_p_save[FIELD_W-1:LOW_W];
    sum_p_carry_high_r <= sum_p_carry[FIELD_W:LOW_W];
    diff_p_save_high_r <= diff_p_save[FIELD_W-1:LOW_W];
    diff_p_carry_high_r <= diff_p_carry[FIELD_W-1:LOW_W];
  end

  // high halves with the low carries
  logic [HIGH_W-1:0] sum_high;
  logic [HIGH_W+1:0] sum_p_high;
  logic [  HIGH_W:0] diff_high;
  logic [HIGH_W-1:0] diff_p_high;

  assign sum_high = x_high_r + y_high_r + HIGH_W'(sum_low_r[LOW_W]);
  assign sum_p_high = {2'b0, sum_p_save_high_r} + {1'b0, sum_p_carry_high_r} +
      (HIGH_W + 2)'(sum_p_low_r[LOW_W]);
  assign diff_high = {1'b0, x_high_r} + {1'b0, y_inv_high_r} + (HIGH_W + 1)'(diff_low_r[LOW_W]);
  assign diff_p_high = diff_p_save_high_r + diff_p_carry_high_r + HIGH_W'(diff_p_low_r[LOW_W]);

  logic [FIELD_W-1:0] sum_r;
  logic [FIELD_W-1:0] sum_p_r;
  logic sum_ge_p_r;
  logic [FIELD_W-1:0] diff_r;
  logic [FIELD_W-1:0] diff_p_r;
  logic diff_neg_r;

  always_ff @(posedge i_clk) begin
    sum_r <= {sum_high, sum_low_r[LOW_W-1:0]};
    sum_p_r <= {sum_p_high[HIGH_W-1:0], sum_p_low_r[LOW_W-1:0]};
    sum_ge_p_r <= sum_p_high[HIGH_W];
    diff_r <= {diff_high[HIGH_W-1:0], diff_low_r[LOW_W-1:0]};
    diff_p_r <= {diff_p_high, diff_p_low_r[LOW_W-1:0]};
    diff_neg_r <= !diff_high[HIGH_W];
  end

  // correction
  always_ff @(posedge i_clk) begin
    o_sum  <= sum_ge_p_r ? sum_p_r : sum_r;
    o_diff <= diff_neg_r ? diff_p_r : diff_r;
  end

endmodule
