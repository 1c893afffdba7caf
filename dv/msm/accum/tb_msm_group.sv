package tb_msm_group_pkg;

  // The benches add in (Z_q)^3 with (x1 + x2, y1 + y2 - R, z1 + z2) mod q in place of the curve.
  // The group is commutative and has the engine's identity (0, R mod q, 0), so expected sums do
  // not depend on the order in which points reach a bucket.
  class group #(
      parameter int unsigned FIELD_W = 64,
      parameter logic [383:0] MODULUS = 384'h3fffffffffffffc7
  );
    typedef logic [FIELD_W-1:0] field_t;
    typedef logic [3*FIELD_W-1:0] point_t;

    static function field_t q();
      return MODULUS[FIELD_W-1:0];
    endfunction

    static function field_t r_mod();
      logic [FIELD_W:0] x;
      x = 1;
      for (int i = 0; i < FIELD_W; i++) begin
        x = x << 1;
        if (x >= {1'b0, q()}) x = x - {1'b0, q()};
      end
      return x[FIELD_W-1:0];
    endfunction

    static function field_t add_mod(field_t a, field_t b);
      logic [FIELD_W:0] s;
      s = {1'b0, a} + {1'b0, b};
      if (s >= {1'b0, q()}) s = s - {1'b0, q()};
      return s[FIELD_W-1:0];
    endfunction

    static function field_t sub_mod(field_t a, field_t b);
      return a >= b ? a - b : a + (q() - b);
    endfunction

    // k * a mod q by doubling, for any k of FIELD_W bits
    static function field_t mul_mod(field_t k, field_t a);
      field_t acc;
      acc = '0;
      for (int i = FIELD_W - 1; i >= 0; i--) begin
        acc = add_mod(acc, acc);
        if (k[i]) acc = add_mod(acc, a);
      end
      return acc;
    endfunction

    static function field_t x_of(point_t p);
      return p[FIELD_W-1:0];
    endfunction

    static function field_t y_of(point_t p);
      return p[2*FIELD_W-1:FIELD_W];
    endfunction

    static function field_t z_of(point_t p);
      return p[3*FIELD_W-1:2*FIELD_W];
    endfunction

    static function point_t make(field_t x, field_t y, field_t z);
      return {z, y, x};
    endfunction

    static function point_t identity();
      return make('0, r_mod(), '0);
    endfunction

    static function point_t add(point_t a, point_t b);
      return make(add_mod(x_of(a), x_of(b)), sub_mod(add_mod(y_of(a), y_of(b)), r_mod()),
                  add_mod(z_of(a), z_of(b)));
    endfunction

    // k times a, with k taken mod q
    static function point_t scale(field_t k, point_t a);
      return make(mul_mod(k, x_of(a)), add_mod(mul_mod(k, sub_mod(y_of(a), r_mod())), r_mod()),
                  mul_mod(k, z_of(a)));
    endfunction

    static function field_t random_field();
      logic [FIELD_W+63:0] wide;
      wide = '0;
      for (int i = 0; i < (FIELD_W + 95) / 32; i++) wide = (wide << 32) | 32'($urandom());
      return field_t'(wide % {64'd0, q()});
    endfunction

    // an affine input point with a nonzero y
    static function point_t random_affine();
      field_t y;
      do y = random_field(); while (y == '0);
      return make(random_field(), y, r_mod());
    endfunction

    static function point_t random_point();
      return make(random_field(), random_field(), random_field());
    endfunction
  endclass

endpackage

module tb_msm_group_adder
  import bnt_msm_pkg::*;
  import tb_msm_group_pkg::*;
#(
    parameter int unsigned FIELD_W = 64,
    parameter logic [383:0] MODULUS = 384'h3fffffffffffffc7
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic [3*FIELD_W-1:0] i_p1,
    input  logic [3*FIELD_W-1:0] i_p2,
    input  padd_tag_t              i_tag,
    output logic                   o_valid,
    output logic [3*FIELD_W-1:0] o_sum,
    output padd_tag_t              o_tag
);

  typedef group#(FIELD_W, MODULUS) g;

  logic [PADD_LATENCY-1:0] valid_r;
  logic [3*FIELD_W-1:0] sum_r[PADD_LATENCY];
  padd_tag_t tag_r[PADD_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[PADD_LATENCY-2:0], i_valid};
  end

  always_ff @(posedge i_clk) begin
    sum_r[0] <= i_valid ? g::add(i_p1, i_p2) : 'x;
    tag_r[0] <= i_tag;
    for (int stage = 1; stage < PADD_LATENCY; stage++) begin
      sum_r[stage] <= sum_r[stage-1];
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  assign o_valid = valid_r[PADD_LATENCY-1];
  assign o_sum   = sum_r[PADD_LATENCY-1];
  assign o_tag   = tag_r[PADD_LATENCY-1];

endmodule
