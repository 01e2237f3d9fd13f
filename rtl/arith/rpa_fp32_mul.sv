// FP32 multiplier with subnormal support and one RNE rounding.
module rpa_fp32_mul
  import rpa_pkg::*;
  import rpa_fp32_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    input  fp32_t a,
    input  fp32_t b,
    output logic  out_valid,
    output fp32_t result
);

  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
  } flags_t;

  fp32_operand_t op_a;
  fp32_operand_t op_b;
  logic [Fp32SigBits-1:0][ProductBits-1:0] partials;
  logic [ProductBits-1:0] tree_sum;
  logic [ProductBits-1:0] tree_carry;
  flags_t flags_d;
  fp32_exp_t exponent_d;
  fp32_exp_t exponent_q;
  logic [ProductBits-1:0] sum_q;
  logic [ProductBits-1:0] carry_q;
  flags_t flags_q1;
  fp32_aligned_t aligned_d;
  fp32_aligned_t aligned_q;
  flags_t flags_q2;
  fp32_t result_d;
  logic [1:0] valid_q;

  // STAGE 1: UNPACK AND CARRY-SAVE PRODUCT
  assign op_a = fp32_unpack(a);
  assign op_b = fp32_unpack(b);

  always_comb begin
    for (int row = 0; row < Fp32SigBits; row++) begin
      partials[row] = op_b.sig[row] ? (ProductBits'(op_a.sig) << row) : '0;
    end
  end

  rpa_csa_tree #(
      .Rows (Fp32SigBits),
      .Width(ProductBits)
  ) u_tree (
      .rows(partials),
      .out_rows({tree_carry, tree_sum})
  );

  assign exponent_d = op_a.exponent + op_b.exponent;

  always_comb begin
    flags_d.sign = op_a.sign ^ op_b.sign;
    flags_d.nan = op_a.nan || op_b.nan || (op_a.infinite && op_b.zero) || (op_b.infinite && op_a.zero);
    flags_d.infinite = op_a.infinite || op_b.infinite;
    flags_d.zero = op_a.zero || op_b.zero;
  end

  always_ff @(posedge clk) begin
    sum_q      <= tree_sum;
    carry_q    <= tree_carry;
    exponent_q <= exponent_d;
    flags_q1   <= flags_d;
  end

  // STAGE 2: CARRY-PROPAGATE ADD AND ALIGNMENT
  assign aligned_d = align_product(sum_q + carry_q, exponent_q);

  always_ff @(posedge clk) begin
    aligned_q <= aligned_d;
    flags_q2  <= flags_q1;
  end

  // STAGE 3: ROUND AND SPECIALS
  always_comb begin
    if (flags_q2.nan) begin
      result_d = Fp32QuietNan;
    end else if (flags_q2.infinite) begin
      result_d = {flags_q2.sign, Fp32PosInf[30:0]};
    end else if (flags_q2.zero) begin
      result_d = Fp32PosZero;
    end else begin
      result_d = round_aligned(flags_q2.sign, aligned_q, 1'b0);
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
