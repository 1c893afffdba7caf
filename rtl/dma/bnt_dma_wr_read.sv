module bnt_dma_wr_read
  import bnt_pkg::*;
  import bnt_dma_pkg::*;
#(
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W    = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                         i_accept,
    // verilator lint_off UNUSEDSIGNAL
    input  dma_req_t                     i_st,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                         i_active,
    input  logic                         i_tile,
    input  logic     [BURST_BEATS_W-1:0] i_row_beats,
    output logic                         o_read_all,
    output logic                         o_read_done,

    output logic                       o_sp_rd_valid,
    output logic                       o_sp_rd_buf,
    output logic [1:0][LOG_ONCHIP-1:0] o_sp_rd_addr,
    input  logic [1:0][   FIELD_W-1:0] i_sp_rd_data,

    output logic [ELEMS_PER_BEAT*FIELD_W-1:0] o_skid_data,
    output logic                              o_skid_empty,
    input  logic                              i_skid_pop
);

  localparam int unsigned BEAT_W = LOG_ONCHIP;
  localparam int unsigned BEAT_ELEMS = ELEMS_PER_BEAT;
  localparam int unsigned SKID_DEPTH = 4;
  localparam int unsigned SKID_COUNT_W = $clog2(SKID_DEPTH + 1);

  // store request
  logic store_buf_r;
  logic [BEAT_W-1:0] store_total_r;
  logic store_bitrev_r;
  logic [LOG_N_W-1:0] store_rows_r;
  logic [LOG_ONCHIP-1:0] store_spad_base_r;

  // read position
  logic [BEAT_W-1:0] read_beat_r;
  logic [LOG_ONCHIP-1:0] read_row_r;
  logic [TILE_LOG_W-2:0] read_column_r;
  logic [LOG_ONCHIP-1:0] read_row_nxt;
  logic [TILE_LOG_W-2:0] read_column_nxt;
  logic [1:0][LOG_ONCHIP-1:0] read_addr_r;
  logic read_issue;
  logic read_all;

  // reads in flight and skid buffer
  logic [SPAD_RD_LATENCY-1:0] read_pipe_valid_r;
  logic [SPAD_RD_LATENCY-1:0] read_pipe_last_r;
  logic [SKID_COUNT_W-1:0] occupancy_r;
  logic read_done_r;
  logic skid_push;
  logic skid_empty;
  logic skid_full;

  // store request

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_buf_r       <= 1'b0;
      store_total_r     <= '0;
      store_bitrev_r    <= 1'b0;
      store_rows_r      <= '0;
      store_spad_base_r <= '0;
    end else if (i_accept) begin
      store_buf_r       <= i_st.buf_sel;
      store_total_r     <= BEAT_W'(vector_beats(i_st.log_n));
      store_bitrev_r    <= i_st.bitrev;
      store_rows_r      <= i_st.log_rows;
      store_spad_base_r <= LOG_ONCHIP'(i_st.spad_base);
    end
  end

  // Reads are issued only while the skid buffer has room for every read in flight, because the
  // scratchpad read cannot be held.
  assign read_all = (read_beat_r == store_total_r);
  assign read_issue = i_active && !read_all && (occupancy_r < SKID_COUNT_W'(SKID_DEPTH));

  assign o_sp_rd_valid = read_issue;
  assign o_sp_rd_buf = store_buf_r;
  assign o_sp_rd_addr = read_addr_r;
  assign o_read_all = read_all;

  // The scratchpad addresses of the next beat are registered, so the bank select of the
  // scratchpad starts from a register.
  function automatic logic [1:0][LOG_ONCHIP-1:0] read_addr(
      input logic tile, input logic reversed, input logic [LOG_N_W-1:0] log_rows,
      input logic [LOG_ONCHIP-1:0] spad_base, input logic [BEAT_W-2:0] beat,
      input logic [LOG_ONCHIP-1:0] row, input logic [TILE_LOG_W-2:0] column);
    logic [1:0][LOG_ONCHIP-1:0] addr;
    for (int unsigned e = 0; e < BEAT_ELEMS; e++) begin
      if (tile) begin
        addr[e] = spad_base | LOG_ONCHIP'(row_spad_addr(MAX_LOG_N_LIMIT'(row), log_rows, reversed))
            | LOG_ONCHIP'(column_spad_addr({column, 1'(e)}, log_rows, reversed));
      end else begin
        addr[e] = spad_base | LOG_ONCHIP'({beat, 1'(e)});
      end
    end
    return addr;
  endfunction

  always_comb begin
    read_row_nxt = read_row_r;
    read_column_nxt = read_column_r + 1'b1;
    if (BURST_BEATS_W'(read_column_r) == i_row_beats - 1'b1) begin
      read_row_nxt = read_row_r + 1'b1;
      read_column_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_row_r    <= '0;
      read_column_r <= '0;
      read_addr_r   <= '0;
    end else if (i_accept) begin
      read_row_r <= '0;
      read_column_r <= '0;
      read_addr_r <= read_addr(
          i_st.tile, i_st.bitrev, i_st.log_rows, LOG_ONCHIP'(i_st.spad_base), '0, '0, '0
      );
    end else if (read_issue) begin
      read_row_r <= read_row_nxt;
      read_column_r <= read_column_nxt;
      read_addr_r <= read_addr(
          i_tile,
          store_bitrev_r,
          store_rows_r,
          store_spad_base_r,
          read_beat_r[BEAT_W-2:0] + 1'b1,
          read_row_nxt,
          read_column_nxt
      );
    end
  end

  // reads in flight

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_beat_r       <= '0;
      read_pipe_valid_r <= '0;
      read_pipe_last_r  <= '0;
      occupancy_r       <= '0;
      read_done_r       <= 1'b0;
    end else begin
      if (i_accept) read_beat_r <= '0;
      else if (read_issue) read_beat_r <= read_beat_r + 1'b1;
      read_pipe_valid_r <= {read_pipe_valid_r[SPAD_RD_LATENCY-2:0], read_issue};
      read_pipe_last_r <= {
        read_pipe_last_r[SPAD_RD_LATENCY-2:0], read_beat_r == store_total_r - 1'b1
      };
      occupancy_r <= occupancy_r + SKID_COUNT_W'(read_issue) - SKID_COUNT_W'(i_skid_pop);
      read_done_r <= skid_push && read_pipe_last_r[SPAD_RD_LATENCY-1];
    end
  end

  assign skid_push   = read_pipe_valid_r[SPAD_RD_LATENCY-1];
  assign o_read_done = read_done_r;

  // skid buffer

  bnt_fifo #(
      .WIDTH(BEAT_ELEMS * FIELD_W),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (skid_push),
      .i_data ({i_sp_rd_data[1], i_sp_rd_data[0]}),
      .i_pop  (i_skid_pop),
      .o_data (o_skid_data),
      .o_empty(skid_empty),
      .o_full (skid_full)
  );

  assign o_skid_empty = skid_empty;

  // assertions

  skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_push |-> !skid_full);

  occupancy_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_skid_pop |-> occupancy_r != '0);

  reads_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> read_pipe_valid_r == '0);

endmodule
