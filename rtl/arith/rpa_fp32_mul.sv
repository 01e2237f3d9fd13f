// FP32 multiplier with subnormal support and one RNE rounding.
module rpa_fp32_mul
  import rpa_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t a,
    input  fp32_t b,
    output logic  out_valid,
    output fp32_t result
);

  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam int unsigned HalfBits = SigBits / 2;
  localparam int unsigned ProductBits = 2 * SigBits;
  localparam int unsigned PartialBits = SigBits + HalfBits;
  localparam int unsigned ExpWidth = 11;
  localparam int unsigned FieldMax = (1 << FieldBits) - 1;

  // Exponent of the significand LSB is field - 150, with field 0 read as 1.
  localparam int LsbBias = 150;

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef struct packed {
    logic               sign;
    logic [SigBits-1:0] sig;
    exp_t               exponent;
    logic               nan;
    logic infinite;
    logic               zero;
  } operand_t;

  typedef struct packed {
    logic                   sign;
    logic                   nan;
    logic infinite;
    exp_t                   exponent;
    logic [PartialBits-1:0] low;
    logic [PartialBits-1:0] high;
  } partial_t;

  typedef struct packed {
    logic                   sign;
    logic                   nan;
    logic infinite;
    exp_t                   exponent;
    logic [ProductBits-1:0] product;
  } product_t;

  function automatic operand_t unpack(input fp32_t value);
    operand_t operand;
    logic [FieldBits-1:0] field;
    logic [FracBits-1:0] frac;
    field = value[30:FracBits];
    frac = value[FracBits-1:0];
    operand.sign = value[31];
    operand.sig = {field != '0, frac};
    operand.exponent = exp_t'((field == '0) ? 1 : int'(field)) - exp_t'(LsbBias);
    operand.nan = (field == FieldBits'(FieldMax)) && (frac != '0);
    operand.infinite = (field == FieldBits'(FieldMax)) && (frac == '0);
    operand.zero = (field == '0) && (frac == '0);
    return operand;
  endfunction

  operand_t op_a;
  operand_t op_b;
  partial_t partial_d;
  partial_t partial_q;
  product_t product_d;
  product_t product_q;
  fp32_t rounded;
  fp32_t result_d;
  logic [1:0] valid_q;

  // STAGE 1: UNPACK AND HALF PRODUCTS
  assign op_a = unpack(a);
  assign op_b = unpack(b);

  always_comb begin
    partial_d.sign = op_a.sign ^ op_b.sign;
    partial_d.nan = op_a.nan || op_b.nan || (op_a.infinite && op_b.zero)
        || (op_b.infinite && op_a.zero);
    partial_d.infinite = op_a.infinite || op_b.infinite;
    partial_d.exponent = op_a.exponent + op_b.exponent;
    partial_d.low = op_a.sig * op_b.sig[HalfBits-1:0];
    partial_d.high = op_a.sig * op_b.sig[SigBits-1:HalfBits];
  end

  always_ff @(posedge clk) begin
    partial_q <= partial_d;
  end

  // STAGE 2: COMBINE HALVES
  always_comb begin
    product_d.sign = partial_q.sign;
    product_d.nan = partial_q.nan;
    product_d.infinite = partial_q.infinite;
    product_d.exponent = partial_q.exponent;
    product_d.product = {partial_q.high, HalfBits'(0)} + ProductBits'(partial_q.low);
  end

  always_ff @(posedge clk) begin
    product_q <= product_d;
  end

  // STAGE 3: ROUND AND SPECIALS
  rpa_fp32_round #(
      .MagWidth(ProductBits),
      .ExpWidth(ExpWidth)
  ) u_round (
      .sign     (product_q.sign),
      .magnitude(product_q.product),
      .exponent (product_q.exponent),
      .result   (rounded)
  );

  always_comb begin
    if (product_q.nan) begin
      result_d = Fp32QuietNan;
    end else if (product_q.infinite) begin
      result_d = {product_q.sign, Fp32PosInf[30:0]};
    end else begin
      result_d = rounded;
    end
  end

  always_ff @(posedge clk) begin
    result <= result_d;
  end

  // VALID PIPELINE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      out_valid <= 1'b0;
    end else begin
      valid_q   <= {valid_q[0], in_valid};
      out_valid <= valid_q[1];
    end
  end

endmodule
