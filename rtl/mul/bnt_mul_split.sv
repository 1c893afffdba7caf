module bnt_mul_split
  import bnt_pkg::*;
#(
    parameter int unsigned PAIRS  = 1,
    parameter int unsigned IN_W   = 16,
    parameter int unsigned HALF   = 8,
    parameter int unsigned OUT_W  = IN_W - HALF + 1,
    parameter int unsigned STAGES = mul_add_stages(IN_W - HALF, MUL_LEAF_ADD_W)
) (
    input  logic                          i_clk,
    input  logic [  PAIRS-1:0][ IN_W-1:0] i_x,
    input  logic [  PAIRS-1:0][ IN_W-1:0] i_y,
    output logic [3*PAIRS-1:0][OUT_W-1:0] o_x,
    output logic [3*PAIRS-1:0][OUT_W-1:0] o_y
);

  localparam int unsigned HIGH_W = IN_W - HALF;

  if (HALF > HIGH_W || OUT_W != HIGH_W + 1) begin : g_width_check
    $error("bnt_mul_split needs HALF <= IN_W - HALF and OUT_W = IN_W - HALF + 1");
  end

  // low half, high half, half sum
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    logic [1:0][OUT_W-1:0] x_halves;
    logic [1:0][OUT_W-1:0] y_halves;

    bnt_mul_delay #(
        .WIDTH(4 * OUT_W),
        .DEPTH(STAGES)
    ) u_halves (
        .i_clk(i_clk),
        .i_data({
          OUT_W'(i_x[pair][IN_W-1:HALF]),
          OUT_W'(i_x[pair][HALF-1:0]),
          OUT_W'(i_y[pair][IN_W-1:HALF]),
          OUT_W'(i_y[pair][HALF-1:0])
        }),
        .o_data({x_halves, y_halves})
    );

    assign o_x[3*pair]   = x_halves[0];
    assign o_x[3*pair+1] = x_halves[1];
    assign o_y[3*pair]   = y_halves[0];
    assign o_y[3*pair+1] = y_halves[1];

    bnt_mul_adder #(
        .WIDTH (HIGH_W),
        .STAGES(STAGES)
    ) u_x_sum (
        .i_clk  (i_clk),
        .i_a    (HIGH_W'(i_x[pair][HALF-1:0])),
        .i_b    (i_x[pair][IN_W-1:HALF]),
        .i_carry(1'b0),
        .o_sum  (o_x[3*pair+2][HIGH_W-1:0]),
        .o_carry(o_x[3*pair+2][HIGH_W])
    );

    bnt_mul_adder #(
        .WIDTH (HIGH_W),
        .STAGES(STAGES)
    ) u_y_sum (
        .i_clk  (i_clk),
        .i_a    (HIGH_W'(i_y[pair][HALF-1:0])),
        .i_b    (i_y[pair][IN_W-1:HALF]),
        .i_carry(1'b0),
        .o_sum  (o_y[3*pair+2][HIGH_W-1:0]),
        .o_carry(o_y[3*pair+2][HIGH_W])
    );
  end

endmodule
