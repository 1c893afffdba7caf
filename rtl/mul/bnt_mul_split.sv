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

  // low half, high half, half sum
  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    assign x_nxt[3*pair]   = OUT_W'(i_x[pair][HALF-1:0]);
    assign x_nxt[3*pair+1] = OUT_W'(i_x[pair][IN_W-1:HALF]);
    assign x_nxt[3*pair+2] = OUT_W'(i_x[pair][HALF-1:0]) + OUT_W'(i_x[pair][IN_W-1:HALF]);
    assign y_nxt[3*pair]   = OUT_W'(i_y[pair][HALF-1:0]);
    assign y_nxt[3*pair+1] = OUT_W'(i_y[pair][IN_W-1:HALF]);
    assign y_nxt[3*pair+2] = OUT_W'(i_y[pair][HALF-1:0]) + OUT_W'(i_y[pair][IN_W-1:HALF]);
  end

  always_ff @(posedge i_clk) begin
    x_r <= x_nxt;
    y_r <= y_nxt;
  end

  assign o_x = x_r;
  assign o_y = y_r;

endmodule
