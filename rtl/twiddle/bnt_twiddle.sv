module bnt_twiddle
  import bnt_pkg::*;
  import bnt_twiddle_pkg::*;
#(
    parameter int unsigned LANES = 4,
    parameter int unsigned LOG_ONCHIP = 12,
    parameter int unsigned FIELD_W = 256,
    parameter logic [255:0] MODULUS = BLS_P
) (
    input logic i_clk,
    input logic i_rst_n,

    input  tw_req_t i_req,
    input  logic    i_req_valid,
    output logic    o_req_ready,

    output logic                o_done_valid,
    output logic [JOB_ID_W-1:0] o_done_slot,
    output logic                o_done_bad_root,

    output logic o_factor_ready,
    input  logic i_factor_used,
    input  logic i_cancel,

    input  logic [LANES-1:0]                 i_rd_valid,
    input  logic                             i_rd_buf,
    input  logic [LANES-1:0][LOG_ONCHIP-1:0] i_rd_addr,
    output logic [LANES-1:0][   FIELD_W-1:0] o_rd_data,

    input logic                       i_dwr_valid,
    input logic                       i_dwr_buf,
    input logic [1:0][LOG_ONCHIP-1:0] i_dwr_addr,
    input logic [1:0][   FIELD_W-1:0] i_dwr_data
);

  localparam int unsigned ENTRY_W = LOG_ONCHIP;
  localparam logic [FIELD_W-1:0] MONT_ONE = FIELD_W'(r_mod_p(MODULUS, FIELD_W));

  typedef struct packed {
    logic                  write;
    logic                  capture;
    logic                  check;
    logic                  buf_sel;
    logic [LOG_ONCHIP-1:0] entry;
    stream_tag_t           stream;
  } product_tag_t;

  localparam int unsigned TAG_W = $bits(product_tag_t);

  // request and schedule
  // The schedule uses the build fields of the request and this module only the root, the factor
  // and stream fields.
  // verilator lint_off UNUSEDSIGNAL
  tw_req_t req_r;
  // verilator lint_on UNUSEDSIGNAL
  tw_state_e state_r;
  logic round_start;
  logic load_root;
  logic load_step;

  // issue
  logic issue;
  opa_sel_e issue_opa;
  opb_sel_e issue_opb;
  logic [ENTRY_W-1:0] issue_src;
  product_tag_t issue_tag;

  // operand pipeline
  logic issue_valid_r;
  opa_sel_e issue_opa_r;
  opb_sel_e issue_opb_r;
  logic issue_round_start_r;
  logic [ENTRY_W-1:0] issue_src_r;
  product_tag_t issue_tag_r;
  logic p1_valid_r;
  opa_sel_e p1_opa_r;
  opb_sel_e p1_opb_r;
  logic p1_round_start_r;
  product_tag_t p1_tag_r;
  logic p2_valid_r;
  opa_sel_e p2_opa_r;
  opb_sel_e p2_opb_r;
  product_tag_t p2_tag_r;
  logic [FIELD_W-1:0] table_data;
  logic [FIELD_W-1:0] operand_a;
  logic [FIELD_W-1:0] operand_b;
  logic mul_valid_r;
  logic [FIELD_W-1:0] mul_a_r;
  logic [FIELD_W-1:0] mul_b_r;
  product_tag_t mul_tag_r;
  logic product_valid;
  logic [FIELD_W-1:0] product;
  product_tag_t product_tag;

  // round power and next square
  logic [FIELD_W-1:0] power_r;
  logic [FIELD_W-1:0] next_power_r;

  // factor stream
  logic stream_start;
  logic stream_busy;
  logic stream_ready;
  logic stream_issue;
  logic stream_issue_table;
  logic [ENTRY_W-1:0] stream_issue_src;
  logic stream_issue_write;
  logic [ENTRY_W-1:0] stream_issue_entry;
  stream_tag_t stream_issue_tag;
  logic [FIELD_W-1:0] stream_operand_a;
  logic [FIELD_W-1:0] stream_operand_b;
  logic issue_stream_r;
  logic p1_stream_r;
  logic p2_stream_r;

  bnt_twiddle_schedule #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS),
      .TAG_W     (TAG_W)
  ) u_schedule (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_req               (i_req),
      .i_req_valid         (i_req_valid),
      .o_req_ready         (o_req_ready),
      .o_req               (req_r),
      .o_done_valid        (o_done_valid),
      .o_done_slot         (o_done_slot),
      .o_done_bad_root     (o_done_bad_root),
      .i_cancel            (i_cancel),
      .o_state             (state_r),
      .o_load_root         (load_root),
      .o_load_step         (load_step),
      .o_round_start       (round_start),
      .o_issue             (issue),
      .o_issue_opa         (issue_opa),
      .o_issue_opb         (issue_opb),
      .o_issue_src         (issue_src),
      .o_issue_tag         (issue_tag),
      .o_stream_start      (stream_start),
      .i_stream_busy       (stream_busy),
      .i_stream_issue      (stream_issue),
      .i_stream_issue_table(stream_issue_table),
      .i_stream_issue_src  (stream_issue_src),
      .i_stream_issue_write(stream_issue_write),
      .i_stream_issue_entry(stream_issue_entry),
      .i_stream_issue_tag  (stream_issue_tag),
      .i_product_valid     (product_valid),
      .i_product_check     (product_tag.check),
      .i_product           (product)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      p1_valid_r <= 1'b0;
      p2_valid_r <= 1'b0;
      mul_valid_r <= 1'b0;
    end else begin
      issue_valid_r <= issue;
      p1_valid_r <= issue_valid_r;
      p2_valid_r <= p1_valid_r;
      mul_valid_r <= p2_valid_r;
    end
  end

  // powers
  always_ff @(posedge i_clk) begin
    if (load_root) next_power_r <= req_r.root[FIELD_W-1:0];
    else if (load_step) next_power_r <= req_r.factor_step[FIELD_W-1:0];
    else if (product_valid && product_tag.capture) next_power_r <= product;
    if (p1_valid_r && p1_round_start_r) power_r <= next_power_r;
  end

  // issue, table read, operands
  always_ff @(posedge i_clk) begin
    issue_opa_r <= issue_opa;
    issue_opb_r <= issue_opb;
    issue_round_start_r <= round_start;
    issue_src_r <= issue_src;
    issue_tag_r <= issue_tag;
    issue_stream_r <= state_r == TW_STREAM;
    p1_stream_r <= issue_stream_r;
    p2_stream_r <= p1_stream_r;
    p1_opa_r <= issue_opa_r;
    p1_opb_r <= issue_opb_r;
    p1_round_start_r <= issue_round_start_r;
    p1_tag_r <= issue_tag_r;
    p2_opa_r <= p1_opa_r;
    p2_opb_r <= p1_opb_r;
    p2_tag_r <= p1_tag_r;
  end

  always_comb begin
    case (p2_opa_r)
      OPA_TABLE: operand_a = table_data;
      OPA_ONE:   operand_a = MONT_ONE;
      OPA_START: operand_a = req_r.factor_start[FIELD_W-1:0];
      OPA_POWER: operand_a = power_r;
      default:   operand_a = power_r;
    endcase
    operand_b = (p2_opb_r == OPB_ONE) ? MONT_ONE : power_r;
  end

  always_ff @(posedge i_clk) begin
    mul_a_r   <= p2_stream_r ? stream_operand_a : operand_a;
    mul_b_r   <= p2_stream_r ? stream_operand_b : operand_b;
    mul_tag_r <= p2_tag_r;
  end

  bnt_twiddle_stream #(
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W),
      .MODULUS   (MODULUS)
  ) u_stream (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_start        (stream_start),
      .i_root         (req_r.root[FIELD_W-1:0]),
      .i_factor_start (req_r.factor_start[FIELD_W-1:0]),
      .i_coset        (req_r.stream_coset),
      .i_coset_step   (req_r.factor_step[FIELD_W-1:0]),
      .i_squares      (req_r.stream_squares),
      .i_log_wrap     (req_r.stream_log_wrap),
      .i_log_batches  (req_r.stream_log_batches),
      .i_cancel       (i_cancel),
      .i_factor_used  (i_factor_used),
      .o_factor_ready (stream_ready),
      .o_busy         (stream_busy),
      .o_issue        (stream_issue),
      .o_issue_table  (stream_issue_table),
      .o_issue_src    (stream_issue_src),
      .o_issue_write  (stream_issue_write),
      .o_issue_entry  (stream_issue_entry),
      .o_issue_tag    (stream_issue_tag),
      .i_table_data   (table_data),
      .o_operand_a    (stream_operand_a),
      .o_operand_b    (stream_operand_b),
      .i_product_valid(product_valid),
      .i_product      (product),
      .i_product_tag  (product_tag.stream)
  );

  bnt_mont_mul #(
      .FIELD_W(FIELD_W),
      .MODULUS(MODULUS),
      .TAG_W  (TAG_W)
  ) u_mul (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mul_valid_r),
      .i_a    (mul_a_r),
      .i_b    (mul_b_r),
      .i_tag  (mul_tag_r),
      .o_valid(product_valid),
      .o_c    (product),
      .o_tag  (product_tag)
  );

  bnt_twiddle_ram #(
      .LANES     (LANES),
      .LOG_ONCHIP(LOG_ONCHIP),
      .FIELD_W   (FIELD_W)
  ) u_ram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rd_valid (i_rd_valid),
      .i_rd_buf   (i_rd_buf),
      .i_rd_addr  (i_rd_addr),
      .o_rd_data  (o_rd_data),
      .i_dwr_valid(i_dwr_valid),
      .i_dwr_buf  (i_dwr_buf),
      .i_dwr_addr (i_dwr_addr),
      .i_dwr_data (i_dwr_data),
      .i_brd_valid(issue_valid_r && issue_opa_r == OPA_TABLE),
      .i_brd_buf  (issue_tag_r.buf_sel),
      .i_brd_addr (issue_src_r),
      .o_brd_data (table_data),
      .i_bwr_valid(product_valid && product_tag.write),
      .i_bwr_buf  (product_tag.buf_sel),
      .i_bwr_addr (product_tag.entry),
      .i_bwr_data (product)
  );

  assign o_factor_ready = stream_ready;

`ifndef SYNTHESIS
  // entries awaiting their product
  logic [1:0][(1<<LOG_ONCHIP)-1:0] pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      if (issue && issue_tag.write) pending_r[issue_tag.buf_sel][issue_tag.entry] <= 1'b1;
      if (product_valid && product_tag.write) begin
        pending_r[product_tag.buf_sel][product_tag.entry] <= 1'b0;
      end
    end
  end

  a_factor_ready_in_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_ready |-> state_r == TW_STREAM)
  else $error("factor table offered outside a stream");

  a_factor_table_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_factor_ready |-> pending_r[req_r.factor_buf] == '0)
  else $error("factor table offered with entries still to be written");

  a_drained_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == TW_IDLE |-> !mul_valid_r && !product_valid)
  else $error("product in flight while idle");

  a_power_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (load_root || load_step) |-> !(product_valid && product_tag.capture))
  else $error("power loaded while a square returns");

  a_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_valid_r && issue_opa_r == OPA_TABLE |-> !pending_r[issue_tag_r.buf_sel][issue_src_r])
  else $error("entry %0d read before its product is written", issue_src_r);
`endif

endmodule
