// Carry-save reduction of equally wide rows to at most OutRows rows with the same sum.
module rpa_csa_tree #(
    parameter int unsigned Rows    = 8,
    parameter int unsigned Width   = 32,
    parameter int unsigned OutRows = 2
) (
    input  logic [   Rows-1:0][Width-1:0] rows,
    output logic [OutRows-1:0][Width-1:0] out_rows
);

  // TREE SHAPE
  localparam int unsigned Levels = rpa_csa_pkg::csa_levels(Rows, OutRows);
  localparam int unsigned FinalRows = rpa_csa_pkg::csa_rows_after(Rows, Levels);

  // LEVELS
  // The carry row is shifted left within the width, which keeps the sum exact modulo 2^Width.
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = rpa_csa_pkg::csa_rows_after(Rows, level);
    logic [Width-1:0] row[Count];

    if (level == 0) begin : g_inputs
      for (genvar index = 0; index < Rows; index++) begin : g_row
        assign row[index] = rows[index];
      end
    end else begin : g_compress
      localparam int unsigned PrevCount = rpa_csa_pkg::csa_rows_after(Rows, level - 1);
      localparam int unsigned Triples = PrevCount / 3;
      for (genvar triple = 0; triple < Triples; triple++) begin : g_triple
        logic [Width-1:0] x;
        logic [Width-1:0] y;
        logic [Width-1:0] z;
        assign x = g_level[level-1].row[3*triple];
        assign y = g_level[level-1].row[3*triple+1];
        assign z = g_level[level-1].row[3*triple+2];
        assign row[2*triple] = x ^ y ^ z;
        assign row[2*triple+1] = ((x & y) | (x & z) | (y & z)) << 1;
      end
      for (genvar rest = 0; rest < PrevCount - 3 * Triples; rest++) begin : g_pass
        assign row[2*Triples+rest] = g_level[level-1].row[3*Triples+rest];
      end
    end
  end

  // OUTPUT ROWS
  // Fewer rows than OutRows are padded with zero rows.
  for (genvar out = 0; out < OutRows; out++) begin : g_out
    if (out < FinalRows) begin : g_row
      assign out_rows[out] = g_level[Levels].row[out];
    end else begin : g_zero
      assign out_rows[out] = '0;
    end
  end

endmodule
