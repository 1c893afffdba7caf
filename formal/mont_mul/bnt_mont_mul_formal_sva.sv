module bnt_mont_mul_formal_sva
  import bnt_pkg::*;
#(
    parameter int unsigned FIELD_W = 16,
    parameter logic [FIELD_W-1:0] P = 16'h3001
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_valid,
    input logic [FIELD_W-1:0] i_a,
    input logic [FIELD_W-1:0] i_b,
    input logic               i_valid_out,
    input logic [FIELD_W-1:0] i_c
);

  localparam int unsigned DOUBLE_W = 2 * FIELD_W;

  mul_latency :
  assert property (@(posedge i_clk)
      i_rst_n && $past(i_rst_n, MUL_LATENCY) |-> i_valid_out == $past(i_valid, MUL_LATENCY));

  mul_bound :
  assert property (@(posedge i_clk) i_rst_n && i_valid_out |-> i_c < P);

  mul_identity :
  assert property (@(posedge i_clk)
      i_rst_n && i_valid_out |->
      ((DOUBLE_W'(i_c) << FIELD_W) % DOUBLE_W'(P)) ==
      ((DOUBLE_W'($past(i_a, MUL_LATENCY)) * DOUBLE_W'($past(i_b, MUL_LATENCY))) % DOUBLE_W'(P)));

endmodule

bind bnt_mont_mul_formal bnt_mont_mul_formal_sva #(
    .FIELD_W(FIELD_W),
    .P      (P)
) u_sva (
    .i_clk      (i_clk),
    .i_rst_n    (rst_n),
    .i_valid    (i_valid),
    .i_a        (i_a),
    .i_b        (i_b),
    .i_valid_out(valid_out),
    .i_c        (c_out)
);
