module bnt_apb_master
  import bnt_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pready,
    input  logic                  i_pslverr
);

  int unsigned protocol_errors = 0;

  // requested bus state, set by the tasks
  logic psel_nxt = 1'b0;
  logic penable_nxt = 1'b0;
  logic pwrite_nxt = 1'b0;
  logic [APB_ADDR_W-1:0] paddr_nxt = '0;
  logic [APB_DATA_W-1:0] pwdata_nxt = '0;

  // Drive on the falling edge from one place. Non-blocking writes from several task call sites
  // in one time step were seen to commit out of order in one simulator.
  always @(negedge i_clk) begin
    o_psel = psel_nxt;
    o_penable = penable_nxt;
    o_pwrite = pwrite_nxt;
    o_paddr = paddr_nxt;
    o_pwdata = pwdata_nxt;
  end

  // Called just after a rising edge, so the setup phase is sampled at the next edge. A caller
  // that releases reset at the same edge therefore starts in the first cycle after reset.
  task automatic access (input logic write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output logic slverr);
    psel_nxt = 1'b1;
    penable_nxt = 1'b0;
    pwrite_nxt = write;
    paddr_nxt = addr;
    pwdata_nxt = wdata;
    @(posedge i_clk);

    penable_nxt = 1'b1;
    do @(posedge i_clk); while (!i_pready);
    rdata = i_prdata;
    slverr = i_pslverr;

    psel_nxt = 1'b0;
    penable_nxt = 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                       output logic slverr);
    logic [APB_DATA_W-1:0] unused;
    access (1'b1, addr, data, unused, slverr);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                      output logic slverr);
    access (1'b0, addr, '0, data, slverr);
  endtask

  a_no_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !i_pready)
  else begin
    protocol_errors++;
    $error("apb: PREADY high during reset");
  end

  a_no_wait_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable |-> i_pready)
  else begin
    protocol_errors++;
    $error("apb: wait state on access to %h", $sampled(o_paddr));
  end

  a_known_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_psel && o_penable && !o_pwrite && i_pready |-> !$isunknown(
      {i_prdata, i_pslverr}
  ))
  else begin
    protocol_errors++;
    $error("apb: unknown read data from %h", $sampled(o_paddr));
  end

endmodule
