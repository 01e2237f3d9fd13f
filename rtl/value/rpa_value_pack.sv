// Rounds a magnitude with a known leading-zero count to FP32 by RNE, with gradual underflow and specials.
module rpa_value_pack
  import rpa_pkg::*;
#(
    parameter  int unsigned MagWidth   = ProbSigWidth + 16,
    parameter  int unsigned ExpWidth   = 12,
    localparam int unsigned CountWidth = $clog2(MagWidth + 1)
) (
    input  logic        [  MagWidth-1:0] magnitude,
    input  logic        [CountWidth-1:0] leading_zeros,
    input  logic signed [  ExpWidth-1:0] limit,          // left shift that puts 2^-149 on the LSB
    input  logic                         negative,
    input  logic                         nan,
    input  logic                         pos_inf,
    input  logic                         neg_inf,
    output fp32_t                        result
);

  // With the magnitude's LSB weight 2^K, the limit is K + 125 + MagWidth, and a
  // normal result has the exponent field limit + 1 - leading_zeros.
  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam int unsigned GuardSpan = SigBits;  // right shift reach below the smallest subnormal
  localparam int unsigned FrameWidth = MagWidth + GuardSpan;
  localparam int unsigned GuardPosition = FrameWidth - SigBits - 1;
  localparam int unsigned FrameShiftWidth = $clog2(FrameWidth);

  typedef logic signed [ExpWidth-1:0] exp_t;

  exp_t lead;
  exp_t shift_signed;
  logic underflow;
  logic subnormal;
  logic [FrameWidth-1:0] frame;
  logic [MagWidth-1:0] low_mask;
  exp_t sticky_span;
  logic [FracBits-1:0] kept;  // the leading bit is implied by the field
  logic guard;
  logic sticky;
  exp_t field;
  logic round_up;
  logic [FieldBits+FracBits-1:0] packed_magnitude;

  // NORMALIZE OR DENORMALIZE
  // One left shift by the smaller of the leading zeros and the limit lands either
  // the leading one or the 2^-149 bit on the LSB of the kept bits. A limit below
  // -GuardSpan leaves the whole magnitude below the guard bit.
  assign lead = exp_t'(leading_zeros);
  assign subnormal = (limit < lead);
  assign shift_signed = (subnormal ? limit : lead) + exp_t'(GuardSpan);
  assign underflow = shift_signed < 0;
  assign frame = FrameWidth'(magnitude) << shift_signed[FrameShiftWidth-1:0];

  // Bits of the magnitude that land below the guard position make the sticky bit.
  assign sticky_span = exp_t'(GuardPosition) - shift_signed;
  assign low_mask = (sticky_span >= exp_t'(MagWidth)) ? '1
      : ((sticky_span <= 0) ? '0 : ~({MagWidth{1'b1}} << sticky_span[CountWidth-1:0]));

  assign kept = underflow ? '0 : frame[FrameWidth-2-:FracBits];
  assign guard = !underflow && frame[GuardPosition];
  assign sticky = |(magnitude & low_mask);
  assign field = subnormal ? '0 : limit + exp_t'(1) - lead;

  // ROUND
  // The increment may carry into the exponent field, which covers both the step
  // from the largest subnormal to 2^-126 and the overflow to infinity.
  assign round_up = guard && (sticky || kept[0]);
  assign packed_magnitude = {field[FieldBits-1:0], kept} + (FieldBits + FracBits)'(round_up);

  // SPECIALS
  always_comb begin
    if (nan || (pos_inf && neg_inf)) begin
      result = Fp32QuietNan;
    end else if (pos_inf) begin
      result = Fp32PosInf;
    end else if (neg_inf) begin
      result = Fp32NegInf;
    end else if (magnitude == '0) begin
      result = Fp32PosZero;
    end else if (field >= exp_t'((1 << FieldBits) - 1)) begin
      result = {negative, Fp32PosInf[30:0]};
    end else begin
      result = {negative, packed_magnitude};
    end
  end

endmodule
