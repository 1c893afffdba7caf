module bnt_prefix_adder_formal_sva #(
    parameter int unsigned CONFIGS = 1
) (
    input logic                     i_clk,
    input logic [CONFIGS-1:0][64:0] i_results,
    input logic [CONFIGS-1:0][64:0] i_plains
);

  for (genvar index = 0; index < CONFIGS; index++) begin : g_adder
    prefix_sum :
    assert property (@(posedge i_clk) i_results[index] == i_plains[index]);
  end

endmodule

bind bnt_prefix_adder_formal bnt_prefix_adder_formal_sva #(
    .CONFIGS(CONFIGS)
) u_sva (
    .i_clk    (i_clk),
    .i_results(results),
    .i_plains (plains)
);
