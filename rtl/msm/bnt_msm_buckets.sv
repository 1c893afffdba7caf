module bnt_msm_buckets
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 384,
    parameter logic [MSM_MAX_W-1:0] MODULUS = BLS_BASE_Q,
    parameter int unsigned WINDOW_BITS = 10,
    parameter int unsigned WINDOWS_PER_PASS = 4,
    localparam int unsigned POINT_W = 3 * FIELD_W,
    localparam int unsigned ADDR_W = PASS_WINDOW_W + WINDOW_BITS - 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input  logic               i_rd_valid,
    input  logic [ ADDR_W-1:0] i_rd_addr,
    output logic               o_rd_valid,
    output logic [POINT_W-1:0] o_rd_point,

    input logic               i_wr_valid,
    input logic [ ADDR_W-1:0] i_wr_addr,
    input logic [POINT_W-1:0] i_wr_point
);

  localparam int unsigned BUCKETS = msm_buckets(WINDOW_BITS);
  localparam int unsigned ENTRIES = WINDOWS_PER_PASS * BUCKETS;
  localparam int unsigned RAM_ADDR_W = $clog2(ENTRIES);
  localparam logic [FIELD_W-1:0] R_MOD = FIELD_W'(msm_r_mod(MODULUS, FIELD_W));
  localparam logic [POINT_W-1:0] IDENTITY = {{FIELD_W{1'b0}}, R_MOD, {FIELD_W{1'b0}}};

  if (WINDOWS_PER_PASS < 1 || WINDOWS_PER_PASS > WINDOWS_PER_PASS_MAX) begin : g_windows_check
    $error("WINDOWS_PER_PASS %0d is outside 1 to %0d", WINDOWS_PER_PASS, WINDOWS_PER_PASS_MAX);
  end

  // A bucket address is {window, bucket}, so window k starts at k * BUCKETS and the first
  // K * BUCKETS addresses hold every bucket of the pass.
  logic [ENTRIES-1:0] empty_r;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic [POINT_W-1:0] ram_rdata;
  logic [BUCKET_RD_LATENCY-1:0] valid_r;
  logic empty_read_r;
  logic [POINT_W-1:0] point_r;

  assign ram_rd_addr = RAM_ADDR_W'(i_rd_addr);
  assign ram_wr_addr = RAM_ADDR_W'(i_wr_addr);

  // empty bitmap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      empty_r <= '1;
    end else if (i_clear) begin
      empty_r <= '1;
    end else if (i_wr_valid) begin
      empty_r[ram_wr_addr] <= 1'b0;
    end
  end

  bnt_ram_1r1w #(
      .WIDTH(POINT_W),
      .DEPTH(ENTRIES)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_wr_valid),
      .i_waddr(ram_wr_addr),
      .i_wdata(i_wr_point),
      .i_re   (i_rd_valid),
      .i_raddr(ram_rd_addr),
      .o_rdata(ram_rdata)
  );

  // read pipeline, the empty bit sampled with the read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[BUCKET_RD_LATENCY-2:0], i_rd_valid};
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) empty_read_r <= empty_r[ram_rd_addr];
    if (valid_r[0]) point_r <= empty_read_r ? IDENTITY : ram_rdata;
  end

  assign o_rd_valid = valid_r[BUCKET_RD_LATENCY-1];
  assign o_rd_point = point_r;

`ifndef SYNTHESIS
  if (BUCKET_RD_LATENCY != 2) begin : g_latency_check
    $error("bnt_msm_buckets has a read latency of 2, BUCKET_RD_LATENCY is %0d", BUCKET_RD_LATENCY);
  end

  a_read_write_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_rd_valid && i_wr_valid && i_rd_addr == i_wr_addr))
  else $error("bucket %0h read and written in one cycle", i_rd_addr);

  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> 32'(i_rd_addr) < ENTRIES)
  else $error("bucket read at %0h, beyond %0d buckets", i_rd_addr, ENTRIES);

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> 32'(i_wr_addr) < ENTRIES)
  else $error("bucket write at %0h, beyond %0d buckets", i_wr_addr, ENTRIES);

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !i_wr_valid)
  else $error("bucket write in the cycle of a clear");
`endif

endmodule
