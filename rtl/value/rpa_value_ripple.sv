// Ripple-carry adder for the narrow per-lane sums, kept out of the wide adder mapping.
module rpa_value_ripple #(
    parameter int unsigned Width = 8
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [  Width:0] sum
);

  logic [Width:0] carry;

  assign carry[0] = carry_in;

  for (genvar position = 0; position < Width; position++) begin : g_bit
    assign sum[position] = a[position] ^ b[position] ^ carry[position];
    assign carry[position+1] = (a[position] & b[position])
        | (carry[position] & (a[position] | b[position]));
  end

  assign sum[Width] = carry[Width];

endmodule
