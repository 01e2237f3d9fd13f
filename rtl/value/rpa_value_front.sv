// Decodes a V strip against one head's probabilities, finds the group exponent keys and forms the lane products.
module rpa_value_front
  import rpa_pkg::*;
#(
    parameter int unsigned Lanes = NumLanes,
    parameter int unsigned ReferenceCopies = 4,
    localparam int unsigned Bytes = Lanes / PageTokens,  // FP8 elements of a chunk
    localparam int unsigned Pairs = Bytes / 2,  // BF16 elements of a chunk
    localparam int unsigned ChunkWidth = 8 * Bytes,
    localparam int unsigned KeyWidth = 9,
    localparam int unsigned ReferenceWidth = KeyWidth + 1,
    localparam int unsigned ProductWidth = ProbSigWidth + 4
) (
    input logic clk,
    input logic [PageTokens-1:0][Pairs-1:0] bf16,  // one copy per element
    input logic [PageTokens-1:0][Pairs-1:0] mantissa_bf16,  // own copies for the significand select

    // STRIP AND HEAD, CAPTURED AT THE END OF THE READ CYCLE
    input logic  [PageTokens*ChunkWidth-1:0] values,
    input prob_t [           PageTokens-1:0] probs,

    // LANES AND GROUPS, ONE CYCLE AFTER THE CAPTURE
    output logic [     PageTokens-1:0][Bytes-1:0][  ProductWidth-1:0] product,
    output logic [     PageTokens-1:0][Bytes-1:0][      KeyWidth-1:0] key,
    output logic [     PageTokens-1:0][Bytes-1:0]                     sign,
    output logic [ReferenceCopies-1:0][Bytes-1:0][ReferenceWidth-1:0] key_reference,
    output logic [          Bytes-1:0]                                nan,
    output logic [          Bytes-1:0]                                pos_inf,
    output logic [          Bytes-1:0]                                neg_inf
);

  localparam int unsigned FieldWidth = 8;
  localparam int unsigned DigitWidth = 2;
  localparam int unsigned MultipleWidth = ProbSigWidth + DigitWidth;
  localparam int unsigned LowByteShift = 4;  // a BF16 low-byte lane sits 4 bits below its pair

  // OPERAND REGISTERS
  logic [PageTokens-1:0][ChunkWidth-1:0] value_q;
  prob_t [PageTokens-1:0] prob_q;
  logic [PageTokens-1:0] live_d;
  logic [PageTokens-1:0] live;

  for (genvar token = 0; token < PageTokens; token++) begin : g_live
    assign live_d[token] = probs[token].attended && !probs[token].zero;
  end

  always_ff @(posedge clk) begin
    value_q <= values;
    prob_q  <= probs;
    live    <= live_d;
  end

  // TOKENS
  logic [PageTokens-1:0] attended;
  logic [PageTokens-1:0][FieldWidth-1:0] nexp_inverse;
  logic [PageTokens-1:0][MultipleWidth-1:0] multiple1;
  logic [PageTokens-1:0][MultipleWidth-1:0] multiple2;
  logic [PageTokens-1:0][MultipleWidth-1:0] multiple3;

  // The triple takes a full-width adder rather than a ripple, because the lane
  // product ripple follows it in the same cycle.
  for (genvar token = 0; token < PageTokens; token++) begin : g_token
    assign attended[token] = prob_q[token].attended;
    assign nexp_inverse[token] = ~prob_q[token].nexp;
    assign multiple1[token] = MultipleWidth'(prob_q[token].sig);
    assign multiple2[token] = {1'b0, prob_q[token].sig, 1'b0};
    assign multiple3[token] = MultipleWidth'(prob_q[token].sig) + {1'b0, prob_q[token].sig, 1'b0};
  end

  // ELEMENT DECODE
  // Each lane takes its own FP8 byte, or its half of the BF16 significand that it
  // shares with the other byte of its pair, which then has the same key and flags.
  logic [PageTokens-1:0][Bytes-1:0][FieldWidth-1:0] field;
  logic [PageTokens-1:0][Bytes-1:0][3:0] mantissa;
  logic [PageTokens-1:0][Bytes-1:0] value_sign;
  logic [PageTokens-1:0][Bytes-1:0] value_nan;
  logic [PageTokens-1:0][Bytes-1:0] value_inf;
  logic [PageTokens-1:0][Bytes-1:0] value_nonzero;

  always_comb begin
    for (int token = 0; token < PageTokens; token++) begin
      for (int pair = 0; pair < Pairs; pair++) begin
        logic [15:0] element;
        logic [ 7:0] exponent;
        logic [ 6:0] fraction;
        element  = value_q[token][16*pair+:16];
        exponent = element[14:7];
        fraction = element[6:0];
        for (int high = 0; high < 2; high++) begin
          int unsigned lane;
          logic [7:0] byte_bits;
          lane = 2 * pair + high;
          byte_bits = element[8*high+:8];
          if (mantissa_bf16[token][pair]) begin
            mantissa[token][lane] = (high == 1) ? {exponent != '0, fraction[6:4]} : fraction[3:0];
          end else begin
            mantissa[token][lane] = {byte_bits[6:3] != '0, byte_bits[2:0]};
          end
          if (bf16[token][pair]) begin
            field[token][lane] = (exponent == '0) ? 8'd1 : exponent;
            value_sign[token][lane] = element[15];
            value_nan[token][lane] = (exponent == '1) && (fraction != '0);
            value_inf[token][lane] = (exponent == '1) && (fraction == '0);
            value_nonzero[token][lane] = (element[14:0] != '0);
          end else begin
            field[token][lane] = (byte_bits[6:3] == '0) ? 8'd1 : 8'(byte_bits[6:3]);
            value_sign[token][lane] = byte_bits[7];
            value_nan[token][lane] = (byte_bits[6:0] == '1);
            value_inf[token][lane] = 1'b0;
            value_nonzero[token][lane] = (byte_bits[6:0] != '0);
          end
        end
      end
    end
  end

  // KEYS AND GROUP MAXIMA
  // The key of a lane is its value exponent field plus 255 - nexp, so that keys
  // compare as unsigned numbers and the group exponent is a maximum over keys.
  logic [PageTokens-1:0][Bytes-1:0][KeyWidth-1:0] key_d;
  logic [PageTokens-1:0][Bytes-1:0] present;
  logic [Bytes-1:0][PageTokens-1:0][KeyWidth-1:0] group_key;
  logic [Bytes-1:0][PageTokens-1:0] group_present;
  // Without a present lane the sum is zero and the group key does not matter.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Bytes-1:0] group_any;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Bytes-1:0][ReferenceWidth-1:0] key_reference_d;

  for (genvar token = 0; token < PageTokens; token++) begin : g_key_token
    for (genvar lane = 0; lane < Bytes; lane++) begin : g_key_lane
      assign key_d[token][lane] = {1'b0, field[token][lane]} + {1'b0, nexp_inverse[token]};

      assign present[token][lane] = live[token] && !value_nan[token][lane]
          && !value_inf[token][lane] && value_nonzero[token][lane];
      assign group_key[lane][token] = key_d[token][lane];
      assign group_present[lane][token] = present[token][lane];
    end
  end

  // GROUP REFERENCES
  // A BF16 low-byte lane holds the low half of the pair product, which sits four
  // bits below the high half, so its group reference is four more. The search
  // adds the four to both candidates of its last level.
  for (genvar lane = 0; lane < Bytes; lane++) begin : g_group
    rpa_value_maxexp #(
        .Lanes   (PageTokens),
        .KeyWidth(KeyWidth),
        .Offset  (LowByteShift)
    ) u_maxexp (
        .present    (group_present[lane]),
        .key        (group_key[lane]),
        .offset     ((lane % 2 == 0) && bf16[0][lane/2]),
        .any_present(group_any[lane]),
        .key_max    (key_reference_d[lane])
    );
  end

  // LANE PRODUCTS
  // Probability times a 4-bit significand as two radix-4 rows picked from P, 2P and
  // 3P. A token that is not live gives a zero product. The two rows are added by a
  // carry-select adder: the low part ripples from bit 0, and the top SelectWidth bits
  // ripple twice, for a carry in of 0 and of 1, while the low part settles; its carry
  // out picks one. One ripple over the whole width took 1.4 ns of the 2.2 ns cycle.
  localparam int unsigned SelectWidth = 8;
  localparam int unsigned LowWidth = ProductWidth - SelectWidth;

  logic [PageTokens-1:0][Bytes-1:0][ProductWidth-1:0] product_d;

  for (genvar token = 0; token < PageTokens; token++) begin : g_product_token
    for (genvar lane = 0; lane < Bytes; lane++) begin : g_product_lane
      logic [1:0][MultipleWidth-1:0] row;
      logic [ProductWidth-1:0] addend_low;
      logic [ProductWidth-1:0] addend_high;
      logic [LowWidth:0] low_total;
      // The product is below 15 * 2^24, so the carry out of the top part is always clear.
      /* verilator lint_off UNUSEDSIGNAL */
      logic [1:0][SelectWidth:0] high_total;
      /* verilator lint_on UNUSEDSIGNAL */

      for (genvar digit = 0; digit < 2; digit++) begin : g_row
        logic [DigitWidth-1:0] value;
        assign value = mantissa[token][lane][DigitWidth*digit+:DigitWidth];
        assign row[digit] =
            ({MultipleWidth{live[token] && (value == 2'd1)}} & multiple1[token])
            | ({MultipleWidth{live[token] && (value == 2'd2)}} & multiple2[token])
            | ({MultipleWidth{live[token] && (value == 2'd3)}} & multiple3[token]);
      end

      assign addend_low  = ProductWidth'(row[0]);
      assign addend_high = {row[1], 2'b00};

      rpa_value_ripple #(
          .Width(LowWidth)
      ) u_low (
          .a       (addend_low[LowWidth-1:0]),
          .b       (addend_high[LowWidth-1:0]),
          .carry_in(1'b0),
          .sum     (low_total)
      );

      for (genvar carry = 0; carry < 2; carry++) begin : g_high
        rpa_value_ripple #(
            .Width(SelectWidth)
        ) u_high (
            .a       (addend_low[ProductWidth-1:LowWidth]),
            .b       (addend_high[ProductWidth-1:LowWidth]),
            .carry_in(carry == 1),
            .sum     (high_total[carry])
        );
      end

      // The select is written as AND-OR gates, because yosys moves a multiplexer
      // between two adders into the carry chain and rebuilds the single ripple.
      logic low_carry;
      assign low_carry = low_total[LowWidth];
      assign product_d[token][lane] = {
        (high_total[1][SelectWidth-1:0] & {SelectWidth{low_carry}})
            | (high_total[0][SelectWidth-1:0] & {SelectWidth{!low_carry}}),
        low_total[LowWidth-1:0]
      };
    end
  end

  // SPECIAL VALUES
  // An attended token takes part even when its probability underflowed: a NaN value
  // gives NaN and an infinite value an infinity of its sign.
  logic [Bytes-1:0] nan_d;
  logic [Bytes-1:0] pos_inf_d;
  logic [Bytes-1:0] neg_inf_d;

  always_comb begin
    nan_d = '0;
    pos_inf_d = '0;
    neg_inf_d = '0;
    for (int lane = 0; lane < Bytes; lane++) begin
      for (int token = 0; token < PageTokens; token++) begin
        logic infinite;
        infinite = attended[token] && value_inf[token][lane];
        nan_d[lane] = nan_d[lane] || (attended[token] && value_nan[token][lane]);
        pos_inf_d[lane] = pos_inf_d[lane] || (infinite && !value_sign[token][lane]);
        neg_inf_d[lane] = neg_inf_d[lane] || (infinite && value_sign[token][lane]);
      end
    end
  end

  // LANE REGISTERS
  always_ff @(posedge clk) begin
    product <= product_d;
    key     <= key_d;
    sign    <= value_sign;
    nan     <= nan_d;
    pos_inf <= pos_inf_d;
    neg_inf <= neg_inf_d;
  end

  // Every group of tokens in the alignment reads its own copy of the group
  // references, because one register buffered to the sixteen distances of a group
  // cost about 0.3 ns there. The copies carry keep, as the flag copies do.
  for (genvar copy = 0; copy < ReferenceCopies; copy++) begin : g_reference_copy
    (* keep *)
    always_ff @(posedge clk) key_reference[copy] <= key_reference_d;
  end

endmodule
