module bnt_msm_padd_chunk #(
    parameter int unsigned WIDTH = 64
) (
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic [WIDTH-1:0] o_sum,
    output logic [WIDTH-1:0] o_sum_plus,
    output logic             o_carry,
    output logic             o_carry_plus
);

  localparam int LEVELS = $clog2(WIDTH);

  if (WIDTH < 2) begin : g_width_check
    $error("bnt_msm_padd_chunk needs at least two bits");
  end

  // Kogge-Stone group generate and propagate from bit 0, written out because synthesis
  // otherwise builds a ripple chain. The one tree gives the sums for both carries in.
  logic [LEVELS:0][WIDTH-1:0] generate_level;
  logic [LEVELS:0][WIDTH-1:0] propagate_level;
  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] group_generate;
  logic [WIDTH-1:0] group_propagate;

  assign half_sum = i_a ^ i_b;
  assign generate_level[0] = i_a & i_b;
  assign propagate_level[0] = half_sum;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int SPAN = 1 << level;

    for (genvar position = 0; position < WIDTH; position++) begin : g_position
      if (position >= SPAN) begin : g_merge
        assign generate_level[level+1][position] = generate_level[level][position] |
            (propagate_level[level][position] & generate_level[level][position-SPAN]);
        assign propagate_level[level+1][position] = propagate_level[level][position] &
            propagate_level[level][position-SPAN];
      end else begin : g_pass
        assign generate_level[level+1][position]  = generate_level[level][position];
        assign propagate_level[level+1][position] = propagate_level[level][position];
      end
    end
  end

  assign group_generate = generate_level[LEVELS];
  assign group_propagate = propagate_level[LEVELS];

  assign o_sum = half_sum ^ {group_generate[WIDTH-2:0], 1'b0};
  assign o_sum_plus = half_sum ^ {group_generate[WIDTH-2:0] | group_propagate[WIDTH-2:0], 1'b1};
  assign o_carry = group_generate[WIDTH-1];
  assign o_carry_plus = group_generate[WIDTH-1] | group_propagate[WIDTH-1];

endmodule
