module bnt_fifo_formal #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4
) (
    input  logic             i_clk,
    input  logic             i_push_req,
    input  logic             i_pop_req,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_mark,
    output logic             o_rst_n,
    output logic             o_ok_order,
    output logic             o_ok_flags,
    output logic             o_ok_count,
    output logic             o_ok_state
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned INDEX_W = COUNT_W + 1;

  logic started_r = 1'b0;
  logic rst_n;
  logic push;
  logic pop;
  logic [WIDTH-1:0] data_out;
  logic empty;
  logic full;

  // reference occupancy and one tracked entry
  logic [COUNT_W-1:0] count_r;
  logic track_valid_r;
  logic [WIDTH-1:0] track_data_r;
  logic [COUNT_W-1:0] track_ahead_r;
  logic track_start;
  logic track_leave;
  logic [INDEX_W-1:0] write_index;
  logic [INDEX_W-1:0] track_index;

  // one reset cycle at the start
  always_ff @(posedge i_clk) started_r <= 1'b1;
  assign rst_n = started_r;

  // the environment keeps the push and pop rules of the interface
  assign pop   = i_pop_req && !empty;
  assign push  = i_push_req && (!full || pop);

  bnt_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_push (push),
      .i_data (i_data),
      .i_pop  (pop),
      .o_data (data_out),
      .o_empty(empty),
      .o_full (full)
  );

  assign track_start = push && i_mark && !track_valid_r;
  assign track_leave = pop && track_valid_r && (track_ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      count_r       <= '0;
      track_valid_r <= 1'b0;
      track_ahead_r <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(push) - COUNT_W'(pop);
      if (track_start) begin
        track_valid_r <= 1'b1;
        track_ahead_r <= count_r - COUNT_W'(pop);
      end else if (track_leave) begin
        track_valid_r <= 1'b0;
      end else if (track_valid_r && pop) begin
        track_ahead_r <= track_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_start) track_data_r <= i_data;
  end

  // the tracked entry leaves exactly when every entry pushed before it has left
  assign o_rst_n = rst_n;
  assign o_ok_order = !rst_n || !track_leave || (data_out == track_data_r);
  assign o_ok_flags = !rst_n || ((empty == (count_r == '0)) && (full == (count_r == COUNT_W'(DEPTH))));
  assign o_ok_count = !rst_n || ((count_r <= COUNT_W'(DEPTH)) &&
      (!track_valid_r || (track_ahead_r < count_r)));

  // the fifo's own pointers and the slot of the tracked entry
  // these make the properties inductive, so deep builds need not be searched to full occupancy
  function automatic logic [INDEX_W-1:0] wrap(input logic [INDEX_W-1:0] index);
    return (index >= INDEX_W'(DEPTH)) ? index - INDEX_W'(DEPTH) : index;
  endfunction

  assign write_index = wrap(INDEX_W'(u_dut.rd_ptr_r) + INDEX_W'(count_r));
  assign track_index = wrap(INDEX_W'(u_dut.rd_ptr_r) + INDEX_W'(track_ahead_r));
  assign o_ok_state = !rst_n || ((u_dut.count_r == count_r) &&
      (INDEX_W'(u_dut.rd_ptr_r) < INDEX_W'(DEPTH)) &&
      (INDEX_W'(u_dut.wr_ptr_r) == write_index) &&
      (!track_valid_r || (u_dut.entry_r[PTR_W'(track_index)] == track_data_r)));

endmodule
