// Aligns the lane products of two neighbouring elements and reduces each group to a carry-save pair.
module rpa_value_align
  import rpa_pkg::*;
#(
    localparam int unsigned ProductWidth = ProbSigWidth + 4,
    localparam int unsigned KeyWidth = 9,
    localparam int unsigned ReferenceWidth = KeyWidth + 1,
    localparam int unsigned DistanceWidth = 6,
    localparam int unsigned WindowWidth = ProductWidth + 8,  // (M << 4) of a 30-bit lane product
    localparam int unsigned SumWidth = WindowWidth + 5,
    localparam int unsigned Sides = 2  // low and high byte of the pair
) (
    input logic clk,
    input logic bf16,

    input logic [Sides-1:0][    PageTokens-1:0][ProductWidth-1:0] product,
    input logic [Sides-1:0][    PageTokens-1:0][    KeyWidth-1:0] key,
    input logic [Sides-1:0][    PageTokens-1:0]                   sign,
    input logic [Sides-1:0][ReferenceWidth-1:0]                   key_reference,

    output logic [Sides-1:0][SumWidth-1:0] sum,
    output logic [Sides-1:0][SumWidth-1:0] carry
);

  localparam int unsigned Rows = PageTokens + 1;
  localparam int unsigned CountWidth = $clog2(PageTokens + 1);
  localparam int unsigned CarrySpan = ProductWidth;
  localparam int unsigned PairShift = 4;
  localparam int unsigned SelectWidth = 1 << DistanceWidth;
  localparam int unsigned Low = 0;
  localparam int unsigned High = 1;

  // ALIGNMENT
  // A distance past the 34-bit window saturates, and the shifter then returns zero.
  // A key above the group reference belongs to a lane that is not present.
  logic [Sides-1:0][PageTokens-1:0][DistanceWidth-1:0] distance;
  logic [Sides-1:0][PageTokens-1:0][  WindowWidth-1:0] aligned;

  for (genvar side = 0; side < Sides; side++) begin : g_side_align
    for (genvar token = 0; token < PageTokens; token++) begin : g_token
      logic [ReferenceWidth:0] difference;

      rpa_value_ripple #(
          .Width(ReferenceWidth)
      ) u_difference (
          .a       (key_reference[side]),
          .b       (~ReferenceWidth'(key[side][token])),
          .carry_in(1'b1),
          .sum     (difference)
      );

      assign distance[side][token] = (!difference[ReferenceWidth]
          || (difference[ReferenceWidth-1:DistanceWidth] != '0))
          ? '1 : difference[DistanceWidth-1:0];
      assign aligned[side][token] = {product[side][token], 8'b0} >> distance[side][token];
    end
  end

  // BF16 PAIR CARRY
  // A BF16 product is hi * 16 + lo, aligned as one number. The two halves are
  // aligned apart, so the carry out of their dropped bits is added back here: it is
  // the carry into bit d - 8 of hi + (lo >> 4), for the pair distance d.
  logic [PageTokens-1:0] pair_carry;

  for (genvar token = 0; token < PageTokens; token++) begin : g_pair
    logic [CarrySpan-1:0] high_bits;
    logic [CarrySpan-1:0] low_bits;
    logic [CarrySpan:0] chain;
    logic [SelectWidth-1:0] select;

    assign high_bits = product[High][token];
    assign low_bits  = CarrySpan'(product[Low][token] >> PairShift);
    assign chain[0]  = 1'b0;

    for (genvar position = 0; position < CarrySpan; position++) begin : g_chain
      assign chain[position+1] = (high_bits[position] & low_bits[position])
          | (chain[position] & (high_bits[position] | low_bits[position]));
    end

    always_comb begin
      select = '0;
      for (int position = 1; position < CarrySpan; position++) begin
        if (position + 8 < WindowWidth) select[position+8] = chain[position];
      end
    end

    assign pair_carry[token] = bf16 && select[distance[High][token]];
  end

  // SIGNED ROWS
  // A negative lane enters as its one's complement with bit 34 cleared, and its +1
  // is counted into the last row. Bit 34 set for positive lanes and one constant at
  // bit 38 together stand for the sign extension of all sixteen rows.
  for (genvar side = 0; side < Sides; side++) begin : g_side_sum
    logic [Rows-1:0][SumWidth-1:0] rows;
    logic [PageTokens-1:0] unit;
    logic [CountWidth-1:0] count;
    logic [SumWidth-1:0] sum_d;
    logic [SumWidth-1:0] carry_d;

    for (genvar token = 0; token < PageTokens; token++) begin : g_row
      assign rows[token] = SumWidth'({
        !sign[side][token], aligned[side][token] ^ {WindowWidth{sign[side][token]}}
      });
      if (side == Low) begin : g_low
        assign unit[token] = sign[side][token] ^ pair_carry[token];
      end else begin : g_high
        assign unit[token] = sign[side][token];
      end
    end

    always_comb begin
      count = '0;
      for (int token = 0; token < PageTokens; token++) begin
        count = count + CountWidth'(unit[token]);
      end
    end

    assign rows[PageTokens] = {1'b1, (SumWidth - 1)'(count)};

    rpa_csa_tree #(
        .Rows (Rows),
        .Width(SumWidth)
    ) u_csa (
        .rows(rows),
        .out_rows({carry_d, sum_d})
    );

    always_ff @(posedge clk) begin
      sum[side]   <= sum_d;
      carry[side] <= carry_d;
    end
  end

endmodule
