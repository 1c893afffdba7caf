module bnt_perf_counter #(
    parameter int unsigned INC_W = 3
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic [INC_W-1:0] i_inc,
    output logic [     63:0] o_value
);

  // the carry into the upper half is registered and the upper half lags a wrap of the lower
  // half by one cycle. software reads HI, LO and HI again and sees the change.
  logic [31:0] low_r;
  logic [31:0] high_r;
  logic        carry_r;
  logic [32:0] low_sum;

  assign low_sum = {1'b0, low_r} + 33'(i_inc);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      low_r   <= '0;
      high_r  <= '0;
      carry_r <= 1'b0;
    end else begin
      low_r   <= low_sum[31:0];
      carry_r <= low_sum[32];
      high_r  <= high_r + 32'(carry_r);
    end
  end

  assign o_value = {high_r, low_r};

  // assertions
  a_clear_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> o_value == '0);

endmodule
