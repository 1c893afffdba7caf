module tb_twiddle_model
  import bnt_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOG_ONCHIP = 6,
    parameter int unsigned FIELD_W = 16
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic [LANES-1:0]                 i_rd_valid,
    input  logic                             i_rd_buf,
    input  logic [LANES-1:0][LOG_ONCHIP-1:0] i_rd_addr,
    output logic [LANES-1:0][   FIELD_W-1:0] o_rd_data
);

  localparam int unsigned ENTRIES = 1 << LOG_ONCHIP;

  logic [FIELD_W-1:0] table_r[2][ENTRIES];
  logic [TW_RD_LATENCY-1:0][LANES-1:0][FIELD_W-1:0] data_r;

  task automatic write_entry(input logic buffer, input int unsigned entry,
                             input logic [FIELD_W-1:0] value);
    table_r[buffer][entry] = value;
  endtask

  // lanes without a read return unknown data, so a missed broadcast shows
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      data_r[0][lane] <= i_rd_valid[lane] ? table_r[i_rd_buf][i_rd_addr[lane]] : 'x;
    end
    for (int stage = 1; stage < TW_RD_LATENCY; stage++) data_r[stage] <= data_r[stage-1];
  end

  assign o_rd_data = data_r[TW_RD_LATENCY-1];

  function automatic logic [1:0] bank_of(input logic [LOG_ONCHIP-1:0] entry);
    return {entry[2] ^ entry[1], entry[2] ^ entry[0]};
  endfunction

  logic [LANES-1:0][1:0] bank;
  logic banks_distinct;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) bank[lane] = bank_of(i_rd_addr[lane]);
    banks_distinct = 1'b1;
    for (int first = 0; first < LANES; first++) begin
      for (int second = first + 1; second < LANES; second++) begin
        if (i_rd_valid[first] && i_rd_valid[second] && bank[first] == bank[second]) begin
          banks_distinct = 1'b0;
        end
      end
    end
  end

  a_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) banks_distinct);

endmodule
