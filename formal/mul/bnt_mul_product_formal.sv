module bnt_mul_product_formal
  import bnt_pkg::*;
(
    input logic        i_clk,
    input logic [15:0] i_a,
    input logic [15:0] i_b
);

  localparam int unsigned FIELD_W = 16;
  localparam int unsigned PRODUCT_W = 2 * FIELD_W;
  localparam int unsigned HALF_0 = 8;
  localparam int unsigned HALF_1 = 4;
  localparam int unsigned HALF_2 = 2;
  localparam int unsigned DIGIT_W = 2;
  localparam int unsigned LEAF_W = 5;
  localparam int unsigned LEAF_PRODUCT_W = 2 * LEAF_W;
  localparam int unsigned SPLIT_LATENCY = 2;
  localparam int unsigned LEAF_LATENCY = 2;
  localparam int unsigned TREE_LATENCY = 3;
  localparam int unsigned ADD_LATENCY = 1;
  localparam int unsigned MERGE_LATENCY = TREE_LATENCY + ADD_LATENCY;
  localparam int unsigned ROWS = MUL_PRODUCT_ROWS + 1;

  // the leaf proof takes the middle two cycles
  if (SPLIT_LATENCY + LEAF_LATENCY + MERGE_LATENCY != mul_product_latency(FIELD_W)) begin : g_check
    $error("split, leaf and merge latencies do not add up to the product latency");
  end

  typedef logic [MUL_LEAVES-1:0][LEAF_W-1:0] operands_t;
  typedef logic [MUL_LEAVES-1:0][LEAF_PRODUCT_W-1:0] leaves_t;

  logic [FIELD_W-1:0] product_lo;
  logic [FIELD_W-1:0] product_hi;
  operands_t x_leaf;
  operands_t y_leaf;
  leaves_t leaf_product;
  logic [SPLIT_LATENCY-1:0][MUL_LEAVES-1:0][LEAF_W-1:0] a_copy;
  logic [SPLIT_LATENCY-1:0][MUL_LEAVES-1:0][LEAF_W-1:0] b_copy;
  logic [ROWS-1:0][PRODUCT_W-1:0] rows;
  logic [PRODUCT_W-1:0] tree_total;
  logic [ADD_LATENCY:0][PRODUCT_W-1:0] total_copy;
  operands_t a_split;
  operands_t b_split;
  logic [MUL_LEAVES-1:0][PRODUCT_W-1:0] leaf_rows;
  logic [MUL_LEAVES-1:0][PRODUCT_W-1:0] leaf_weighted;
  logic [7:0] steps = 8'd0;

  bnt_mul_product #(
      .FIELD_W(FIELD_W)
  ) u_dut (
      .i_clk       (i_clk),
      .i_a         (i_a),
      .i_b         (i_b),
      .o_product_lo(product_lo),
      .o_product_hi(product_hi)
  );

  // the proof cuts the leaf and tree outputs, so leaf_product, sum and carry are free there
  // and what follows must hold for any of their values, while simulation runs the real ones
  assign x_leaf = u_dut.leaf_x;
  assign y_leaf = u_dut.leaf_y;
  assign leaf_product = u_dut.leaf_product;
  assign rows = u_dut.rows;
  assign tree_total = u_dut.sum + u_dut.carry;

  // low half, high half and half sum at each level, leaf index 9 * d0 + 3 * d1 + d2. a half
  // sum is kept as the sum of its halves' digits, so a leaf sums the 2-bit digits of the value
  // whose index bits 2, 1 and 0 match d0, d1 and d2, where a half sum matches both.
  function automatic operands_t split(input logic [FIELD_W-1:0] value);
    operands_t leaf;
    int unsigned choice[3];
    bit take;
    for (int l = 0; l < MUL_LEAVES; l++) begin
      choice[0] = l / 9;
      choice[1] = (l / 3) % 3;
      choice[2] = l % 3;
      leaf[l] = '0;
      for (int digit = 0; digit < 8; digit++) begin
        take = 1'b1;
        for (int level = 0; level < 3; level++) begin
          if (choice[level] != 2 && choice[level] != ((digit >> (2 - level)) & 1)) take = 1'b0;
        end
        if (take) leaf[l] += LEAF_W'(value[DIGIT_W*digit+:DIGIT_W]);
      end
    end
    return leaf;
  endfunction

  function automatic logic [PRODUCT_W-1:0] combine(
      input logic [PRODUCT_W-1:0] low, input logic [PRODUCT_W-1:0] high,
      input logic [PRODUCT_W-1:0] sum, input int unsigned half);
    return (high << (2 * half)) + ((sum - low - high) << half) + low;
  endfunction

  function automatic logic [PRODUCT_W-1:0] merge(input leaves_t leaf);
    logic [8:0][PRODUCT_W-1:0] level_2;
    logic [2:0][PRODUCT_W-1:0] level_1;
    for (int i = 0; i < 9; i++) begin
      level_2[i] =
          combine(PRODUCT_W'(leaf[3*i]), PRODUCT_W'(leaf[3*i+1]), PRODUCT_W'(leaf[3*i+2]), HALF_2);
    end
    for (int i = 0; i < 3; i++) begin
      level_1[i] = combine(level_2[3*i], level_2[3*i+1], level_2[3*i+2], HALF_1);
    end
    return combine(level_1[0], level_1[1], level_1[2], HALF_0);
  endfunction

  // sign extension that the complemented rows of one leaf leave in the sum
  function automatic logic [PRODUCT_W-1:0] leaf_constant(input int unsigned leaf);
    logic [PRODUCT_W-1:0] constant;
    constant = '0;
    for (int term = 0; term < MUL_TERMS; term++) begin
      if (mul_term_valid(leaf, term) && mul_term_negative(leaf, term)) begin
        constant += PRODUCT_W'({LEAF_PRODUCT_W{1'b1}}) << mul_term_offset(FIELD_W, leaf, term);
      end
    end
    return constant;
  endfunction

  function automatic logic [PRODUCT_W-1:0] constants();
    logic [PRODUCT_W-1:0] total;
    total = '0;
    for (int leaf = 0; leaf < MUL_LEAVES; leaf++) total += leaf_constant(leaf);
    return total;
  endfunction

  // rows are numbered over the valid terms in order, so one term per row needs only the count
  function automatic int unsigned terms();
    int unsigned count;
    count = 0;
    for (int leaf = 0; leaf < MUL_LEAVES; leaf++) begin
      for (int term = 0; term < MUL_TERMS; term++) count += mul_term_valid(leaf, term);
    end
    return count;
  endfunction

  localparam logic [PRODUCT_W-1:0] CONSTANTS = constants();

  if (terms() != ROWS - 1) begin : g_rows_check
    $error("%0d karatsuba terms for %0d product rows", terms(), ROWS - 1);
  end

  // each leaf's rows must add up to its karatsuba weight times the leaf
  // a sum of all rows against the whole merge is not decided by the solver, so leaves are
  // checked one at a time with the merge taken on that leaf alone
  for (genvar leaf = 0; leaf < MUL_LEAVES; leaf++) begin : g_leaf
    localparam logic [PRODUCT_W-1:0] CONSTANT = leaf_constant(leaf);

    logic [MUL_TERMS-1:0][PRODUCT_W-1:0] term_rows;
    leaves_t alone;

    for (genvar term = 0; term < MUL_TERMS; term++) begin : g_term
      if (mul_term_valid(leaf, term)) begin : g_row
        assign term_rows[term] = rows[mul_term_row(leaf, term)];
      end else begin : g_none
        assign term_rows[term] = '0;
      end
    end

    always_comb begin
      alone = '0;
      alone[leaf] = leaf_product[leaf];
      leaf_weighted[leaf] = CONSTANT + merge(alone);
      leaf_rows[leaf] = '0;
      for (int term = 0; term < MUL_TERMS; term++) leaf_rows[leaf] += term_rows[term];
    end
  end

  always_ff @(posedge i_clk) begin
    total_copy <= {total_copy[ADD_LATENCY-1:0], tree_total};
  end

  assign a_split = split(i_a);
  assign b_split = split(i_b);

  always_ff @(posedge i_clk) begin
    a_copy[0] <= a_split;
    b_copy[0] <= b_split;
    for (int i = 1; i < SPLIT_LATENCY; i++) begin
      a_copy[i] <= a_copy[i-1];
      b_copy[i] <= b_copy[i-1];
    end
    if (steps != 8'hff) steps <= steps + 8'd1;
  end

  for (genvar leaf = 0; leaf < MUL_LEAVES; leaf++) begin : g_leaf_check
    always_comb assert (leaf_rows[leaf] == leaf_weighted[leaf]);
  end

  always_comb begin
    if (steps >= 8'(SPLIT_LATENCY)) begin
      assert (x_leaf == a_copy[SPLIT_LATENCY-1]);
      assert (y_leaf == b_copy[SPLIT_LATENCY-1]);
    end
    assert (rows[ROWS-1] + CONSTANTS == '0);
    if (steps >= 8'(ADD_LATENCY)) assert (product_lo == total_copy[ADD_LATENCY-1][FIELD_W-1:0]);
    if (steps > 8'(ADD_LATENCY))
      assert (product_hi == total_copy[ADD_LATENCY][PRODUCT_W-1:FIELD_W]);
  end

endmodule
