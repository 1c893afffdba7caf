module bnt_seq_first_error
  import bnt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_start,
    input logic [JOB_ID_W-1:0] i_start_slot,

    input  logic                i_rd_err_valid,
    input  logic [JOB_ID_W-1:0] i_rd_err_slot,
    output logic                o_rd_err_first,

    input  logic                i_wr_err_valid,
    input  logic [JOB_ID_W-1:0] i_wr_err_slot,
    output logic                o_wr_err_first
);

  logic [JOB_SLOTS-1:0] seen_r;

  // a read and a write that arrive together count read first
  assign o_rd_err_first = i_rd_err_valid && !seen_r[i_rd_err_slot];
  assign o_wr_err_first = i_wr_err_valid && !seen_r[i_wr_err_slot] &&
      !(o_rd_err_first && i_rd_err_slot == i_wr_err_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r <= '0;
    end else begin
      if (i_start) seen_r[i_start_slot] <= 1'b0;
      if (i_rd_err_valid) seen_r[i_rd_err_slot] <= 1'b1;
      if (i_wr_err_valid) seen_r[i_wr_err_slot] <= 1'b1;
    end
  end

  // assertions

  // every response of a slot's previous job has been counted before the slot starts again
  a_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !(i_rd_err_valid && i_rd_err_slot == i_start_slot) &&
      !(i_wr_err_valid && i_wr_err_slot == i_start_slot));

  a_one_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_rd_err_first && o_wr_err_first && i_rd_err_slot == i_wr_err_slot));

endmodule
