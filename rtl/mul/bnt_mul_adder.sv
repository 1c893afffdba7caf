module bnt_mul_adder
  import bnt_pkg::*;
#(
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned STAGES = mul_add_stages(WIDTH)
) (
    input  logic             i_clk,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    input  logic             i_carry,
    output logic [WIDTH-1:0] o_sum,
    output logic             o_carry
);

  localparam int unsigned CHUNK = (WIDTH + STAGES - 1) / STAGES;

  // Each stage adds one chunk and writes its sum over that chunk of a, so the
  // finished low chunks and the operands still to add travel in one register.
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned LO = stage * CHUNK;
    localparam int unsigned HI = LO + CHUNK < WIDTH ? LO + CHUNK : WIDTH;
    localparam int unsigned SPAN = HI - LO;

    logic [WIDTH-1:0] a_in;
    logic [WIDTH-1:LO] b_in;
    logic carry_in;
    logic [SPAN:0] chunk_sum;
    logic [WIDTH-1:0] a_nxt;
    logic [WIDTH-1:0] a_r;
    logic carry_r;

    if (stage == 0) begin : g_first
      assign a_in = i_a;
      assign b_in = i_b;
      assign carry_in = i_carry;
    end else begin : g_next
      assign a_in = g_stage[stage-1].a_r;
      assign b_in = g_stage[stage-1].g_upper.b_r;
      assign carry_in = g_stage[stage-1].carry_r;
    end

    bnt_prefix_adder #(
        .WIDTH(SPAN)
    ) u_chunk (
        .i_a    (a_in[HI-1:LO]),
        .i_b    (b_in[HI-1:LO]),
        .i_carry(carry_in),
        .o_sum  (chunk_sum[SPAN-1:0]),
        .o_carry(chunk_sum[SPAN])
    );

    always_comb begin
      a_nxt = a_in;
      a_nxt[HI-1:LO] = chunk_sum[SPAN-1:0];
    end

    always_ff @(posedge i_clk) begin
      a_r <= a_nxt;
      carry_r <= chunk_sum[SPAN];
    end

    if (HI < WIDTH) begin : g_upper
      logic [WIDTH-1:HI] b_r;

      always_ff @(posedge i_clk) begin
        b_r <= b_in[WIDTH-1:HI];
      end
    end
  end

  assign o_sum   = g_stage[STAGES-1].a_r;
  assign o_carry = g_stage[STAGES-1].carry_r;

endmodule
