// Base-2 exponentials of scores against their heads' running maxima, as 24-bit probabilities.
module rpa_softmax_exp
  import rpa_pkg::*;
#(
    parameter int unsigned Lanes = 2,
    parameter int unsigned SideWidth = 1
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic    [SideWidth-1:0] in_side,
    input  logic    [    Lanes-1:0] masked,     // outside the attended rows or beyond G
    input  score_t  [    Lanes-1:0] score,
    input  runmax_t [    Lanes-1:0] runmax,
    output logic                    out_valid,
    output logic    [SideWidth-1:0] out_side,
    output prob_t   [    Lanes-1:0] prob,
    output logic                    busy
);

  localparam int unsigned Stages = 9;

  // OFFSET
  // The integer part of s - m' spans both 17-bit ranges.
  localparam int unsigned WholeBits = ScoreWidth - ScoreFracBits + 1;
  localparam int unsigned MinExponent = 254;

  // PROBABILITY STEP
  localparam int unsigned IndexBits = 6;
  localparam int unsigned RemainderBits = ScoreFracBits - IndexBits;
  localparam int unsigned LinearCoeff = 11629080;
  localparam int unsigned LinearCoeffBits = 24;
  localparam int unsigned LinearBits = RemainderBits + LinearCoeffBits;
  localparam int unsigned LinearShift = 21;
  localparam int unsigned LinearOutBits = LinearBits - LinearShift;
  localparam int unsigned SplitBits = RemainderBits / 2;
  localparam int unsigned PartialBits = RemainderBits + SplitBits;
  localparam int unsigned SquareBits = 2 * RemainderBits;
  localparam int unsigned SquareHalfBits = RemainderBits;
  localparam int unsigned QuadCoeff = 15743;
  localparam int unsigned QuadCoeffBits = 14;
  localparam int unsigned QuadHalfBits = SquareHalfBits + QuadCoeffBits;
  localparam int unsigned QuadCarryBits = QuadHalfBits - SquareHalfBits;
  localparam int unsigned QuadShift = 37;
  localparam int unsigned QuadOutBits = SquareBits + QuadCoeffBits - QuadShift;
  localparam int unsigned CubeBaseBits = RemainderBits - SplitBits;
  localparam int unsigned CubeSquareBits = 2 * CubeBaseBits;
  localparam int unsigned CubeBits = 3 * CubeBaseBits;
  localparam int unsigned CubeCoeff = 227;
  localparam int unsigned CubeCoeffBits = 8;
  localparam int unsigned CubeShift = 30;
  localparam int unsigned CubicOutBits = CubeBits + CubeCoeffBits - CubeShift;
  localparam int unsigned TableBits = 28;
  localparam int unsigned PolyBits = 28;
  localparam int unsigned PolyLowBits = 14;
  localparam int unsigned PolyHighBits = PolyBits - PolyLowBits;
  localparam int unsigned ProductBits = TableBits + PolyBits;
  localparam int unsigned ProductShift = 31;
  localparam logic [ProductBits-1:0] ProductHalf = ProductBits'(1) << (ProductShift - 1);

  typedef logic signed [WholeBits-1:0] whole_t;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][SideWidth-1:0] side_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // STAGE 1: SUBTRACT THE RUNNING MAXIMUM
    // m' is an integer, so only the integer part of the score takes part and
    // the 24 fraction bits pass as they are.
    score_value_t value;
    runmax_t limit;
    logic attended_d1;
    whole_t whole_d1;

    assign value = score[lane].value;
    assign limit = runmax[lane];
    assign attended_d1 = !masked[lane] && !score[lane].poison && !score[lane].neg_inf;
    assign whole_d1 = whole_t'($signed(value[ScoreWidth-1:ScoreFracBits])) - whole_t'(limit);

    logic attended_q1;
    whole_t whole_q1;
    logic [ScoreFracBits-1:0] fraction_q1;

    always_ff @(posedge clk) begin
      attended_q1 <= attended_d1;
      whole_q1    <= whole_d1;
      fraction_q1 <= value[ScoreFracBits-1:0];
    end

    // STAGE 2: CLAMP AND RANGE REDUCTION
    logic above;
    logic zero_d2;
    logic [ProbExpWidth-1:0] nexp_d2;
    logic [ScoreFracBits-1:0] fraction_d2;

    assign above = !whole_q1[WholeBits-1] && (whole_q1 != '0 || fraction_q1 != '0);
    assign zero_d2 = !attended_q1 || whole_q1 < -whole_t'(MinExponent);
    assign nexp_d2 = above ? '0 : ProbExpWidth'(-whole_q1);
    assign fraction_d2 = above ? '0 : fraction_q1;

    logic attended_q2;
    logic zero_q2;
    logic [ProbExpWidth-1:0] nexp_q2;
    logic [IndexBits-1:0] index_q2;
    logic [RemainderBits-1:0] remainder_q2;

    always_ff @(posedge clk) begin
      attended_q2  <= attended_q1;
      zero_q2      <= zero_d2;
      nexp_q2      <= nexp_d2;
      index_q2     <= fraction_d2[ScoreFracBits-1-:IndexBits];
      remainder_q2 <= fraction_d2[RemainderBits-1:0];
    end

    // STAGE 3: LINEAR TERM AND SQUARE HALVES
    // The 18 x 18 square is formed as two 18 x 9 products and added in the
    // next stage, which keeps this stage to one multiplier depth. The cubic
    // term needs only the top 9 bits of r.
    logic [LinearBits-1:0] linear_d3;
    logic [PartialBits-1:0] square_high_d3;
    logic [PartialBits-1:0] square_low_d3;
    logic [CubeBaseBits-1:0] cube_base;
    logic [CubeSquareBits-1:0] cube_square_d3;

    assign linear_d3 = LinearBits'(remainder_q2) * LinearBits'(LinearCoeff);
    assign square_high_d3 = PartialBits'(remainder_q2)
        * PartialBits'(remainder_q2[RemainderBits-1:SplitBits]);
    assign square_low_d3 = PartialBits'(remainder_q2) * PartialBits'(remainder_q2[SplitBits-1:0]);
    assign cube_base = remainder_q2[RemainderBits-1:SplitBits];
    assign cube_square_d3 = CubeSquareBits'(cube_base) * CubeSquareBits'(cube_base);

    logic attended_q3;
    logic zero_q3;
    logic [ProbExpWidth-1:0] nexp_q3;
    logic [IndexBits-1:0] index_q3;
    logic [LinearOutBits-1:0] linear_q3;
    logic [PartialBits-1:0] square_high_q3;
    logic [PartialBits-1:0] square_low_q3;
    logic [CubeBaseBits-1:0] cube_base_q3;
    logic [CubeSquareBits-1:0] cube_square_q3;

    always_ff @(posedge clk) begin
      attended_q3    <= attended_q2;
      zero_q3        <= zero_q2;
      nexp_q3        <= nexp_q2;
      index_q3       <= index_q2;
      linear_q3      <= LinearOutBits'(linear_d3 >> LinearShift);
      square_high_q3 <= square_high_d3;
      square_low_q3  <= square_low_d3;
      cube_base_q3   <= cube_base;
      cube_square_q3 <= cube_square_d3;
    end

    // STAGE 4: SQUARE AND CUBE
    logic [SquareBits-1:0] square_d4;
    logic [  CubeBits-1:0] cube_d4;

    assign square_d4 = {square_high_q3, SplitBits'(0)} + SquareBits'(square_low_q3);
    assign cube_d4   = CubeBits'(cube_square_q3) * CubeBits'(cube_base_q3);

    logic attended_q4;
    logic zero_q4;
    logic [ProbExpWidth-1:0] nexp_q4;
    logic [IndexBits-1:0] index_q4;
    logic [LinearOutBits-1:0] linear_q4;
    logic [SquareBits-1:0] square_q4;
    logic [CubeBits-1:0] cube_q4;

    always_ff @(posedge clk) begin
      attended_q4 <= attended_q3;
      zero_q4     <= zero_q3;
      nexp_q4     <= nexp_q3;
      index_q4    <= index_q3;
      linear_q4   <= linear_q3;
      square_q4   <= square_d4;
      cube_q4     <= cube_d4;
    end

    // STAGE 5: QUADRATIC HALVES AND CUBIC TERM
    // Only the part of the low half above 2^18 is kept, because the bits
    // below it cannot carry into bit 37 of the full product.
    logic [QuadHalfBits-1:0] quad_high_d5;
    logic [QuadHalfBits-1:0] quad_low_d5;
    logic [CubeBits+CubeCoeffBits-1:0] cubic_d5;

    assign quad_high_d5 = QuadHalfBits'(square_q4[SquareBits-1-:SquareHalfBits])
        * QuadHalfBits'(QuadCoeff);
    assign quad_low_d5 = QuadHalfBits'(square_q4[SquareHalfBits-1:0]) * QuadHalfBits'(QuadCoeff);
    assign cubic_d5 = (CubeBits + CubeCoeffBits)'(cube_q4) * (CubeBits + CubeCoeffBits)'(CubeCoeff);

    logic attended_q5;
    logic zero_q5;
    logic [ProbExpWidth-1:0] nexp_q5;
    logic [IndexBits-1:0] index_q5;
    logic [LinearOutBits-1:0] linear_q5;
    logic [QuadHalfBits-1:0] quad_high_q5;
    logic [QuadCarryBits-1:0] quad_low_q5;
    logic [CubicOutBits-1:0] cubic_q5;

    always_ff @(posedge clk) begin
      attended_q5  <= attended_q4;
      zero_q5      <= zero_q4;
      nexp_q5      <= nexp_q4;
      index_q5     <= index_q4;
      linear_q5    <= linear_q4;
      quad_high_q5 <= quad_high_d5;
      quad_low_q5  <= QuadCarryBits'(quad_low_d5 >> SquareHalfBits);
      cubic_q5     <= CubicOutBits'(cubic_d5 >> CubeShift);
    end

    // STAGE 6: QUADRATIC TERM
    logic [ QuadHalfBits:0] quad_sum;
    logic [QuadOutBits-1:0] quad_d6;

    assign quad_sum = (QuadHalfBits + 1)'(quad_high_q5) + (QuadHalfBits + 1)'(quad_low_q5);
    assign quad_d6  = QuadOutBits'(quad_sum >> (QuadShift - SquareHalfBits));

    logic attended_q6;
    logic zero_q6;
    logic [ProbExpWidth-1:0] nexp_q6;
    logic [IndexBits-1:0] index_q6;
    logic [LinearOutBits-1:0] linear_q6;
    logic [QuadOutBits-1:0] quad_q6;
    logic [CubicOutBits-1:0] cubic_q6;

    always_ff @(posedge clk) begin
      attended_q6 <= attended_q5;
      zero_q6     <= zero_q5;
      nexp_q6     <= nexp_q5;
      index_q6    <= index_q5;
      linear_q6   <= linear_q5;
      quad_q6     <= quad_d6;
      cubic_q6    <= cubic_q5;
    end

    // STAGE 7: TABLE AND POLYNOMIAL
    // Q = 2^27 + three terms whose sum stays far below 2^27, so the leading one is
    // placed by concatenation.
    logic [TableBits-1:0] table_d7;
    logic [ PolyBits-1:0] poly_d7;

    rpa_exp2_table u_table (
        .index(index_q6),
        .value(table_d7)
    );

    assign poly_d7 = {
      1'b1, (PolyBits - 1)'(linear_q6) + (PolyBits - 1)'(quad_q6) + (PolyBits - 1)'(cubic_q6)
    };

    logic attended_q7;
    logic zero_q7;
    logic [ProbExpWidth-1:0] nexp_q7;
    logic [TableBits-1:0] table_q7;
    logic [PolyBits-1:0] poly_q7;

    always_ff @(posedge clk) begin
      attended_q7 <= attended_q6;
      zero_q7     <= zero_q6;
      nexp_q7     <= nexp_q6;
      table_q7    <= table_d7;
      poly_q7     <= poly_d7;
    end

    // STAGE 8: HALF PRODUCTS
    logic [ TableBits+PolyLowBits-1:0] low_product_d8;
    logic [TableBits+PolyHighBits-1:0] high_product_d8;

    assign low_product_d8 = (TableBits + PolyLowBits)'(table_q7)
        * (TableBits + PolyLowBits)'(poly_q7[PolyLowBits-1:0]);
    assign high_product_d8 = (TableBits + PolyHighBits)'(table_q7)
        * (TableBits + PolyHighBits)'(poly_q7[PolyBits-1:PolyLowBits]);

    logic attended_q8;
    logic zero_q8;
    logic [ProbExpWidth-1:0] nexp_q8;
    logic [TableBits+PolyLowBits-1:0] low_product_q8;
    logic [TableBits+PolyHighBits-1:0] high_product_q8;

    always_ff @(posedge clk) begin
      attended_q8     <= attended_q7;
      zero_q8         <= zero_q7;
      nexp_q8         <= nexp_q7;
      low_product_q8  <= low_product_d8;
      high_product_q8 <= high_product_d8;
    end

    // STAGE 9: COMBINE, ROUND AND SATURATE
    logic [ProductBits-1:0] product;
    logic [ProductBits-ProductShift-1:0] scaled;
    prob_t prob_d9;

    assign product = {high_product_q8, PolyLowBits'(0)} + ProductBits'(low_product_q8) + ProductHalf;
    assign scaled = (ProductBits - ProductShift)'(product >> ProductShift);

    always_comb begin
      prob_d9 = '{attended: attended_q8, zero: 1'b1, nexp: '0, sig: '0};
      if (!zero_q8) begin
        prob_d9.zero = 1'b0;
        prob_d9.nexp = nexp_q8;
        prob_d9.sig  = scaled[ProbSigWidth] ? '1 : scaled[ProbSigWidth-1:0];
      end
    end

    always_ff @(posedge clk) begin
      prob[lane] <= prob_d9;
    end
  end

  // VALID AND SIDEBAND
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_q <= {side_q[Stages-2:0], in_side};
  end

  assign out_valid = valid_q[Stages-1];
  assign busy = valid_q != '0;
  assign out_side = side_q[Stages-1];

endmodule
