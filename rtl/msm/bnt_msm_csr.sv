module bnt_msm_csr
  import bnt_pkg::*;
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = 384,
    parameter int unsigned CURVE_B = BLS_CURVE_B,
    parameter int unsigned SCALAR_BITS = 255,
    parameter int unsigned WINDOW_BITS = 10,
    parameter int unsigned WINDOWS_PER_PASS = 4,
    parameter int unsigned REDUCE_SEGMENTS = 16,
    parameter int unsigned WINDOWS = 26
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    // bits 1:0 of the byte address are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] i_paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [APB_DATA_W-1:0] i_pwdata,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    output logic                  o_enable,
    output logic                  o_abort,
    output logic [AXI_ADDR_W-1:0] o_ring_base,
    output logic [RING_IDX_W-1:0] o_ring_size,
    output logic [RING_IDX_W-1:0] o_ring_head,
    output logic                  o_ring_reset,

    input logic [RING_IDX_W-1:0] i_ring_tail,
    input logic                  i_busy,

    input logic                  i_complete_valid,
    input logic [          31:0] i_complete_status,
    input logic [RING_IDX_W-1:0] i_complete_index,
    input logic                  i_complete_irq,
    input logic                  i_complete_axi_error,
    input logic [AXI_ADDR_W-1:0] i_complete_err_addr,

    input logic                  i_qerr_valid,
    input logic                  i_qerr_channel,
    input logic [           1:0] i_qerr_resp,
    input logic [RING_IDX_W-1:0] i_qerr_index,
    input logic [AXI_ADDR_W-1:0] i_qerr_addr,

    input logic i_add,
    input logic i_acc_add,
    input logic i_acc_cycle,
    input logic i_retry,

    input logic i_ar_stall,
    input logic i_r_stall,
    input logic i_aw_stall,
    input logic i_w_stall,
    input logic i_b_stall,

    output logic o_irq
);

  localparam logic [31:0] BLOCK_ID = 32'h424E4D01;
  localparam int unsigned PERF_W = 64;
  localparam int unsigned IRQ_BITS = 3;
  localparam int unsigned IRQ_JOB_DONE = 0;
  localparam int unsigned IRQ_JOB_ERROR = 1;
  localparam int unsigned IRQ_QUEUE_ERROR = 2;
  localparam int unsigned RING_BASE_LSB = 6;
  localparam int unsigned STATUS_CODE_W = 4;
  localparam int unsigned STATUS_CHANNEL_BIT = 4;
  localparam int unsigned STATUS_RESP_LSB = 5;

  // counters, in register order
  typedef enum int unsigned {
    PERF_CYCLES,
    PERF_ADDS,
    PERF_ACC_CYCLES,
    PERF_STALL_AR,
    PERF_STALL_R,
    PERF_STALL_AW,
    PERF_STALL_W,
    PERF_STALL_B,
    PERF_ACC_ADDS,
    PERF_RETRIES,
    PERF_COUNTERS
  } perf_e;

  localparam int unsigned STALL_CHANNELS = 5;

  // register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CAPS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_FIELD = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_SCALAR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_TAIL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_STATUS = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_LAST_INDEX = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_QERR_INFO = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_QERR_ADDR_LO = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_QERR_ADDR_HI = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_PERF_JOBS = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_PERF_CTRL = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_JERR_INFO = 12'h0B0;
  localparam logic [APB_ADDR_W-1:0] REG_JERR_ADDR_LO = 12'h0B4;
  localparam logic [APB_ADDR_W-1:0] REG_JERR_ADDR_HI = 12'h0B8;

  localparam logic [7:0] CAPS_WINDOW_BITS = 8'(WINDOW_BITS);
  localparam logic [7:0] CAPS_WINDOWS_PER_PASS = 8'(WINDOWS_PER_PASS);
  localparam logic [7:0] CAPS_REDUCE_SEGMENTS = 8'(REDUCE_SEGMENTS);
  localparam logic [7:0] CAPS_WINDOWS = 8'(WINDOWS);
  localparam logic [15:0] FIELD_WIDTH = 16'(FIELD_W);
  localparam logic [7:0] FIELD_CURVE_B = 8'(CURVE_B);
  localparam logic [8:0] SCALAR_LENGTH = 9'(SCALAR_BITS);

  logic                      enable_r;
  logic                      enable_nxt;
  logic                      queue_error_r;
  logic                      queue_error_nxt;
  logic [    AXI_ADDR_W-1:0] ring_base_r;
  logic [    AXI_ADDR_W-1:0] ring_base_nxt;
  logic [    RING_IDX_W-1:0] ring_size_r;
  logic [    RING_IDX_W-1:0] ring_size_nxt;
  logic [    RING_IDX_W-1:0] ring_head_r;
  logic [    RING_IDX_W-1:0] ring_head_nxt;
  logic [      IRQ_BITS-1:0] irq_status_r;
  logic [      IRQ_BITS-1:0] irq_status_nxt;
  logic [      IRQ_BITS-1:0] irq_enable_r;
  logic [      IRQ_BITS-1:0] irq_enable_nxt;
  logic [      IRQ_BITS-1:0] irq_set;
  logic                      irq_r;
  logic [              31:0] last_status_r;
  logic [    RING_IDX_W-1:0] last_index_r;
  logic                      qerr_channel_r;
  logic [               1:0] qerr_resp_r;
  logic [    RING_IDX_W-1:0] qerr_index_r;
  logic [    AXI_ADDR_W-1:0] qerr_addr_r;
  logic                      jerr_channel_r;
  logic [               1:0] jerr_resp_r;
  logic [    RING_IDX_W-1:0] jerr_index_r;
  logic [    AXI_ADDR_W-1:0] jerr_addr_r;
  logic [              31:0] perf_jobs_r;
  logic [STALL_CHANNELS-1:0] stall;
  logic [STALL_CHANNELS-1:0] stall_r;
  logic                      retry_r;
  logic [ PERF_COUNTERS-1:0] perf_inc;
  logic [        PERF_W-1:0] perf_value      [PERF_COUNTERS];
  logic                      abort_r;
  logic                      ring_reset_r;

  logic                      access;
  logic                      write;
  logic                      mapped;
  logic [    APB_ADDR_W-1:0] word;
  logic [    APB_DATA_W-1:0] read_data;
  logic [    APB_DATA_W-1:0] read_data_r;
  logic                      read_mapped_r;
  logic                      ring_cfg_ok;
  logic                      write_ctrl;
  logic                      write_abort;
  logic                      write_size;
  logic                      perf_clear;

  // apb decode
  assign access = i_psel && i_penable;
  assign write  = access && i_pwrite && mapped;
  assign word   = {i_paddr[APB_ADDR_W-1:2], 2'b00};

  // the 64-bit counters sit in pairs from 0x060 (cycles, adds), 0x078 (accumulation cycles),
  // 0x080 (stalls, accumulations) and 0x0c0 (retries)
  always_comb begin
    mapped = 1'b1;
    read_data = '0;
    case (word)
      REG_ID: read_data = BLOCK_ID;
      REG_CAPS:
      read_data = {CAPS_WINDOWS, CAPS_REDUCE_SEGMENTS, CAPS_WINDOWS_PER_PASS, CAPS_WINDOW_BITS};
      REG_FIELD: read_data = {8'd0, FIELD_CURVE_B, FIELD_WIDTH};
      REG_SCALAR: read_data = {23'd0, SCALAR_LENGTH};
      REG_CTRL: read_data = {31'd0, enable_r};
      REG_STATUS: read_data = {30'd0, queue_error_r, i_busy};
      REG_RING_BASE_LO: read_data = {ring_base_r[31:RING_BASE_LSB], 6'd0};
      REG_RING_BASE_HI: read_data = ring_base_r[63:32];
      REG_RING_SIZE: read_data = {16'd0, ring_size_r};
      REG_RING_HEAD: read_data = {16'd0, ring_head_r};
      REG_RING_TAIL: read_data = {16'd0, i_ring_tail};
      REG_IRQ_STATUS: read_data = {29'd0, irq_status_r};
      REG_IRQ_ENABLE: read_data = {29'd0, irq_enable_r};
      REG_LAST_STATUS: read_data = last_status_r;
      REG_LAST_INDEX: read_data = {16'd0, last_index_r};
      REG_QERR_INFO: read_data = {qerr_index_r, 13'd0, qerr_resp_r, qerr_channel_r};
      REG_QERR_ADDR_LO: read_data = qerr_addr_r[31:0];
      REG_QERR_ADDR_HI: read_data = qerr_addr_r[63:32];
      REG_PERF_JOBS: read_data = perf_jobs_r;
      REG_PERF_CTRL: read_data = '0;
      REG_JERR_INFO: read_data = {jerr_index_r, 13'd0, jerr_resp_r, jerr_channel_r};
      REG_JERR_ADDR_LO: read_data = jerr_addr_r[31:0];
      REG_JERR_ADDR_HI: read_data = jerr_addr_r[63:32];
      12'h060, 12'h064: read_data = perf_half(perf_value[PERF_CYCLES], word[2]);
      12'h068, 12'h06C: read_data = perf_half(perf_value[PERF_ADDS], word[2]);
      12'h078, 12'h07C: read_data = perf_half(perf_value[PERF_ACC_CYCLES], word[2]);
      12'h080, 12'h084: read_data = perf_half(perf_value[PERF_STALL_AR], word[2]);
      12'h088, 12'h08C: read_data = perf_half(perf_value[PERF_STALL_R], word[2]);
      12'h090, 12'h094: read_data = perf_half(perf_value[PERF_STALL_AW], word[2]);
      12'h098, 12'h09C: read_data = perf_half(perf_value[PERF_STALL_W], word[2]);
      12'h0A0, 12'h0A4: read_data = perf_half(perf_value[PERF_STALL_B], word[2]);
      12'h0A8, 12'h0AC: read_data = perf_half(perf_value[PERF_ACC_ADDS], word[2]);
      12'h0C0, 12'h0C4: read_data = perf_half(perf_value[PERF_RETRIES], word[2]);
      default: mapped = 1'b0;
    endcase
  end

  function automatic logic [APB_DATA_W-1:0] perf_half(input logic [PERF_W-1:0] value,
                                                      input logic high);
    return high ? value[63:32] : value[31:0];
  endfunction

  // The read data is taken in the setup phase, whose address the access phase keeps, so that
  // the register select is off the path from the ports back to the ports.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_data_r   <= '0;
      read_mapped_r <= 1'b1;
    end else if (i_psel && !i_penable) begin
      read_data_r   <= read_data;
      read_mapped_r <= mapped;
    end
  end

  assign o_prdata = (access && !i_pwrite && read_mapped_r) ? read_data_r : '0;
  assign o_pready = i_rst_n;
  assign o_pslverr = access && !read_mapped_r;

  // control and ring
  assign ring_cfg_ok = !enable_r && !i_busy;
  assign write_ctrl = write && word == REG_CTRL;
  assign write_abort = write_ctrl && i_pwdata[1];
  assign write_size = write && word == REG_RING_SIZE && ring_cfg_ok;
  assign perf_clear = write && word == REG_PERF_CTRL && i_pwdata[0];

  always_comb begin
    enable_nxt = enable_r;
    queue_error_nxt = queue_error_r;
    if (write_ctrl) begin
      enable_nxt = i_pwdata[0];
      if (i_pwdata[0]) queue_error_nxt = 1'b0;
    end
    if (write_abort || i_qerr_valid) enable_nxt = 1'b0;
    if (i_qerr_valid) queue_error_nxt = 1'b1;
  end

  always_comb begin
    ring_base_nxt = ring_base_r;
    ring_size_nxt = ring_size_r;
    ring_head_nxt = ring_head_r;
    if (write && ring_cfg_ok && word == REG_RING_BASE_LO) begin
      ring_base_nxt[31:0] = {i_pwdata[31:RING_BASE_LSB], 6'd0};
    end
    if (write && ring_cfg_ok && word == REG_RING_BASE_HI) ring_base_nxt[63:32] = i_pwdata;
    if (write && word == REG_RING_HEAD && i_pwdata[RING_IDX_W-1:0] < ring_size_r) begin
      ring_head_nxt = i_pwdata[RING_IDX_W-1:0];
    end
    if (write_size) begin
      ring_size_nxt = i_pwdata[RING_IDX_W-1:0];
      ring_head_nxt = '0;
    end
  end

  // interrupt status, set wins over clear
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_JOB_DONE] = i_complete_valid && i_complete_irq &&
        i_complete_status[STATUS_CODE_W-1:0] == ST_DONE;
    irq_set[IRQ_JOB_ERROR] = i_complete_valid && i_complete_status[STATUS_CODE_W-1:0] != ST_DONE;
    irq_set[IRQ_QUEUE_ERROR] = i_qerr_valid;

    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    if (write && word == REG_IRQ_STATUS) irq_status_nxt = irq_status_r & ~i_pwdata[IRQ_BITS-1:0];
    if (write && word == REG_IRQ_ENABLE) irq_enable_nxt = i_pwdata[IRQ_BITS-1:0];
    irq_status_nxt = irq_status_nxt | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      queue_error_r <= 1'b0;
      ring_base_r <= '0;
      ring_size_r <= '0;
      ring_head_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      abort_r <= 1'b0;
      ring_reset_r <= 1'b0;
    end else begin
      enable_r <= enable_nxt;
      queue_error_r <= queue_error_nxt;
      ring_base_r <= ring_base_nxt;
      ring_size_r <= ring_size_nxt;
      ring_head_r <= ring_head_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      abort_r <= write_abort;
      ring_reset_r <= write_size;
    end
  end

  // completion, job error and queue error records
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_status_r <= '0;
      last_index_r <= '0;
      jerr_channel_r <= 1'b0;
      jerr_resp_r <= '0;
      jerr_index_r <= '0;
      jerr_addr_r <= '0;
      qerr_channel_r <= 1'b0;
      qerr_resp_r <= '0;
      qerr_index_r <= '0;
      qerr_addr_r <= '0;
    end else begin
      if (i_complete_valid) begin
        last_status_r <= i_complete_status;
        last_index_r  <= i_complete_index;
      end
      if (i_complete_valid && i_complete_axi_error) begin
        jerr_channel_r <= i_complete_status[STATUS_CHANNEL_BIT];
        jerr_resp_r <= i_complete_status[STATUS_RESP_LSB+:2];
        jerr_index_r <= i_complete_index;
        jerr_addr_r <= i_complete_err_addr;
      end
      if (i_qerr_valid) begin
        qerr_channel_r <= i_qerr_channel;
        qerr_resp_r <= i_qerr_resp;
        qerr_index_r <= i_qerr_index;
        qerr_addr_r <= i_qerr_addr;
      end
    end
  end

  // performance counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || perf_clear) begin
      perf_jobs_r <= '0;
    end else begin
      perf_jobs_r <= perf_jobs_r + 32'(i_complete_valid);
    end
  end

  assign stall = {i_b_stall, i_w_stall, i_aw_stall, i_r_stall, i_ar_stall};

  // Register the stall flags and the retry flag to keep the ready inputs and the scheduler's
  // bucket lookup away from the counter adders. A clear also zeroes them, which drops a stall
  // or a retry in the clear cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || perf_clear) begin
      stall_r <= '0;
      retry_r <= 1'b0;
    end else begin
      stall_r <= stall;
      retry_r <= i_retry;
    end
  end

  always_comb begin
    perf_inc = '0;
    perf_inc[PERF_CYCLES] = i_busy;
    perf_inc[PERF_ADDS] = i_add;
    perf_inc[PERF_ACC_CYCLES] = i_acc_cycle;
    perf_inc[PERF_STALL_AR+:STALL_CHANNELS] = stall_r;
    perf_inc[PERF_ACC_ADDS] = i_acc_add;
    perf_inc[PERF_RETRIES] = retry_r;
  end

  for (genvar counter = 0; counter < PERF_COUNTERS; counter++) begin : g_perf
    bnt_perf_counter #(
        .INC_W(1)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(perf_clear),
        .i_inc  (perf_inc[counter]),
        .o_value(perf_value[counter])
    );
  end

  assign o_enable = enable_r;
  assign o_abort = abort_r;
  assign o_ring_base = ring_base_r;
  assign o_ring_size = ring_size_r;
  assign o_ring_head = ring_head_r;
  assign o_ring_reset = ring_reset_r;
  assign o_irq = irq_r && i_rst_n;

`ifndef SYNTHESIS
  a_acc_add_is_add :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_acc_add |-> i_add);

  a_abort_clears_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_abort |-> !o_enable);

  a_queue_error_clears_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_qerr_valid) |-> !o_enable);

  a_irq_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));

  a_head_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_size_r != 0 |-> ring_head_r < ring_size_r);

  a_ring_reset_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ring_reset |-> !o_enable);

  a_access_after_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |-> $past(
      i_psel && !i_penable
  ) && $stable(
      i_paddr
  ));

  a_error_only_on_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> access);
`endif

endmodule
