module bnt_prefix_adder_formal (
    input logic        i_clk,
    input logic [63:0] i_a,
    input logic [63:0] i_b,
    input logic        i_carry
);

  localparam int unsigned CONFIGS = 8;
  localparam int unsigned WIDTHS[CONFIGS] = '{2, 3, 5, 9, 16, 25, 48, 64};

  logic [CONFIGS-1:0][64:0] results;
  logic [CONFIGS-1:0][64:0] plains;

  for (genvar index = 0; index < CONFIGS; index++) begin : g_adder
    localparam int unsigned WIDTH = WIDTHS[index];

    logic [WIDTH-1:0] sum;
    logic carry;
    logic [WIDTH:0] plain;

    bnt_prefix_adder #(
        .WIDTH(WIDTH)
    ) u_adder (
        .i_a    (i_a[WIDTH-1:0]),
        .i_b    (i_b[WIDTH-1:0]),
        .i_carry(i_carry),
        .o_sum  (sum),
        .o_carry(carry)
    );

    assign plain = (WIDTH + 1)'(i_a[WIDTH-1:0]) + (WIDTH + 1)'(i_b[WIDTH-1:0]) +
        (WIDTH + 1)'(i_carry);
    assign results[index] = 65'({carry, sum});
    assign plains[index] = 65'(plain);

    always_comb begin
      assert ({carry, sum} == plain);
    end
  end

endmodule
