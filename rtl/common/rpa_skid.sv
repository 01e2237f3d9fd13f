// Skid buffer on a flip-flop FIFO whose input ready is a register.
module rpa_skid #(
    parameter int unsigned Depth = 2,
    parameter int unsigned Width = 8
) (
    input logic clk,
    input logic rst_n,
    input logic close,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic push;
  logic pop;
  logic [CountWidth-1:0] count;
  logic [CountWidth-1:0] count_next;

  /* verilator lint_off UNUSEDSIGNAL */
  logic room;  // mirrored by the registered ready
  /* verilator lint_on UNUSEDSIGNAL */

  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;
  assign count_next = count + CountWidth'(push) - CountWidth'(pop);

  // REGISTERED READY
  // The ready is a flop, so no input reaches it in the same cycle. It is set
  // when the buffer will have room in the next cycle, which keeps one
  // transfer a cycle flowing, and it drops in the cycle after close.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_ready <= 1'b0;
    end else begin
      in_ready <= (count_next != CountWidth'(Depth)) && !close;
    end
  end

  // BUFFER
  rpa_fifo #(
      .Depth(Depth),
      .Width(Width)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (room),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

endmodule
