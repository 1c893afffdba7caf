module bnt_mul_adder_formal (
    input logic         i_clk,
    input logic [255:0] i_a,
    input logic [255:0] i_b,
    input logic         i_carry
);

  // the adds of the 16-bit multiplier, then stage splits of the 256-bit one
  localparam int unsigned CONFIGS = 11;
  localparam int unsigned WIDTHS[CONFIGS] = '{4, 5, 8, 10, 16, 25, 34, 65, 70, 128, 256};
  localparam int unsigned STAGES[CONFIGS] = '{1, 1, 1, 1, 1, 1, 1, 2, 2, 3, 4};

  logic [CONFIGS-1:0][256:0] results;
  logic [CONFIGS-1:0][256:0] plains;
  logic [7:0] steps = 8'd0;

  always_ff @(posedge i_clk) begin
    if (steps != 8'hff) steps <= steps + 8'd1;
  end

  for (genvar index = 0; index < CONFIGS; index++) begin : g_adder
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
    assign results[index] = 257'({carry, sum});
    assign plains[index] = 257'(plain);

    always_ff @(posedge i_clk) begin
      plain_copy[0] <= plain;
      for (int i = 1; i < LATENCY; i++) plain_copy[i] <= plain_copy[i-1];
    end

    always_comb begin
      if (steps >= 8'(LATENCY)) assert ({carry, sum} == plain_copy[LATENCY-1]);
    end
  end

endmodule
