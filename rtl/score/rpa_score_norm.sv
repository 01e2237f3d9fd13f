// Rounds one exact dot product S * 2^(Emax - F) to FP32 over two pipeline stages.
module rpa_score_norm
  import rpa_pkg::*;
#(
    parameter int unsigned SumWidth = 32,
    parameter int unsigned LaneExpWidth = 10,
    parameter int unsigned Frac = 8
) (
    input  logic                     clk,
    input  logic  [    SumWidth-1:0] sum,      // two's complement
    input  logic  [LaneExpWidth-1:0] emax,
    input  logic                     nan,
    input  logic                     pos_inf,
    input  logic                     neg_inf,
    output fp32_t                    result
);

  // FORMAT
  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam int Bias = 127;
  localparam int MinNormalExp = 1 - Bias;
  localparam int MaxField = (1 << FieldBits) - 1;

  localparam int unsigned MagWidth = SumWidth - 1;
  localparam int unsigned ExpWidth = 12;
  localparam int unsigned CountWidth = $clog2(SumWidth);

  // A subnormal shift of SigBits + 2 already leaves only the sticky bit.
  localparam int unsigned MaxDenormShift = SigBits + 2;
  localparam int unsigned DenormShiftWidth = $clog2(MaxDenormShift + 1);
  localparam int unsigned WideWidth = MagWidth + MaxDenormShift;
  localparam int unsigned StickyWidth = WideWidth - SigBits - 1;
  localparam int unsigned KeptWidth = WideWidth - 1;

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef struct packed {
    logic nan;
    logic infinite;
    logic infinite_sign;
    logic sign;
  } flags_t;

  // STAGE N1: MAGNITUDE AND LEADING-ZERO NORMALIZATION
  // The magnitude is padded to SumWidth so that five halving steps find the leading one.
  flags_t flags_d;
  flags_t flags_1;
  logic [MagWidth-1:0] magnitude;
  exp_t lsb_exp;
  logic [SumWidth-1:0] shifted[CountWidth+1];
  logic [CountWidth-1:0] leading_zeros;
  logic [MagWidth-1:0] normal_d;
  logic [MagWidth-1:0] normal_1;
  exp_t msb_exp_d;
  exp_t msb_exp_1;
  logic zero_d;
  logic zero_1;

  assign flags_d.nan = nan || (pos_inf && neg_inf);
  assign flags_d.infinite = pos_inf || neg_inf;
  assign flags_d.infinite_sign = neg_inf;
  assign flags_d.sign = sum[SumWidth-1];
  assign magnitude = MagWidth'(sum[SumWidth-1] ? -sum : sum);
  assign lsb_exp = ExpWidth'($signed(emax)) - exp_t'(Frac);

  assign shifted[0] = {magnitude, 1'b0};

  for (genvar step = 0; step < CountWidth; step++) begin : g_lzc
    localparam int unsigned Span = 1 << (CountWidth - 1 - step);
    assign leading_zeros[CountWidth-1-step] = (shifted[step][SumWidth-1-:Span] == '0);
    assign shifted[step+1] = leading_zeros[CountWidth-1-step] ? shifted[step] << Span : shifted[step];
  end

  assign normal_d = shifted[CountWidth][SumWidth-1-:MagWidth];
  assign msb_exp_d = lsb_exp + exp_t'(MagWidth - 1) - exp_t'(leading_zeros);
  assign zero_d = (magnitude == '0);

  always_ff @(posedge clk) begin
    flags_1   <= flags_d;
    normal_1  <= normal_d;
    msb_exp_1 <= msb_exp_d;
    zero_1    <= zero_d;
  end

  // STAGE N2: SUBNORMAL ALIGNMENT, ROUNDING AND PACKING
  exp_t deficit;
  logic [DenormShiftWidth-1:0] denorm_shift;
  logic [KeptWidth-1:0] wide;  // hidden-bit position dropped, the field carries it
  logic [FracBits-1:0] kept;
  logic guard;
  logic sticky;
  logic [FieldBits-1:0] field;
  logic overflow;
  logic round_up;
  logic [FieldBits+FracBits-1:0] packed_magnitude;
  fp32_t result_d;

  assign deficit = exp_t'(MinNormalExp) - msb_exp_1;

  always_comb begin
    if (deficit > 0) begin
      denorm_shift = (deficit >= exp_t'(MaxDenormShift)) ? DenormShiftWidth'(MaxDenormShift)
                                                          : DenormShiftWidth'(deficit);
      field = '0;
      overflow = 1'b0;
    end else begin
      denorm_shift = '0;
      field = FieldBits'(msb_exp_1 + exp_t'(Bias));
      overflow = (msb_exp_1 >= exp_t'(MaxField - Bias));
    end
  end

  assign wide = KeptWidth'({normal_1, MaxDenormShift'(0)} >> denorm_shift);
  assign kept = wide[KeptWidth-1-:FracBits];
  assign guard = wide[StickyWidth];
  assign sticky = |wide[StickyWidth-1:0];

  // The increment may carry into the exponent field. That covers the step from
  // the largest subnormal to 2^-126 and the overflow from 254 to infinity.
  assign round_up = guard && (sticky || kept[0]);
  assign packed_magnitude = {field, kept} + (FieldBits + FracBits)'(round_up);

  always_comb begin
    if (flags_1.nan) begin
      result_d = Fp32QuietNan;
    end else if (flags_1.infinite) begin
      result_d = {flags_1.infinite_sign, Fp32PosInf[30:0]};
    end else if (zero_1) begin
      result_d = Fp32PosZero;
    end else if (overflow) begin
      result_d = {flags_1.sign, Fp32PosInf[30:0]};
    end else begin
      result_d = {flags_1.sign, packed_magnitude};
    end
  end

  always_ff @(posedge clk) begin
    result <= result_d;
  end

endmodule
