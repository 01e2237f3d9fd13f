// FP32 operand decoding and the rounding of exact products, shared by the FP32 datapaths.
package rpa_fp32_pkg;

  // FORMAT
  localparam int unsigned Fp32SigBits = 24;
  localparam int unsigned Fp32FracBits = Fp32SigBits - 1;
  localparam int unsigned Fp32FieldBits = 8;
  localparam int unsigned Fp32FieldMax = (1 << Fp32FieldBits) - 1;
  localparam int unsigned Bf16FracBits = 7;
  localparam int Fp32Bias = 127;

  // The LSB of an unpacked significand has weight 2^(field - 150), with field 0 read as 1.
  localparam int Fp32LsbBias = Fp32Bias + Fp32FracBits;

  // Exponents stay within -471 and 383, the range of a product of an FP32 operand and an
  // output weight.
  localparam int unsigned Fp32ExpBits = 10;

  // An aligned value keeps the FP32 significand and one guard bit above its sticky bit.
  localparam int unsigned AlignedBits = Fp32SigBits + 1;
  localparam int unsigned ProductBits = 2 * Fp32SigBits;

  // A subnormal shift of AlignedBits + 1 already leaves only sticky bits.
  localparam int unsigned DenormMax = AlignedBits + 1;
  localparam int unsigned DenormWidth = $clog2(DenormMax + 1);

  localparam int unsigned LeadWidth = $clog2(Fp32SigBits);

  typedef logic signed [Fp32ExpBits-1:0] fp32_exp_t;
  typedef logic signed [Fp32ExpBits:0] fp32_biased_t;

  localparam fp32_biased_t BiasedMax = fp32_biased_t'(Fp32FieldMax);
  localparam fp32_biased_t BiasedDenormCap = fp32_biased_t'(1 - int'(DenormMax));

  typedef struct packed {
    logic                   sign;
    logic [Fp32SigBits-1:0] sig;       // normalized unless zero
    fp32_exp_t              exponent;  // weight of the sig LSB
    logic                   nan;
    logic infinite;
    logic                   zero;
  } fp32_operand_t;

  typedef struct packed {
    logic [AlignedBits-1:0] sig;       // MSB set, guard bit last
    logic                   sticky;    // a bit below the guard bit is set
    fp32_exp_t              exponent;  // weight of the sig MSB
  } fp32_aligned_t;

  // FP32 fields with subnormals normalized, so that the MSB of a non-zero sig is set
  function automatic fp32_operand_t fp32_unpack(input logic [31:0] value);
    fp32_operand_t operand;
    logic [Fp32FieldBits-1:0] field;
    logic [Fp32FracBits-1:0] frac;
    logic [Fp32SigBits-1:0] sig;
    logic [LeadWidth-1:0] lead;
    field = value[30:Fp32FracBits];
    frac  = value[Fp32FracBits-1:0];
    sig   = {field != '0, frac};
    lead  = '0;
    for (int bit_index = 0; bit_index < Fp32SigBits; bit_index++) begin
      if (sig[bit_index]) lead = LeadWidth'(Fp32SigBits - 1 - bit_index);
    end
    operand.sign = value[31];
    operand.sig = sig << lead;
    operand.exponent = fp32_exp_t'((field == '0) ? 1 : int'(field)) - fp32_exp_t'(Fp32LsbBias)
        - fp32_exp_t'(lead);
    operand.nan = (field == Fp32FieldBits'(Fp32FieldMax)) && (frac != '0);
    operand.infinite = (field == Fp32FieldBits'(Fp32FieldMax)) && (frac == '0);
    operand.zero = (field == '0) && (frac == '0);
    return operand;
  endfunction

  // Exact product of two normalized significands, MSB first, bits below the guard folded
  function automatic fp32_aligned_t align_product(input logic [ProductBits-1:0] product,
                                                  input fp32_exp_t lsb_exponent);
    fp32_aligned_t aligned;
    if (product[ProductBits-1]) begin
      aligned.sig = product[ProductBits-1-:AlignedBits];
      aligned.sticky = |product[ProductBits-1-AlignedBits:0];
      aligned.exponent = lsb_exponent + fp32_exp_t'(ProductBits - 1);
    end else begin
      aligned.sig = product[ProductBits-2-:AlignedBits];
      aligned.sticky = |product[ProductBits-2-AlignedBits:0];
      aligned.exponent = lsb_exponent + fp32_exp_t'(ProductBits - 2);
    end
    return aligned;
  endfunction

  // RNE rounding of a finite non-zero aligned value to 24 significant bits, with no exponent
  // limit, as a normalized operand
  function automatic fp32_operand_t round_wide(input logic sign, input fp32_aligned_t aligned);
    fp32_operand_t operand;
    logic [Fp32SigBits:0] sum;
    logic increment;
    increment = aligned.sig[0] && (aligned.sticky || aligned.sig[1]);
    sum = (Fp32SigBits + 1)'(aligned.sig[AlignedBits-1:1]) + (Fp32SigBits + 1)'(increment);
    operand.sign = sign;
    operand.sig = sum[Fp32SigBits] ? Fp32SigBits'(1) << Fp32FracBits : sum[Fp32SigBits-1:0];
    operand.exponent = aligned.exponent - fp32_exp_t'(Fp32FracBits) + fp32_exp_t'(sum[Fp32SigBits]);
    operand.nan = 1'b0;
    operand.infinite = 1'b0;
    operand.zero = 1'b0;
    return operand;
  endfunction

  // RNE rounding of a finite non-zero aligned value to FP32, or to BF16 in the low half.
  // Values below 2^-126 round on the subnormal grid, and a non-zero value that rounds
  // to zero keeps its sign.
  function automatic logic [31:0] round_aligned(input logic sign, input fp32_aligned_t aligned,
                                                input logic bf16);
    fp32_biased_t biased;
    logic [DenormWidth-1:0] denorm;
    logic [AlignedBits-1:0] shifted;
    logic lost;
    logic [Fp32FieldBits-1:0] field;
    logic [Fp32SigBits-2:0] fp32_frac;
    logic [Bf16FracBits-1:0] bf16_frac;
    logic fp32_guard;
    logic bf16_guard;
    logic fp32_sticky;
    logic bf16_sticky;
    logic [30:0] fp32_magnitude;
    logic [14:0] bf16_magnitude;
    logic overflow;

    biased   = fp32_biased_t'(aligned.exponent) + fp32_biased_t'(Fp32Bias);
    overflow = biased >= BiasedMax;
    if (biased > 0) begin
      denorm = '0;
      field  = Fp32FieldBits'(biased);
    end else begin
      denorm = (biased <= BiasedDenormCap) ? DenormWidth'(DenormMax) : DenormWidth'(1 - biased);
      field  = '0;
    end

    shifted = aligned.sig >> denorm;
    lost = |(aligned.sig & ~({AlignedBits{1'b1}} << denorm));

    fp32_frac = shifted[AlignedBits-2:1];
    fp32_guard = shifted[0];
    fp32_sticky = aligned.sticky || lost;
    bf16_frac = shifted[AlignedBits-2-:Bf16FracBits];
    bf16_guard = shifted[AlignedBits-2-Bf16FracBits];
    bf16_sticky = fp32_sticky || (|shifted[AlignedBits-3-Bf16FracBits:0]);

    // The increment may carry into the field, which covers both the step from the
    // largest subnormal to 2^-126 and the overflow to infinity.
    fp32_magnitude = {field, fp32_frac} + 31'(fp32_guard && (fp32_sticky || fp32_frac[0]));
    bf16_magnitude = {field, bf16_frac} + 15'(bf16_guard && (bf16_sticky || bf16_frac[0]));

    if (bf16) begin
      return {16'h0000, sign, overflow ? 15'h7F80 : bf16_magnitude};
    end
    return {sign, overflow ? 31'h7F80_0000 : fp32_magnitude};
  endfunction

endpackage
