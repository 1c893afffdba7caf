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

  // register the block sums of each later chunk for both carries a stage ahead, leaving only
  // the select in the chunk stage. synthesis built a 64-bit chunk as one ripple chain even
  // when it was written as a one-stage carry-select add.
  localparam int unsigned BLOCK = 16;
  localparam int unsigned FIRST = STAGES == 1 ? WIDTH :
      WIDTH - (STAGES - 1) < BLOCK ? WIDTH - (STAGES - 1) : BLOCK;
  localparam int unsigned REST_W = WIDTH - FIRST;
  localparam int unsigned REST_STAGES = STAGES > 1 ? STAGES - 1 : 1;

  function automatic int unsigned chunk_lo(input int unsigned stage);
    return stage == 0 ? 0 : FIRST + (stage - 1) * REST_W / REST_STAGES;
  endfunction

  function automatic int unsigned chunk_hi(input int unsigned stage);
    return stage + 1 == STAGES ? WIDTH : chunk_lo(stage + 1);
  endfunction

  function automatic int unsigned block_count(input int unsigned span);
    return (span + BLOCK - 1) / BLOCK;
  endfunction

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int unsigned LO = chunk_lo(stage);
    localparam int unsigned HI = chunk_hi(stage);
    localparam int unsigned SPAN = HI - LO;
    localparam int unsigned BLOCKS = block_count(SPAN);
    localparam int unsigned BLOCK_W = (SPAN + BLOCKS - 1) / BLOCKS;

    logic [SPAN-1:0] chunk_sum;
    logic chunk_carry;
    logic [HI-1:0] sum_nxt;
    logic [HI-1:0] sum_r;
    logic carry_r;

    if (stage == 0) begin : g_first
      bnt_prefix_adder #(
          .WIDTH(SPAN)
      ) u_chunk (
          .i_a    (i_a[HI-1:0]),
          .i_b    (i_b[HI-1:0]),
          .i_carry(i_carry),
          .o_sum  (chunk_sum),
          .o_carry(chunk_carry)
      );

      assign sum_nxt = chunk_sum;
    end else begin : g_select
      logic [  BLOCKS:0] block_carry;
      logic [  SPAN-1:0] zero_sum;
      logic [  SPAN-1:0] one_sum;
      logic [BLOCKS-1:0] zero_carry;
      logic [BLOCKS-1:0] one_carry;

      assign zero_sum = g_stage[stage-1].g_ahead.zero_r;
      assign one_sum = g_stage[stage-1].g_ahead.one_r;
      assign zero_carry = g_stage[stage-1].g_ahead.zero_carry_r;
      assign one_carry = g_stage[stage-1].g_ahead.one_carry_r;
      assign block_carry[0] = g_stage[stage-1].carry_r;

      for (genvar block = 0; block < BLOCKS; block++) begin : g_block
        localparam int unsigned BLO = block * BLOCK_W;
        localparam int unsigned BHI = BLO + BLOCK_W < SPAN ? BLO + BLOCK_W : SPAN;

        assign {block_carry[block+1], chunk_sum[BHI-1:BLO]} = block_carry[block] ?
            {one_carry[block], one_sum[BHI-1:BLO]} : {zero_carry[block], zero_sum[BHI-1:BLO]};
      end

      assign chunk_carry = block_carry[BLOCKS];
      assign sum_nxt = {chunk_sum, g_stage[stage-1].sum_r};
    end

    always_ff @(posedge i_clk) begin
      sum_r   <= sum_nxt;
      carry_r <= chunk_carry;
    end

    // block sums of the next chunk
    if (stage + 1 < STAGES) begin : g_ahead
      localparam int unsigned NEXT_HI = chunk_hi(stage + 1);
      localparam int unsigned NEXT_SPAN = NEXT_HI - HI;
      localparam int unsigned NEXT_BLOCKS = block_count(NEXT_SPAN);
      localparam int unsigned NEXT_BLOCK_W = (NEXT_SPAN + NEXT_BLOCKS - 1) / NEXT_BLOCKS;

      logic [WIDTH-1:HI] a_in;
      logic [WIDTH-1:HI] b_in;
      logic [NEXT_SPAN-1:0] zero_sum;
      logic [NEXT_SPAN-1:0] one_sum;
      logic [NEXT_BLOCKS-1:0] zero_carry;
      logic [NEXT_BLOCKS-1:0] one_carry;
      logic [NEXT_SPAN-1:0] zero_r;
      logic [NEXT_SPAN-1:0] one_r;
      logic [NEXT_BLOCKS-1:0] zero_carry_r;
      logic [NEXT_BLOCKS-1:0] one_carry_r;

      if (stage == 0) begin : g_inputs
        assign a_in = i_a[WIDTH-1:HI];
        assign b_in = i_b[WIDTH-1:HI];
      end else begin : g_carried
        assign a_in = g_stage[stage-1].g_ahead.g_operands.a_r[WIDTH-1:HI];
        assign b_in = g_stage[stage-1].g_ahead.g_operands.b_r[WIDTH-1:HI];
      end

      for (genvar block = 0; block < NEXT_BLOCKS; block++) begin : g_block
        localparam int unsigned BLO = HI + block * NEXT_BLOCK_W;
        localparam int unsigned BHI = BLO + NEXT_BLOCK_W < NEXT_HI ? BLO + NEXT_BLOCK_W : NEXT_HI;

        bnt_prefix_adder #(
            .WIDTH(BHI - BLO)
        ) u_zero (
            .i_a    (a_in[BHI-1:BLO]),
            .i_b    (b_in[BHI-1:BLO]),
            .i_carry(1'b0),
            .o_sum  (zero_sum[BHI-HI-1:BLO-HI]),
            .o_carry(zero_carry[block])
        );

        bnt_prefix_adder #(
            .WIDTH(BHI - BLO)
        ) u_one (
            .i_a    (a_in[BHI-1:BLO]),
            .i_b    (b_in[BHI-1:BLO]),
            .i_carry(1'b1),
            .o_sum  (one_sum[BHI-HI-1:BLO-HI]),
            .o_carry(one_carry[block])
        );
      end

      always_ff @(posedge i_clk) begin
        zero_r <= zero_sum;
        one_r <= one_sum;
        zero_carry_r <= zero_carry;
        one_carry_r <= one_carry;
      end

      if (NEXT_HI < WIDTH) begin : g_operands
        logic [WIDTH-1:NEXT_HI] a_r;
        logic [WIDTH-1:NEXT_HI] b_r;

        always_ff @(posedge i_clk) begin
          a_r <= a_in[WIDTH-1:NEXT_HI];
          b_r <= b_in[WIDTH-1:NEXT_HI];
        end
      end
    end
  end

  assign o_sum   = g_stage[STAGES-1].sum_r;
  assign o_carry = g_stage[STAGES-1].carry_r;

endmodule
