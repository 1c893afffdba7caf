module bnt_stall_count
  import bnt_tb_pkg::*;
(
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_clear,
    input logic [STALL_CHANNELS-1:0] i_valid,
    input logic [STALL_CHANNELS-1:0] i_ready
);

  // Count as the block's counters are specified: the cycle of the clear itself is not counted,
  // because a clear in the same cycle as an increment leaves the counter at zero.
  logic [63:0] count_r[STALL_CHANNELS];

  always_ff @(posedge i_clk) begin
    for (int channel = 0; channel < STALL_CHANNELS; channel++) begin
      if (!i_rst_n || i_clear) count_r[channel] <= '0;
      else if (i_valid[channel] && !i_ready[channel]) count_r[channel] <= count_r[channel] + 1;
    end
  end

endmodule
