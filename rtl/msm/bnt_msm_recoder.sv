module bnt_msm_recoder
  import bnt_msm_pkg::*;
#(
    parameter int unsigned                FIELD_W          = MSM_MAX_W,
    parameter logic        [SCALAR_W-1:0] SCALAR_MODULUS   = BLS_SCALAR_R,
    parameter int unsigned                WINDOW_BITS      = 10,
    parameter int unsigned                WINDOWS_PER_PASS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [PASS_W-1:0] i_pass,

    input  logic                i_valid,
    output logic                o_ready,
    input  logic [ FIELD_W-1:0] i_x,
    input  logic [ FIELD_W-1:0] i_y,
    input  logic                i_inf,
    input  logic [SCALAR_W-1:0] i_scalar,

    output logic                     o_valid,
    input  logic                     i_ready,
    output logic [      FIELD_W-1:0] o_x,
    output logic [      FIELD_W-1:0] o_y,
    output logic [PASS_WINDOW_W-1:0] o_window,
    output logic [  WINDOW_BITS-2:0] o_bucket,
    output logic                     o_negative,
    output logic                     o_idle
);

  localparam int unsigned C = WINDOW_BITS;
  localparam int unsigned K = WINDOWS_PER_PASS;
  localparam int unsigned WINDOWS = msm_windows(SCALAR_MODULUS, WINDOW_BITS);
  localparam int unsigned PASS_BITS = C * K;
  localparam int unsigned SHIFT_W = $clog2(SCALAR_W + PASS_BITS);
  localparam int unsigned EXTENDED_W = SCALAR_W + PASS_BITS;
  localparam int unsigned K_W = K > 1 ? $clog2(K) : 1;
  localparam int unsigned LIMB_W = 32;
  localparam int unsigned LIMBS = SCALAR_W / LIMB_W;
  localparam logic [C:0] HALF = (C + 1)'(1) << (C - 1);

  // 2^(c-1) in every window, so the carry into window w is s mod 2^(cw) > this mod 2^(cw)
  function automatic logic [SCALAR_W-1:0] carry_threshold();
    logic [SCALAR_W-1:0] t;
    t = '0;
    for (int bit_index = 0; bit_index < SCALAR_W; bit_index++) begin
      if (bit_index % C == C - 1) t[bit_index] = 1'b1;
    end
    return t;
  endfunction

  localparam logic [SCALAR_W-1:0] THRESHOLD = carry_threshold();

  // pass position, held in registers because it changes only between passes
  logic [ SHIFT_W-1:0] shift_r;
  logic [SCALAR_W-1:0] below_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_r <= '0;
      below_r <= '0;
    end else begin
      shift_r <= SHIFT_W'(i_pass * PASS_BITS);
      for (int bit_index = 0; bit_index < SCALAR_W; bit_index++) begin
        below_r[bit_index] <= SHIFT_W'(bit_index) < shift_r;
      end
    end
  end

  // stage 1: limb compares of the bits below the pass, and the pass's windows
  logic b_valid_r;
  logic [FIELD_W-1:0] b_x_r;
  logic [FIELD_W-1:0] b_y_r;
  logic b_inf_r;
  logic [LIMBS-1:0] b_gt_r;
  logic [LIMBS-1:0] b_eq_r;
  logic [K-1:0][C-1:0] b_window_r;
  logic [K-1:0] b_above_r;
  logic [K-1:0] b_half_r;
  logic [K-1:0] b_full_r;
  logic [SCALAR_W-1:0] low_bits;
  logic [SCALAR_W-1:0] low_threshold;
  logic [PASS_BITS-1:0] shifted;
  logic b_load;
  logic emit_take;

  assign low_bits = i_scalar & below_r;
  assign low_threshold = THRESHOLD & below_r;
  assign shifted = PASS_BITS'(EXTENDED_W'(i_scalar) >> shift_r);
  assign o_ready = !b_valid_r || emit_take;
  assign b_load = i_valid && o_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) b_valid_r <= 1'b0;
    else if (o_ready) b_valid_r <= i_valid;
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      b_x_r   <= i_x;
      b_y_r   <= i_y;
      b_inf_r <= i_inf;
      for (int limb = 0; limb < LIMBS; limb++) begin
        b_gt_r[limb] <= low_bits[limb*LIMB_W+:LIMB_W] > low_threshold[limb*LIMB_W+:LIMB_W];
        b_eq_r[limb] <= low_bits[limb*LIMB_W+:LIMB_W] == low_threshold[limb*LIMB_W+:LIMB_W];
      end
      b_window_r <= shifted;
      for (int k = 0; k < K; k++) begin
        b_above_r[k] <= shifted[k*C+:C] > HALF[C-1:0];
        b_half_r[k]  <= shifted[k*C+:C] == HALF[C-1:0];
        b_full_r[k]  <= shifted[k*C+:C] == '1;
      end
    end
  end

  // stage 2: carry into the pass, carries through its windows, signed digits
  // A window carries out when its bits exceed 2^(c-1), or equal it with a carry in, so the
  // carries need no adder. A digit's bucket is |d| - 1, which is w + carry - 1 for a positive
  // digit and ~w - carry for a negative one, w being the window's bits.
  logic carry;
  logic carry_out;
  logic [K-1:0] digit_nonzero;
  logic [K-1:0] digit_negative;
  logic [K-1:0][C-2:0] digit_bucket;

  always_comb begin
    carry = 1'b0;
    for (int limb = 0; limb < LIMBS; limb++) carry = b_gt_r[limb] | (b_eq_r[limb] & carry);

    for (int k = 0; k < K; k++) begin
      carry_out = b_above_r[k] | (b_half_r[k] & carry);
      digit_negative[k] = carry_out;
      if (carry_out) begin
        digit_nonzero[k] = !(b_full_r[k] && carry);
        digit_bucket[k]  = carry ? (C - 1)'(~b_window_r[k] - 1'b1) : (C - 1)'(~b_window_r[k]);
      end else begin
        digit_nonzero[k] = b_window_r[k] != '0 || carry;
        digit_bucket[k]  = carry ? (C - 1)'(b_window_r[k]) : (C - 1)'(b_window_r[k] - 1'b1);
      end
      carry = carry_out;
    end
  end

  // stage 3: one accumulation item per nonzero digit
  logic [K-1:0] emit_mask_r;
  logic [K-1:0] emit_negative_r;
  logic [K-1:0][C-2:0] emit_bucket_r;
  logic [FIELD_W-1:0] emit_x_r;
  logic [FIELD_W-1:0] emit_y_r;
  logic [K_W-1:0] emit_window;
  logic one_left;

  always_comb begin
    emit_window = '0;
    for (int k = K - 1; k >= 0; k--) begin
      if (emit_mask_r[k]) emit_window = K_W'(k);
    end
  end

  assign one_left  = (emit_mask_r & (emit_mask_r - 1'b1)) == '0;
  assign emit_take = !o_valid || (i_ready && one_left);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) emit_mask_r <= '0;
    else if (emit_take) emit_mask_r <= b_valid_r && !b_inf_r ? digit_nonzero : '0;
    else if (i_ready) emit_mask_r[emit_window] <= 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (emit_take && b_valid_r) begin
      emit_negative_r <= digit_negative;
      emit_bucket_r   <= digit_bucket;
      emit_x_r        <= b_x_r;
      emit_y_r        <= b_y_r;
    end
  end

  assign o_valid = emit_mask_r != '0;
  assign o_x = emit_x_r;
  assign o_y = emit_y_r;
  assign o_window = PASS_WINDOW_W'(emit_window);
  assign o_bucket = emit_bucket_r[emit_window];
  assign o_negative = emit_negative_r[emit_window];
  assign o_idle = !b_valid_r && !o_valid;

`ifndef SYNTHESIS
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      {o_x, o_y, o_window, o_bucket, o_negative}
  ));

  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      {i_x, i_y, i_inf, i_scalar}
  ));

  a_window_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> 32'(i_pass) * K + 32'(o_window) < WINDOWS);

  // the pass registers need two cycles to follow a new pass
  a_pass_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_pass == $past(
      i_pass, 1
  ) && i_pass == $past(
      i_pass, 2
  ));

  a_pass_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_idle |-> $stable(i_pass));

`endif

endmodule
