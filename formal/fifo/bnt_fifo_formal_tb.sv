module bnt_fifo_formal_tb;

  parameter int unsigned WIDTH = 8;
  parameter int unsigned DEPTH = 4;
  parameter int unsigned CYCLES = 20000;

  localparam int unsigned PHASE_CYCLES = 200;

  logic clk = 1'b0;
  logic push_req;
  logic pop_req;
  logic [WIDTH-1:0] data;
  logic mark;
  logic rst_n;
  logic ok_order;
  logic ok_flags;
  logic ok_count;
  logic ok_state;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned tracked;
  int unsigned full_cycles;

  always #5 clk = !clk;

  bnt_fifo_formal #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_harness (
      .i_clk     (clk),
      .i_push_req(push_req),
      .i_pop_req (pop_req),
      .i_data    (data),
      .i_mark    (mark),
      .o_rst_n   (rst_n),
      .o_ok_order(ok_order),
      .o_ok_flags(ok_flags),
      .o_ok_count(ok_count),
      .o_ok_state(ok_state)
  );

  // rates change every phase so that the queue fills and drains
  initial begin
    push_req = 1'b0;
    pop_req = 1'b0;
    data = '0;
    mark = 1'b0;
    tracked = 0;
    full_cycles = 0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        push_percent = $urandom_range(10, 90);
        pop_percent  = $urandom_range(10, 90);
      end
      @(negedge clk);
      push_req = ($urandom_range(99, 0) < push_percent);
      pop_req = ($urandom_range(99, 0) < pop_percent);
      data = WIDTH'($urandom);
      mark = ($urandom_range(3, 0) == 0);
    end
    @(negedge clk);
    if (tracked == 0 || full_cycles == 0) begin
      $error("fifo: no tracked entry left the queue or the queue never filled");
    end
    $display("fifo: %0d tracked entries checked, %0d cycles full", tracked, full_cycles);
    $finish;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.track_leave) tracked <= tracked + 1;
      if (u_harness.full) full_cycles <= full_cycles + 1;
      if (!(ok_order && ok_flags && ok_count && ok_state)) $error("fifo: harness flag low");
    end
  end

endmodule
