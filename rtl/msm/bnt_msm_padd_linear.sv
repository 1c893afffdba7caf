module bnt_msm_padd_linear
  import bnt_msm_pkg::*;
#(
    parameter int unsigned FIELD_W = MSM_MAX_W,
    parameter logic [MSM_MAX_W-1:0] MODULUS = BLS_BASE_Q,
    parameter int COEFF_A = 1,
    parameter int COEFF_B = 1,
    parameter int COEFF_C = 0,
    parameter int unsigned OFFSET = 0,
    parameter int unsigned LATENCY = 2
) (
    input  logic               i_clk,
    input  logic [FIELD_W-1:0] i_a,
    input  logic [FIELD_W-1:0] i_b,
    input  logic [FIELD_W-1:0] i_c,
    output logic [FIELD_W-1:0] o_result
);

  localparam int unsigned TERMS = 3;
  localparam int unsigned COEFF_W = 8;
  localparam int unsigned WIDE_W = MSM_MAX_W + 2 * COEFF_W;
  // six chunks at every width, so narrow builds run the same carry resolution
  localparam int unsigned CHUNKS = 6;
  localparam int unsigned CHUNK_W = (FIELD_W + CHUNKS - 1) / CHUNKS;
  localparam int unsigned CANDIDATES = 2;
  localparam int unsigned ROW_SUM = 0;
  localparam int unsigned ROW_CARRY = 1;

  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [1:0][FIELD_W-1:0] rows_t;

  localparam logic [FIELD_W-1:0] Q = MODULUS[FIELD_W-1:0];

  function automatic int coefficient(input int unsigned term);
    case (term)
      0: return COEFF_A;
      1: return COEFF_B;
      default: return COEFF_C;
    endcase
  endfunction

  function automatic int unsigned magnitude(input int value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int unsigned ones(input int unsigned value);
    int unsigned count;
    count = 0;
    for (int position = 0; position < COEFF_W; position++) begin
      if (value[position]) count++;
    end
    return count;
  endfunction

  // weights of the positive and negative terms, and the inverted rows of the negative ones
  function automatic int unsigned weight(input bit negative);
    int unsigned total;
    total = 0;
    for (int unsigned term = 0; term < TERMS; term++) begin
      if ((coefficient(term) < 0) == negative) total += magnitude(coefficient(term));
    end
    return total;
  endfunction

  function automatic int unsigned inverted_rows();
    int unsigned total;
    total = 0;
    for (int unsigned term = 0; term < TERMS; term++) begin
      if (coefficient(term) < 0) total += ones(magnitude(coefficient(term)));
    end
    return total;
  endfunction

  localparam int unsigned WEIGHT_POSITIVE = weight(1'b0);
  localparam int unsigned WEIGHT_NEGATIVE = weight(1'b1);
  localparam int unsigned SPREAD = WEIGHT_POSITIVE + WEIGHT_NEGATIVE;

  // the value lies in [0, BOUND * q)
  localparam int unsigned BOUND = OFFSET + WEIGHT_POSITIVE;
  localparam bit ESTIMATE = BOUND > 2;
  localparam int unsigned OWN_LATENCY = ESTIMATE ? 4 : 2;

  localparam logic [TERMS-1:0][COEFF_W-1:0] MAGNITUDES = {
    COEFF_W'(magnitude(COEFF_C)), COEFF_W'(magnitude(COEFF_B)), COEFF_W'(magnitude(COEFF_A))
  };
  localparam logic [TERMS-1:0] NEGATIVE = {COEFF_C < 0, COEFF_B < 0, COEFF_A < 0};

  // offset multiple of q, plus one for every inverted row
  localparam logic [FIELD_W-1:0] CONSTANT = FIELD_W'(wide_t'(OFFSET) * wide_t'(Q) +
                                                    wide_t'(inverted_rows()));

  // -j*q mod 2^FIELD_W for every quotient j the table can hold
  typedef logic [BOUND:0][FIELD_W-1:0] multiples_t;

  function automatic multiples_t negative_multiples();
    multiples_t table_value;
    for (int unsigned j = 0; j <= BOUND; j++) begin
      table_value[j] = FIELD_W'(~(wide_t'(j) * wide_t'(Q)) + wide_t'(1));
    end
    return table_value;
  endfunction

  localparam multiples_t NEGATIVE_MULTIPLES = negative_multiples();

  // the estimate keeps the term bits from SHIFT up, which leaves it short of the value by less
  // than SPREAD + 1 units of 2^SHIFT. the largest SHIFT with (SPREAD + 2) * 2^SHIFT <= q then
  // leaves v - j*q below 2q for the quotient j that the estimate proves.
  function automatic int unsigned estimate_shift();
    int unsigned shift;
    shift = 0;
    for (int unsigned s = 0; s < FIELD_W; s++) begin
      if (((wide_t'(SPREAD) + wide_t'(2)) << s) <= wide_t'(Q)) shift = s;
    end
    return shift;
  endfunction

  localparam int unsigned SHIFT = estimate_shift();
  localparam int unsigned TOP_W = FIELD_W - SHIFT;
  localparam int unsigned ESTIMATE_W = TOP_W + $clog2(SPREAD + OFFSET + 2) + 2;

  // lower bound of the value in units of 2^SHIFT, without the terms
  localparam logic [ESTIMATE_W-1:0] ESTIMATE_BASE = ESTIMATE_W'(
      ((wide_t'(OFFSET) * wide_t'(Q)) >> SHIFT) - wide_t'(WEIGHT_NEGATIVE));

  // ceil(j*q / 2^SHIFT), the least estimate that proves a quotient of at least j
  typedef logic [BOUND-1:0][ESTIMATE_W-1:0] thresholds_t;

  function automatic thresholds_t thresholds();
    thresholds_t table_value;
    table_value = '0;
    for (int unsigned j = 1; j < BOUND; j++) begin
      table_value[j] = ESTIMATE_W'((wide_t'(j) * wide_t'(Q) + (wide_t'(1) << SHIFT) - wide_t'(1))
                                  >> SHIFT);
    end
    return table_value;
  endfunction

  localparam thresholds_t THRESHOLDS = thresholds();

  if (LATENCY != OWN_LATENCY) begin : g_latency_check
    $error("bnt_msm_padd_linear takes %0d cycles, LATENCY is %0d", OWN_LATENCY, LATENCY);
  end
  if (OFFSET < WEIGHT_NEGATIVE || WEIGHT_POSITIVE == 0) begin : g_offset_check
    $error(
        "OFFSET %0d does not keep the value positive and below OFFSET plus %0d times q",
        OFFSET,
        WEIGHT_POSITIVE
    );
  end
  if (magnitude(
          COEFF_A
      ) >= 2 ** COEFF_W || magnitude(
          COEFF_B
      ) >= 2 ** COEFF_W || magnitude(
          COEFF_C
      ) >= 2 ** COEFF_W) begin : g_coeff_check
    $error("coefficients must stay below %0d", 2 ** COEFF_W);
  end

  function automatic rows_t compress(input rows_t pair, input logic [FIELD_W-1:0] row);
    rows_t result;
    result[ROW_SUM] = pair[ROW_SUM] ^ pair[ROW_CARRY] ^ row;
    result[ROW_CARRY] = ((pair[ROW_SUM] & pair[ROW_CARRY]) | (pair[ROW_SUM] & row) |
                         (pair[ROW_CARRY] & row)) << 1;
    return result;
  endfunction

  // terms and constant in carry-save form, mod 2^FIELD_W
  logic [TERMS-1:0][FIELD_W-1:0] terms;
  rows_t rows;

  assign terms = {i_c, i_b, i_a};

  always_comb begin
    rows = '0;
    rows[ROW_SUM] = CONSTANT;
    for (int term = 0; term < TERMS; term++) begin
      for (int position = 0; position < COEFF_W; position++) begin
        if (MAGNITUDES[term][position]) begin
          rows =
              compress(rows, NEGATIVE[term] ? ~(terms[term] << position) : terms[term] << position);
        end
      end
    end
  end

  // v - k*q and v - (k+1)*q, the first in [0, 2q), the second its correction
  rows_t [CANDIDATES-1:0] candidate_rows;

  if (ESTIMATE) begin : g_estimate
    logic signed [ESTIMATE_W-1:0] estimate;
    logic signed [ESTIMATE_W-1:0] estimate_r;
    rows_t rows_r;

    always_comb begin
      estimate = $signed(ESTIMATE_BASE);
      for (int unsigned term = 0; term < TERMS; term++) begin
        estimate = estimate +
            ESTIMATE_W'(coefficient(term)) * $signed(ESTIMATE_W'(terms[term][FIELD_W-1:SHIFT]));
      end
    end

    always_ff @(posedge i_clk) begin
      rows_r <= rows;
      estimate_r <= estimate;
    end

    // quotient from the threshold table
    logic [BOUND:0] above;
    logic [FIELD_W-1:0] multiple_low;
    logic [FIELD_W-1:0] multiple_high;
    rows_t [CANDIDATES-1:0] candidate_rows_r;

    always_comb begin
      above = '0;
      above[0] = 1'b1;
      for (int unsigned j = 1; j < BOUND; j++) begin
        above[j] = estimate_r >= $signed(THRESHOLDS[j]);
      end

      multiple_low  = '0;
      multiple_high = '0;
      for (int unsigned j = 0; j < BOUND; j++) begin
        if (above[j] && !above[j+1]) begin
          multiple_low  = multiple_low | NEGATIVE_MULTIPLES[j];
          multiple_high = multiple_high | NEGATIVE_MULTIPLES[j+1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      candidate_rows_r[0] <= compress(rows_r, multiple_low);
      candidate_rows_r[1] <= compress(rows_r, multiple_high);
    end

    assign candidate_rows = candidate_rows_r;
  end else begin : g_direct
    assign candidate_rows[0] = compress(rows, NEGATIVE_MULTIPLES[0]);
    assign candidate_rows[1] = compress(rows, NEGATIVE_MULTIPLES[1]);
  end

  // chunk sums for either carry in, chunk carries resolved in the next stage
  for (genvar candidate = 0; candidate < CANDIDATES; candidate++) begin : g_candidate
    logic [FIELD_W-1:0] value;
    logic [ CHUNKS-1:0] chunk_carry;

    assign chunk_carry[0] = 1'b0;

    for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
      localparam int unsigned LOW = chunk * CHUNK_W;
      localparam int unsigned HIGH = LOW + CHUNK_W < FIELD_W ? LOW + CHUNK_W : FIELD_W;

      logic [HIGH-LOW-1:0] sum_low;
      logic [HIGH-LOW-1:0] sum_high;
      logic [HIGH-LOW-1:0] sum_low_r;
      logic [HIGH-LOW-1:0] sum_high_r;
      logic carry_low;
      logic carry_high;

      bnt_prefix_adder #(
          .WIDTH(HIGH - LOW)
      ) u_adder_low (
          .i_a    (candidate_rows[candidate][ROW_SUM][HIGH-1:LOW]),
          .i_b    (candidate_rows[candidate][ROW_CARRY][HIGH-1:LOW]),
          .i_carry(1'b0),
          .o_sum  (sum_low),
          .o_carry(carry_low)
      );

      bnt_prefix_adder #(
          .WIDTH(HIGH - LOW)
      ) u_adder_high (
          .i_a    (candidate_rows[candidate][ROW_SUM][HIGH-1:LOW]),
          .i_b    (candidate_rows[candidate][ROW_CARRY][HIGH-1:LOW]),
          .i_carry(1'b1),
          .o_sum  (sum_high),
          .o_carry(carry_high)
      );

      always_ff @(posedge i_clk) begin
        sum_low_r  <= sum_low;
        sum_high_r <= sum_high;
      end

      assign value[HIGH-1:LOW] = chunk_carry[chunk] ? sum_high_r : sum_low_r;

      // the top chunk's carry leaves the 2^FIELD_W range and is dropped
      if (chunk + 1 < CHUNKS) begin : g_carry
        logic carry_low_r;
        logic carry_high_r;

        always_ff @(posedge i_clk) begin
          carry_low_r  <= carry_low;
          carry_high_r <= carry_high;
        end

        assign chunk_carry[chunk+1] = carry_low_r | (carry_high_r & chunk_carry[chunk]);
      end else begin : g_top
        logic unused_carry;

        assign unused_carry = carry_low ^ carry_high;
      end
    end
  end

  // the correction stands when it is not negative
  logic [FIELD_W-1:0] result_r;

  always_ff @(posedge i_clk) begin
    result_r <= g_candidate[1].value[FIELD_W-1] ? g_candidate[0].value : g_candidate[1].value;
  end

  assign o_result = result_r;

endmodule
