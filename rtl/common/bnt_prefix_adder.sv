module bnt_prefix_adder #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [WIDTH-1:0] o_sum,
    output logic             o_carry
);

  localparam int LEVELS = WIDTH > 1 ? $clog2(WIDTH) : 1;

  // kogge-stone carries are written out because synthesis otherwise builds a ripple chain.
  logic [LEVELS:0][WIDTH-1:0] generate_level;
  logic [LEVELS-1:0][WIDTH-1:0] propagate_level;
  logic [WIDTH-1:0] half_sum;

  assign half_sum = i_a ^ i_b;
  assign generate_level[0] = (i_a & i_b) | {{(WIDTH - 1) {1'b0}}, half_sum[0] & i_carry};
  assign propagate_level[0] = half_sum;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    for (genvar position = 0; position < WIDTH; position++) begin : g_position
      if (position >= SPAN) begin : g_merge
        assign generate_level[level+1][position] = generate_level[level][position] |
            (propagate_level[level][position] & generate_level[level][position-SPAN]);
        if (level + 1 < LEVELS) begin : g_propagate
          assign propagate_level[level+1][position] = propagate_level[level][position] &
              propagate_level[level][position-SPAN];
        end
      end else begin : g_pass
        assign generate_level[level+1][position] = generate_level[level][position];
        if (level + 1 < LEVELS) begin : g_propagate
          assign propagate_level[level+1][position] = propagate_level[level][position];
        end
      end
    end
  end

  assign o_sum   = half_sum ^ {generate_level[LEVELS][WIDTH-2:0], i_carry};
  assign o_carry = generate_level[LEVELS][WIDTH-1];

endmodule
