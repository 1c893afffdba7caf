module bnt_lane_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [DEPTH-1:0][WIDTH-1:0] data_r;

  always_ff @(posedge i_clk) begin
    data_r[0] <= i_data;
    for (int unsigned i = 1; i < DEPTH; i++) begin
      data_r[i] <= data_r[i-1];
    end
  end

  assign o_data = data_r[DEPTH-1];

endmodule
