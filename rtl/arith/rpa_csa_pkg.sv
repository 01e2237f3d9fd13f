// Shape of a carry-save reduction: each level of 3:2 compressors turns every three rows into two.
package rpa_csa_pkg;

  // Rows left of count rows after the given number of levels.
  function automatic int unsigned csa_rows_after(input int unsigned count,
                                                 input int unsigned levels);
    int unsigned remaining;
    remaining = count;
    for (int unsigned level = 0; level < levels; level++) begin
      remaining = 2 * (remaining / 3) + (remaining % 3);
    end
    return remaining;
  endfunction

  // Levels that reduce count rows to at most out_rows rows.
  function automatic int unsigned csa_levels(input int unsigned count,
                                             input int unsigned out_rows);
    int unsigned remaining;
    int unsigned levels;
    remaining = count;
    levels = 0;
    while (remaining > out_rows) begin
      remaining = 2 * (remaining / 3) + (remaining % 3);
      levels++;
    end
    return levels;
  endfunction

endpackage
