module tb_macros_port #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_ren,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata,
    input  logic                     i_wen,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic [        WIDTH-1:0] i_wmask
);

  if (DEPTH == 128) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (i_wmask)
    );
  end else if (DEPTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (i_wmask)
    );
  end else begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_ren),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_wen),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (i_wmask)
    );
  end

endmodule

module tb_macros_shape #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned WIDTH = 64
) (
    input  logic        i_clk,
    input  logic        i_start,
    output logic        o_done,
    output int unsigned o_passed,
    output int unsigned o_failed
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic ren;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic wen;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] wmask;
  logic [WIDTH-1:0] expected[DEPTH];

  tb_macros_port #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_port (
      .i_clk  (i_clk),
      .i_ren  (ren),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_wen  (wen),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_wmask(wmask)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned i = 0; i < WIDTH; i += 32) word = (word << 32) | WIDTH'($urandom);
    return word;
  endfunction

  task automatic check(input string what, input logic [WIDTH-1:0] actual,
                       input logic [WIDTH-1:0] wanted);
    if (actual === wanted) begin
      o_passed++;
    end else begin
      o_failed++;
      $display("macros: %0dx%0d: %s: read %h, expected %h", DEPTH, WIDTH, what, actual, wanted);
    end
  endtask

  task automatic cycle();
    @(posedge i_clk);
    #1;
  endtask

  initial begin
    o_done = 1'b0;
    o_passed = 0;
    o_failed = 0;
    ren = 1'b0;
    wen = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;
    wmask = '1;
    wait (i_start);
    #1;

    // fill every row
    for (int unsigned row = 0; row < DEPTH; row++) begin
      wen = 1'b1;
      waddr = ADDR_W'(row);
      wdata = random_word();
      expected[row] = wdata;
      cycle();
    end
    wen = 1'b0;

    // read back in a random order
    for (int unsigned i = 0; i < 2 * DEPTH; i++) begin
      ren   = 1'b1;
      raddr = ADDR_W'($urandom_range(DEPTH - 1));
      cycle();
      check("read", rdata, expected[raddr]);
    end

    // held while ren_in is low
    ren   = 1'b0;
    raddr = raddr + 1'b1;
    cycle();
    check("hold", rdata, expected[raddr-1'b1]);

    // masked write
    wen = 1'b1;
    waddr = ADDR_W'($urandom_range(DEPTH - 1));
    wdata = random_word();
    wmask = random_word();
    expected[waddr] = (expected[waddr] & ~wmask) | (wdata & wmask);
    cycle();
    wen   = 1'b0;
    wmask = '1;
    ren   = 1'b1;
    raddr = waddr;
    cycle();
    check("masked write", rdata, expected[raddr]);

    // a write beside a read of another address leaves the read data defined
    for (int unsigned i = 0; i < DEPTH; i++) begin
      ren   = 1'b1;
      wen   = 1'b1;
      raddr = ADDR_W'($urandom_range(DEPTH - 1));
      waddr = raddr + ADDR_W'($urandom_range(DEPTH - 1, 1));
      wdata = random_word();
      cycle();
      check("read beside a write", rdata, expected[raddr]);
      expected[waddr] = wdata;
    end

    // a read of the address being written is unknown, and the write still lands
    for (int unsigned i = 0; i < 8; i++) begin
      ren   = 1'b1;
      wen   = 1'b1;
      raddr = ADDR_W'($urandom_range(DEPTH - 1));
      waddr = raddr;
      wdata = random_word();
      cycle();
      check("read of the address written", rdata, 'x);
      expected[waddr] = wdata;
      wen = 1'b0;
      cycle();
      check("read after the collision", rdata, expected[raddr]);
    end

    ren = 1'b0;
    wen = 1'b0;
    o_done = 1'b1;
  end

endmodule

module tb_macros;

  logic clk;
  logic start;
  logic [2:0] done;
  int unsigned passed[3];
  int unsigned failed[3];

  initial clk = 1'b0;
  always #5 clk = !clk;

  tb_macros_shape #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_128x64 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[0]),
      .o_passed(passed[0]),
      .o_failed(failed[0])
  );

  tb_macros_shape #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_64x64 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[1]),
      .o_passed(passed[1]),
      .o_failed(failed[1])
  );

  tb_macros_shape #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_32x46 (
      .i_clk   (clk),
      .i_start (start),
      .o_done  (done[2]),
      .o_passed(passed[2]),
      .o_failed(failed[2])
  );

  initial begin
    start = 1'b0;
    repeat (2) @(posedge clk);
    start = 1'b1;
    fork
      wait (&done);
      begin
        repeat (10000) @(posedge clk);
        $error("macros: watchdog after 10000 cycles");
        $finish;
      end
    join_any
    $display("macros: %0d passed, %0d failed", passed[0] + passed[1] + passed[2],
             failed[0] + failed[1] + failed[2]);
    if (failed[0] + failed[1] + failed[2] != 0) $error("macros: read data differs");
    $finish;
  end

endmodule
