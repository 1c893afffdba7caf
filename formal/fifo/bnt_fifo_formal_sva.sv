module bnt_fifo_formal_sva #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input logic                                  i_pop,
    input logic [          WIDTH-1:0]            i_data_out,
    input logic                                  i_empty,
    input logic                                  i_full,
    input logic [$clog2(DEPTH+1)-1:0]            i_count,
    input logic                                  i_track_valid,
    input logic [$clog2(DEPTH+1)-1:0]            i_track_ahead,
    input logic [          WIDTH-1:0]            i_track_data,
    input logic [$clog2(DEPTH+1)-1:0]            i_fifo_count,
    input logic [$clog2(DEPTH+1)-1:0]            i_rd_ptr,
    input logic [$clog2(DEPTH+1)-1:0]            i_wr_ptr,
    input logic [          DEPTH-1:0][WIDTH-1:0] i_entries
);

  // pointers are passed in so that the assertions use their sampled values
  function automatic int unsigned slot(input int unsigned pointer, input int unsigned ahead);
    return (pointer + ahead) % DEPTH;
  endfunction

  fifo_order :
  assert property (@(posedge i_clk)
      i_rst_n && i_pop && i_track_valid && i_track_ahead == '0 |-> i_data_out == i_track_data);

  fifo_empty :
  assert property (@(posedge i_clk) i_rst_n |-> i_empty == (i_count == '0));

  fifo_full :
  assert property (@(posedge i_clk) i_rst_n |-> i_full == (i_count == DEPTH));

  fifo_count :
  assert property (@(posedge i_clk) i_rst_n |-> i_count <= DEPTH);

  fifo_pointers :
  assert property (@(posedge i_clk)
      i_rst_n |->
      i_fifo_count == i_count && i_rd_ptr < DEPTH && i_wr_ptr == slot(i_rd_ptr, i_count));

  fifo_tracked_slot :
  assert property (@(posedge i_clk)
      i_rst_n && i_track_valid |-> i_entries[slot(i_rd_ptr, i_track_ahead)] == i_track_data);

  fifo_tracked_held :
  assert property (@(posedge i_clk) i_rst_n && i_track_valid |-> i_track_ahead < i_count);

endmodule

bind bnt_fifo_formal bnt_fifo_formal_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_sva (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_pop        (pop),
    .i_data_out   (data_out),
    .i_empty      (empty),
    .i_full       (full),
    .i_count      (count_r),
    .i_track_valid(track_valid_r),
    .i_track_ahead(track_ahead_r),
    .i_track_data (track_data_r),
    .i_fifo_count (u_dut.count_r),
    .i_rd_ptr     (u_dut.rd_ptr_r),
    .i_wr_ptr     (u_dut.wr_ptr_r),
    .i_entries    (u_dut.entry_r)
);
