module bnt_mont_mul_formal_tb #(
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned FIELD_W = 16;
  localparam logic [FIELD_W-1:0] P = 16'h3001;

  logic clk = 1'b0;
  logic valid;
  logic [FIELD_W-1:0] a;
  logic [FIELD_W-1:0] b;
  int unsigned products;

  always #5 clk = !clk;

  bnt_mont_mul_formal u_harness (
      .i_clk  (clk),
      .i_valid(valid),
      .i_a    (a),
      .i_b    (b)
  );

  // operands below the modulus, with the edge values 0, 1 and p - 1 often
  function automatic logic [FIELD_W-1:0] pick_operand();
    case ($urandom_range(7, 0))
      0: return '0;
      1: return FIELD_W'(1);
      2: return P - 1'b1;
      default: return FIELD_W'($urandom_range(P - 1, 0));
    endcase
  endfunction

  initial begin
    valid = 1'b0;
    a = '0;
    b = '0;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      valid = ($urandom_range(3, 0) != 0);
      a = pick_operand();
      b = pick_operand();
    end
    @(negedge clk);
    if (products == 0) $error("mont_mul: no product left the multiplier");
    $display("mont_mul: %0d products checked", products);
    $finish;
  end

  initial products = 0;

  always @(posedge clk) begin
    if (u_harness.rst_n && u_harness.valid_out) products <= products + 1;
  end

endmodule
