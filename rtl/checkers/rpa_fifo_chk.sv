// FIFO invariants: count within depth, no push when full, no pop when empty.
module rpa_fifo_chk #(
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [CountWidth-1:0] count
);

  // A depth of 2^n - 1 fills the count field, so the range check has nothing to test.
  if (Depth + 1 < (1 << CountWidth)) begin : g_range
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  end

  full_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(Depth) |-> !in_ready);

  empty_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);

  count_tracks :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == $past(count) + CountWidth'($past(in_valid && in_ready)) - CountWidth'($past(out_valid && out_ready))
      || $past(!rst_n));

endmodule

bind rpa_fifo rpa_fifo_chk #(
    .Depth(Depth)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
