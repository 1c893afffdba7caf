module bnt_msm_padd
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = MSM_MAX_W,
    parameter logic [MSM_MAX_W-1:0] MODULUS = BLS_BASE_Q,
    parameter int unsigned CURVE_B = BLS_CURVE_B
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic      [3*FIELD_W-1:0] i_p1,
    input  logic      [3*FIELD_W-1:0] i_p2,
    input  padd_tag_t                 i_tag,
    output logic                      o_valid,
    output logic      [3*FIELD_W-1:0] o_sum,
    output padd_tag_t                 o_tag
);

  localparam int unsigned PRODUCTS = 6;
  localparam int unsigned LEVELS = 2;
  localparam int unsigned MUL_TAG_W = 1;

  logic [LEVELS-1:0] level_valid;
  logic [LEVELS-1:0][PRODUCTS-1:0][FIELD_W-1:0] level_a;
  logic [LEVELS-1:0][PRODUCTS-1:0][FIELD_W-1:0] level_b;
  logic [LEVELS-1:0][PRODUCTS-1:0][FIELD_W-1:0] level_c;

  // additions, subtractions and the b3 products
  bnt_msm_padd_steps #(
      .FIELD_W    (FIELD_W),
      .MODULUS    (MODULUS),
      .CURVE_B    (CURVE_B),
      .MUL_LATENCY(MSM_MUL_LATENCY)
  ) u_steps (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid),
      .i_p1          (i_p1),
      .i_p2          (i_p2),
      .i_tag         (i_tag),
      .o_level1_valid(level_valid[0]),
      .o_level1_a    (level_a[0]),
      .o_level1_b    (level_b[0]),
      .i_level1_c    (level_c[0]),
      .o_level2_valid(level_valid[1]),
      .o_level2_a    (level_a[1]),
      .o_level2_b    (level_b[1]),
      .i_level2_c    (level_c[1]),
      .o_valid       (o_valid),
      .o_sum         (o_sum),
      .o_tag         (o_tag)
  );

  // two levels of six products. the valid and tag travel in the steps, so the multipliers'
  // own copies are left unread.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar product = 0; product < PRODUCTS; product++) begin : g_product
      logic                 unused_valid;
      logic [MUL_TAG_W-1:0] unused_tag;

      bnt_mont_mul #(
          .FIELD_W(FIELD_W),
          .MODULUS(MODULUS),
          .TAG_W  (MUL_TAG_W),
          .LATENCY(MSM_MUL_LATENCY)
      ) u_mul (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_valid(level_valid[level]),
          .i_a    (level_a[level][product]),
          .i_b    (level_b[level][product]),
          .i_tag  ('0),
          .o_valid(unused_valid),
          .o_c    (level_c[level][product]),
          .o_tag  (unused_tag)
      );
    end
  end

endmodule
