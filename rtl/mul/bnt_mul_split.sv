module bnt_mul_split #(
    parameter int unsigned PAIRS = 1,
    parameter int unsigned IN_W  = 16,
    parameter int unsigned HALF  = 8,
    parameter int unsigned OUT_W = IN_W - HALF + 1
) (
    input  logic                          i_clk,
    input  logic [  PAIRS-1:0][ IN_W-1:0] i_x,
    input  logic [  PAIRS-1:0][ IN_W-1:0] i_y,
    output logic [3*PAIRS-1:0][OUT_W-1:0] o_x,
    output logic [3*PAIRS-1:0][OUT_W-1:0] o_y
);

  logic [3*PAIRS-1:0][OUT_W-1:0] x_nxt;
  logic [3*PAIRS-1:0][OUT_W-1:0] y_nxt;
  logic [3*PAIRS-1:0][OUT_W-1:0] x_r;
  logic [3*PAIRS-1:0][OUT_W-1:0] y_r;

  localparam int unsigned HIGH_W = IN_W - HALF;

  if (HALF > HIGH_W || OUT_W != HIGH_W + 1) begin : g_width_check
    $error("bnt_mul_split needs HALF <= IN_W - HALF and OUT_W = IN_W - HALF + 1");
  end

  // low half, high half, half sum
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    assign x_nxt[3*pair]   = OUT_W'(i_x[pair][HALF-1:0]);
    assign x_nxt[3*pair+1] = OUT_W'(i_x[pair][IN_W-1:HALF]);
    assign y_nxt[3*pair]   = OUT_W'(i_y[pair][HALF-1:0]);
    assign y_nxt[3*pair+1] = OUT_W'(i_y[pair][IN_W-1:HALF]);

    bnt_prefix_adder #(
        .WIDTH(HIGH_W)
    ) u_x_sum (
        .i_a    (HIGH_W'(i_x[pair][HALF-1:0])),
        .i_b    (i_x[pair][IN_W-1:HALF]),
        .i_carry(1'b0),
        .o_sum  (x_nxt[3*pair+2][HIGH_W-1:0]),
        .o_carry(x_nxt[3*pair+2][HIGH_W])
    );

    bnt_prefix_adder #(
        .WIDTH(HIGH_W)
    ) u_y_sum (
        .i_a    (HIGH_W'(i_y[pair][HALF-1:0])),
        .i_b    (i_y[pair][IN_W-1:HALF]),
        .i_carry(1'b0),
        .o_sum  (y_nxt[3*pair+2][HIGH_W-1:0]),
        .o_carry(y_nxt[3*pair+2][HIGH_W])
    );
  end

  always_ff @(posedge i_clk) begin
    x_r <= x_nxt;
    y_r <= y_nxt;
  end

  assign o_x = x_r;
  assign o_y = y_r;

endmodule
