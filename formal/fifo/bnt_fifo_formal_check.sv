module bnt_fifo_formal_check #(
    parameter WIDTH = 8
) (
    input             i_clk,
    input             i_push_req,
    input             i_pop_req,
    input [WIDTH-1:0] i_data,
    input             i_mark
);

  wire rst_n;
  wire ok_order;
  wire ok_flags;
  wire ok_count;
  wire ok_state;

  bnt_fifo_formal u_harness (
      .i_clk     (i_clk),
      .i_push_req(i_push_req),
      .i_pop_req (i_pop_req),
      .i_data    (i_data),
      .i_mark    (i_mark),
      .o_rst_n   (rst_n),
      .o_ok_order(ok_order),
      .o_ok_flags(ok_flags),
      .o_ok_count(ok_count),
      .o_ok_state(ok_state)
  );

  always @(posedge i_clk) begin
    fifo_order : assert (ok_order);
    fifo_flags : assert (ok_flags);
    fifo_count : assert (ok_count);
    fifo_state : assert (ok_state);
  end

endmodule
