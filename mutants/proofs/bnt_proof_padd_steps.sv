module bnt_proof_padd_steps
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 12,
    parameter logic [MSM_MAX_W-1:0] MODULUS = 384'hd,
    parameter int unsigned CURVE_B = 2,
    parameter int unsigned MUL_LATENCY = 1,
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

  localparam logic [FIELD_W-1:0] Q = MODULUS[FIELD_W-1:0];
  localparam int unsigned VALUE_W = $clog2(Q);

  // Every coordinate and product is held below the modulus in every cycle. The unit asserts
  // this of valid operands, the multipliers return canonical products, and each output
  // depends on the inputs of one item alone, so no other input reaches a valid sum. The bits
  // above the modulus are dropped first, which leaves the solver fewer free inputs.
  function automatic logic [FIELD_W-1:0] canonical(input logic [FIELD_W-1:0] value);
    logic [FIELD_W-1:0] low;
    low = FIELD_W'(value[VALUE_W-1:0]);
    return low < Q ? low : '0;
  endfunction

  logic [PRODUCTS-1:0][FIELD_W-1:0] level1_a;
  logic [PRODUCTS-1:0][FIELD_W-1:0] level1_b;
  logic [PRODUCTS-1:0][FIELD_W-1:0] level2_a;
  logic [PRODUCTS-1:0][FIELD_W-1:0] level2_b;
  logic [3*FIELD_W-1:0] sum;
  logic [3*FIELD_W-1:0] p1;
  logic [3*FIELD_W-1:0] p2;
  logic [PRODUCTS-1:0][FIELD_W-1:0] level1_c;
  logic [PRODUCTS-1:0][FIELD_W-1:0] level2_c;

  always_comb begin
    for (int coord = 0; coord < 3; coord++) begin
      p1[coord*FIELD_W+:FIELD_W] = canonical(i_p1[coord*FIELD_W+:FIELD_W]);
      p2[coord*FIELD_W+:FIELD_W] = canonical(i_p2[coord*FIELD_W+:FIELD_W]);
    end
    for (int product = 0; product < PRODUCTS; product++) begin
      level1_c[product] = canonical(i_level1_c[product]);
      level2_c[product] = canonical(i_level2_c[product]);
    end
  end

  bnt_msm_padd_steps #(
      .FIELD_W    (FIELD_W),
      .MODULUS    (MODULUS),
      .CURVE_B    (CURVE_B),
      .MUL_LATENCY(MUL_LATENCY)
  ) u_steps (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_p1          (p1),
      .i_p2          (p2),
      .i_tag         (i_tag),
      .o_level1_valid(o_level1_valid),
      .o_level1_a    (level1_a),
      .o_level1_b    (level1_b),
      .i_level1_c    (level1_c),
      .o_level2_valid(o_level2_valid),
      .o_level2_a    (level2_a),
      .o_level2_b    (level2_b),
      .i_level2_c    (level2_c),
      .o_valid       (o_valid),
      .o_sum         (sum),
      .o_tag         (o_tag)
  );

  // Operands and sums are taken only with their valids. Before the first valid item the
  // pipeline registers still hold their start values, which the two designs read differently.
  assign o_level1_a = o_level1_valid ? level1_a : '0;
  assign o_level1_b = o_level1_valid ? level1_b : '0;
  assign o_level2_a = o_level2_valid ? level2_a : '0;
  assign o_level2_b = o_level2_valid ? level2_b : '0;
  assign o_sum = o_valid ? sum : '0;

endmodule
