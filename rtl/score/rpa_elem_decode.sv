// Decodes one BF16 or FP8 E4M3 element into sign, integer significand and biased exponent.
module rpa_elem_decode
  import rpa_pkg::*;
#(
    localparam int unsigned ElemWidth  = 16,
    localparam int unsigned SigWidth   = 8,
    localparam int unsigned FieldWidth = 8
) (
    input  fmt_e                  fmt,
    input  logic [ ElemWidth-1:0] element,  // FP8 in bits [7:0]
    output logic                  sign,
    output logic [  SigWidth-1:0] sig,
    output logic [FieldWidth-1:0] field,    // exponent field, 0 read as 1
    output logic                  nan,
    output logic                  infinite
);

  // FIELDS
  localparam int unsigned Bf16FracBits = 7;
  localparam int unsigned Fp8FracBits = 3;
  localparam int unsigned Fp8FieldBits = 4;
  localparam int unsigned Fp8PadBits = SigWidth - 1 - Fp8FracBits;

  logic [  FieldWidth-1:0] bf16_field;
  logic [Bf16FracBits-1:0] bf16_frac;
  logic [Fp8FieldBits-1:0] fp8_field;
  logic [ Fp8FracBits-1:0] fp8_frac;

  assign bf16_field = element[ElemWidth-2-:FieldWidth];
  assign bf16_frac  = element[Bf16FracBits-1:0];
  assign fp8_field  = element[Fp8FieldBits+Fp8FracBits-1-:Fp8FieldBits];
  assign fp8_frac   = element[Fp8FracBits-1:0];

  // The exponent of the significand LSB is field - 134 for BF16 and field - 14
  // for FP8. Infinity and NaN keep the significand of a normal number, and only
  // a zero element has a zero significand.
  always_comb begin
    if (fmt == FMT_BF16) begin
      sign = element[ElemWidth-1];
      sig = {bf16_field != '0, bf16_frac};
      field = (bf16_field == '0) ? FieldWidth'(1) : bf16_field;
      nan = (bf16_field == '1) && (bf16_frac != '0);
      infinite = (bf16_field == '1) && (bf16_frac == '0);
    end else begin
      sign = element[Fp8FieldBits+Fp8FracBits];
      sig = {fp8_field != '0, fp8_frac, Fp8PadBits'(0)};
      field = (fp8_field == '0) ? FieldWidth'(1) : FieldWidth'(fp8_field);
      nan = (fp8_field == '1) && (fp8_frac == '1);
      infinite = 1'b0;
    end
  end

endmodule
