module bnt_mul_tree
  import bnt_pkg::*;
#(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 8
) (
    input  logic                        i_clk,
    input  logic [ ROWS-1:0][WIDTH-1:0] i_rows,
    output logic [WIDTH-1:0]            o_sum,
    output logic [WIDTH-1:0]            o_carry
);

  localparam int unsigned LEVELS = mul_tree_levels(ROWS);

  if (LEVELS == 0) begin : g_pass
    assign o_sum = i_rows[0];
    if (ROWS > 1) begin : g_two
      assign o_carry = i_rows[ROWS-1];
    end else begin : g_one
      assign o_carry = '0;
    end
  end else begin : g_tree
    for (genvar level = 0; level < LEVELS; level++) begin : g_level
      localparam int unsigned IN_ROWS = mul_tree_rows(ROWS, level);
      localparam int unsigned OUT_ROWS = mul_tree_rows(ROWS, level + 1);
      localparam int unsigned GROUPS = IN_ROWS / 3;
      localparam bit REGISTERED = (level + 1) % MUL_TREE_LEVELS_PER_STAGE == 0 ||
          level + 1 == LEVELS;

      logic [ IN_ROWS-1:0][WIDTH-1:0] rows_in;
      logic [OUT_ROWS-1:0][WIDTH-1:0] rows_nxt;
      logic [OUT_ROWS-1:0][WIDTH-1:0] rows_out;

      if (level == 0) begin : g_first
        assign rows_in = i_rows;
      end else begin : g_next
        assign rows_in = g_level[level-1].rows_out;
      end

      // 3:2 compressors
      for (genvar group = 0; group < GROUPS; group++) begin : g_csa
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;
        logic [WIDTH-2:0] majority;

        assign a = rows_in[3*group];
        assign b = rows_in[3*group+1];
        assign c = rows_in[3*group+2];
        assign majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) |
            (b[WIDTH-2:0] & c[WIDTH-2:0]);
        assign rows_nxt[2*group] = a ^ b ^ c;
        assign rows_nxt[2*group+1] = {majority, 1'b0};
      end

      for (genvar rest = 0; rest < IN_ROWS - 3 * GROUPS; rest++) begin : g_rest
        assign rows_nxt[2*GROUPS+rest] = rows_in[3*GROUPS+rest];
      end

      if (REGISTERED) begin : g_reg
        logic [OUT_ROWS-1:0][WIDTH-1:0] rows_r;

        always_ff @(posedge i_clk) begin
          rows_r <= rows_nxt;
        end

        assign rows_out = rows_r;
      end else begin : g_comb
        assign rows_out = rows_nxt;
      end
    end

    assign o_sum   = g_level[LEVELS-1].rows_out[0];
    assign o_carry = g_level[LEVELS-1].rows_out[1];
  end

endmodule
