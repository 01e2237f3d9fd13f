// Adds two FP32 values scaled by powers of two and rounds the exact sum once, in three stages.
module rpa_value_add
  import rpa_pkg::*;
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

  localparam int unsigned SigBits = 24;
  localparam int unsigned FracBits = SigBits - 1;
  localparam int unsigned FieldBits = 8;
  localparam int unsigned CountWidth = $clog2(SigBits + 1);
  localparam int unsigned ExpWidth = 12;

  // Two bits below the larger operand's LSB are kept exactly and a third collects
  // every lower bit of the smaller operand as a sticky bit. With the larger magnitude
  // first, the sum or difference is never negative.
  localparam int unsigned ExtraBits = 3;
  localparam int unsigned WindowBits = SigBits + ExtraBits;
  localparam int unsigned SumBits = WindowBits + 1;
  localparam int unsigned AlignShiftWidth = $clog2(WindowBits + 1);
  localparam int unsigned SumCountWidth = $clog2(SumBits + 1);

  typedef logic signed [ExpWidth-1:0] exp_t;

  typedef struct packed {
    logic               sign;
    logic [SigBits-1:0] sig;       // normalized unless zero
    exp_t               exponent;  // the value is sig * 2^(exponent - 150)
    logic               nan;
    logic infinite;
    logic               zero;
  } operand_t;

  function automatic operand_t unpack(input fp32_t value, input shift_t scale);
    operand_t operand;
    logic [FieldBits-1:0] field;
    logic [FracBits-1:0] frac;
    logic [SigBits-1:0] sig;
    logic [CountWidth-1:0] leading_zeros;
    field = value[30:FracBits];
    frac = value[FracBits-1:0];
    sig = {field != '0, frac};
    leading_zeros = '0;
    for (int position = 0; position < SigBits; position++) begin
      if (sig[position]) leading_zeros = CountWidth'(SigBits - 1 - position);
    end
    operand.sign = value[31];
    operand.sig = sig << leading_zeros;
    operand.exponent = exp_t'((field == '0) ? 1 : int'(field)) - exp_t'(scale)
        - exp_t'(leading_zeros);
    operand.nan = (field == '1) && (frac != '0);
    operand.infinite = (field == '1) && (frac == '0);
    operand.zero = (field == '0) && (frac == '0);
    return operand;
  endfunction

  // STAGE 1: UNPACK AND NORMALIZE
  operand_t op_a_q;
  operand_t op_b_q;

  always_ff @(posedge clk) begin
    op_a_q <= unpack(a, ka);
    op_b_q <= unpack(b, kb);
  end

  // STAGE 2: ORDER BY MAGNITUDE, ALIGN AND ADD
  logic a_larger;
  exp_t a_minus_b;
  exp_t b_minus_a;
  exp_t distance;
  logic larger_sign;
  logic [SigBits-1:0] larger_sig;
  exp_t larger_exponent;
  logic smaller_sign;
  logic [SigBits-1:0] smaller_sig;
  logic [AlignShiftWidth-1:0] align_shift;
  logic [WindowBits-1:0] window;
  logic [SigBits-1:0] sticky_mask;
  exp_t sticky_span;
  logic subtract;
  logic [SumBits-1:0] total_d;
  logic nan_d;
  logic infinite_d;
  logic infinite_sign_d;

  assign a_minus_b = op_a_q.exponent - op_b_q.exponent;
  assign b_minus_a = op_b_q.exponent - op_a_q.exponent;
  assign a_larger = !op_a_q.zero && (op_b_q.zero || (a_minus_b > 0)
      || ((a_minus_b == 0) && (op_a_q.sig >= op_b_q.sig)));
  assign larger_sign = a_larger ? op_a_q.sign : op_b_q.sign;
  assign larger_sig = a_larger ? op_a_q.sig : op_b_q.sig;
  assign larger_exponent = a_larger ? op_a_q.exponent : op_b_q.exponent;
  assign smaller_sign = a_larger ? op_b_q.sign : op_a_q.sign;
  assign smaller_sig = a_larger ? op_b_q.sig : op_a_q.sig;
  assign distance = a_larger ? a_minus_b : b_minus_a;

  assign align_shift = (distance >= exp_t'(WindowBits))
      ? AlignShiftWidth'(WindowBits) : AlignShiftWidth'(distance);
  assign sticky_span = distance - exp_t'(ExtraBits);
  assign sticky_mask = (sticky_span >= exp_t'(SigBits)) ? '1
      : ((sticky_span <= 0) ? '0 : ~({SigBits{1'b1}} << sticky_span[CountWidth-1:0]));

  always_comb begin
    window = {smaller_sig, ExtraBits'(0)} >> align_shift;
    window[0] = window[0] || (|(smaller_sig & sticky_mask));
  end

  assign subtract = larger_sign ^ smaller_sign;
  assign total_d = {1'b0, larger_sig, ExtraBits'(0)}
      + (subtract ? ~{1'b0, window} : {1'b0, window}) + SumBits'(subtract);

  assign nan_d = op_a_q.nan || op_b_q.nan
      || (op_a_q.infinite && op_b_q.infinite && (op_a_q.sign != op_b_q.sign));
  assign infinite_d = op_a_q.infinite || op_b_q.infinite;
  assign infinite_sign_d = op_a_q.infinite ? op_a_q.sign : op_b_q.sign;

  logic [SumBits-1:0] total_q;
  exp_t limit_q;
  logic sign_q;
  logic nan_q;
  logic infinite_q;
  logic infinite_sign_q;

  always_ff @(posedge clk) begin
    total_q         <= total_d;
    limit_q         <= larger_exponent;
    sign_q          <= larger_sign;
    nan_q           <= nan_d;
    infinite_q      <= infinite_d;
    infinite_sign_q <= infinite_sign_d;
  end

  // STAGE 3: NORMALIZE, ROUND AND SPECIALS
  // The sum's LSB weighs 2^(exponent - 153), so the exponent of the larger operand
  // is the pack limit of the 28-bit sum.
  logic [SumCountWidth-1:0] leading_zeros;
  fp32_t result_d;

  always_comb begin
    leading_zeros = SumCountWidth'(SumBits);
    for (int position = 0; position < SumBits; position++) begin
      if (total_q[position]) leading_zeros = SumCountWidth'(SumBits - 1 - position);
    end
  end

  rpa_value_pack #(
      .MagWidth(SumBits),
      .ExpWidth(ExpWidth)
  ) u_pack (
      .magnitude    (total_q),
      .leading_zeros(leading_zeros),
      .limit        (limit_q),
      .negative     (sign_q),
      .nan          (nan_q),
      .pos_inf      (infinite_q && !infinite_sign_q),
      .neg_inf      (infinite_q && infinite_sign_q),
      .result       (result_d)
  );

  always_ff @(posedge clk) begin
    result <= result_d;
  end

  // VALID PIPELINE
  logic [1:0] valid_q;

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
