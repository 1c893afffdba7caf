module bnt_regfile_model #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     i_rclk,
    input  logic                     i_wclk,
    input  logic                     i_ren,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_wen,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [        WIDTH-1:0] i_wmask
);

  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_wclk) begin
    if (i_wen) mem[i_waddr] <= (mem[i_waddr] & ~i_wmask) | (i_wdata & i_wmask);
  end

  // Read data holds while i_ren is low. A read of the address written in the same cycle
  // returns unknown data, because the macro leaves it undefined.
  always_ff @(posedge i_rclk) begin
    if (i_ren) begin
      if (i_wen && i_raddr == i_waddr) o_rdata <= 'x;
      else o_rdata <= mem[i_raddr];
    end
  end

endmodule
