// Aligns the lane products of two neighbouring elements and reduces each group to a carry-save pair.
module rpa_value_align
  import rpa_pkg::*;
#(
    parameter int unsigned ReferenceCopies = 4,
    localparam int unsigned ProductWidth = ProbSigWidth + 4,
    localparam int unsigned KeyWidth = 9,
    localparam int unsigned ReferenceWidth = KeyWidth + 1,
    localparam int unsigned DistanceWidth = 6,
    localparam int unsigned WindowWidth = ProductWidth + 8,  // P * M of BF16 and F = 4 below it
    localparam int unsigned SumWidth = WindowWidth + 5,
    localparam int unsigned Sides = 2  // low and high byte of the pair
) (
    input logic clk,

    input logic [          Sides-1:0][PageTokens-1:0][  ProductWidth-1:0] product,
    input logic [          Sides-1:0][PageTokens-1:0][      KeyWidth-1:0] key,
    input logic [          Sides-1:0][PageTokens-1:0]                     sign,
    input logic [ReferenceCopies-1:0][     Sides-1:0][ReferenceWidth-1:0] key_reference,

    output logic [Sides-1:0][SumWidth-1:0] sum,
    output logic [Sides-1:0][SumWidth-1:0] carry
);

  localparam int unsigned Rows = PageTokens + 1;
  localparam int unsigned CountWidth = $clog2(PageTokens + 1);
  localparam int unsigned TokensPerCopy = PageTokens / ReferenceCopies;

  // ALIGNMENT
  // A distance past the 36-bit window saturates, and the shifter then returns zero.
  // A key above the group reference belongs to a lane that is not present. The two
  // halves of a BF16 element are aligned apart, and no carry passes between them.
  logic [Sides-1:0][PageTokens-1:0][DistanceWidth-1:0] distance;
  logic [Sides-1:0][PageTokens-1:0][  WindowWidth-1:0] aligned;

  for (genvar side = 0; side < Sides; side++) begin : g_side_align
    for (genvar token = 0; token < PageTokens; token++) begin : g_token
      logic [ReferenceWidth:0] difference;

      assign difference = {1'b0, key_reference[token/TokensPerCopy][side]}
          + {1'b0, ~ReferenceWidth'(key[side][token])} + (ReferenceWidth + 1)'(1);

      assign distance[side][token] = (!difference[ReferenceWidth]
          || (difference[ReferenceWidth-1:DistanceWidth] != '0))
          ? '1 : difference[DistanceWidth-1:0];
      assign aligned[side][token] = {product[side][token], 8'b0} >> distance[side][token];
    end
  end

  // SIGNED ROWS
  // A negative lane enters as its one's complement with bit 36 cleared, and its +1
  // is counted into the last row. Bit 36 set for positive lanes and one constant at
  // bit 40 together stand for the sign extension of all sixteen rows.
  for (genvar side = 0; side < Sides; side++) begin : g_side_sum
    logic [Rows-1:0][SumWidth-1:0] rows;
    logic [CountWidth-1:0] count;
    logic [SumWidth-1:0] sum_d;
    logic [SumWidth-1:0] carry_d;

    for (genvar token = 0; token < PageTokens; token++) begin : g_row
      assign rows[token] = SumWidth'({
        !sign[side][token], aligned[side][token] ^ {WindowWidth{sign[side][token]}}
      });
    end

    always_comb begin
      count = '0;
      for (int token = 0; token < PageTokens; token++) begin
        count = count + CountWidth'(sign[side][token]);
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
