// Adds two FP32 values scaled by powers of two and rounds the exact sum once.
module rpa_fp32_scale_add
  import rpa_pkg::*;
  import rpa_fp32_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   in_valid,
    input  fp32_t  a,
    input  shift_t ka,
    input  fp32_t  b,
    input  shift_t kb,
    output logic   out_valid,
    output fp32_t  result
);

  localparam int unsigned SigBits = Fp32SigBits;
  localparam int unsigned ExpWidth = 12;

  // Two bits below the larger operand's LSB are kept exactly and a third
  // collects every lower bit of the smaller operand as a sticky bit.
  localparam int unsigned ExtraBits = 3;
  localparam int unsigned WindowBits = SigBits + ExtraBits;
  localparam int unsigned SumBits = WindowBits + 1;
  localparam int unsigned MaxAlignShift = WindowBits;
  localparam int unsigned AlignShiftWidth = $clog2(MaxAlignShift + 1);
  localparam int unsigned AlignWideBits = WindowBits + MaxAlignShift;

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef struct packed {
    logic               sign;
    logic [SigBits-1:0] sig;       // normalized unless zero
    exp_t               exponent;  // weight of the sig LSB
    logic               nan;
    logic infinite;
    logic               zero;
  } operand_t;

  typedef struct packed {
    logic               sign;
    logic [SumBits-1:0] magnitude;
    exp_t               exponent;
    logic               nan;
    logic infinite;
    logic               infinite_sign;
  } sum_t;

  // Scaling by 2^-scale only moves the exponent of the unpacked operand.
  function automatic operand_t scaled(input fp32_t value, input shift_t scale);
    fp32_operand_t unpacked;
    operand_t operand;
    unpacked = fp32_unpack(value);
    operand.sign = unpacked.sign;
    operand.sig = unpacked.sig;
    operand.exponent = exp_t'(unpacked.exponent) - exp_t'(scale);
    operand.nan = unpacked.nan;
    operand.infinite = unpacked.infinite;
    operand.zero = unpacked.zero;
    return operand;
  endfunction

  operand_t op_a_d;
  operand_t op_b_d;
  operand_t op_a_q;
  operand_t op_b_q;
  logic larger_sign;
  logic smaller_sign;
  logic [SigBits-1:0] larger_sig;
  logic [SigBits-1:0] smaller_sig;
  exp_t larger_exp;
  exp_t a_minus_b;
  exp_t b_minus_a;
  exp_t distance;
  logic a_is_larger;
  logic [AlignShiftWidth-1:0] align_shift;
  logic [AlignWideBits-1:0] smaller_wide;
  logic [WindowBits-1:0] larger_window;
  logic [WindowBits-1:0] smaller_window;
  logic [SumBits-1:0] total;
  logic [SumBits-1:0] larger_minus_smaller;
  logic [SumBits-1:0] smaller_minus_larger;
  sum_t sum_d;
  sum_t sum_q;
  fp32_t rounded;
  fp32_t result_d;
  logic [1:0] valid_q;

  // STAGE 1: UNPACK AND NORMALIZE
  assign op_a_d = scaled(a, ka);
  assign op_b_d = scaled(b, kb);

  always_ff @(posedge clk) begin
    op_a_q <= op_a_d;
    op_b_q <= op_b_d;
  end

  // STAGE 2: ORDER, ALIGN AND ADD
  assign a_minus_b = op_a_q.exponent - op_b_q.exponent;
  assign b_minus_a = op_b_q.exponent - op_a_q.exponent;
  assign a_is_larger = op_b_q.zero || (!op_a_q.zero && !a_minus_b[ExpWidth-1]);
  assign larger_sign = a_is_larger ? op_a_q.sign : op_b_q.sign;
  assign larger_sig = a_is_larger ? op_a_q.sig : op_b_q.sig;
  assign larger_exp = a_is_larger ? op_a_q.exponent : op_b_q.exponent;
  assign smaller_sign = a_is_larger ? op_b_q.sign : op_a_q.sign;
  assign smaller_sig = a_is_larger ? op_b_q.sig : op_a_q.sig;
  assign distance = a_is_larger ? a_minus_b : b_minus_a;

  assign align_shift = (distance >= exp_t'(MaxAlignShift))
      ? AlignShiftWidth'(MaxAlignShift) : AlignShiftWidth'(distance);
  assign smaller_wide = {smaller_sig, ExtraBits'(0), MaxAlignShift'(0)} >> align_shift;
  assign larger_window = {larger_sig, ExtraBits'(0)};

  always_comb begin
    smaller_window = smaller_wide[AlignWideBits-1-:WindowBits];
    smaller_window[0] = smaller_window[0] || (|smaller_wide[MaxAlignShift-1:0]);
  end

  assign total = SumBits'(larger_window) + SumBits'(smaller_window);
  assign larger_minus_smaller = SumBits'(larger_window) - SumBits'(smaller_window);
  assign smaller_minus_larger = SumBits'(smaller_window) - SumBits'(larger_window);

  always_comb begin
    sum_d.exponent = larger_exp - exp_t'(ExtraBits);
    sum_d.nan = op_a_q.nan || op_b_q.nan
        || (op_a_q.infinite && op_b_q.infinite && (op_a_q.sign != op_b_q.sign));
    sum_d.infinite = op_a_q.infinite || op_b_q.infinite;
    sum_d.infinite_sign = op_a_q.infinite ? op_a_q.sign : op_b_q.sign;
    if (larger_sign == smaller_sign) begin
      sum_d.sign = larger_sign;
      sum_d.magnitude = total;
    end else if (!larger_minus_smaller[SumBits-1]) begin
      sum_d.sign = larger_sign;
      sum_d.magnitude = larger_minus_smaller;
    end else begin
      sum_d.sign = smaller_sign;
      sum_d.magnitude = smaller_minus_larger;
    end
  end

  always_ff @(posedge clk) begin
    sum_q <= sum_d;
  end

  // STAGE 3: ROUND AND SPECIALS
  rpa_fp32_round #(
      .MagWidth(SumBits),
      .ExpWidth(ExpWidth)
  ) u_round (
      .sign     (sum_q.sign),
      .magnitude(sum_q.magnitude),
      .exponent (sum_q.exponent),
      .result   (rounded)
  );

  always_comb begin
    if (sum_q.nan) begin
      result_d = Fp32QuietNan;
    end else if (sum_q.infinite) begin
      result_d = {sum_q.infinite_sign, Fp32PosInf[30:0]};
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
