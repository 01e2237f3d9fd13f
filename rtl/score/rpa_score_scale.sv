// Scales one exact half sum by the job constant and rounds it to the 2^-24 score grid.
module rpa_score_scale
  import rpa_pkg::*;
#(
    parameter int unsigned SumWidth       = 39,
    parameter int unsigned LaneExpWidth   = 10,
    parameter int unsigned ConstWidth     = 32,
    parameter int unsigned ShiftBaseWidth = 10
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             in_valid,
    input  logic                             in_constant,     // the C_sig product
    input  logic        [      SumWidth-1:0] sum,             // two's complement
    input  logic signed [  LaneExpWidth-1:0] emax,
    input  logic                             sum_nan,
    input  logic                             sum_pos_inf,
    input  logic                             sum_neg_inf,
    input  logic        [    ConstWidth-1:0] multiplier,
    input  logic                             scale_negative,
    input  logic                             scale_nan,
    input  logic                             scale_inf,
    input  logic                             scale_zero,
    input  logic signed [ShiftBaseWidth-1:0] shift_base,      // right shift plus emax
    output logic                             out_valid,
    output logic                             out_constant,
    output score_t                           score
);

  // SIZES
  localparam int unsigned ProductWidth = SumWidth + ConstWidth;
  localparam int unsigned ProductRows = ConstWidth + 1;
  localparam int unsigned LowWidth = (ProductWidth + 1) / 2;
  localparam int unsigned HighWidth = ProductWidth - LowWidth;
  localparam int unsigned HalfWidth = ScoreWidth + 1;  // the score and its half bit
  localparam int unsigned WideWidth = ProductWidth + HalfWidth;
  localparam int unsigned RightWidth = $clog2(WideWidth + 1);
  localparam int unsigned DistanceWidth = ShiftBaseWidth + 1;
  localparam int unsigned Latency = 5;

  typedef logic [ProductWidth-1:0] product_t;

  if (SumWidth <= ConstWidth) begin : g_widths
    $fatal(1, "SumWidth = %0d, more than ConstWidth = %0d is required", SumWidth, ConstWidth);
  end

  typedef struct packed {
    logic poison;
    logic neg_inf;
    logic zero;  // the product is zero
  } outcome_t;

  // Every partial product row drops its sign extension. Its top bit enters
  // inverted, and one constant adds -2^(SumWidth - 1) for each row, modulo
  // 2^ProductWidth. The constant shares a row with the sign correction.
  localparam product_t SignConstant = product_t'(
      (product_t'(1) << (ProductWidth - 1)) | (product_t'(1) << (SumWidth - 1)));

  // STAGE S1: OPERANDS, SPECIAL VALUES AND CARRY-SAVE PRODUCT
  // For a negative scale the sum is inverted and the multiplier added once,
  // which gives (-S) * C_sig before the rounding.
  logic [SumWidth-1:0] operand;
  logic [ProductRows-1:0][ProductWidth-1:0] rows;
  logic [1:0][ProductWidth-1:0] product_pair_d;
  logic [1:0][ProductWidth-1:0] product_pair_1;
  logic signed [DistanceWidth-1:0] right_d;
  logic signed [DistanceWidth-1:0] right_1;
  logic sum_nan_any;
  logic sum_inf;
  logic sum_zero;
  logic sum_negative;
  logic nan;
  logic infinite;
  logic inf_negative;
  outcome_t outcome_d;
  outcome_t outcome_1;

  assign operand = sum ^ {SumWidth{scale_negative}};

  for (genvar row = 0; row < ConstWidth; row++) begin : g_row
    logic [SumWidth-1:0] partial;

    assign partial = {
      ~(multiplier[row] && operand[SumWidth-1]),
      operand[SumWidth-2:0] & {(SumWidth - 1) {multiplier[row]}}
    };
    assign rows[row] = ProductWidth'(partial) << row;
  end

  assign rows[ConstWidth] = SignConstant | ProductWidth'(scale_negative ? multiplier : '0);

  rpa_csa_tree #(
      .Rows   (ProductRows),
      .Width  (ProductWidth),
      .OutRows(2)
  ) u_tree (
      .rows    (rows),
      .out_rows(product_pair_d)
  );

  assign right_d = DistanceWidth'(shift_base) - DistanceWidth'(emax);

  assign sum_nan_any = sum_nan || (sum_pos_inf && sum_neg_inf);
  assign sum_inf = sum_pos_inf || sum_neg_inf;
  assign sum_zero = (sum == '0) && !sum_inf;
  assign sum_negative = sum_inf ? sum_neg_inf : sum[SumWidth-1];
  assign nan = sum_nan_any || scale_nan || (sum_inf && scale_zero) || (sum_zero && scale_inf);
  assign infinite = sum_inf || scale_inf;
  assign inf_negative = sum_negative ^ scale_negative;

  always_comb begin
    outcome_d.poison  = nan || (infinite && !inf_negative);
    outcome_d.neg_inf = !nan && infinite && inf_negative;
    outcome_d.zero    = sum_zero || scale_zero;
  end

  always_ff @(posedge clk) begin
    product_pair_1 <= product_pair_d;
    right_1        <= right_d;
    outcome_1      <= outcome_d;
  end

  // STAGE S2: LOW HALF OF THE PRODUCT
  // Right shifts of 0 or less saturate every product but zero, and shifts
  // past the wide width leave only the sign.
  logic [LowWidth:0] low_d;
  logic [LowWidth-1:0] low_2;
  logic low_carry_2;
  logic [1:0][HighWidth-1:0] high_pair_2;
  logic [RightWidth-1:0] right_2;
  logic right_zero_2;
  outcome_t outcome_2;

  assign low_d = (LowWidth + 1)'(product_pair_1[0][LowWidth-1:0])
      + (LowWidth + 1)'(product_pair_1[1][LowWidth-1:0]);

  always_ff @(posedge clk) begin
    low_2 <= low_d[LowWidth-1:0];
    low_carry_2 <= low_d[LowWidth];
    high_pair_2 <= {
      product_pair_1[1][ProductWidth-1:LowWidth], product_pair_1[0][ProductWidth-1:LowWidth]
    };
    right_zero_2 <= (right_1 <= 0);
    if (right_1 <= 0) begin
      right_2 <= '0;
    end else if (right_1 >= DistanceWidth'(int'(WideWidth))) begin
      right_2 <= RightWidth'(WideWidth);
    end else begin
      right_2 <= RightWidth'(right_1);
    end
    outcome_2 <= outcome_1;
  end

  // STAGE S3: HIGH HALF OF THE PRODUCT
  // Bit 0 only carries the low half's carry into bit 1 and is not kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HighWidth:0] high_d;  // carry in at bit 0 of both operands
  /* verilator lint_on UNUSEDSIGNAL */
  product_t product_3;
  logic [RightWidth-1:0] right_3;
  logic right_zero_3;
  outcome_t outcome_3;

  assign high_d = {high_pair_2[0], low_carry_2} + {high_pair_2[1], low_carry_2};

  always_ff @(posedge clk) begin
    product_3    <= {high_d[HighWidth:1], low_2};
    right_3      <= right_2;
    right_zero_3 <= right_zero_2;
    outcome_3    <= outcome_2;
  end

  // STAGE S4: SHIFT AND RANGE
  // floor(P * 2^(HalfWidth - right)) is the arithmetic right shift of
  // P * 2^HalfWidth, the score with one bit below its LSB. The score fits
  // when P has no significant bit at or above bit right - 1, counting from
  // the sign, and a zero product always fits.
  logic [WideWidth-1:0] wide;
  logic signed [HalfWidth-1:0] shifted;
  product_t magnitude;
  product_t range_mask;
  logic overflow_d;
  logic signed [HalfWidth-1:0] value_4;
  logic overflow_4;
  logic negative_4;
  logic poison_4;
  logic neg_inf_4;

  assign wide = {product_3, HalfWidth'(0)};
  assign shifted = HalfWidth'($signed(wide) >>> right_3);
  assign magnitude = product_3 ^ {ProductWidth{product_3[ProductWidth-1]}};

  for (genvar bit_index = 0; bit_index < ProductWidth; bit_index++) begin : g_mask
    assign range_mask[bit_index] = (right_3 <= RightWidth'(bit_index + 1));
  end

  assign overflow_d = !outcome_3.zero && (right_zero_3 || ((magnitude & range_mask) != '0));

  always_ff @(posedge clk) begin
    value_4    <= shifted;
    overflow_4 <= overflow_d;
    negative_4 <= product_3[ProductWidth-1];
    poison_4   <= outcome_3.poison;
    neg_inf_4  <= outcome_3.neg_inf;
  end

  // STAGE S5: ROUNDING, SATURATION AND SPECIAL VALUES
  // The half bit rounds to nearest with ties up. Only the largest score can
  // carry out of range, and it saturates to itself.
  localparam score_value_t ValueMax = {1'b0, {(ScoreWidth - 1) {1'b1}}};
  localparam score_value_t ValueMin = {1'b1, {(ScoreWidth - 1) {1'b0}}};

  score_value_t floor_4;
  logic half_4;
  score_value_t rounded;
  score_t score_d;

  assign floor_4 = value_4[HalfWidth-1:1];
  assign half_4  = value_4[0] && (floor_4 != ValueMax);
  assign rounded = floor_4 + ScoreWidth'(half_4);

  always_comb begin
    score_d.poison  = poison_4;
    score_d.neg_inf = neg_inf_4;
    if (poison_4 || neg_inf_4) begin
      score_d.value = '0;
    end else if (overflow_4) begin
      score_d.value = negative_4 ? ValueMin : ValueMax;
    end else begin
      score_d.value = rounded;
    end
  end

  always_ff @(posedge clk) begin
    score <= score_d;
  end

  // VALID PIPELINE
  logic [Latency-1:0] valid_q;
  logic [Latency-1:0] constant_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q    <= '0;
      constant_q <= '0;
    end else begin
      valid_q    <= {valid_q[Latency-2:0], in_valid};
      constant_q <= {constant_q[Latency-2:0], in_valid && in_constant};
    end
  end

  assign out_valid = valid_q[Latency-1];
  assign out_constant = constant_q[Latency-1];

endmodule
