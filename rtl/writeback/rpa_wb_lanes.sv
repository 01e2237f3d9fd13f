// Four exact products against one shared operand, each rounded once to FP32 or BF16.
module rpa_wb_lanes
  import rpa_pkg::*;
  import rpa_fp32_pkg::*;
#(
    parameter int unsigned Lanes = 4,
    parameter int unsigned SideWidth = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                          in_valid,
    input fp32_t         [    Lanes-1:0] in_a,
    input fp32_operand_t                 in_b,     // unpacked, with an exponent beyond FP32
    input logic                          in_bf16,
    input logic          [SideWidth-1:0] in_side,

    // Results leave the rounding stage unregistered, because the RAM write port registers them.
    output logic                          out_valid,
    output fp32_t         [    Lanes-1:0] out_word,    // BF16 results in the low half
    output fp32_operand_t                 out_weight,  // lane 0 to 24 bits, no exponent limit
    output logic                          out_bf16,
    output logic          [SideWidth-1:0] out_side
);

  localparam int unsigned Digits = Fp32SigBits / 2;
  localparam int unsigned MultipleBits = Fp32SigBits + 2;

  typedef struct packed {
    logic sign;
    logic nan;
    logic infinite;
    logic zero;
  } flags_t;

  // SHARED OPERAND
  // The weight or value scale is the same for all lanes, so its multiples for the
  // radix-4 partial products are formed once.
  fp32_operand_t b_q;
  logic [MultipleBits-1:0] triple_d;
  logic [MultipleBits-1:0] triple_q;

  assign triple_d = MultipleBits'(in_b.sig) + (MultipleBits'(in_b.sig) << 1);

  always_ff @(posedge clk) begin
    b_q      <= in_b;
    triple_q <= triple_d;
  end

  // CONTROL PIPELINE
  logic valid_q1;
  logic bf16_q1;
  logic [SideWidth-1:0] side_q1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_q1  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_q1  <= in_valid;
      out_valid <= valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    bf16_q1  <= in_bf16;
    out_bf16 <= bf16_q1;
    side_q1  <= in_side;
    out_side <= side_q1;
  end

  // LANES
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    fp32_operand_t a_q;
    logic [Digits-1:0][ProductBits-1:0] partials;
    logic [ProductBits-1:0] tree_sum;
    logic [ProductBits-1:0] tree_carry;
    flags_t flags_d;
    flags_t flags_q;
    fp32_aligned_t aligned_d;
    fp32_aligned_t aligned_q;

    // STAGE 1: UNPACK
    always_ff @(posedge clk) begin
      a_q <= fp32_unpack(in_a[lane]);
    end

    // STAGE 2: RADIX-4 PRODUCT, CARRY-PROPAGATE ADD AND ALIGNMENT
    always_comb begin
      for (int digit = 0; digit < Digits; digit++) begin
        logic [MultipleBits-1:0] multiple;
        case (a_q.sig[2*digit+:2])
          2'd1: multiple = MultipleBits'(b_q.sig);
          2'd2: multiple = MultipleBits'(b_q.sig) << 1;
          2'd3: multiple = triple_q;
          default: multiple = '0;
        endcase
        partials[digit] = ProductBits'(multiple) << (2 * digit);
      end
    end

    rpa_csa_tree #(
        .Rows (Digits),
        .Width(ProductBits)
    ) u_tree (
        .rows(partials),
        .out_rows({tree_carry, tree_sum})
    );

    assign aligned_d = align_product(tree_sum + tree_carry, a_q.exponent + b_q.exponent);

    always_comb begin
      flags_d.sign = a_q.sign ^ b_q.sign;
      flags_d.nan = a_q.nan || b_q.nan || (a_q.infinite && b_q.zero) || (b_q.infinite && a_q.zero);
      flags_d.infinite = a_q.infinite || b_q.infinite;
      flags_d.zero = a_q.zero || b_q.zero;
    end

    always_ff @(posedge clk) begin
      aligned_q <= aligned_d;
      flags_q   <= flags_d;
    end

    // STAGE 3: ROUND AND SPECIALS
    always_comb begin
      if (flags_q.nan) begin
        out_word[lane] = out_bf16 ? fp32_t'(Bf16QuietNan) : Fp32QuietNan;
      end else if (flags_q.infinite) begin
        out_word[lane] = out_bf16 ? fp32_t'({flags_q.sign, Fp32PosInf[30:16]})
            : {flags_q.sign, Fp32PosInf[30:0]};
      end else if (flags_q.zero) begin
        out_word[lane] = Fp32PosZero;
      end else begin
        out_word[lane] = round_aligned(flags_q.sign, aligned_q, out_bf16);
      end
    end

    // The weight product keeps its exponent, so a subnormal value scale loses no bits.
    if (lane == 0) begin : g_weight
      always_comb begin
        out_weight = round_wide(flags_q.sign, aligned_q);
        out_weight.nan = flags_q.nan;
        out_weight.infinite = !flags_q.nan && flags_q.infinite;
        out_weight.zero = !flags_q.nan && !flags_q.infinite && flags_q.zero;
      end
    end
  end

endmodule
