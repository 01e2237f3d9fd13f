// Wallace tree of 3:2 compressors that reduces many rows to a sum and a carry row.
module rpa_score_csa #(
    parameter int unsigned Rows  = 3,
    parameter int unsigned Width = 32
) (
    input  logic [ Rows-1:0][Width-1:0] rows,
    output logic [Width-1:0]            sum,
    output logic [Width-1:0]            carry
);

  // TREE SHAPE
  function automatic int unsigned groups_of(input int unsigned count);
    int unsigned groups;
    int unsigned left;
    groups = 0;
    left   = count;
    while (left >= 3) begin
      left   = left - 3;
      groups = groups + 1;
    end
    return groups;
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
    while (rows_after(count, levels) > 2) levels = levels + 1;
    return levels;
  endfunction

  localparam int unsigned Levels = level_count(Rows);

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
  assign sum = g_level[Levels].data[0];

  if (rows_after(Rows, Levels) > 1) begin : g_two_rows
    assign carry = g_level[Levels].data[1];
  end else begin : g_one_row
    assign carry = '0;
  end

endmodule
