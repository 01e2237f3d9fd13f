// Correctly rounded FP32 reciprocal by restoring division, two quotient bits a cycle.
module rpa_wb_recip
  import rpa_pkg::*;
  import rpa_fp32_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  clear,
    input  logic  in_valid,
    output logic  in_ready,
    input  fp32_t in_value,
    output logic  out_valid,
    input  logic  out_ready,
    output fp32_t out_value
);

  // Quotient bits from 2^0 down to 2^-25, the last of them only for the sticky bit
  localparam int unsigned QuotientBits = AlignedBits + 1;
  localparam int unsigned BitsPerCycle = 2;
  localparam int unsigned Steps = QuotientBits / BitsPerCycle;
  localparam int unsigned StepWidth = $clog2(Steps);
  localparam int unsigned RemainderBits = Fp32SigBits + 1;
  localparam logic [Fp32SigBits-1:0] SigOne = Fp32SigBits'(1) << Fp32FracBits;

  typedef enum logic [2:0] {
    RECIP_IDLE,
    RECIP_LOAD,
    RECIP_DIVIDE,
    RECIP_ROUND,
    RECIP_DONE
  } recip_state_e;

  recip_state_e state;
  logic [StepWidth-1:0] step;

  fp32_t value;
  fp32_operand_t operand;
  logic power_of_two;
  logic [Fp32SigBits-1:0] divisor;
  logic [RemainderBits-1:0] remainder;
  logic [QuotientBits-1:0] quotient;
  fp32_exp_t exponent;

  logic [RemainderBits:0] first_difference;
  logic [RemainderBits-1:0] first_remainder;
  logic [RemainderBits:0] second_difference;
  logic [RemainderBits-1:0] second_remainder;
  fp32_aligned_t aligned;

  assign in_ready  = (state == RECIP_IDLE);
  assign out_valid = (state == RECIP_DONE);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      state <= RECIP_IDLE;
      step  <= '0;
    end else begin
      case (state)
        RECIP_IDLE: begin
          step <= '0;
          if (in_valid) state <= RECIP_LOAD;
        end
        RECIP_LOAD: begin
          state <= (operand.nan || operand.infinite || operand.zero) ? RECIP_ROUND : RECIP_DIVIDE;
        end
        RECIP_DIVIDE: begin
          step <= step + 1'b1;
          if (step == StepWidth'(Steps - 1)) state <= RECIP_ROUND;
        end
        RECIP_ROUND: state <= RECIP_DONE;
        RECIP_DONE: begin
          if (out_ready) state <= RECIP_IDLE;
        end
        default: state <= RECIP_IDLE;
      endcase
    end
  end

  // OPERAND
  // The operand is registered before it is unpacked, because it comes from the
  // head state link. A significand of exactly one divides 1, any other divides 2,
  // so that the quotient always lies in [1, 2) with its MSB at 2^0.
  always_ff @(posedge clk) begin
    if (in_valid && in_ready) value <= in_value;
  end

  assign operand = fp32_unpack(value);
  assign power_of_two = (operand.sig == SigOne);

  always_ff @(posedge clk) begin
    if (state == RECIP_LOAD) begin
      divisor   <= operand.sig;
      remainder <= RemainderBits'(SigOne) << !power_of_two;
      exponent  <= -operand.exponent - fp32_exp_t'(Fp32FracBits) - fp32_exp_t'(!power_of_two);
    end else if (state == RECIP_DIVIDE) begin
      remainder <= second_remainder;
    end
  end

  // DIVIDE
  assign first_difference = {1'b0, remainder} - (RemainderBits + 1)'(divisor);
  assign first_remainder = first_difference[RemainderBits]
      ? {remainder[RemainderBits-2:0], 1'b0} : {first_difference[RemainderBits-2:0], 1'b0};
  assign second_difference = {1'b0, first_remainder} - (RemainderBits + 1)'(divisor);
  assign second_remainder = second_difference[RemainderBits]
      ? {first_remainder[RemainderBits-2:0], 1'b0} : {second_difference[RemainderBits-2:0], 1'b0};

  always_ff @(posedge clk) begin
    if (state == RECIP_LOAD) begin
      quotient <= '0;
    end else if (state == RECIP_DIVIDE) begin
      quotient <= {
        quotient[QuotientBits-3:0],
        !first_difference[RemainderBits],
        !second_difference[RemainderBits]
      };
    end
  end

  // ROUND
  // The operand register holds until the result is out, so its flags are read here.
  // Infinity gives +0 whatever its sign, and zero gives an infinity of its own sign.
  assign aligned.sig = quotient[QuotientBits-1:1];
  assign aligned.sticky = quotient[0] || (remainder != '0);
  assign aligned.exponent = exponent;

  always_ff @(posedge clk) begin
    if (state == RECIP_ROUND) begin
      if (operand.nan) begin
        out_value <= Fp32QuietNan;
      end else if (operand.infinite) begin
        out_value <= Fp32PosZero;
      end else if (operand.zero) begin
        out_value <= {operand.sign, Fp32PosInf[30:0]};
      end else begin
        out_value <= round_aligned(operand.sign, aligned, 1'b0);
      end
    end
  end

endmodule
