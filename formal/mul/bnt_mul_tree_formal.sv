module bnt_mul_tree_formal
  import bnt_pkg::*;
#(
    parameter int unsigned ROWS = 126,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LATENCY = 3
) (
    input logic                       i_clk,
    input logic [ROWS-1:0][WIDTH-1:0] i_rows
);

  localparam int unsigned LEVELS = mul_tree_levels(ROWS);

  // every fourth level and the last one end in a register
  function automatic bit registered(input int unsigned level);
    return (level + 1) % 4 == 0 || level + 1 == LEVELS;
  endfunction

  function automatic int unsigned registers();
    int unsigned count;
    count = 0;
    for (int level = 0; level < LEVELS; level++) count += registered(level);
    return count;
  endfunction

  if (LEVELS < 1 || registers() != LATENCY) begin : g_check
    $error("tree of %0d rows has %0d registered levels, expected %0d", ROWS, registers(), LATENCY);
  end

  logic [WIDTH-1:0] sum;
  logic [WIDTH-1:0] carry;
  logic [7:0] steps = 8'd0;

  always_ff @(posedge i_clk) begin
    if (steps != 8'hff) steps <= steps + 8'd1;
  end

  bnt_mul_tree #(
      .ROWS (ROWS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rows (i_rows),
      .o_sum  (sum),
      .o_carry(carry)
  );

  // each level replaces every group of three rows by two with the same sum and copies the rest
  // a sum over all rows at once is not decided by the solver, so every column of every
  // compressor is checked as a full adder, its carry one column up and the top column's carry
  // dropped, which gives the same sum modulo 2^WIDTH
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned IN_ROWS = mul_tree_rows(ROWS, level);
    localparam int unsigned OUT_ROWS = mul_tree_rows(ROWS, level + 1);
    localparam int unsigned GROUPS = IN_ROWS / 3;

    logic [IN_ROWS-1:0][WIDTH-1:0] rows_in;
    logic [OUT_ROWS-1:0][WIDTH-1:0] rows_nxt;
    logic [OUT_ROWS-1:0][WIDTH-1:0] rows_out;
    logic [OUT_ROWS-1:0][WIDTH-1:0] rows_copy;
    logic [IN_ROWS-1:0][WIDTH-1:0] rows_before;
    logic [OUT_ROWS-1:0][WIDTH-1:0] rows_expected;
    logic [1:0] bits;

    assign rows_in  = u_dut.g_tree.g_level[level].rows_in;
    assign rows_nxt = u_dut.g_tree.g_level[level].rows_nxt;
    assign rows_out = u_dut.g_tree.g_level[level].rows_out;

    if (level == 0) begin : g_first
      assign rows_before = i_rows;
    end else begin : g_next
      assign rows_before = g_level[level-1].rows_out;
    end

    always_ff @(posedge i_clk) begin
      rows_copy <= rows_nxt;
    end

    always_comb begin
      rows_expected = '0;
      for (int group = 0; group < GROUPS; group++) begin
        for (int column = 0; column < WIDTH; column++) begin
          bits = 2'(rows_in[3*group][column]) + 2'(rows_in[3*group+1][column]) +
              2'(rows_in[3*group+2][column]);
          rows_expected[2*group][column] = bits[0];
          if (column + 1 < WIDTH) rows_expected[2*group+1][column+1] = bits[1];
        end
      end
      for (int rest = 0; rest < IN_ROWS - 3 * GROUPS; rest++) begin
        rows_expected[2*GROUPS+rest] = rows_in[3*GROUPS+rest];
      end
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_level_check
    always_comb begin
      assert (g_level[level].rows_in == g_level[level].rows_before);
      assert (g_level[level].rows_nxt == g_level[level].rows_expected);
      if (registered(level)) begin
        if (steps != '0) assert (g_level[level].rows_out == g_level[level].rows_copy);
      end else begin
        assert (g_level[level].rows_out == g_level[level].rows_nxt);
      end
    end
  end

  always_comb begin
    assert (sum == g_level[LEVELS-1].rows_out[0]);
    assert (carry == g_level[LEVELS-1].rows_out[1]);
  end

endmodule
