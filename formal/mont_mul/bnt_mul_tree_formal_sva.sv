module bnt_mul_tree_formal_sva #(
    parameter int unsigned ROWS = 126,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned LATENCY = 3
) (
    input logic                        i_clk,
    input logic [      7:0]            i_steps,
    input logic [ ROWS-1:0][WIDTH-1:0] i_rows,
    input logic [WIDTH-1:0]            i_sum,
    input logic [WIDTH-1:0]            i_carry
);

  logic [WIDTH-1:0] total;

  always_comb begin
    total = '0;
    for (int row = 0; row < ROWS; row++) total += i_rows[row];
  end

  tree_sum :
  assert property (@(posedge i_clk)
      i_steps >= LATENCY |-> i_sum + i_carry == $past(total, LATENCY));

endmodule

bind bnt_mul_tree_formal bnt_mul_tree_formal_sva #(
    .ROWS   (ROWS),
    .WIDTH  (WIDTH),
    .LATENCY(LATENCY)
) u_sva (
    .i_clk  (i_clk),
    .i_steps(steps),
    .i_rows (i_rows),
    .i_sum  (sum),
    .i_carry(carry)
);
