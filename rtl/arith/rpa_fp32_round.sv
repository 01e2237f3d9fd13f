// Rounds a signed fixed-point magnitude to FP32 with round to nearest even.
module rpa_fp32_round
  import rpa_pkg::*;
#(
    parameter int unsigned MagWidth = 40,
    parameter int unsigned ExpWidth = 12
) (
    input  logic                       sign,
    input  logic        [MagWidth-1:0] magnitude,
    input  logic signed [ExpWidth-1:0] exponent,
    output fp32_t                      result
);

  // FORMAT
  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam int Bias = 127;
  localparam int MinNormalExp = 1 - Bias;
  localparam int MaxField = (1 << FieldBits) - 1;

  // A right shift of SigBits + 2 already leaves only the sticky bit.
  localparam int unsigned MaxDenormShift = SigBits + 2;
  localparam int unsigned DenormShiftWidth = $clog2(MaxDenormShift + 1);

  localparam int unsigned CountWidth = $clog2(MagWidth + 1);
  localparam int unsigned WorkExpWidth = ((ExpWidth > CountWidth) ? ExpWidth : CountWidth) + 3;
  localparam int unsigned WideWidth = MagWidth + SigBits + 1 + MaxDenormShift;

  typedef logic signed [WorkExpWidth-1:0] work_exp_t;

  logic [CountWidth-1:0] leading_zeros;
  logic [MagWidth-1:0] normalized;
  work_exp_t msb_exp;
  work_exp_t denorm_deficit;
  work_exp_t biased;
  logic [DenormShiftWidth-1:0] denorm_shift;
  logic [FieldBits-1:0] field;
  logic [WideWidth-1:0] wide;
  logic [FracBits-1:0] kept;
  logic guard;
  logic sticky;
  logic round_up;
  logic [FieldBits+FracBits-1:0] packed_magnitude;

  // NORMALIZE
  always_comb begin
    leading_zeros = CountWidth'(MagWidth);
    for (int bit_index = 0; bit_index < MagWidth; bit_index++) begin
      if (magnitude[bit_index]) leading_zeros = CountWidth'(MagWidth - 1 - bit_index);
    end
  end

  assign normalized = magnitude << leading_zeros;
  assign msb_exp = work_exp_t'(exponent) + work_exp_t'(MagWidth - 1) - work_exp_t'(leading_zeros);

  // SUBNORMAL ALIGNMENT
  assign denorm_deficit = work_exp_t'(MinNormalExp) - msb_exp;

  always_comb begin
    if (denorm_deficit <= 0) begin
      denorm_shift = '0;
      biased = msb_exp + work_exp_t'(Bias);
    end else begin
      denorm_shift = (denorm_deficit >= work_exp_t'(MaxDenormShift))
          ? DenormShiftWidth'(MaxDenormShift) : DenormShiftWidth'(denorm_deficit);
      biased = '0;
    end
  end

  assign wide = {normalized, (WideWidth - MagWidth)'(0)} >> denorm_shift;
  assign kept = wide[WideWidth-2-:FracBits];
  assign guard = wide[WideWidth-1-SigBits];
  assign sticky = |wide[WideWidth-2-SigBits:0];

  // ROUND
  // The increment may carry into the exponent field, which covers both the
  // step from the largest subnormal to 2^-126 and the overflow to infinity.
  assign round_up = guard && (sticky || kept[0]);
  assign field = FieldBits'(biased);
  assign packed_magnitude = {field, kept} + (FieldBits + FracBits)'(round_up);

  always_comb begin
    if (magnitude == '0) begin
      result = Fp32PosZero;
    end else if (biased >= work_exp_t'(MaxField)) begin
      result = {sign, Fp32PosInf[30:0]};
    end else begin
      result = {sign, packed_magnitude};
    end
  end

endmodule
