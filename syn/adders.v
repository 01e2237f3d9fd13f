// Maps the full adders that extract_fa finds to FAx1 cells.
(* techmap_celltype = "$fa" *)
module rpa_tech_fa (
    A,
    B,
    C,
    X,
    Y
);
  parameter WIDTH = 1;
  parameter _TECHMAP_CONSTMSK_A_ = {WIDTH{1'b0}};
  parameter _TECHMAP_CONSTMSK_B_ = {WIDTH{1'b0}};
  parameter _TECHMAP_CONSTMSK_C_ = {WIDTH{1'b0}};

  (* force_downto *)
  input [WIDTH-1:0] A, B, C;
  (* force_downto *)
  output [WIDTH-1:0] X, Y;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
      // A constant input keeps plain logic, because the half-adder cells are on
      // the platform's dont-use list.
      if (_TECHMAP_CONSTMSK_A_[i] || _TECHMAP_CONSTMSK_B_[i] || _TECHMAP_CONSTMSK_C_[i]) begin : g_logic
        assign X[i] = (A[i] & B[i]) | (A[i] & C[i]) | (B[i] & C[i]);
        assign Y[i] = A[i] ^ B[i] ^ C[i];
      end else begin : g_cell
        wire carry_n;
        wire sum_n;
        FAx1_ASAP7_75t_R u_cell (
            .A  (A[i]),
            .B  (B[i]),
            .CI (C[i]),
            .CON(carry_n),
            .SN (sum_n)
        );
        assign X[i] = ~carry_n;
        assign Y[i] = ~sum_n;
      end
    end
  endgenerate
endmodule
