// Base-2 exponentials of scores against their heads' running maxima, as 22-bit probabilities.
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
    input  fp32_t   [    Lanes-1:0] score,
    input  runmax_t [    Lanes-1:0] runmax,
    output logic                    out_valid,
    output logic    [SideWidth-1:0] out_side,
    output prob_t   [    Lanes-1:0] prob,
    output logic                    busy
);

  localparam int unsigned Stages = 9;

  // SCORE FORMAT
  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam logic [FieldBits-1:0] FieldMax = '1;

  // Scores of 2^16 and above saturate, and scores below 2^-23 only decide
  // between floor values 0 and -1.
  localparam int unsigned ScaleBits = 22;
  localparam int unsigned IntBits = 38;
  localparam logic [FieldBits-1:0] FieldSaturate = 8'd143;
  localparam logic [FieldBits-1:0] FieldNoShift = 8'd142;
  localparam logic [FieldBits-1:0] FieldTiny = FieldNoShift - FieldBits'(IntBits);
  localparam int unsigned ScaleShiftWidth = 6;
  localparam int unsigned FixedBits = IntBits + 2;
  localparam int unsigned DiffBits = FixedBits + 1;

  // PROBABILITY STEP
  localparam int unsigned IndexBits = 6;
  localparam int unsigned RemainderBits = ScaleBits - IndexBits;
  localparam int unsigned MinExponent = 255;
  localparam int unsigned LinearCoeff = 45426;
  localparam int unsigned LinearCoeffBits = 16;
  localparam int unsigned QuadCoeff = 15743;
  localparam int unsigned QuadCoeffBits = 14;
  localparam int unsigned LinearBits = RemainderBits + LinearCoeffBits;
  localparam int unsigned SquareBits = 2 * RemainderBits;
  localparam int unsigned SquareHalfBits = RemainderBits;
  localparam int unsigned QuadHalfBits = SquareHalfBits + QuadCoeffBits;
  localparam int unsigned LinearShift = 14;
  localparam int unsigned QuadShift = 36;
  localparam int unsigned QuadOutBits = SquareBits + QuadCoeffBits - QuadShift;
  localparam int unsigned TableBits = 24;
  localparam int unsigned PolyBits = 25;
  localparam int unsigned PolyLowBits = 13;
  localparam int unsigned PolyHighBits = PolyBits - PolyLowBits;
  localparam int unsigned ProductBits = TableBits + PolyBits;
  localparam int unsigned ProductShift = 26;

  typedef logic signed [FixedBits-1:0] fixed_t;
  typedef logic signed [DiffBits-1:0] diff_t;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][SideWidth-1:0] side_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // STAGE 1: SCALE BY 2^22
    logic [FieldBits-1:0] field;
    logic [FracBits-1:0] frac;
    logic [SigBits-1:0] sig;
    logic [ScaleShiftWidth-1:0] right_shift;
    logic [2*IntBits-1:0] shifted;
    logic sign_d1;
    logic attended_d1;
    logic saturate_d1;
    logic [IntBits-1:0] whole_d1;
    logic fraction_d1;

    assign field = score[lane][30:FracBits];
    assign frac = score[lane][FracBits-1:0];
    assign sig = {field != '0, frac};
    assign right_shift = ScaleShiftWidth'(FieldNoShift - field);
    assign shifted = {IntBits'(sig) << (IntBits - SigBits), IntBits'(0)} >> right_shift;

    always_comb begin
      sign_d1 = score[lane][31];
      attended_d1 = !masked[lane] && (field != FieldMax);
      saturate_d1 = (field >= FieldSaturate);
      if (field < FieldTiny) begin
        whole_d1 = '0;
        fraction_d1 = (sig != '0);
      end else begin
        whole_d1 = shifted[2*IntBits-1-:IntBits];
        fraction_d1 = |shifted[IntBits-1:0];
      end
    end

    logic sign_q1;
    logic attended_q1;
    logic saturate_q1;
    logic [IntBits-1:0] whole_q1;
    logic fraction_q1;
    runmax_t runmax_q1;

    always_ff @(posedge clk) begin
      sign_q1     <= sign_d1;
      attended_q1 <= attended_d1;
      saturate_q1 <= saturate_d1;
      whole_q1    <= whole_d1;
      fraction_q1 <= fraction_d1;
      runmax_q1   <= runmax[lane];
    end

    // STAGE 2: FLOOR AS A SIGNED VALUE
    fixed_t floor_d2;

    always_comb begin
      if (saturate_q1) begin
        floor_d2 = sign_q1 ? -(fixed_t'(1) <<< IntBits) : (fixed_t'(1) <<< IntBits);
      end else if (sign_q1) begin
        floor_d2 = ~fixed_t'(whole_q1) + fixed_t'(!fraction_q1);
      end else begin
        floor_d2 = fixed_t'(whole_q1);
      end
    end

    logic attended_q2;
    fixed_t floor_q2;
    runmax_t runmax_q2;

    always_ff @(posedge clk) begin
      attended_q2 <= attended_q1;
      floor_q2    <= floor_d2;
      runmax_q2   <= runmax_q1;
    end

    // STAGE 3: SUBTRACT THE RUNNING MAXIMUM
    diff_t offset_d3;

    assign offset_d3 = diff_t'(floor_q2) - (diff_t'(runmax_q2) <<< ScaleBits);

    logic  attended_q3;
    diff_t offset_q3;

    always_ff @(posedge clk) begin
      attended_q3 <= attended_q2;
      offset_q3   <= offset_d3;
    end

    // STAGE 4: RANGE REDUCTION
    diff_t clamped;
    logic [ScaleBits-1:0] fraction;
    logic [RemainderBits-1:0] remainder;
    logic zero_d4;
    logic [ProbExpWidth-1:0] nexp_d4;
    logic [IndexBits-1:0] index_d4;
    logic [LinearBits-1:0] linear_d4;
    logic [SquareBits-1:0] square_d4;

    assign clamped   = offset_q3[DiffBits-1] ? offset_q3 : '0;
    assign fraction  = clamped[ScaleBits-1:0];
    assign remainder = fraction[RemainderBits-1:0];

    always_comb begin
      zero_d4   = !attended_q3 || (clamped < -(diff_t'(MinExponent) <<< ScaleBits));
      nexp_d4   = ProbExpWidth'(-(clamped >>> ScaleBits));
      index_d4  = fraction[ScaleBits-1-:IndexBits];
      linear_d4 = LinearBits'(remainder) * LinearBits'(LinearCoeff);
      square_d4 = SquareBits'(remainder) * SquareBits'(remainder);
    end

    logic attended_q4;
    logic zero_q4;
    logic [ProbExpWidth-1:0] nexp_q4;
    logic [IndexBits-1:0] index_q4;
    logic [LinearBits-1:0] linear_q4;
    logic [SquareBits-1:0] square_q4;

    always_ff @(posedge clk) begin
      attended_q4 <= attended_q3;
      zero_q4 <= zero_d4;
      nexp_q4 <= nexp_d4;
      index_q4 <= index_d4;
      linear_q4 <= linear_d4;
      square_q4 <= square_d4;
    end

    // STAGE 5: TABLE AND QUADRATIC HALVES
    logic [TableBits-1:0] table_d5;
    logic [QuadHalfBits-1:0] quad_high_d5;
    logic [QuadHalfBits-1:0] quad_low_d5;

    rpa_exp2_table u_table (
        .index(index_q4),
        .value(table_d5)
    );

    assign quad_high_d5 = QuadHalfBits'(square_q4[SquareBits-1-:SquareHalfBits])
        * QuadHalfBits'(QuadCoeff);
    assign quad_low_d5 = QuadHalfBits'(square_q4[SquareHalfBits-1:0]) * QuadHalfBits'(QuadCoeff);

    logic attended_q5;
    logic zero_q5;
    logic [ProbExpWidth-1:0] nexp_q5;
    logic [TableBits-1:0] table_q5;
    logic [LinearBits-LinearShift-1:0] linear_q5;
    logic [QuadHalfBits-1:0] quad_high_q5;
    logic [QuadHalfBits-1:0] quad_low_q5;

    always_ff @(posedge clk) begin
      attended_q5  <= attended_q4;
      zero_q5      <= zero_q4;
      nexp_q5      <= nexp_q4;
      table_q5     <= table_d5;
      linear_q5    <= (LinearBits - LinearShift)'(linear_q4 >> LinearShift);
      quad_high_q5 <= quad_high_d5;
      quad_low_q5  <= quad_low_d5;
    end

    // STAGE 6: QUADRATIC TERM
    // Only the part of the low half above 2^16 is added, because the bits
    // below it cannot carry into bit 36 of the full product.
    logic [ QuadHalfBits:0] quad_sum;
    logic [QuadOutBits-1:0] quad_d6;

    assign quad_sum = (QuadHalfBits + 1)'(quad_high_q5)
        + (QuadHalfBits + 1)'(quad_low_q5 >> SquareHalfBits);
    assign quad_d6 = QuadOutBits'(quad_sum >> (QuadShift - SquareHalfBits));

    logic attended_q6;
    logic zero_q6;
    logic [ProbExpWidth-1:0] nexp_q6;
    logic [TableBits-1:0] table_q6;
    logic [LinearBits-LinearShift-1:0] linear_q6;
    logic [QuadOutBits-1:0] quad_q6;

    always_ff @(posedge clk) begin
      attended_q6 <= attended_q5;
      zero_q6 <= zero_q5;
      nexp_q6 <= nexp_q5;
      table_q6 <= table_q5;
      linear_q6 <= linear_q5;
      quad_q6 <= quad_d6;
    end

    // STAGE 7: POLYNOMIAL
    // Q = 2^24 + two terms whose sum stays far below 2^24, so the leading one is
    // placed by concatenation.
    logic [PolyBits-1:0] poly_d7;

    assign poly_d7 = {1'b1, (PolyBits - 1)'(linear_q6) + (PolyBits - 1)'(quad_q6)};

    logic attended_q7;
    logic zero_q7;
    logic [ProbExpWidth-1:0] nexp_q7;
    logic [TableBits-1:0] table_q7;
    logic [PolyBits-1:0] poly_q7;

    always_ff @(posedge clk) begin
      attended_q7 <= attended_q6;
      zero_q7 <= zero_q6;
      nexp_q7 <= nexp_q6;
      table_q7 <= table_q6;
      poly_q7 <= poly_d7;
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

    // STAGE 9: COMBINE AND SATURATE
    logic [ProductBits-1:0] product;
    logic [ProductBits-ProductShift-1:0] scaled;
    prob_t prob_d9;

    assign product = {high_product_q8, PolyLowBits'(0)} + ProductBits'(low_product_q8);
    assign scaled  = (ProductBits - ProductShift)'(product >> ProductShift);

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
