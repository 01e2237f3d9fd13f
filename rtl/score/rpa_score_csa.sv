// Wallace tree of 3:2 compressors that reduces many rows to at most OutRows rows.
module rpa_score_csa #(
    parameter int unsigned Rows    = 3,
    parameter int unsigned Width   = 32,
    parameter int unsigned OutRows = 2
) (
    input  logic [   Rows-1:0][Width-1:0] rows,
    output logic [OutRows-1:0][Width-1:0] out_rows
);

  // TREE SHAPE
  function automatic int unsigned groups_of(input int unsigned count);
    return count / 3;
  endfunction

  function automatic int unsigned rows_after(input int unsigned count, input int unsigned levels);
    int unsigned rows_left;
    rows_left = count;
    for (int unsigned level = 0; level < levels; level++) begin
      rows_left = rows_left - groups_of(rows_left);
    end
    return rows_left;
  endfunction

  function automatic int unsigned level_count(input int unsigned count);
    int unsigned levels;
    levels = 0;
    while (rows_after(count, levels) > OutRows) levels = levels + 1;
    return levels;
  endfunction

  localparam int unsigned Levels = level_count(Rows);
  localparam int unsigned FinalRows = rows_after(Rows, Levels);

  // COMPRESSOR LEVELS
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = rows_after(Rows, level);
    logic [Count-1:0][Width-1:0] data;

    if (level == 0) begin : g_input
      assign data = rows;
    end else begin : g_compress
      localparam int unsigned InCount = rows_after(Rows, level - 1);
      localparam int unsigned Groups = groups_of(InCount);

      for (genvar group = 0; group < Groups; group++) begin : g_group
        logic [Width-1:0] a;
        logic [Width-1:0] b;
        logic [Width-1:0] c;
        logic [Width-1:0] majority;
        assign a = g_level[level-1].data[3*group];
        assign b = g_level[level-1].data[3*group+1];
        assign c = g_level[level-1].data[3*group+2];
        assign data[2*group] = a ^ b ^ c;
        assign majority = (a & b) | (a & c) | (b & c);
        assign data[2*group+1] = majority << 1;
      end

      for (genvar rest = 0; rest < InCount - 3 * Groups; rest++) begin : g_pass
        assign data[2*Groups+rest] = g_level[level-1].data[3*Groups+rest];
      end
    end
  end

  // OUTPUT ROWS
  for (genvar row = 0; row < OutRows; row++) begin : g_out
    if (row < FinalRows) begin : g_row
      assign out_rows[row] = g_level[Levels].data[row];
    end else begin : g_empty
      assign out_rows[row] = '0;
    end
  end

endmodule
