// Correctly rounded FP32 reciprocal by radix-2 restoring division of the significand.
module rpa_wb_recip
  import rpa_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    output logic  in_ready,
    input  fp32_t in_value,
    output logic  out_valid,
    output fp32_t out_value
);

  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam int unsigned FieldMax = (1 << FieldBits) - 1;
  localparam int unsigned CountWidth = $clog2(SigBits + 1);
  localparam int unsigned ExpWidth = 12;
  localparam int Bias = 127;

  // Quotient bits of weight 2^0 down to 2^-25, then a sticky bit from the remainder
  localparam int unsigned QuotientBits = SigBits + 2;
  localparam int unsigned RemainderBits = SigBits + 1;
  localparam int unsigned MagnitudeBits = QuotientBits + 1;
  localparam int unsigned StepWidth = $clog2(QuotientBits + 1);

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef enum logic [2:0] {
    RECIP_IDLE,
    RECIP_NORMALIZE,
    RECIP_DIVIDE,
    RECIP_ROUND,
    RECIP_SPECIAL
  } recip_state_e;

  recip_state_e state;
  logic [StepWidth-1:0] step;

  logic sign;
  logic [FieldBits-1:0] field;
  logic [FracBits-1:0] frac;
  fp32_t special;
  logic [SigBits-1:0] divisor;
  exp_t exponent;
  logic [RemainderBits-1:0] remainder;
  logic [QuotientBits-1:0] quotient;

  logic [SigBits-1:0] raw_sig;
  logic [CountWidth-1:0] leading_zeros;
  logic [RemainderBits:0] difference;
  logic [MagnitudeBits-1:0] magnitude;
  exp_t lsb_exp;
  fp32_t rounded;

  assign in_ready = (state == RECIP_IDLE);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= RECIP_IDLE;
      step      <= '0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= 1'b0;
      case (state)
        RECIP_IDLE: begin
          if (in_valid) begin
            if (in_value[30:FracBits] == FieldBits'(FieldMax) || in_value[30:0] == '0) begin
              state <= RECIP_SPECIAL;
            end else begin
              state <= RECIP_NORMALIZE;
            end
          end
        end
        RECIP_NORMALIZE: begin
          state <= RECIP_DIVIDE;
          step  <= '0;
        end
        RECIP_DIVIDE: begin
          step <= step + 1'b1;
          if (step == StepWidth'(QuotientBits - 1)) state <= RECIP_ROUND;
        end
        RECIP_ROUND, RECIP_SPECIAL: begin
          state     <= RECIP_IDLE;
          out_valid <= 1'b1;
        end
        default: state <= RECIP_IDLE;
      endcase
    end
  end

  // OPERAND CAPTURE
  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      sign  <= in_value[31];
      field <= in_value[30:FracBits];
      frac  <= in_value[FracBits-1:0];
    end
  end

  // Infinity gives +0 whatever its sign, and zero gives an infinity of its own sign.
  always_comb begin
    if (frac != '0 && field == FieldBits'(FieldMax)) begin
      special = Fp32QuietNan;
    end else if (field == FieldBits'(FieldMax)) begin
      special = Fp32PosZero;
    end else begin
      special = {sign, Fp32PosInf[30:0]};
    end
  end

  // NORMALIZE
  assign raw_sig = {field != '0, frac};

  always_comb begin
    leading_zeros = '0;
    for (int bit_index = 0; bit_index < SigBits; bit_index++) begin
      if (raw_sig[bit_index]) leading_zeros = CountWidth'(SigBits - 1 - bit_index);
    end
  end

  // DIVIDE
  assign difference = {1'b0, remainder} - {2'b00, divisor};

  always_ff @(posedge clk) begin
    case (state)
      RECIP_NORMALIZE: begin
        divisor   <= raw_sig << leading_zeros;
        exponent  <= exp_t'((field == '0) ? 1 : int'(field)) - exp_t'(Bias) - exp_t'(leading_zeros);
        remainder <= RemainderBits'(1) << FracBits;
        quotient  <= '0;
      end
      RECIP_DIVIDE: begin
        if (!difference[RemainderBits]) begin
          remainder <= {difference[RemainderBits-2:0], 1'b0};
          quotient  <= {quotient[QuotientBits-2:0], 1'b1};
        end else begin
          remainder <= {remainder[RemainderBits-2:0], 1'b0};
          quotient  <= {quotient[QuotientBits-2:0], 1'b0};
        end
      end
      default: ;
    endcase
  end

  // ROUND
  assign magnitude = {quotient, remainder != '0};
  assign lsb_exp   = -exp_t'(QuotientBits) - exponent;

  rpa_fp32_round #(
      .MagWidth(MagnitudeBits),
      .ExpWidth(ExpWidth)
  ) u_round (
      .sign     (sign),
      .magnitude(magnitude),
      .exponent (lsb_exp),
      .result   (rounded)
  );

  always_ff @(posedge clk) begin
    if (state == RECIP_ROUND) out_value <= rounded;
    if (state == RECIP_SPECIAL) out_value <= special;
  end

endmodule
