// Exact products of eight FP32 elements and one weight, each rounded once to BF16.
module rpa_wb_round
  import rpa_pkg::*;
#(
    parameter int unsigned SideWidth = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        in_valid,
    input  data_t                       in_row,
    input  fp32_t                       in_weight,
    input  logic  [SideWidth-1:0]       in_side,
    output logic                        out_valid,
    output logic  [AccPerRow-1:0][15:0] out_row,
    output logic  [SideWidth-1:0]       out_side
);

  localparam int unsigned Stages = 6;
  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam int unsigned FieldMax = (1 << FieldBits) - 1;
  localparam int unsigned CountWidth = $clog2(SigBits + 1);
  localparam int unsigned HalfBits = SigBits / 2;
  localparam int unsigned PartialBits = SigBits + HalfBits;
  localparam int unsigned ProductBits = 2 * SigBits;
  localparam int unsigned SplitBits = PartialBits / 2;
  localparam int unsigned ExpWidth = 11;
  localparam int Bias = 127;
  localparam int MinNormalExp = 1 - Bias;

  // BF16 keeps 8 significant bits, and a right shift of 9 leaves only sticky bits.
  localparam int unsigned KeptBits = 8;
  localparam int unsigned MaxDenormShift = KeptBits + 1;
  localparam int unsigned DenormShiftWidth = $clog2(MaxDenormShift + 1);
  localparam int unsigned WideBits = ProductBits + MaxDenormShift;
  localparam logic [15:0] Bf16PosInf = 16'h7F80;

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef struct packed {
    logic               sign;
    logic [SigBits-1:0] sig;       // normalized unless zero
    exp_t               exponent;  // weight of the sig MSB
    logic               nan;
    logic infinite;
    logic               zero;
  } operand_t;

  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
  } flags_t;

  function automatic operand_t unpack(input fp32_t value);
    operand_t operand;
    logic [FieldBits-1:0] field;
    logic [FracBits-1:0] frac;
    logic [SigBits-1:0] sig;
    logic [CountWidth-1:0] leading_zeros;
    field = value[30:FracBits];
    frac = value[FracBits-1:0];
    sig = {field != '0, frac};
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < SigBits; bit_index++) begin
      if (sig[bit_index]) leading_zeros = CountWidth'(SigBits - 1 - bit_index);
    end
    operand.sign = value[31];
    operand.sig = sig << leading_zeros;
    operand.exponent = exp_t'((field == '0) ? 1 : int'(field)) - exp_t'(Bias)
        - exp_t'(leading_zeros);
    operand.nan = (field == FieldBits'(FieldMax)) && (frac != '0);
    operand.infinite = (field == FieldBits'(FieldMax)) && (frac == '0);
    operand.zero = (field == '0) && (frac == '0);
    return operand;
  endfunction

  // VALID AND SIDEBAND PIPELINE
  logic [Stages-1:0] valid_pipe;
  logic [Stages-1:0][SideWidth-1:0] side_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    side_pipe <= {side_pipe[Stages-2:0], in_side};
  end

  assign out_valid = valid_pipe[Stages-1];
  assign out_side  = side_pipe[Stages-1];

  // LANES
  for (genvar lane = 0; lane < AccPerRow; lane++) begin : g_lanes
    operand_t op_acc_d;
    operand_t op_weight_d;
    operand_t op_acc_q;
    operand_t op_weight_q;
    flags_t flags_2;
    flags_t flags_3;
    flags_t flags_4;
    flags_t flags_5;
    exp_t exp_2;
    exp_t exp_3;
    exp_t exp_4;
    exp_t exp_5;
    logic [PartialBits-1:0] low_2;
    logic [PartialBits-1:0] high_2;
    logic [SplitBits:0] sum_low_3;
    logic [SplitBits-1:0] high_upper_3;
    logic [PartialBits-HalfBits-SplitBits-1:0] low_upper_3;
    logic [HalfBits-1:0] tail_3;
    logic [ProductBits-1:0] product_4;
    logic [ProductBits-1:0] normal_sig;
    exp_t normal_exp;
    exp_t deficit;
    logic [DenormShiftWidth-1:0] denorm_shift;
    logic [WideBits-1:0] wide;
    logic [FieldBits-1:0] field_5;
    logic [KeptBits-2:0] fraction_5;
    logic guard_5;
    logic sticky_5;
    logic [14:0] packed_magnitude;
    logic round_up;
    logic [15:0] result;

    // STAGE 1: UNPACK AND NORMALIZE
    assign op_acc_d = unpack(in_row[32*lane+:32]);
    assign op_weight_d = unpack(in_weight);

    always_ff @(posedge clk) begin
      op_acc_q <= op_acc_d;
      op_weight_q <= op_weight_d;
    end

    // STAGE 2: HALF PRODUCTS
    always_ff @(posedge clk) begin
      flags_2.sign <= op_acc_q.sign ^ op_weight_q.sign;
      flags_2.nan <= op_acc_q.nan || op_weight_q.nan || (op_acc_q.infinite && op_weight_q.zero)
          || (op_weight_q.infinite && op_acc_q.zero);
      flags_2.infinite <= op_acc_q.infinite || op_weight_q.infinite;
      flags_2.zero <= op_acc_q.zero || op_weight_q.zero;
      exp_2 <= op_acc_q.exponent + op_weight_q.exponent;
      low_2 <= op_acc_q.sig * op_weight_q.sig[HalfBits-1:0];
      high_2 <= op_acc_q.sig * op_weight_q.sig[SigBits-1:HalfBits];
    end

    // STAGE 3: LOWER HALF OF THE COMBINING ADD
    always_ff @(posedge clk) begin
      flags_3 <= flags_2;
      exp_3 <= exp_2;
      tail_3 <= low_2[HalfBits-1:0];
      sum_low_3 <= (SplitBits + 1)'(low_2[HalfBits+:SplitBits])
          + (SplitBits + 1)'(high_2[SplitBits-1:0]);
      high_upper_3 <= high_2[PartialBits-1:SplitBits];
      low_upper_3 <= low_2[PartialBits-1:HalfBits+SplitBits];
    end

    // STAGE 4: UPPER HALF WITH CARRY
    always_ff @(posedge clk) begin
      flags_4 <= flags_3;
      exp_4 <= exp_3;
      product_4 <= {
        high_upper_3 + SplitBits'(low_upper_3) + SplitBits'(sum_low_3[SplitBits]),
        sum_low_3[SplitBits-1:0],
        tail_3
      };
    end

    // STAGE 5: NORMALIZE AND ALIGN TO THE BF16 GRID
    always_comb begin
      if (product_4[ProductBits-1]) begin
        normal_sig = product_4;
        normal_exp = exp_4 + exp_t'(1);
      end else begin
        normal_sig = product_4 << 1;
        normal_exp = exp_4;
      end
      deficit = exp_t'(MinNormalExp) - normal_exp;
      if (deficit <= 0) begin
        denorm_shift = '0;
      end else if (deficit >= exp_t'(MaxDenormShift)) begin
        denorm_shift = DenormShiftWidth'(MaxDenormShift);
      end else begin
        denorm_shift = DenormShiftWidth'(deficit);
      end
      wide = {normal_sig, MaxDenormShift'(0)} >> denorm_shift;
    end

    always_ff @(posedge clk) begin
      flags_5 <= flags_4;
      exp_5 <= normal_exp;
      field_5 <= (deficit <= 0) ? FieldBits'(normal_exp + exp_t'(Bias)) : '0;
      fraction_5 <= wide[WideBits-2-:KeptBits-1];
      guard_5 <= wide[WideBits-1-KeptBits];
      sticky_5 <= |wide[WideBits-2-KeptBits:0];
    end

    // STAGE 6: ROUND AND SPECIALS
    // The increment may carry into the exponent field, which covers both the
    // step from the largest subnormal to 2^-126 and the overflow to infinity.
    assign round_up = guard_5 && (sticky_5 || fraction_5[0]);
    assign packed_magnitude = {field_5, fraction_5} + 15'(round_up);

    always_comb begin
      if (flags_5.nan) begin
        result = Bf16QuietNan;
      end else if (flags_5.infinite) begin
        result = {flags_5.sign, Bf16PosInf[14:0]};
      end else if (flags_5.zero) begin
        result = '0;
      end else if (exp_5 + exp_t'(Bias) >= exp_t'(FieldMax)) begin
        result = {flags_5.sign, Bf16PosInf[14:0]};
      end else begin
        result = {flags_5.sign, packed_magnitude};
      end
    end

    always_ff @(posedge clk) begin
      out_row[lane] <= result;
    end
  end

endmodule
