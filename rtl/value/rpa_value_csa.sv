// Carry-save reduction of a set of rows to a sum and a carry row.
module rpa_value_csa #(
    parameter int unsigned Rows  = 17,
    parameter int unsigned Width = 39
) (
    input  logic [ Rows-1:0][Width-1:0] rows,
    output logic [Width-1:0]            sum,
    output logic [Width-1:0]            carry
);

  function automatic int unsigned rows_after(input int unsigned count, input int unsigned levels);
    int unsigned remaining;
    remaining = count;
    for (int unsigned level = 0; level < levels; level++) begin
      remaining = 2 * (remaining / 3) + (remaining % 3);
    end
    return remaining;
  endfunction

  function automatic int unsigned depth(input int unsigned count);
    int unsigned remaining;
    int unsigned levels;
    remaining = count;
    levels = 0;
    while (remaining > 2) begin
      remaining = 2 * (remaining / 3) + (remaining % 3);
      levels++;
    end
    return levels;
  endfunction

  localparam int unsigned Levels = depth(Rows);

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = rows_after(Rows, level);
    logic [Width-1:0] row[Count];

    if (level == 0) begin : g_inputs
      for (genvar index = 0; index < Rows; index++) begin : g_row
        assign row[index] = rows[index];
      end
    end else begin : g_compress
      localparam int unsigned Previous = rows_after(Rows, level - 1);
      localparam int unsigned Triples = Previous / 3;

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

      for (genvar rest = 0; rest < Previous - 3 * Triples; rest++) begin : g_pass
        assign row[2*Triples+rest] = g_level[level-1].row[3*Triples+rest];
      end
    end
  end

  if (rows_after(Rows, Levels) > 1) begin : g_two
    assign sum   = g_level[Levels].row[0];
    assign carry = g_level[Levels].row[1];
  end else begin : g_one
    assign sum   = g_level[Levels].row[0];
    assign carry = '0;
  end

endmodule
