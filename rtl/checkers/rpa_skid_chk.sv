// Skid buffer rules: the registered ready follows the room, and the buffer keeps its count.
module rpa_skid_chk #(
    parameter int unsigned Depth = 2,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  close,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [CountWidth-1:0] count
);

  logic full;
  logic push;
  logic pop;
  logic started;  // second cycle out of reset or later
  logic close_q;
  logic [CountWidth-1:0] count_expected;

  assign full = count == CountWidth'(Depth);
  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
    close_q        <= close;
    count_expected <= count + CountWidth'(push) - CountWidth'(pop);
  end

  // READY AND ROOM
  ready_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !full);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push);

  // The ready must equal the room unless close was asserted in the cycle
  // before. Ready without room drops a transfer, and room without ready costs
  // a cycle of the link.
  ready_follows_room :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> in_ready == (!full && !close_q));

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_ready));

  // COUNT
  // A depth of 2^n - 1 fills the count field, so the range check has nothing to test.
  if (Depth + 1 < (1 << CountWidth)) begin : g_range
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  end

  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

  count_tracks_ports :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> count == count_expected);

endmodule

bind rpa_skid rpa_skid_chk #(
    .Depth(Depth)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .close    (close),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
