module bnt_mul_adder_formal_sva #(
    parameter int unsigned CONFIGS = 1,
    parameter int unsigned WIDE_W = 257,
    parameter int unsigned STAGES[CONFIGS] = '{1}
) (
    input logic                            i_clk,
    input logic [        7:0]              i_steps,
    input logic [CONFIGS-1:0][WIDE_W-1:0] i_results,
    input logic [CONFIGS-1:0][WIDE_W-1:0] i_plains
);

  for (genvar index = 0; index < CONFIGS; index++) begin : g_adder
    adder_sum :
    assert property (@(posedge i_clk)
        i_steps >= STAGES[index] |-> i_results[index] == $past(i_plains[index], STAGES[index]));
  end

endmodule

bind bnt_mul_adder_formal bnt_mul_adder_formal_sva #(
    .CONFIGS(CONFIGS),
    .WIDE_W (WIDE_W),
    .STAGES (STAGES)
) u_sva (
    .i_clk    (i_clk),
    .i_steps  (steps),
    .i_results(results),
    .i_plains (plains)
);
