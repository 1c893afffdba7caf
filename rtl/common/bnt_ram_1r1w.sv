module bnt_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned MACRO_MIN_BITS = 4096;

  // simulation maps to the macro models when BNT_RAM_MACROS is defined
`ifdef SYNTHESIS
  localparam bit MAP_MACROS = 1'b1;
`elsif BNT_RAM_MACROS
  localparam bit MAP_MACROS = 1'b1;
`else
  localparam bit MAP_MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MAP_MACROS && WIDTH * DEPTH > MACRO_MIN_BITS;

  // register-file macro shape, the deepest one that the array fills
  localparam int unsigned MACRO_DEPTH = DEPTH >= 128 ? 128 : DEPTH >= 64 ? 64 : 32;
  localparam int unsigned MACRO_WIDTH = MACRO_DEPTH == 32 ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;

  if (USE_MACRO) begin : g_macro
    logic [ROWS-1:0][COLUMNS*MACRO_WIDTH-1:0] row_rdata;
    logic [COLUMNS*MACRO_WIDTH-1:0] wdata_wide;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] read_row;

    assign wdata_wide = (COLUMNS * MACRO_WIDTH)'(i_wdata);

    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] read_row_r;

      assign write_row = i_waddr[ADDR_W-1:MACRO_ADDR_W];
      assign read_row  = i_raddr[ADDR_W-1:MACRO_ADDR_W];

      always_ff @(posedge i_clk) begin
        if (i_re) read_row_r <= read_row;
      end

      assign o_rdata = row_rdata[read_row_r][WIDTH-1:0];
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
      assign o_rdata   = row_rdata[0][WIDTH-1:0];
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = i_we && write_row == ROW_W'(row);
      assign row_re = i_re && read_row == ROW_W'(row);

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_we),
              .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else if (MACRO_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (i_raddr[MACRO_ADDR_W-1:0]),
              .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_we),
              .waddr_in (i_waddr[MACRO_ADDR_W-1:0]),
              .wdata_in (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .raddr_in (MACRO_ADDR_W'(i_raddr)),
              .rdata_out(row_rdata[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (row_we),
              .waddr_in (MACRO_ADDR_W'(i_waddr)),
              .wdata_in (wdata_wide[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) mem[i_waddr] <= i_wdata;
    end

    always_ff @(posedge i_clk) begin
      if (i_re) o_rdata <= mem[i_raddr];
    end
  end

  // a read and a write of one address in one cycle is left undefined, as in the macros
  a_no_read_during_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_we && i_re && i_waddr == i_raddr));

endmodule
