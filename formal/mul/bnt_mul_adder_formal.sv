module bnt_mul_adder_formal #(
    parameter int unsigned FIRST = 0,
    parameter int unsigned LAST  = 14
) (
    input logic         i_clk,
    input logic [392:0] i_a,
    input logic [392:0] i_b,
    input logic         i_carry
);

  // the adds of the 16-bit multiplier, then stage splits of the 256-bit and 384-bit ones. a
  // proof takes the configurations from FIRST to LAST, because the adds of six and seven
  // stages need a deeper induction than the others.
  localparam int unsigned CONFIGS = 17;
  localparam int unsigned WIDE_W = 394;
  localparam int unsigned WIDTHS[CONFIGS] = '{
      4,
      5,
      8,
      10,
      16,
      25,
      34,
      35,
      51,
      65,
      70,
      102,
      128,
      256,
      265,
      384,
      393
  };
  localparam int unsigned STAGES[CONFIGS] = '{1, 1, 1, 1, 1, 1, 1, 1, 2, 2, 2, 3, 3, 4, 5, 6, 7};

  logic [CONFIGS-1:0][WIDE_W-1:0] results;
  logic [CONFIGS-1:0][WIDE_W-1:0] plains;
  logic [7:0] steps = 8'd0;

  always_ff @(posedge i_clk) begin
    if (steps != 8'hff) steps <= steps + 8'd1;
  end

  for (genvar index = 0; index < CONFIGS; index++) begin : g_adder
    if (index >= FIRST && index <= LAST) begin : g_taken
      localparam int unsigned WIDTH = WIDTHS[index];
      localparam int unsigned LATENCY = STAGES[index];

      logic [WIDTH-1:0] sum;
      logic carry;
      logic [WIDTH:0] plain;
      logic [LATENCY-1:0][WIDTH:0] plain_copy;

      bnt_mul_adder #(
          .WIDTH (WIDTH),
          .STAGES(LATENCY)
      ) u_adder (
          .i_clk  (i_clk),
          .i_a    (i_a[WIDTH-1:0]),
          .i_b    (i_b[WIDTH-1:0]),
          .i_carry(i_carry),
          .o_sum  (sum),
          .o_carry(carry)
      );

      assign plain = (WIDTH + 1)'(i_a[WIDTH-1:0]) + (WIDTH + 1)'(i_b[WIDTH-1:0]) +
          (WIDTH + 1)'(i_carry);
      assign results[index] = WIDE_W'({carry, sum});
      assign plains[index] = WIDE_W'(plain);

      always_ff @(posedge i_clk) begin
        plain_copy[0] <= plain;
        for (int i = 1; i < LATENCY; i++) plain_copy[i] <= plain_copy[i-1];
      end

      always_comb begin
        if (steps >= 8'(LATENCY)) assert ({carry, sum} == plain_copy[LATENCY-1]);
      end
    end else begin : g_left
      assign results[index] = '0;
      assign plains[index]  = '0;
    end
  end

endmodule
