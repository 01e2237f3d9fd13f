// Skid buffer rules: the registered ready follows the room of the buffer.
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
    input logic [CountWidth-1:0] count
);

  logic full;
  logic push;
  logic started;  // second cycle out of reset or later
  logic close_q;

  assign full = count == CountWidth'(Depth);
  assign push = in_valid && in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
    close_q <= close;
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
  // The range and the tracking of the count are checked on the inner FIFO.
  valid_when_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0));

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
    .count    (count)
);
