module bnt_spad #(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // compute ports
    input  logic                               i_cmp_buf,
    input  logic [2*LANES-1:0]                 i_crd_valid,
    input  logic [2*LANES-1:0][LOG_ONCHIP-1:0] i_crd_addr,
    output logic [2*LANES-1:0][   FIELD_W-1:0] o_crd_data,
    input  logic [2*LANES-1:0]                 i_cwr_valid,
    input  logic [2*LANES-1:0][LOG_ONCHIP-1:0] i_cwr_addr,
    input  logic [2*LANES-1:0][   FIELD_W-1:0] i_cwr_data,

    // dma ports
    input  logic                       i_dwr_valid,
    input  logic                       i_dwr_buf,
    input  logic [1:0][LOG_ONCHIP-1:0] i_dwr_addr,
    input  logic [1:0][   FIELD_W-1:0] i_dwr_data,
    input  logic                       i_drd_valid,
    input  logic                       i_drd_buf,
    input  logic [1:0][LOG_ONCHIP-1:0] i_drd_addr,
    output logic [1:0][   FIELD_W-1:0] o_drd_data
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned ROW_W = LOG_ONCHIP - BANK_W;
  localparam int unsigned ROWS = 1 << ROW_W;
  localparam int unsigned CMP_PORTS = 2 * LANES;
  localparam int unsigned DMA_PORTS = 2;
  localparam int unsigned GROUPS = (LOG_ONCHIP + BANK_W - 1) / BANK_W;

  function automatic logic [BANK_W-1:0] bank_of(input logic [LOG_ONCHIP-1:0] addr);
    logic [GROUPS*BANK_W-1:0] padded;
    logic [BANK_W-1:0] bank;
    padded = '0;
    padded[LOG_ONCHIP-1:0] = addr;
    bank = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      bank ^= padded[group*BANK_W+:BANK_W];
    end
    return bank;
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [LOG_ONCHIP-1:0] addr);
    return ROW_W'(addr >> BANK_W);
  endfunction

  // port banks
  logic [CMP_PORTS-1:0][BANK_W-1:0] crd_bank;
  logic [CMP_PORTS-1:0][BANK_W-1:0] cwr_bank;
  logic [DMA_PORTS-1:0][BANK_W-1:0] drd_bank;
  logic [DMA_PORTS-1:0][BANK_W-1:0] dwr_bank;

  always_comb begin
    for (int unsigned port = 0; port < CMP_PORTS; port++) begin
      crd_bank[port] = bank_of(i_crd_addr[port]);
      cwr_bank[port] = bank_of(i_cwr_addr[port]);
    end
    for (int unsigned port = 0; port < DMA_PORTS; port++) begin
      drd_bank[port] = bank_of(i_drd_addr[port]);
      dwr_bank[port] = bank_of(i_dwr_addr[port]);
    end
  end

  // bank request crossbars
  // Requests are ORed into each bank without a priority because at most one port hits a bank.
  logic [BUFFERS-1:0][BANKS-1:0] bank_re;
  logic [BUFFERS-1:0][BANKS-1:0][ROW_W-1:0] bank_raddr;
  logic [BUFFERS-1:0][BANKS-1:0] bank_we;
  logic [BUFFERS-1:0][BANKS-1:0][ROW_W-1:0] bank_waddr;
  logic [BUFFERS-1:0][BANKS-1:0][FIELD_W-1:0] bank_wdata;
  logic [BUFFERS-1:0][BANKS-1:0][FIELD_W-1:0] bank_rdata;

  always_comb begin
    bank_re = '0;
    bank_raddr = '0;
    bank_we = '0;
    bank_waddr = '0;
    bank_wdata = '0;
    for (int unsigned buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned port = 0; port < CMP_PORTS; port++) begin
          if (i_crd_valid[port] && i_cmp_buf == buffer[0] && crd_bank[port] == bank[BANK_W-1:0])
          begin
            bank_re[buffer][bank] = 1'b1;
            bank_raddr[buffer][bank] |= row_of(i_crd_addr[port]);
          end
          if (i_cwr_valid[port] && i_cmp_buf == buffer[0] && cwr_bank[port] == bank[BANK_W-1:0])
          begin
            bank_we[buffer][bank] = 1'b1;
            bank_waddr[buffer][bank] |= row_of(i_cwr_addr[port]);
            bank_wdata[buffer][bank] |= i_cwr_data[port];
          end
        end
        for (int unsigned port = 0; port < DMA_PORTS; port++) begin
          if (i_drd_valid && i_drd_buf == buffer[0] && drd_bank[port] == bank[BANK_W-1:0]) begin
            bank_re[buffer][bank] = 1'b1;
            bank_raddr[buffer][bank] |= row_of(i_drd_addr[port]);
          end
          if (i_dwr_valid && i_dwr_buf == buffer[0] && dwr_bank[port] == bank[BANK_W-1:0]) begin
            bank_we[buffer][bank] = 1'b1;
            bank_waddr[buffer][bank] |= row_of(i_dwr_addr[port]);
            bank_wdata[buffer][bank] |= i_dwr_data[port];
          end
        end
      end
    end
  end

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      bnt_ram_1r1w #(
          .WIDTH(FIELD_W),
          .DEPTH(ROWS)
      ) u_ram (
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

  // read return crossbar
  logic [CMP_PORTS-1:0][BANK_W-1:0] crd_bank_r;
  logic crd_buf_r;
  logic [DMA_PORTS-1:0][BANK_W-1:0] drd_bank_r;
  logic drd_buf_r;

  always_ff @(posedge i_clk) begin
    crd_bank_r <= crd_bank;
    crd_buf_r  <= i_cmp_buf;
    drd_bank_r <= drd_bank;
    drd_buf_r  <= i_drd_buf;
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned port = 0; port < CMP_PORTS; port++) begin
      o_crd_data[port] <= bank_rdata[crd_buf_r][crd_bank_r[port]];
    end
    for (int unsigned port = 0; port < DMA_PORTS; port++) begin
      o_drd_data[port] <= bank_rdata[drd_buf_r][drd_bank_r[port]];
    end
  end

  // port conflicts
  function automatic logic banks_distinct(input logic [CMP_PORTS-1:0] valid,
                                          input logic [CMP_PORTS-1:0][BANK_W-1:0] bank);
    logic distinct;
    distinct = 1'b1;
    for (int unsigned first = 0; first < CMP_PORTS; first++) begin
      for (int unsigned second = first + 1; second < CMP_PORTS; second++) begin
        if (valid[first] && valid[second] && bank[first] == bank[second]) distinct = 1'b0;
      end
    end
    return distinct;
  endfunction

  logic cmp_reads;
  logic cmp_writes;

  assign cmp_reads  = |i_crd_valid;
  assign cmp_writes = |i_cwr_valid;

  a_crd_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) banks_distinct(i_crd_valid, crd_bank));
  a_cwr_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) banks_distinct(i_cwr_valid, cwr_bank));
  a_drd_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drd_valid |-> drd_bank[0] != drd_bank[1]);
  a_dwr_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dwr_valid |-> dwr_bank[0] != dwr_bank[1]);
  a_read_side_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cmp_reads && i_drd_valid && i_drd_buf == i_cmp_buf));
  a_write_side_shared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(cmp_writes && i_dwr_valid && i_dwr_buf == i_cmp_buf));

endmodule
