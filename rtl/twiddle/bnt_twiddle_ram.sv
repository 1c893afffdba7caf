module bnt_twiddle_ram #(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // lane reads
    input  logic [LANES-1:0]                 i_rd_valid,
    input  logic                             i_rd_buf,
    input  logic [LANES-1:0][LOG_ONCHIP-1:0] i_rd_addr,
    output logic [LANES-1:0][   FIELD_W-1:0] o_rd_data,

    // dma writes
    input logic                       i_dwr_valid,
    input logic                       i_dwr_buf,
    input logic [1:0][LOG_ONCHIP-1:0] i_dwr_addr,
    input logic [1:0][   FIELD_W-1:0] i_dwr_data,

    // table build
    input  logic                  i_brd_valid,
    input  logic                  i_brd_buf,
    input  logic [LOG_ONCHIP-1:0] i_brd_addr,
    output logic [   FIELD_W-1:0] o_brd_data,
    input  logic                  i_bwr_valid,
    input  logic                  i_bwr_buf,
    input  logic [LOG_ONCHIP-1:0] i_bwr_addr,
    input  logic [   FIELD_W-1:0] i_bwr_data
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned ROW_W = LOG_ONCHIP - BANK_W;
  localparam int unsigned DEPTH = 1 << ROW_W;

  // bank from the low three entry bits, row from the rest
  function automatic logic [BANK_W-1:0] bank_of(input logic [2:0] low);
    return {low[2] ^ low[1], low[2] ^ low[0]};
  endfunction

  logic [BUFFERS-1:0][BANKS-1:0] bank_we;
  logic [BUFFERS-1:0][BANKS-1:0][ROW_W-1:0] bank_waddr;
  logic [BUFFERS-1:0][BANKS-1:0][FIELD_W-1:0] bank_wdata;
  logic [BUFFERS-1:0][BANKS-1:0] bank_re;
  logic [BUFFERS-1:0][BANKS-1:0][ROW_W-1:0] bank_raddr;
  logic [BUFFERS-1:0][BANKS-1:0][FIELD_W-1:0] bank_rdata;

  logic [LANES-1:0][BANK_W-1:0] rd_bank;
  logic [LANES-1:0][BANK_W-1:0] rd_bank_r;
  logic rd_buf_r;
  logic [1:0][BANK_W-1:0] dwr_bank;
  logic [BANK_W-1:0] brd_bank;
  logic [BANK_W-1:0] brd_bank_r;
  logic brd_buf_r;
  logic [BANK_W-1:0] bwr_bank;
  logic [LANES-1:0][FIELD_W-1:0] rd_data_nxt;
  logic [FIELD_W-1:0] brd_data_nxt;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) rd_bank[lane] = bank_of(i_rd_addr[lane][2:0]);
    for (int unsigned port = 0; port < 2; port++) dwr_bank[port] = bank_of(i_dwr_addr[port][2:0]);
    brd_bank = bank_of(i_brd_addr[2:0]);
    bwr_bank = bank_of(i_bwr_addr[2:0]);
  end

  // write steering
  always_comb begin
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (i_bwr_valid && i_bwr_buf == buffer[0] && bwr_bank == bank[BANK_W-1:0]) begin
          bank_we[buffer][bank] = 1'b1;
          bank_waddr[buffer][bank] = i_bwr_addr[LOG_ONCHIP-1:BANK_W];
          bank_wdata[buffer][bank] = i_bwr_data;
        end else begin
          for (int unsigned port = 0; port < 2; port++) begin
            if (i_dwr_valid && i_dwr_buf == buffer[0] && dwr_bank[port] == bank[BANK_W-1:0]) begin
              bank_we[buffer][bank] = 1'b1;
              bank_waddr[buffer][bank] = i_dwr_addr[port][LOG_ONCHIP-1:BANK_W];
              bank_wdata[buffer][bank] = i_dwr_data[port];
            end
          end
        end
      end
    end
  end

  // Read steering. Lanes that name one entry share a bank and its single read.
  always_comb begin
    bank_re = '0;
    bank_raddr = '0;
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (i_brd_valid && i_brd_buf == buffer[0] && brd_bank == bank[BANK_W-1:0]) begin
          bank_re[buffer][bank] = 1'b1;
          bank_raddr[buffer][bank] = i_brd_addr[LOG_ONCHIP-1:BANK_W];
        end else begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (i_rd_valid[lane] && i_rd_buf == buffer[0] && rd_bank[lane] == bank[BANK_W-1:0])
            begin
              bank_re[buffer][bank] = 1'b1;
              bank_raddr[buffer][bank] = i_rd_addr[lane][LOG_ONCHIP-1:BANK_W];
            end
          end
        end
      end
    end
  end

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      bnt_ram_1r1w #(
          .WIDTH(FIELD_W),
          .DEPTH(DEPTH)
      ) u_bank (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_we   (bank_we[buffer][bank]),
          .i_waddr(bank_waddr[buffer][bank]),
          .i_wdata(bank_wdata[buffer][bank]),
          .i_re   (bank_re[buffer][bank]),
          .i_raddr(bank_raddr[buffer][bank]),
          .o_rdata(bank_rdata[buffer][bank])
      );
    end
  end

  // read data select
  always_ff @(posedge i_clk) begin
    rd_bank_r  <= rd_bank;
    rd_buf_r   <= i_rd_buf;
    brd_bank_r <= brd_bank;
    brd_buf_r  <= i_brd_buf;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      rd_data_nxt[lane] = bank_rdata[rd_buf_r][rd_bank_r[lane]];
    end
    brd_data_nxt = bank_rdata[brd_buf_r][brd_bank_r];
  end

  always_ff @(posedge i_clk) begin
    o_rd_data  <= rd_data_nxt;
    o_brd_data <= brd_data_nxt;
  end

`ifndef SYNTHESIS
  // lanes in one bank must name one entry
  for (genvar first = 0; first < LANES; first++) begin : g_lane_pair
    for (genvar second = first + 1; second < LANES; second++) begin : g_other
      a_lane_bank_conflict :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_rd_valid[first] && i_rd_valid[second] && rd_bank[first] == rd_bank[second]
          |-> i_rd_addr[first] == i_rd_addr[second])
      else
        $error(
            "lanes %0d and %0d read entries %0d and %0d in one bank",
            first,
            second,
            i_rd_addr[first],
            i_rd_addr[second]
        );
    end
  end

  a_build_read_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_brd_valid && |i_rd_valid |-> i_brd_buf != i_rd_buf)
  else $error("lane read in buffer %0d while its table is built", i_rd_buf);

  a_dma_write_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dwr_valid |-> dwr_bank[0] != dwr_bank[1])
  else $error("dma write of entries %0d and %0d in one bank", i_dwr_addr[0], i_dwr_addr[1]);

  a_write_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bwr_valid && i_dwr_valid |-> i_bwr_buf != i_dwr_buf)
  else $error("table build and dma write in buffer %0d", i_bwr_buf);
`endif

endmodule
